// Checker binding for mq_growth
bind mq_growth mq_growth_checker #(
    .D_MAX(D_MAX),
    .LSX(LSX)
) growth_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .cfg_two_patches       (cfg_two_patches),
    .job_measured          (job_measured),
    .init_start            (init_start),
    .init_done             (init_done),
    .load_start            (load_start),
    .load_done             (load_done),
    .grow_start            (grow_start),
    .grow_abandon          (grow_abandon),
    .grow_done             (grow_done),
    .grow_error            (grow_error),
    .peel_start            (peel_start),
    .peel_done             (peel_done),
    .clear_start           (clear_start),
    .clear_done            (clear_done),
    .ld_valid              (ld_valid),
    .sf_valid              (sf_valid),
    .sf_ready              (sf_ready),
    .sf_addr               (sf_addr),
    .sf_tag                (sf_tag),
    .un_valid              (un_valid),
    .un_ready              (un_ready),
    .un_a                  (un_a),
    .un_b                  (un_b),
    .un_boundary           (un_boundary),
    .lane_wr_valid         (lane_wr_valid),
    .mem_wr_valid          (mem_wr_valid),
    .mem_wr_layer_quotient (mem_wr_layer_quotient),
    .mem_wr_layer_remainder(mem_wr_layer_remainder),
    .mem_wr_row_quotient   (mem_wr_row_quotient),
    .mem_wr_row_remainder  (mem_wr_row_remainder),
    .mem_wr_mask           (mem_wr_mask),
    .mem_wr_data           (mem_wr_data),
    .scan_mode             (scan_mode_reg),
    .pass_end              (pass_finish),
    .verdict_valid         (tracker_verdict_valid),
    .rc_valid              (rc_valid),
    .rc_full               (rc_full),
    .grow_part             (state_reg == S_GROW),
    .visit_read            (visit_rd_valid),
    .frontier_size         (frontier.frontier_tail_reg),
    .touched_size          (frontier.touched_count),
    .engine_state          (state_reg),
    .credit_stall          (issue.source_valid && !issue.source_admit),
    .cd_valid              (cd_valid),
    .cd_wake               (cd_wake)
);

// Checker binding for mq_growth_lane
bind mq_growth_lane mq_growth_lane_checker #(
    .RECHECK_DEPTH  (RECHECK_DEPTH),
    .RECHECK_COUNT_W(RECHECK_COUNT_W)
) lane_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .recheck_push (emit_step && emit_recheck),
    .recheck_space(recheck_space),
    .emit_recheck (emit_recheck),
    .emit_have    (emit_have),
    .recheck_count(recheck_count)
);
