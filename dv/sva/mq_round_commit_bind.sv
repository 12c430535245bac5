// Round commit checker binding for mq_window_manager
bind mq_window_manager mq_round_commit_checker #(
    .D_MAX(D_MAX),
    .LSX(LSX)
) round_commit_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .cfg_rounds    (cfg_rounds),
    .cfg_basis     (cfg_basis),
    .soft_reset_req(soft_reset_req),
    .ing_first     (ing_first),
    .ing_round_done(ing_round_done),
    .ing_final_done(ing_final_done),
    .ing_abort     (ing_abort),
    .hcm_valid     (hcm_valid),
    .hcm_type      (hcm_type),
    .hcm_layers    (hcm_layers),
    .rq_valid      (rq_valid),
    .rq_ready      (rq_ready),
    .rq_kind       (rq_kind),
    .rq_type       (rq_type),
    .rq_round      (rq_round),
    .rq_count      (rq_count),
    .st_busy       (st_busy)
);
