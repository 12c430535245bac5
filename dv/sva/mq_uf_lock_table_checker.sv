// Bound checker for mq_uf_lock_table
module mq_uf_lock_table_checker (
    clk,
    rst_n,
    lock_request,
    lock_first,
    lock_second,
    lock_pair,
    lock_grant,
    lock_release,
    held_valid,
    held_addr
);

  parameter D_MAX = 17;
  parameter LSX = 0;
  `include "mq_defs.vh"

  localparam VA = MQ_VADDR_W;

  input logic clk;
  input logic rst_n;
  input logic [1:0] lock_request;
  input logic [2*VA-1:0] lock_first;
  input logic [2*VA-1:0] lock_second;
  input logic [1:0] lock_pair;
  input logic [1:0] lock_grant;
  input logic [1:0] lock_release;
  input logic [3:0] held_valid;
  input logic [4*VA-1:0] held_addr;

  wire [VA-1:0] first_0 = lock_first[0+:VA];
  wire [VA-1:0] first_1 = lock_first[VA+:VA];
  wire [VA-1:0] second_0 = lock_second[0+:VA];
  wire [VA-1:0] second_1 = lock_second[VA+:VA];
  wire [VA-1:0] held_0 = held_addr[0+:VA];
  wire [VA-1:0] held_1 = held_addr[VA+:VA];
  wire [VA-1:0] held_2 = held_addr[2*VA+:VA];
  wire [VA-1:0] held_3 = held_addr[3*VA+:VA];

  function automatic logic held_by_0(input logic [VA-1:0] root);
    held_by_0 = (held_valid[0] && held_0 == root) || (held_valid[1] && held_1 == root);
  endfunction

  function automatic logic held_by_1(input logic [VA-1:0] root);
    held_by_1 = (held_valid[2] && held_2 == root) || (held_valid[3] && held_3 == root);
  endfunction

  wire free_0 = !held_by_1(first_0) && !(lock_pair[0] && held_by_1(second_0));
  wire free_1 = !held_by_0(first_1) && !(lock_pair[1] && held_by_0(second_1));
  wire overlap = (first_0 == first_1) || (lock_pair[1] && first_0 == second_1) ||
      (lock_pair[0] && second_0 == first_1) || (lock_pair[0] && lock_pair[1] && second_0 == second_1);

  // Ownership
  a_lock_one_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(held_valid[0] && held_by_1(held_0)) && !(held_valid[1] && held_by_1(held_1)));

  // Grants
  a_grant_free_0 :
  assert property (@(posedge clk) disable iff (!rst_n) lock_grant[0] |-> lock_request[0] && free_0);

  a_grant_free_1 :
  assert property (@(posedge clk) disable iff (!rst_n) lock_grant[1] |-> lock_request[1] && free_1);

  a_grants_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(lock_grant[0] && lock_grant[1] && overlap));

  a_free_granted_0 :
  assert property (@(posedge clk) disable iff (!rst_n)
    lock_request[0] && free_0 |-> lock_grant[0] || (lock_grant[1] && overlap));

  a_free_granted_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
    lock_request[1] && free_1 |-> lock_grant[1] || (lock_grant[0] && overlap));

  a_grant_held_0 :
  assert property (@(posedge clk) disable iff (!rst_n)
    lock_grant[0] |=> held_valid[1:0] == {$past(lock_pair[0]), 1'b1} && held_0 == $past(first_0)
      && (!held_valid[1] || held_1 == $past(second_0)));

  a_grant_held_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
    lock_grant[1] |=> held_valid[3:2] == {$past(lock_pair[1]), 1'b1} && held_2 == $past(first_1)
      && (!held_valid[3] || held_3 == $past(second_1)));

  // Lane contract. A lane asks again while it holds roots only in the cycle
  // it releases them, and releases only what it holds.
  wire [1:0] holding = {|held_valid[3:2], |held_valid[1:0]};

  a_request_handover_0 :
  assert property (@(posedge clk) disable iff (!rst_n) lock_request[0] |-> !holding[0] || lock_release[0]);

  a_request_handover_1 :
  assert property (@(posedge clk) disable iff (!rst_n) lock_request[1] |-> !holding[1] || lock_release[1]);

  a_release_held_0 :
  assert property (@(posedge clk) disable iff (!rst_n) lock_release[0] |-> holding[0]);

  a_release_held_1 :
  assert property (@(posedge clk) disable iff (!rst_n) lock_release[1] |-> holding[1]);

  // Releases
  a_release_frees_0 :
  assert property (@(posedge clk) disable iff (!rst_n) lock_release[0] && !lock_grant[0] |=> held_valid[1:0] == 2'b00);

  a_release_frees_1 :
  assert property (@(posedge clk) disable iff (!rst_n) lock_release[1] && !lock_grant[1] |=> held_valid[3:2] == 2'b00);

endmodule
