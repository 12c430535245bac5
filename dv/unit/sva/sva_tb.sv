// Checker testbench top, driven from sva_tb.cpp. Each checker has its own reset
// so that the others can sit in reset while one of them is exercised.
module sva_tb (
    input logic        clk,
    input logic        axis_rst_n,
    input logic        apb_rst_n,
    input logic        fifo_rst_n,
    input logic        axis_tvalid,
    input logic        axis_tready,
    input logic [ 7:0] axis_tdata,
    input logic        axis_tlast,
    input logic        apb_psel,
    input logic        apb_penable,
    input logic        apb_pwrite,
    input logic [11:0] apb_paddr,
    input logic [31:0] apb_pwdata,
    input logic [ 3:0] apb_pstrb,
    input logic [ 2:0] apb_pprot,
    input logic        apb_pready,
    input logic [31:0] apb_prdata,
    input logic        apb_pslverr,
    input logic        fifo_s_valid,
    input logic        fifo_s_ready,
    input logic [ 7:0] fifo_s_data,
    input logic        fifo_m_valid,
    input logic        fifo_m_ready,
    input logic [ 7:0] fifo_m_data,
    input logic [ 2:0] fifo_count,
    input logic        ram_wr_en,
    input logic [ 2:0] ram_wr_addr,
    input logic        ram_rd_en,
    input logic [ 2:0] ram_rd_addr
);

  mq_axis_checker #(
      .WIDTH(8)
  ) axis_checker (
      .clk   (clk),
      .rst_n (axis_rst_n),
      .tvalid(axis_tvalid),
      .tready(axis_tready),
      .tdata (axis_tdata),
      .tlast (axis_tlast)
  );

  mq_apb_checker #(
      .ADDR_W  (12),
      .DATA_W  (32),
      .MAX_WAIT(4)
  ) apb_checker (
      .clk    (clk),
      .rst_n  (apb_rst_n),
      .psel   (apb_psel),
      .penable(apb_penable),
      .pwrite (apb_pwrite),
      .paddr  (apb_paddr),
      .pwdata (apb_pwdata),
      .pstrb  (apb_pstrb),
      .pprot  (apb_pprot),
      .pready (apb_pready),
      .prdata (apb_prdata),
      .pslverr(apb_pslverr),
      .wait_unbounded(1'b0)
  );

  mq_fifo_checker #(
      .DEPTH(4),
      .WIDTH(8)
  ) fifo_checker (
      .clk    (clk),
      .rst_n  (fifo_rst_n),
      .s_valid(fifo_s_valid),
      .s_ready(fifo_s_ready),
      .s_data (fifo_s_data),
      .m_valid(fifo_m_valid),
      .m_ready(fifo_m_ready),
      .m_data (fifo_m_data),
      .count  (fifo_count)
  );

  mq_ram_checker #(
      .DEPTH (5),
      .ADDR_W(3)
  ) ram_checker (
      .clk    (clk),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr)
  );

endmodule
