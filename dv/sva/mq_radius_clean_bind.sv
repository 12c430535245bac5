// Radius memory check binding for mq_growth
bind mq_growth mq_radius_clean_checker #(
    .D_MAX(D_MAX),
    .LSX(LSX)
) radius_clean_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .load_start            (load_start),
    .mem_wr_valid          (mem_wr_valid),
    .mem_wr_layer_quotient (mem_wr_layer_quotient),
    .mem_wr_layer_remainder(mem_wr_layer_remainder),
    .mem_wr_row_quotient   (mem_wr_row_quotient),
    .mem_wr_row_remainder  (mem_wr_row_remainder),
    .mem_wr_mask           (mem_wr_mask),
    .mem_wr_data           (mem_wr_data)
);
