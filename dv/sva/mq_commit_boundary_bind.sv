// Commit boundary checker binding for mq_decoder
bind mq_decoder mq_commit_boundary_checker #(
    .D_MAX(D_MAX)
) commit_boundary_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .cfg_distance     (cfg_distance),
    .job_type         (job_type),
    .job_layers       (job_layers),
    .job_top_open     (job_top_open),
    .job_bottom_open  (job_bottom_open),
    .job_commit_layers(job_commit_layers),
    .load_start       (load_start),
    .ld_valid         (ld_valid),
    .ld_addr          (ld_addr),
    .peel_done        (peel_done),
    .ce_valid         (ce_valid),
    .ce_ready         (ce_ready),
    .ce_layer         (ce_layer),
    .ce_row           (ce_row),
    .ce_slot          (ce_slot),
    .ce_dir           (ce_dir),
    .fl_valid         (fl_valid),
    .fl_ready         (fl_ready),
    .fl_type          (fl_type),
    .fl_round         (fl_round),
    .fl_qubit         (fl_qubit),
    .htg_valid        (htg_valid),
    .htg_ready        (htg_ready),
    .htg_layer        (htg_layer),
    .htg_row          (htg_row),
    .htg_slot         (htg_slot),
    .hcm_valid        (hcm_valid)
);
