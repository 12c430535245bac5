// Checker binding for mq_frame
bind mq_frame mq_frame_checker #(
    .D_MAX          (D_MAX),
    .LSX            (LSX)
) frame_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .cfg_distance   (cfg_distance),
    .cfg_two_patches(cfg_two_patches),
    .cfg_merge_xx   (cfg_merge_xx),
    .fl_valid       (fl_valid),
    .fl_ready       (fl_ready),
    .fl_round       (fl_round),
    .fl_qubit       (fl_qubit),
    .rq_valid       (rq_valid),
    .rq_ready       (rq_ready),
    .fr_idle        (fr_idle),
    .flip_write     (flip1_valid_reg),
    .payload_read   (payload_issue),
    .m_axis_tdata   (m_axis_tdata),
    .m_axis_tvalid  (m_axis_tvalid),
    .m_axis_tready  (m_axis_tready),
    .m_axis_tlast   (m_axis_tlast),
    .frame_read       (frame_read),
    .frame_group      (frame_group),
    .frame_data       (frame_data),
    .frame_clear      (frame_clear),
    .frame_hold       (frame_hold),
    .out_load         (out_load),
    .update_write     (update_write_reg),
    .update_write_addr(5'(update_write_addr))
);
