// Monitor binding for the grow phase figures of mq_growth
bind mq_growth mq_growth_monitor growth_monitor (
    .clk          (clk),
    .rst_n        (rst_n),
    .grow_start   (grow_start),
    .grow_done    (grow_done),
    .engine_state (state),
    .pass_begin   (pass_begin),
    .visit_read   (visit_rd_valid),
    .frontier_size(frontier.frontier_tail_reg)
);
