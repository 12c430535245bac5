// RAM wrapper testbench top, driven from ram_tb.cpp
module ram_tb (
    input  logic        clk,
    input  logic        ram_1r1w_40x13_wr_en,
    input  logic [ 5:0] ram_1r1w_40x13_wr_addr,
    input  logic [12:0] ram_1r1w_40x13_wr_data,
    input  logic        ram_1r1w_40x13_rd_en,
    input  logic [ 5:0] ram_1r1w_40x13_rd_addr,
    output logic [12:0] ram_1r1w_40x13_rd_data,
    input  logic        ram_1r1w_2x70_wr_en,
    input  logic [ 0:0] ram_1r1w_2x70_wr_addr,
    input  logic [69:0] ram_1r1w_2x70_wr_data,
    input  logic        ram_1r1w_2x70_rd_en,
    input  logic [ 0:0] ram_1r1w_2x70_rd_addr,
    output logic [69:0] ram_1r1w_2x70_rd_data,
    input  logic        ram_sp_40x13_en,
    input  logic        ram_sp_40x13_we,
    input  logic [ 5:0] ram_sp_40x13_addr,
    input  logic [12:0] ram_sp_40x13_wdata,
    output logic [12:0] ram_sp_40x13_rdata,
    input  logic        ram_sp_2x70_en,
    input  logic        ram_sp_2x70_we,
    input  logic [ 0:0] ram_sp_2x70_addr,
    input  logic [69:0] ram_sp_2x70_wdata,
    output logic [69:0] ram_sp_2x70_rdata
);

  mq_ram_1r1w #(
      .DEPTH(40),
      .WIDTH(13)
  ) ram_1r1w_40x13 (
      .clk    (clk),
      .wr_en  (ram_1r1w_40x13_wr_en),
      .wr_addr(ram_1r1w_40x13_wr_addr),
      .wr_data(ram_1r1w_40x13_wr_data),
      .rd_en  (ram_1r1w_40x13_rd_en),
      .rd_addr(ram_1r1w_40x13_rd_addr),
      .rd_data(ram_1r1w_40x13_rd_data)
  );

  mq_ram_1r1w #(
      .DEPTH(2),
      .WIDTH(70)
  ) ram_1r1w_2x70 (
      .clk    (clk),
      .wr_en  (ram_1r1w_2x70_wr_en),
      .wr_addr(ram_1r1w_2x70_wr_addr),
      .wr_data(ram_1r1w_2x70_wr_data),
      .rd_en  (ram_1r1w_2x70_rd_en),
      .rd_addr(ram_1r1w_2x70_rd_addr),
      .rd_data(ram_1r1w_2x70_rd_data)
  );

  mq_ram_sp #(
      .DEPTH(40),
      .WIDTH(13)
  ) ram_sp_40x13 (
      .clk  (clk),
      .en   (ram_sp_40x13_en),
      .we   (ram_sp_40x13_we),
      .addr (ram_sp_40x13_addr),
      .wdata(ram_sp_40x13_wdata),
      .rdata(ram_sp_40x13_rdata)
  );

  mq_ram_sp #(
      .DEPTH(2),
      .WIDTH(70)
  ) ram_sp_2x70 (
      .clk  (clk),
      .en   (ram_sp_2x70_en),
      .we   (ram_sp_2x70_we),
      .addr (ram_sp_2x70_addr),
      .wdata(ram_sp_2x70_wdata),
      .rdata(ram_sp_2x70_rdata)
  );

endmodule
