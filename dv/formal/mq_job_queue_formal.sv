// Formal harness for mq_job_queue, driven by a model of the window manager
module mq_job_queue_formal (
    clk,
    rst_n,
    cfg_rounds,
    cfg_basis,
    restart,
    ing_first,
    ing_round_done,
    ing_final_done,
    ing_raw_parity,
    take,
    finish,
    drop
);

  parameter D_MAX = 3;
  parameter LSX = 0;
  parameter ROUNDS_MAX = 10;
  `include "mq_defs.vh"

  localparam LINE_W = MQ_ROUND_W + 1;
  localparam [MQ_D_W-1:0] DISTANCE = D_MAX;
  localparam [LINE_W-1:0] DISTANCE_LINE = D_MAX;
  localparam [LINE_W-1:0] WINDOW_LINE = 2 * D_MAX;
  localparam [LINE_W-1:0] RING_LINE = 3 * D_MAX + 1;
  localparam [MQ_LAYER_W-1:0] WINDOW_LAYERS = 2 * D_MAX;
  localparam [MQ_LAYER_W-1:0] DISTANCE_LAYERS = D_MAX;

  input logic clk;
  input logic rst_n;
  input logic [MQ_ROUND_W-1:0] cfg_rounds;
  input logic cfg_basis;
  input logic restart;
  input logic ing_first;
  input logic ing_round_done;
  input logic ing_final_done;
  input logic [1:0] ing_raw_parity;
  input logic take;
  input logic finish;
  input logic drop;

  logic running;
  logic commit_valid;
  logic commit_type;
  logic commit_last;
  logic [MQ_LAYER_W-1:0] commit_layers;
  logic job_available;
  logic choose_type;
  logic [LINE_W-1:0] choose_line;
  logic [MQ_LAYER_W-1:0] choose_layers;
  logic choose_final;
  logic choose_last;
  logic experiment_complete;
  logic final_seen;
  logic [1:0] raw_parity;
  logic [MQ_ROUND_W:0] line_x;
  logic [MQ_ROUND_W:0] line_z;
  logic [MQ_ROUND_W-1:0] rounds_accepted;
  logic backlog_high;
  logic ev_backlog;
  logic ev_window_cycles;
  logic [31:0] ev_window_cycles_value;

  mq_job_queue #(
      .D_MAX(D_MAX),
      .LSX  (LSX)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cfg_distance          (DISTANCE),
      .cfg_rounds            (cfg_rounds),
      .cfg_basis             (cfg_basis),
      .cfg_backlog_limit     (DISTANCE),
      .restart               (restart),
      .running               (running),
      .ing_first             (ing_first),
      .ing_round_done        (ing_round_done),
      .ing_final_done        (ing_final_done),
      .ing_raw_parity        (ing_raw_parity),
      .commit_valid          (commit_valid),
      .commit_type           (commit_type),
      .commit_last           (commit_last),
      .commit_layers         (commit_layers),
      .job_available         (job_available),
      .choose_type           (choose_type),
      .choose_line           (choose_line),
      .choose_layers         (choose_layers),
      .choose_final          (choose_final),
      .choose_last           (choose_last),
      .experiment_complete   (experiment_complete),
      .final_seen            (final_seen),
      .raw_parity            (raw_parity),
      .line_x                (line_x),
      .line_z                (line_z),
      .rounds_accepted       (rounds_accepted),
      .backlog_high          (backlog_high),
      .ev_backlog            (ev_backlog),
      .ev_window_cycles      (ev_window_cycles),
      .ev_window_cycles_value(ev_window_cycles_value)
  );

  wire unused = ^{final_seen, raw_parity, rounds_accepted, backlog_high, ev_backlog, ev_window_cycles,
      ev_window_cycles_value};

  // Reset in the first cycle. The solver starts every trace from this
  // initial value, which is how the first cycle is found.
  /* verilator lint_off PROCASSINIT */
  logic started = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Configuration, which changes only between experiments
  logic [MQ_ROUND_W-1:0] rounds_hold;
  logic basis_hold;

  always_ff @(posedge clk) begin
    rounds_hold <= cfg_rounds;
    basis_hold  <= cfg_basis;
  end

  wire [LINE_W-1:0] rounds_line = {1'b0, cfg_rounds};

  always_comb begin
    assume (cfg_rounds != 0 && cfg_rounds <= ROUNDS_MAX);
    if (started && (running || ing_first)) assume (cfg_rounds == rounds_hold && cfg_basis == basis_hold);
  end

  // Experiment, as the window manager runs it
  always_ff @(posedge clk) begin
    if (!rst_n || restart) running <= 1'b0;
    else if (ing_first) running <= 1'b1;
  end

  // Reference counts per type
  logic [LINE_W-1:0] rounds_ref;
  logic final_ref;
  logic [LINE_W-1:0] line_ref[0:1];
  logic last_done_ref[0:1];

  function automatic logic ordinary_ready(input logic [LINE_W-1:0] line);
    ordinary_ready = (line + WINDOW_LINE <= rounds_ref) && (line + WINDOW_LINE <= rounds_line);
  endfunction

  function automatic logic work_ref(input logic type_index);
    work_ref = !last_done_ref[type_index] && (ordinary_ready(line_ref[type_index]) || final_ref);
  endfunction

  wire [LINE_W-1:0] held_x = rounds_ref - line_ref[0];
  wire [LINE_W-1:0] held_z = rounds_ref - line_ref[1];
  wire [LINE_W-1:0] held_basis = cfg_basis ? held_z : held_x;

  // Ingress contract
  always_comb begin
    if (started && rst_n) begin
      assume (!ing_first || (!running && !restart));
      assume (!ing_round_done || (running && !ing_first && !restart && !final_ref));
      assume (!ing_round_done || (rounds_ref < rounds_line && held_x < RING_LINE && held_z < RING_LINE));
      assume (!ing_final_done || (running && !ing_first && !restart && !ing_round_done && !final_ref));
      assume (!ing_final_done || (rounds_ref == rounds_line && held_basis < RING_LINE));
    end
  end

  // One job at a time, committed or dropped
  logic busy;
  logic job_type;
  logic job_last;
  logic [LINE_W-1:0] job_line;
  logic [MQ_LAYER_W-1:0] job_layers;

  wire take_now = !busy && job_available && take && !restart;

  assign commit_valid  = busy && finish && !drop && !restart;
  assign commit_type   = job_type;
  assign commit_last   = job_last;
  assign commit_layers = job_last ? job_layers : DISTANCE_LAYERS;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      busy <= 1'b0;
    end else if (take_now) begin
      busy <= 1'b1;
    end else if (busy && (finish || drop)) begin
      busy <= 1'b0;
    end
    if (take_now) begin
      job_type   <= choose_type;
      job_last   <= choose_last;
      job_line   <= choose_line;
      job_layers <= choose_layers;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || restart || ing_first) begin
      rounds_ref       <= '0;
      final_ref        <= 1'b0;
      line_ref[0]      <= '0;
      line_ref[1]      <= '0;
      last_done_ref[0] <= 1'b0;
      last_done_ref[1] <= 1'b0;
    end else begin
      if (ing_round_done) rounds_ref <= rounds_ref + 1'b1;
      if (ing_final_done) final_ref <= 1'b1;
      if (commit_valid && job_last) last_done_ref[job_type] <= 1'b1;
      if (commit_valid && !job_last) line_ref[job_type] <= line_ref[job_type] + DISTANCE_LINE;
    end
  end

  wire basis_work = work_ref(cfg_basis);
  wire other_work = work_ref(!cfg_basis);
  wire [LINE_W-1:0] choose_ref = line_ref[choose_type];
  wire [LINE_W-1:0] commit_ref = line_ref[commit_type];
  wire [LINE_W-1:0] commit_wide = {{(LINE_W - MQ_LAYER_W) {1'b0}}, commit_layers};
  wire [LINE_W-1:0] last_top = (commit_type == cfg_basis) ? rounds_line + 1'b1 : rounds_line;

  // Properties
  always_comb begin
    if (started && rst_n) begin
      // offers
      assert (job_available == (running && (basis_work || other_work)));
      assert (!job_available || choose_type == (basis_work ? cfg_basis : !cfg_basis));
      assert (!job_available || choose_line == choose_ref);
      assert (!job_available || choose_last == !ordinary_ready(choose_ref));
      assert (!job_available || choose_last || choose_layers == WINDOW_LAYERS);
      assert (!job_available || choose_final == (choose_last && choose_type == cfg_basis));

      // commits, each the next window of its type
      assert (!commit_valid || !last_done_ref[commit_type]);
      assert (!commit_valid || job_line == commit_ref);
      assert (!commit_valid || commit_last || (ordinary_ready(commit_ref) && commit_wide == DISTANCE_LINE));
      assert (!commit_valid || !commit_last || (final_ref && !ordinary_ready(commit_ref) &&
                                                commit_ref + commit_wide == last_top));

      assert (experiment_complete == (running && final_ref && last_done_ref[0] && last_done_ref[1]));

      // commit lines of the merge controller, lsx build only, until the last window moves them
      assert (last_done_ref[0] || line_x == ((LSX != 0) ? line_ref[0] : '0));
      assert (last_done_ref[1] || line_z == ((LSX != 0) ? line_ref[1] : '0));
    end
  end

  // Reachability
  always_comb begin
    if (started && rst_n) begin
      cover (experiment_complete && cfg_rounds == ROUNDS_MAX);
      cover (commit_valid && job_type != cfg_basis && job_line == WINDOW_LINE - DISTANCE_LINE && last_done_ref[cfg_basis]);
    end
  end

endmodule
