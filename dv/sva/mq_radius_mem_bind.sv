// Checker binding for mq_radius_mem
bind mq_radius_mem mq_radius_mem_checker #(
    .D_MAX(D_MAX),
    .LSX(LSX)
) radius_mem_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .rd_valid          (rd_valid),
    .rd_layer_quotient (rd_layer_quotient),
    .rd_layer_remainder(rd_layer_remainder),
    .rd_row_quotient   (rd_row_quotient),
    .rd_row_remainder  (rd_row_remainder),
    .rd_row_odd        (rd_row_odd),
    .rd_slot           (rd_slot),
    .rd_exists         (rd_exists),
    .rd_out_valid      (rd_out_valid),
    .rd_self           (rd_self),
    .rd_near           (rd_near),
    .wr_valid          (wr_valid),
    .wr_layer_quotient (wr_layer_quotient),
    .wr_layer_remainder(wr_layer_remainder),
    .wr_row_quotient   (wr_row_quotient),
    .wr_row_remainder  (wr_row_remainder),
    .wr_mask           (wr_mask),
    .wr_data           (wr_data)
);
