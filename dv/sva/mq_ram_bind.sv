// Checker bindings for every RAM wrapper
bind mq_ram_1r1w mq_ram_checker #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) ram_checker (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .rd_en  (rd_en),
    .rd_addr(rd_addr)
);

bind mq_ram_1r1w_mask mq_ram_checker #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) ram_checker (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .rd_en  (rd_en),
    .rd_addr(rd_addr)
);

bind mq_ram_sp mq_ram_checker #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) ram_checker (
    .clk    (clk),
    .wr_en  (en && we),
    .wr_addr(addr),
    .rd_en  (en),
    .rd_addr(addr)
);
