// Checker binding for every mq_fifo
bind mq_fifo mq_fifo_checker #(
    .DEPTH (DEPTH),
    .WIDTH (WIDTH),
    .ADDR_W(ADDR_W)
) fifo_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .count  (count)
);
