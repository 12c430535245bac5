// Bound checker for mq_growth_lane
module mq_growth_lane_checker (
    clk,
    rst_n,
    recheck_push,
    recheck_space,
    emit_recheck,
    emit_have,
    recheck_count,
    edge_valid,
    edge_counted,
    edge_push
);
  parameter RECHECK_DEPTH = 8;
  parameter RECHECK_COUNT_W = 4;

  input logic clk;
  input logic rst_n;
  input logic recheck_push;
  input logic recheck_space;
  input logic emit_recheck;
  input logic emit_have;
  input logic [RECHECK_COUNT_W-1:0] recheck_count;
  input logic edge_valid;
  input logic edge_counted;
  input logic edge_push;

  // No recheck is lost at a full queue
  a_recheck_kept :
  assert property (@(posedge clk) disable iff (!rst_n) recheck_push |-> recheck_space);

  // A full queue holds the edge emitter, and the edge waits with its recheck
  a_recheck_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    emit_have && emit_recheck && !recheck_space |=> emit_have && emit_recheck);

  a_recheck_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(recheck_count) <= RECHECK_DEPTH);

  // Marks and rechecks take no union credit, so they must never bring grown
  // edges. A full recheck queue then always drains through the issue.
  a_uncounted_no_edges :
  assert property (@(posedge clk) disable iff (!rst_n) edge_valid && !edge_counted |-> !edge_push);

endmodule
