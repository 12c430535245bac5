// Checker binding for mq_job_queue
bind mq_job_queue mq_job_queue_checker #(
    .D_MAX(D_MAX),
    .LSX(LSX)
) job_queue_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .cfg_distance       (cfg_distance),
    .cfg_rounds         (cfg_rounds),
    .cfg_basis          (cfg_basis),
    .restart            (restart),
    .running            (running),
    .ing_first          (ing_first),
    .ing_round_done     (ing_round_done),
    .ing_final_done     (ing_final_done),
    .commit_valid       (commit_valid),
    .commit_type        (commit_type),
    .commit_last        (commit_last),
    .commit_layers      (commit_layers),
    .job_available      (job_available),
    .choose_type        (choose_type),
    .choose_line        (choose_line),
    .choose_layers      (choose_layers),
    .choose_final       (choose_final),
    .choose_last        (choose_last),
    .experiment_complete(experiment_complete),
    .ing_raw_parity     (ing_raw_parity),
    .raw_parity         (raw_parity),
    .line_x             (line_x),
    .line_z             (line_z)
);
