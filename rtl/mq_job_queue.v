// Job queue of the window manager. We count the rounds in the history, keep
// per type the commit line, the number of ready ordinary windows and a flag
// for the last window, and offer the next job with the basis type first. It
// also tracks the basis backlog and the time from a window becoming ready to
// the commit of its second job.
module mq_job_queue #(
    parameter D_MAX = 17,
    parameter LSX   = 0
) (
    clk,
    rst_n,
    cfg_distance,
    cfg_rounds,
    cfg_basis,
    cfg_backlog_limit,
    restart,
    running,
    ing_first,
    ing_round_done,
    ing_final_done,
    ing_raw_parity,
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
    final_seen,
    raw_parity,
    line_x,
    line_z,
    rounds_accepted,
    backlog_high,
    ev_backlog,
    ev_window_cycles,
    ev_window_cycles_value
);

  `include "mq_defs.vh"
  `include "mq_ripple.vh"

  localparam LINE_W = MQ_ROUND_W + 1;
  localparam PENDING_W = 3;
  localparam HELD_W = MQ_HLAYER_W + 1;
  localparam LINE_PAD = 32 - LINE_W;
  localparam BACKLOG_W = MQ_D_W + 2;
  localparam STAMP_DEPTH = 4;
  localparam STAMP_W = 32;

  input wire clk;
  input wire rst_n;
  input wire [MQ_D_W-1:0] cfg_distance;
  input wire [MQ_ROUND_W-1:0] cfg_rounds;
  input wire cfg_basis;
  input wire [MQ_D_W-1:0] cfg_backlog_limit;
  input wire restart;
  input wire running;
  input wire ing_first;
  input wire ing_round_done;
  input wire ing_final_done;
  input wire [1:0] ing_raw_parity;
  input wire commit_valid;
  input wire commit_type;
  input wire commit_last;
  input wire [MQ_LAYER_W-1:0] commit_layers;
  output wire job_available;
  output wire choose_type;
  output wire [LINE_W-1:0] choose_line;
  output wire [MQ_LAYER_W-1:0] choose_layers;
  output wire choose_final;
  output wire choose_last;
  output wire experiment_complete;
  output wire final_seen;
  output wire [1:0] raw_parity;
  output wire [LINE_W-1:0] line_x;
  output wire [LINE_W-1:0] line_z;
  output wire [MQ_ROUND_W-1:0] rounds_accepted;
  output wire backlog_high;
  output wire ev_backlog;
  output wire ev_window_cycles;
  output wire [STAMP_W-1:0] ev_window_cycles_value;

  reg                   final_seen_reg;
  reg                   raw_parity_reg;
  reg  [MQ_ROUND_W-1:0] rounds_in_reg;
  reg  [MQ_LAYER_W-1:0] until_ready_reg;
  reg  [    LINE_W-1:0] line_x_reg;
  reg  [    LINE_W-1:0] line_z_reg;
  reg  [ PENDING_W-1:0] pending_x_reg;
  reg  [ PENDING_W-1:0] pending_z_reg;
  reg                   last_x_reg;
  reg                   last_z_reg;

  wire                  basis = cfg_basis;
  wire                  clear = !rst_n || restart || ing_first;

  // Window readiness
  wire [MQ_LAYER_W-1:0] window_layers = {cfg_distance[MQ_LAYER_W-2:0], 1'b0};
  wire [    LINE_W-1:0] rounds_line = {1'b0, cfg_rounds};
  wire [          31:0] rounds_in_sum = mq_ripple_step({{(LINE_PAD + 1) {1'b0}}, rounds_in_reg}, 1'b1);

  // The first window is ready after 2d rounds and every later one d rounds
  // after the one before, so a count of the rounds still missing will do.
  wire [MQ_LAYER_W-1:0] distance_layers = cfg_distance[MQ_LAYER_W-1:0];
  wire [MQ_LAYER_W-1:0] until_ready_less = until_ready_reg - 1'b1;
  wire                  window_ready = ing_round_done && (until_ready_reg == {{(MQ_LAYER_W - 1) {1'b0}}, 1'b1});

  // Job choice, basis type first
  wire [ PENDING_W-1:0] pending_basis = basis ? pending_z_reg : pending_x_reg;
  wire [ PENDING_W-1:0] pending_other = basis ? pending_x_reg : pending_z_reg;
  wire                  last_basis = basis ? last_z_reg : last_x_reg;
  wire                  last_other = basis ? last_x_reg : last_z_reg;
  wire                  work_basis = (pending_basis != 0) || last_basis;
  wire                  work_other = (pending_other != 0) || last_other;
  wire [          31:0] last_top = mq_ripple_step({{LINE_PAD{1'b0}}, rounds_line}, choose_final);
  wire [          32:0] last_height = mq_ripple_sub(last_top, {{LINE_PAD{1'b0}}, choose_line});

  assign choose_type = work_basis ? basis : !basis;
  assign choose_last = work_basis ? (pending_basis == 0) : (pending_other == 0);
  assign choose_line = choose_type ? line_z_reg : line_x_reg;
  assign choose_final = choose_last && (choose_type == basis);
  assign choose_layers = choose_last ? last_height[MQ_LAYER_W-1:0] : window_layers;
  assign job_available = running && (work_basis || work_other);
  assign experiment_complete = running && final_seen_reg && !last_x_reg && !last_z_reg &&
      (pending_x_reg == 0) && (pending_z_reg == 0);

  // Rounds in, windows ready, windows committed
  wire commit_x = commit_valid && (commit_type == MQ_TYPE_X);
  wire commit_z = commit_valid && (commit_type == MQ_TYPE_Z);
  wire [31:0] commit_line = {{(32 - MQ_LAYER_W) {1'b0}}, commit_layers};
  wire [32:0] line_x_sum = mq_ripple_add({{LINE_PAD{1'b0}}, line_x_reg}, commit_line, 1'b0);
  wire [32:0] line_z_sum = mq_ripple_add({{LINE_PAD{1'b0}}, line_z_reg}, commit_line, 1'b0);
  wire [PENDING_W-1:0] ready_step = {{(PENDING_W - 1) {1'b0}}, window_ready};
  wire [PENDING_W-1:0] done_x = {{(PENDING_W - 1) {1'b0}}, commit_x && !commit_last};
  wire [PENDING_W-1:0] done_z = {{(PENDING_W - 1) {1'b0}}, commit_z && !commit_last};

  always @(posedge clk) begin
    if (clear) begin
      final_seen_reg  <= 1'b0;
      raw_parity_reg  <= 1'b0;
      rounds_in_reg   <= {MQ_ROUND_W{1'b0}};
      until_ready_reg <= window_layers;
      line_x_reg      <= {LINE_W{1'b0}};
      line_z_reg      <= {LINE_W{1'b0}};
      pending_x_reg   <= {PENDING_W{1'b0}};
      pending_z_reg   <= {PENDING_W{1'b0}};
      last_x_reg      <= 1'b0;
      last_z_reg      <= 1'b0;
    end else begin
      if (ing_round_done) rounds_in_reg <= rounds_in_sum[MQ_ROUND_W-1:0];
      if (window_ready) until_ready_reg <= distance_layers;
      else if (ing_round_done) until_ready_reg <= until_ready_less;
      if (ing_final_done) begin
        final_seen_reg <= 1'b1;
        raw_parity_reg <= ing_raw_parity[0];
        last_x_reg     <= 1'b1;
        last_z_reg     <= 1'b1;
      end
      pending_x_reg <= pending_x_reg + ready_step - done_x;
      pending_z_reg <= pending_z_reg + ready_step - done_z;
      if (commit_x && commit_last) last_x_reg <= 1'b0;
      if (commit_z && commit_last) last_z_reg <= 1'b0;
      if (commit_x) line_x_reg <= line_x_sum[LINE_W-1:0];
      if (commit_z) line_z_reg <= line_z_sum[LINE_W-1:0];
    end
  end

  assign final_seen = final_seen_reg;
  // Commit lines for the merge controller and B's raw parity, lsx build only
  generate
    if (LSX != 0) begin : g_two_patches
      reg raw_parity_b_reg;

      always @(posedge clk) begin
        if (clear) raw_parity_b_reg <= 1'b0;
        else if (ing_final_done) raw_parity_b_reg <= ing_raw_parity[1];
      end

      assign raw_parity = {raw_parity_b_reg, raw_parity_reg};
      assign line_x     = line_x_reg;
      assign line_z     = line_z_reg;
    end else begin : g_one_patch
      assign raw_parity = {1'b0, raw_parity_reg};
      assign line_x     = {LINE_W{1'b0}};
      assign line_z     = {LINE_W{1'b0}};

      wire unused_raw_parity_b = ing_raw_parity[1];
    end
  endgenerate
  wire [31:0] accepted_sum = mq_ripple_step({{(LINE_PAD + 1) {1'b0}}, rounds_in_reg}, final_seen_reg);
  assign rounds_accepted = accepted_sum[MQ_ROUND_W-1:0];

  // Backlog of the basis type above its oldest open window. The layers held
  // are the rounds accepted less the commit line, both counted from the same
  // clear, so no count of its own is kept. Only the low bits are needed,
  // because at most 3d + 1 layers are held.
  wire [LINE_W-1:0] line_basis = basis ? line_z_reg : line_x_reg;
  wire [32:0] held_sum = mq_ripple_sub(accepted_sum, {{LINE_PAD{1'b0}}, line_basis});
  wire [HELD_W-1:0] held_basis = held_sum[HELD_W-1:0];
  wire [BACKLOG_W-1:0] held_wide = {{(BACKLOG_W - HELD_W) {1'b0}}, held_basis};
  wire [BACKLOG_W-1:0] backlog_line = {1'b0, cfg_distance, 1'b0} + {2'b00, cfg_backlog_limit};
  wire backlog_now = running && (held_wide >= backlog_line);
  reg backlog_high_reg;
  reg ev_backlog_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      backlog_high_reg <= 1'b0;
      ev_backlog_reg   <= 1'b0;
    end else begin
      backlog_high_reg <= backlog_now;
      ev_backlog_reg   <= backlog_now && !backlog_high_reg;
    end
  end

  assign backlog_high = backlog_high_reg;
  assign ev_backlog   = ev_backlog_reg;

  // Window latency, from readiness to the second type's commit
  reg [STAMP_W-1:0] now_reg;
  reg [STAMP_W-1:0] stamp_reg[0:STAMP_DEPTH-1];
  reg [2:0] stamp_write_reg;
  reg [2:0] stamp_read_x_reg;
  reg [2:0] stamp_read_z_reg;
  reg cycles_valid_reg;
  reg [STAMP_W-1:0] cycles_reg;

  wire stamp_push = window_ready || ing_final_done;
  wire [2:0] stamp_read = (commit_type == MQ_TYPE_X) ? stamp_read_x_reg : stamp_read_z_reg;
  wire [2:0] stamp_other = (commit_type == MQ_TYPE_X) ? stamp_read_z_reg : stamp_read_x_reg;
  wire [2:0] stamp_lead = stamp_other - stamp_read;

  // the other type has already committed this window when it leads by 1 to 3
  wire second_commit = (stamp_lead != 3'd0) && !stamp_lead[2];
  wire [32:0] cycles_sum = mq_ripple_sub(now_reg, stamp_reg[stamp_read[1:0]]);

  always @(posedge clk) begin
    if (!rst_n) now_reg <= {STAMP_W{1'b0}};
    else now_reg <= mq_ripple_step(now_reg, 1'b1);
  end

  // no reset, the value counts only with cycles_valid_reg
  always @(posedge clk) begin
    if (stamp_push) stamp_reg[stamp_write_reg[1:0]] <= now_reg;
    cycles_reg <= cycles_sum[STAMP_W-1:0];
  end

  always @(posedge clk) begin
    if (clear) begin
      stamp_write_reg  <= 3'd0;
      stamp_read_x_reg <= 3'd0;
      stamp_read_z_reg <= 3'd0;
      cycles_valid_reg <= 1'b0;
    end else begin
      if (stamp_push) stamp_write_reg <= stamp_write_reg + 1'b1;
      if (commit_x) stamp_read_x_reg <= stamp_read_x_reg + 1'b1;
      if (commit_z) stamp_read_z_reg <= stamp_read_z_reg + 1'b1;
      cycles_valid_reg <= commit_valid && second_commit;
    end
  end

  assign ev_window_cycles       = cycles_valid_reg;
  assign ev_window_cycles_value = cycles_reg;

  wire unused_sums = ^{rounds_in_sum[31:MQ_ROUND_W], last_height[32:MQ_LAYER_W], line_x_sum[32:LINE_W],
      line_z_sum[32:LINE_W], accepted_sum[31:MQ_ROUND_W], held_sum[32:HELD_W], cycles_sum[32]};

endmodule
