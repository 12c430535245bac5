// Checker binding for the ports of mq_decoder
bind mq_decoder mq_axis_checker #(
    .WIDTH(64)
) s_axis_checker (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(s_axis_tvalid),
    .tready(s_axis_tready),
    .tdata (s_axis_tdata),
    .tlast (s_axis_tlast)
);

bind mq_decoder mq_axis_checker #(
    .WIDTH(64)
) m_axis_checker (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(m_axis_tvalid),
    .tready(m_axis_tready),
    .tdata (m_axis_tdata),
    .tlast (m_axis_tlast)
);

bind mq_decoder mq_apb_checker #(
    .ADDR_W(12),
    .DATA_W(32)
) apb_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .psel   (s_apb_psel),
    .penable(s_apb_penable),
    .pwrite (s_apb_pwrite),
    .paddr  (s_apb_paddr),
    .pwdata (s_apb_pwdata),
    .pstrb  (s_apb_pstrb),
    .pprot  (s_apb_pprot),
    .pready (s_apb_pready),
    .prdata (s_apb_prdata),
    .pslverr(s_apb_pslverr),
    .wait_unbounded(wt_init_busy)
);
