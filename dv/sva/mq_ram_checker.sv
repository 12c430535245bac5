// Address range checker for the RAM wrappers
module mq_ram_checker #(
    parameter int DEPTH  = 64,
    parameter int ADDR_W = 6
) (
    input logic              clk,
    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr,
    input logic              rd_en,
    input logic [ADDR_W-1:0] rd_addr
);

  // The wrapper has no reset, so we skip the first clock edge, where the
  // enables still come from flops that have not seen reset yet.
  bit armed;

  initial armed = 1'b0;

  always @(posedge clk) armed <= 1'b1;

  // An address past DEPTH only exists when DEPTH is not a power of two.
  a_write_in_range :
  assert property (@(posedge clk) disable iff (!armed) wr_en |-> int'(wr_addr) < DEPTH);

  a_read_in_range :
  assert property (@(posedge clk) disable iff (!armed) rd_en |-> int'(rd_addr) < DEPTH);

endmodule
