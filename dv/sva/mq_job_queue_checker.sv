// Bound checker for mq_job_queue
module mq_job_queue_checker (
    clk,
    rst_n,
    cfg_distance,
    cfg_rounds,
    cfg_basis,
    restart,
    running,
    ing_first,
    ing_round_done,
    ing_final_done,
    commit_valid,
    commit_type,
    commit_last,
    commit_layers,
    job_available,
    choose_type,
    choose_line,
    choose_layers,
    choose_final,
    choose_last,
    experiment_complete,
    ing_raw_parity,
    raw_parity,
    line_x,
    line_z
);

  parameter D_MAX = 17;
  parameter LSX = 0;
  `include "mq_defs.vh"

  localparam LINE_W = MQ_ROUND_W + 1;

  input logic clk;
  input logic rst_n;
  input logic [MQ_D_W-1:0] cfg_distance;
  input logic [MQ_ROUND_W-1:0] cfg_rounds;
  input logic cfg_basis;
  input logic restart;
  input logic running;
  input logic ing_first;
  input logic ing_round_done;
  input logic ing_final_done;
  input logic commit_valid;
  input logic commit_type;
  input logic commit_last;
  input logic [MQ_LAYER_W-1:0] commit_layers;
  input logic job_available;
  input logic choose_type;
  input logic [LINE_W-1:0] choose_line;
  input logic [MQ_LAYER_W-1:0] choose_layers;
  input logic choose_final;
  input logic choose_last;
  input logic experiment_complete;
  input logic [1:0] ing_raw_parity;
  input logic [1:0] raw_parity;
  input logic [LINE_W-1:0] line_x;
  input logic [LINE_W-1:0] line_z;

  wire [LINE_W-1:0] distance_line = LINE_W'(cfg_distance);
  wire [LINE_W-1:0] window_line = LINE_W'(2 * cfg_distance);
  wire [LINE_W-1:0] rounds_line = LINE_W'(cfg_rounds);

  // Windows received, committed lines and last windows per type
  logic [LINE_W-1:0] rounds_ref;
  logic final_ref;
  logic [LINE_W-1:0] line_ref[2];
  logic last_done_ref[2];
  logic [1:0] raw_parity_ref;

  always_ff @(posedge clk) begin
    if (!rst_n || restart || ing_first) begin
      rounds_ref       <= '0;
      final_ref        <= 1'b0;
      line_ref[0]      <= '0;
      line_ref[1]      <= '0;
      last_done_ref[0] <= 1'b0;
      last_done_ref[1] <= 1'b0;
      raw_parity_ref   <= 2'b00;
    end else begin
      if (ing_round_done) rounds_ref <= rounds_ref + 1'b1;
      if (ing_final_done) final_ref <= 1'b1;
      if (ing_final_done) raw_parity_ref <= ing_raw_parity;
      if (commit_valid && commit_last) last_done_ref[commit_type] <= 1'b1;
      if (commit_valid && !commit_last) line_ref[commit_type] <= line_ref[commit_type] + distance_line;
    end
  end

  function automatic logic ordinary_ready(input logic [LINE_W-1:0] line);
    ordinary_ready = (line + window_line <= rounds_ref) && (line + window_line <= rounds_line);
  endfunction

  function automatic logic work_ref(input logic type_index);
    work_ref = !last_done_ref[type_index] && (ordinary_ready(line_ref[type_index]) || final_ref);
  endfunction

  wire basis_work = work_ref(cfg_basis);
  wire other_work = work_ref(!cfg_basis);
  wire [LINE_W-1:0] choose_ref = line_ref[choose_type];
  wire [LINE_W-1:0] commit_ref = line_ref[commit_type];
  wire [LINE_W-1:0] last_top = (commit_type == cfg_basis) ? rounds_line + 1'b1 : rounds_line;

  // Offers
  a_offer_due :
  assert property (@(posedge clk) disable iff (!rst_n) job_available == (running && (basis_work || other_work)));

  a_offer_basis_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_available |-> choose_type == (basis_work ? cfg_basis : !cfg_basis));

  a_offer_line :
  assert property (@(posedge clk) disable iff (!rst_n) job_available |-> choose_line == choose_ref);

  a_offer_last :
  assert property (@(posedge clk) disable iff (!rst_n) job_available |-> choose_last == !ordinary_ready(choose_ref));

  a_offer_height :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_available && !choose_last |-> LINE_W'(choose_layers) == window_line);

  a_offer_final :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_available |-> choose_final == (choose_last && choose_type == cfg_basis));

  // Commits, each the next window of its type
  a_commit_once :
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid |-> !last_done_ref[commit_type]);

  a_commit_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_valid && !commit_last |-> ordinary_ready(commit_ref) && LINE_W'(commit_layers) == distance_line);

  a_commit_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_valid && commit_last |-> final_ref && !ordinary_ready(commit_ref) &&
      commit_ref + LINE_W'(commit_layers) == last_top);

  a_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
    experiment_complete == (running && final_ref && last_done_ref[0] && last_done_ref[1]));

  // Commit lines for the merge controller, lsx build only
  a_commit_lines :
  assert property (@(posedge clk) disable iff (!rst_n)
      (last_done_ref[0] || line_x == ((LSX != 0) ? line_ref[0] : '0)) &&
      (last_done_ref[1] || line_z == ((LSX != 0) ? line_ref[1] : '0)));

  // Raw parity, clear until the final round arrives
  a_raw_parity :
  assert property (@(posedge clk) disable iff (!rst_n)
      raw_parity[0] == raw_parity_ref[0] && (LSX == 0 || raw_parity[1] == raw_parity_ref[1]));

endmodule
