// Checker binding for mq_merge_ctrl
bind mq_merge_ctrl mq_merge_ctrl_checker #(
    .D_MAX(D_MAX),
    .LSX  (LSX)
) merge_ctrl_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .cfg_two_patches(cfg_two_patches),
    .hd_valid       (hd_valid),
    .hd_bad_merge   (hd_bad_merge),
    .hd_accept      (hd_accept),
    .ing_first      (ing_first),
    .ing_seam_valid (ing_seam_valid),
    .cf_corr        (cf_corr),
    .mc_merged_due  (mc_merged_due),
    .mc_merged_taken(mc_merged_taken),
    .mc_clear       (mc_clear),
    .merge_layer_x  (merge_layer_x),
    .merge_layer_z  (merge_layer_z),
    .split_layer_x  (split_layer_x),
    .split_layer_z  (split_layer_z),
    .state_reg      (state_reg),
    .corr_reg       (corr_reg),
    .sent_reg       (sent_reg)
);
