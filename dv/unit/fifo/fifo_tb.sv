// FIFO testbench top, driven from fifo_tb.cpp
module fifo_tb (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        fifo_2x8_s_valid,
    output logic        fifo_2x8_s_ready,
    input  logic [ 7:0] fifo_2x8_s_data,
    output logic        fifo_2x8_m_valid,
    input  logic        fifo_2x8_m_ready,
    output logic [ 7:0] fifo_2x8_m_data,
    output logic [ 1:0] fifo_2x8_count,
    input  logic        fifo_16x65_s_valid,
    output logic        fifo_16x65_s_ready,
    input  logic [64:0] fifo_16x65_s_data,
    output logic        fifo_16x65_m_valid,
    input  logic        fifo_16x65_m_ready,
    output logic [64:0] fifo_16x65_m_data,
    output logic [ 4:0] fifo_16x65_count
);

  mq_fifo #(
      .DEPTH(2),
      .WIDTH(8)
  ) fifo_2x8 (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(fifo_2x8_s_valid),
      .s_ready(fifo_2x8_s_ready),
      .s_data (fifo_2x8_s_data),
      .m_valid(fifo_2x8_m_valid),
      .m_ready(fifo_2x8_m_ready),
      .m_data (fifo_2x8_m_data),
      .count  (fifo_2x8_count)
  );

  mq_axis_checker #(
      .WIDTH(8)
  ) fifo_2x8_s_checker (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(fifo_2x8_s_valid),
      .tready(fifo_2x8_s_ready),
      .tdata (fifo_2x8_s_data),
      .tlast (1'b0)
  );

  mq_axis_checker #(
      .WIDTH(8)
  ) fifo_2x8_m_checker (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(fifo_2x8_m_valid),
      .tready(fifo_2x8_m_ready),
      .tdata (fifo_2x8_m_data),
      .tlast (1'b0)
  );

  mq_fifo #(
      .DEPTH(16),
      .WIDTH(65)
  ) fifo_16x65 (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(fifo_16x65_s_valid),
      .s_ready(fifo_16x65_s_ready),
      .s_data (fifo_16x65_s_data),
      .m_valid(fifo_16x65_m_valid),
      .m_ready(fifo_16x65_m_ready),
      .m_data (fifo_16x65_m_data),
      .count  (fifo_16x65_count)
  );

  mq_axis_checker #(
      .WIDTH(65)
  ) fifo_16x65_s_checker (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(fifo_16x65_s_valid),
      .tready(fifo_16x65_s_ready),
      .tdata (fifo_16x65_s_data),
      .tlast (1'b0)
  );

  mq_axis_checker #(
      .WIDTH(65)
  ) fifo_16x65_m_checker (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(fifo_16x65_m_valid),
      .tready(fifo_16x65_m_ready),
      .tdata (fifo_16x65_m_data),
      .tlast (1'b0)
  );

endmodule
