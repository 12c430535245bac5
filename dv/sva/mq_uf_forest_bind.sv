// Forest checker binding for mq_union_find
bind mq_union_find mq_uf_forest_checker #(
    .D_MAX(D_MAX),
    .LSX(LSX)
) forest_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .uf_init_done  (uf_init_done),
    .uf_idle       (uf_idle),
    .bank_wr_en    (bank_wr_en),
    .bank_wr_raw   (bank_wr_raw),
    .bank_wr_vertex(bank_wr_vertex),
    .bank_wr_data  (bank_wr_data)
);
