// AXI4-Stream handshake checker
module mq_axis_checker #(
    parameter int WIDTH = 64
) (
    input logic             clk,
    input logic             rst_n,
    input logic             tvalid,
    input logic             tready,
    input logic [WIDTH-1:0] tdata,
    input logic             tlast
);

  // Handshake
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid);

  a_payload_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    tvalid && !tready |=> $stable(tdata) && $stable(tlast));

  // Reset and X
  a_valid_low_after_reset :
  assert property (@(posedge clk) !rst_n |=> !tvalid);

  a_valid_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown(tvalid));

  a_ready_known :
  assert property (@(posedge clk) rst_n && tvalid |-> !$isunknown(tready));

endmodule
