// Monitor binding for the phase pulses of mq_decoder
bind mq_decoder mq_phase_monitor #(
    .D_MAX(D_MAX),
    .LSX(LSX)
) phase_monitor (
    .clk         (clk),
    .rst_n       (rst_n),
    .load_start  (load_start),
    .load_done   (load_done),
    .grow_start  (grow_start),
    .grow_done   (grow_done),
    .grow_abandon(grow_abandon),
    .peel_start  (peel_start),
    .peel_done   (peel_done),
    .clear_start (clear_start),
    .clear_done  (clear_done),
    .job_type    (job_type),
    .hcm_valid   (hcm_valid),
    .hcm_type    (hcm_type),
    .hcm_layers  (hcm_layers),
    .htg_valid   (htg_valid),
    .htg_ready   (htg_ready)
);
