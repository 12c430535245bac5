// APB4 slave protocol checker
module mq_apb_checker #(
    parameter int ADDR_W   = 12,
    parameter int DATA_W   = 32,
    parameter int MAX_WAIT = 16
) (
    input logic                clk,
    input logic                rst_n,
    input logic                psel,
    input logic                penable,
    input logic                pwrite,
    input logic [  ADDR_W-1:0] paddr,
    input logic [  DATA_W-1:0] pwdata,
    input logic [DATA_W/8-1:0] pstrb,
    input logic [         2:0] pprot,
    input logic                pready,
    input logic [  DATA_W-1:0] prdata,
    input logic                pslverr,
    input logic                wait_unbounded
);

  logic setup;
  logic waiting;
  logic done;
  int   wait_count;

  assign setup   = psel && !penable;
  assign waiting = psel && penable && !pready;
  assign done    = psel && penable && pready;

  // The count starts again once a wait that the slave may stretch has ended
  always_ff @(posedge clk) begin
    if (!rst_n || !waiting || wait_unbounded) wait_count <= 0;
    else if (wait_count < MAX_WAIT) wait_count <= wait_count + 1;
  end

  // Phases
  a_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel);

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> psel && penable);

  a_access_only_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) !setup && !waiting |=> !penable);

  a_idle_after_reset :
  assert property (@(posedge clk) !rst_n |=> !penable);

  a_wait_held :
  assert property (@(posedge clk) disable iff (!rst_n) waiting |=> psel && penable);

  // Request stable from setup to completion
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    setup || waiting |=> $stable(paddr) && $stable(pwrite) && $stable(pstrb) && $stable(pprot));

  a_write_data_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (setup || waiting) && pwrite |=> $stable(pwdata));

  a_read_strobes_low :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !pwrite |-> pstrb == '0);

  // Completion. A transfer may add at most MAX_WAIT wait states, and PSLVERR and
  // PRDATA only mean something in its last cycle.
  a_wait_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) waiting |-> wait_count < MAX_WAIT);

  a_response_known :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !$isunknown(pslverr));

  a_read_data_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    done && !pwrite && !pslverr |-> !$isunknown(prdata));

  // Reset and X
  a_select_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown(psel));

  a_request_known :
  assert property (@(posedge clk) rst_n && psel |-> !$isunknown({penable, pwrite, paddr, pprot}));

  a_ready_known :
  assert property (@(posedge clk) rst_n && psel && penable |-> !$isunknown(pready));

endmodule
