// Build top of the mem build, distance up to 17. The layout runs it at a smaller D_MAX.
module mq_decoder_mem #(
    parameter D_MAX = 17
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [63:0] s_axis_tdata,
    input  wire        s_axis_tvalid,
    output wire        s_axis_tready,
    input  wire        s_axis_tlast,
    output wire [63:0] m_axis_tdata,
    output wire        m_axis_tvalid,
    input  wire        m_axis_tready,
    output wire        m_axis_tlast,
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [11:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    input  wire [ 3:0] s_apb_pstrb,
    input  wire [ 2:0] s_apb_pprot,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,
    output wire        irq
);

  mq_decoder #(
      .D_MAX(D_MAX),
      .LSX  (0)
  ) decoder (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tlast (s_axis_tlast),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast (m_axis_tlast),
      .s_apb_psel   (s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite (s_apb_pwrite),
      .s_apb_paddr  (s_apb_paddr),
      .s_apb_pwdata (s_apb_pwdata),
      .s_apb_pstrb  (s_apb_pstrb),
      .s_apb_pprot  (s_apb_pprot),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pready (s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .irq          (irq)
  );

endmodule
