// Bound checker for mq_growth
module mq_growth_checker (
    clk,
    rst_n,
    cfg_two_patches,
    job_measured,
    init_start,
    init_done,
    load_start,
    load_done,
    grow_start,
    grow_abandon,
    grow_done,
    grow_error,
    peel_start,
    peel_done,
    clear_start,
    clear_done,
    ld_valid,
    sf_valid,
    sf_ready,
    sf_addr,
    sf_tag,
    un_valid,
    un_ready,
    un_a,
    un_b,
    un_boundary,
    lane_wr_valid,
    mem_wr_valid,
    mem_wr_layer_quotient,
    mem_wr_layer_remainder,
    mem_wr_row_quotient,
    mem_wr_row_remainder,
    mem_wr_mask,
    mem_wr_data,
    scan_mode,
    pass_end,
    verdict_valid,
    rc_valid,
    rc_full,
    grow_part,
    visit_read,
    frontier_size,
    touched_size,
    engine_state,
    credit_stall,
    peel_issue,
    cd_valid,
    cd_wake,
    cd_delta,
    retire,
    pass_begin
);

  parameter D_MAX = 17;
  parameter LSX = 0;
  `include "mq_defs.vh"

  localparam TAG_W = 10;
  localparam VA = MQ_VADDR_W;
  localparam ENTRY_W = 7;
  localparam WORD_W = MQ_SLOTS * ENTRY_W;
  localparam ROW_WORDS = MQ_LAYERS * MQ_ROWS;
  // two space edges, the open top, and the open bottom with one diagonal to it
  localparam MAX_BOUNDARY_EDGES = 5;

  // job phases as seen from the start and done pulses
  localparam PHASE_W = 3;
  localparam [PHASE_W-1:0] PHASE_IDLE = 3'd0;
  localparam [PHASE_W-1:0] PHASE_LOAD = 3'd1;
  localparam [PHASE_W-1:0] PHASE_LOADED = 3'd2;
  localparam [PHASE_W-1:0] PHASE_GROW = 3'd3;
  localparam [PHASE_W-1:0] PHASE_GROWN = 3'd4;
  localparam [PHASE_W-1:0] PHASE_PEEL = 3'd5;
  localparam [PHASE_W-1:0] PHASE_PEELED = 3'd6;
  localparam [PHASE_W-1:0] PHASE_BUSY = 3'd7;

  input logic clk;
  input logic rst_n;
  input logic cfg_two_patches;
  input logic job_measured;
  input logic init_start;
  input logic init_done;
  input logic load_start;
  input logic load_done;
  input logic grow_start;
  input logic grow_abandon;
  input logic grow_done;
  input logic grow_error;
  input logic peel_start;
  input logic peel_done;
  input logic clear_start;
  input logic clear_done;
  input logic ld_valid;
  input logic [1:0] sf_valid;
  input logic [1:0] sf_ready;
  input logic [2*VA-1:0] sf_addr;
  input logic [2*TAG_W-1:0] sf_tag;
  input logic [1:0] un_valid;
  input logic [1:0] un_ready;
  input logic [2*VA-1:0] un_a;
  input logic [2*VA-1:0] un_b;
  input logic [1:0] un_boundary;
  input logic lane_wr_valid;
  input logic mem_wr_valid;
  input logic [MQ_LAYER_W-1:0] mem_wr_layer_quotient;
  input logic [1:0] mem_wr_layer_remainder;
  input logic [MQ_ROW_W-1:0] mem_wr_row_quotient;
  input logic [1:0] mem_wr_row_remainder;
  input logic [MQ_SLOTS-1:0] mem_wr_mask;
  input logic [WORD_W-1:0] mem_wr_data;
  input logic scan_mode;
  input logic pass_end;
  input logic verdict_valid;
  input logic rc_valid;
  input logic rc_full;
  input logic grow_part;
  input logic visit_read;
  input logic [9:0] frontier_size;
  input logic [10:0] touched_size;
  input logic [4:0] engine_state;
  input logic credit_stall;
  input logic peel_issue;
  input logic cd_valid;
  input logic cd_wake;
  input logic [1:0] cd_delta;
  input logic retire;
  input logic pass_begin;

  // Phase order
  logic [PHASE_W-1:0] phase;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= PHASE_IDLE;
    end else begin
      if (init_start) phase <= PHASE_BUSY;
      if (init_done) phase <= PHASE_IDLE;
      if (load_start) phase <= PHASE_LOAD;
      if (load_done) phase <= PHASE_LOADED;
      if (grow_start) phase <= PHASE_GROW;
      if (grow_done) phase <= PHASE_GROWN;
      if (peel_start) phase <= PHASE_PEEL;
      if (peel_done) phase <= PHASE_PEELED;
      if (clear_start) phase <= PHASE_BUSY;
      if (clear_done) phase <= PHASE_IDLE;
    end
  end

  a_load_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n) load_start |-> phase == PHASE_IDLE);

  a_init_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) init_start |-> phase == PHASE_IDLE);

  a_grow_after_load :
  assert property (@(posedge clk) disable iff (!rst_n) grow_start |-> phase == PHASE_LOADED);

  a_peel_after_grow :
  assert property (@(posedge clk) disable iff (!rst_n) peel_start |-> phase == PHASE_GROWN);

  // A job that was abandoned, aborted or ended by the watchdog skips peel, so
  // clear may follow any finished phase.
  a_abandon_in_grow :
  assert property (@(posedge clk) disable iff (!rst_n)
    grow_abandon |-> phase == PHASE_LOADED || phase == PHASE_GROW || phase == PHASE_GROWN);

  a_error_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) grow_error |-> grow_done);

  a_clear_after_peel :
  assert property (@(posedge clk) disable iff (!rst_n)
    clear_start |-> phase == PHASE_PEELED || phase == PHASE_LOADED || phase == PHASE_GROWN);

  a_done_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(load_done && phase != PHASE_LOAD) && !(grow_done && phase != PHASE_GROW) && !(clear_done && phase != PHASE_BUSY));

  a_defects_in_load :
  assert property (@(posedge clk) disable iff (!rst_n) ld_valid |-> phase == PHASE_LOAD);

  // Radius clears come from the peeler, and the queue must never be full when
  // one arrives, because the port has no ready.
  a_clear_in_peel :
  assert property (@(posedge clk) disable iff (!rst_n) rc_valid |-> phase == PHASE_PEEL);

  a_clear_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) rc_valid |-> !rc_full);

  // Growth figures per job, printed with +growth_stats
  bit stats_on;
  int unsigned stat_cycles;
  int unsigned stat_passes;
  int unsigned stat_grow_cycles;
  int unsigned stat_grow_visits;
  int unsigned stat_visits;
  int unsigned stat_frontier_peak;
  int unsigned stat_touched_peak;
  int unsigned stat_state[32];
  int unsigned stat_union_wait;
  int unsigned stat_credit_stall;
  int unsigned stat_unions;

  initial stats_on = $test$plusargs("growth_stats");

  always_ff @(posedge clk) begin
    if (!rst_n || grow_start) begin
      stat_cycles <= 0;
      stat_passes <= 0;
      stat_grow_cycles <= 0;
      stat_grow_visits <= 0;
      stat_visits <= 0;
      stat_frontier_peak <= 0;
      stat_touched_peak <= 0;
      for (int index = 0; index < 32; index++) stat_state[index] <= 0;
      stat_union_wait <= 0;
      stat_credit_stall <= 0;
      stat_unions <= 0;
    end else if (phase == PHASE_GROW) begin
      stat_state[engine_state] <= stat_state[engine_state] + 1;
      stat_cycles <= stat_cycles + 1;
      if (pass_end) stat_passes <= stat_passes + 1;
      if (grow_part) stat_grow_cycles <= stat_grow_cycles + 1;
      if (grow_part && visit_read) stat_grow_visits <= stat_grow_visits + 1;
      if (grow_part && |(un_valid & ~un_ready)) stat_union_wait <= stat_union_wait + 1;
      if (grow_part && credit_stall) stat_credit_stall <= stat_credit_stall + 1;
      stat_unions <= stat_unions + $countones(un_valid & un_ready);
      if (visit_read) stat_visits <= stat_visits + 1;
      if (int'(frontier_size) > stat_frontier_peak) stat_frontier_peak <= int'(frontier_size);
      if (int'(touched_size) > stat_touched_peak) stat_touched_peak <= int'(touched_size);
    end
    if (rst_n && stats_on && grow_done)
      $display("GROWTH cycles=%0d passes=%0d grow_part_cycles=%0d grow_part_visits=%0d visits=%0d frontier_peak=%0d touched_peak=%0d status=%0d drain=%0d rewake=%0d settle=%0d verdict=%0d scan=%0d union_wait=%0d credit_stall=%0d unions=%0d",
               stat_cycles + 1, stat_passes, stat_grow_cycles, stat_grow_visits, stat_visits, stat_frontier_peak,
               stat_touched_peak, stat_state[3], stat_state[5], stat_state[6], stat_state[7],
               stat_state[8], stat_state[9] + stat_state[10] + stat_state[11] + stat_state[12] + stat_state[13],
               stat_union_wait, stat_credit_stall, stat_unions);
  end

  // Pass verdicts
  logic verdict_owed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      verdict_owed <= 1'b0;
    end else if (pass_end) begin
      verdict_owed <= 1'b1;
    end else if (verdict_valid) begin
      verdict_owed <= 1'b0;
    end
  end

  a_verdict_after_pass :
  assert property (@(posedge clk) disable iff (!rst_n) verdict_valid |-> (verdict_owed || pass_end) && phase == PHASE_GROW);

  // Rewake parts
  // A pass may add a rewake part only after the union-find unit reported a
  // woken cluster, because any other rewake walks the dormant list for nothing.
  // Wakes count from the end of the status part, as in the engine.
  localparam [4:0] STATE_STATUS = 5'd3;
  localparam [4:0] STATE_GROW = 5'd4;
  localparam [4:0] STATE_DRAIN = 5'd5;
  localparam [4:0] STATE_REWAKE = 5'd6;
  localparam [4:0] STATE_SCAN_GROW = 5'd10;
  logic wake_seen;
  logic [4:0] engine_state_last;

  always_ff @(posedge clk) begin
    if (!rst_n || phase != PHASE_GROW || engine_state == STATE_STATUS || engine_state == STATE_SCAN_GROW ||
        (engine_state == STATE_GROW && engine_state_last != STATE_GROW)) begin
      wake_seen <= 1'b0;
    end else if (cd_valid && cd_wake) begin
      wake_seen <= 1'b1;
    end
    engine_state_last <= engine_state;
  end

  a_rewake_after_wake :
  assert property (@(posedge clk) disable iff (!rst_n)
    engine_state == STATE_REWAKE && engine_state_last == STATE_DRAIN |-> wake_seen);

  // A pass that ends in its drain saw no wake, and no delta arrived in its last
  // two cycles, so the verdict and the skip rule have counted every event.
  logic cd_valid_last;

  always_ff @(posedge clk) cd_valid_last <= rst_n && cd_valid;

  a_drain_end_no_wake :
  assert property (@(posedge clk) disable iff (!rst_n) pass_end && engine_state == STATE_DRAIN |-> !wake_seen);

  a_drain_end_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    pass_end && engine_state == STATE_DRAIN |-> !cd_valid && !cd_valid_last);

  // Skipped status parts
  // A pass may go from its verdict straight to the grow part only when the
  // pass before it cleared no flag and stopped no cluster. The verdict is taken
  // in the settle part, in its own state or at the end of the drain.
  localparam [4:0] STATE_SETTLE = 5'd7;
  localparam [4:0] STATE_VERDICT = 5'd8;
  logic status_event;
  logic status_owed;
  logic status_owed_last;

  // only the sign of a delta matters here
  wire unused_delta = cd_delta[0];

  always_comb status_event = retire || (cd_valid && cd_delta[1]);

  always_ff @(posedge clk) begin
    if (!rst_n || grow_start || pass_begin) begin
      status_owed <= 1'b0;
    end else if (status_event) begin
      status_owed <= 1'b1;
    end
    status_owed_last <= status_owed || status_event;
  end

  a_status_skip_safe :
  assert property (@(posedge clk) disable iff (!rst_n)
    engine_state == STATE_GROW &&
      (engine_state_last == STATE_SETTLE || engine_state_last == STATE_VERDICT || engine_state_last == STATE_DRAIN) |->
      !status_owed_last);

  // Handshakes
  logic [1:0] un_wait;
  logic [2*VA-1:0] un_a_last;
  logic [2*VA-1:0] un_b_last;
  logic [1:0] un_boundary_last;
  logic [1:0] sf_wait;
  logic [2*VA-1:0] sf_addr_last;
  logic [2*TAG_W-1:0] sf_tag_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      un_wait <= 2'b00;
      sf_wait <= 2'b00;
    end else begin
      un_wait <= un_valid & ~un_ready;
      sf_wait <= sf_valid & ~sf_ready;
    end
    un_a_last <= un_a;
    un_b_last <= un_b;
    un_boundary_last <= un_boundary;
    sf_addr_last <= sf_addr;
    sf_tag_last <= sf_tag;
  end

  genvar side;
  generate
    for (side = 0; side < 2; side = side + 1) begin : g_side
      a_union_held :
      assert property (@(posedge clk) disable iff (!rst_n)
        !un_wait[side] || (un_valid[side] && un_a[side*VA+:VA] == un_a_last[side*VA+:VA]
          && un_b[side*VA+:VA] == un_b_last[side*VA+:VA] && un_boundary[side] == un_boundary_last[side]));

      a_status_held :
      assert property (@(posedge clk) disable iff (!rst_n)
        !sf_wait[side] || (sf_valid[side] && sf_addr[side*VA+:VA] == sf_addr_last[side*VA+:VA]
          && sf_tag[side*TAG_W+:TAG_W] == sf_tag_last[side*TAG_W+:TAG_W]));

      a_status_bank :
      assert property (@(posedge clk) disable iff (!rst_n) !sf_valid[side] || sf_addr[side*VA] == side[0]);
    end
  endgenerate

  a_one_status_find :
  assert property (@(posedge clk) disable iff (!rst_n) sf_valid != 2'b11);

  // The peeler's reads borrow the issue's locate, so nothing is issued in the peel
  a_no_issue_in_peel :
  assert property (@(posedge clk) disable iff (!rst_n) !peel_issue);

  // Lane writes
  a_lane_write_in_grow :
  assert property (@(posedge clk) disable iff (!rst_n) !lane_wr_valid || phase == PHASE_GROW);

  // Radius shadow. Inside a job a lane write never lowers a radius, which also
  // catches a sum that wrapped past 15 instead of saturating.
  logic [MQ_RADIUS_W-1:0] shadow[ROW_WORDS][MQ_SLOTS];
  int unsigned row_word;

  // Words are kept by their folded row, so a write to either half of an O
  // word lands on the same shadow word
  int unsigned row_quotient;

  always_comb begin
    row_quotient = int'(mem_wr_row_quotient);
    if (LSX != 0 && row_quotient >= MQ_PATCH_ROWS / 3) row_quotient = row_quotient - MQ_PATCH_ROWS / 3;
    row_word = (int'(mem_wr_layer_quotient) * 3 + int'(mem_wr_layer_remainder)) * MQ_ROWS
             + row_quotient * 3 + int'(mem_wr_row_remainder);
  end

  always_ff @(posedge clk) begin
    if (rst_n && mem_wr_valid && row_word < ROW_WORDS) begin
      for (int slot = 0; slot < MQ_SLOTS; slot++) begin
        if (mem_wr_mask[slot]) begin
          if (lane_wr_valid) begin
            a_radius_monotonic :
            assert (mem_wr_data[slot*ENTRY_W+:MQ_RADIUS_W] >= shadow[row_word][slot]);
          end
          shadow[row_word][slot] <= mem_wr_data[slot*ENTRY_W+:MQ_RADIUS_W];
        end
      end
    end
  end

  a_radius_row_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) !mem_wr_valid || row_word < ROW_WORDS);

  // An O word of two patches holds rows u and u + MQ_PATCH_ROWS, so every
  // write of an O job stays in one half. The init sweep writes whole words.
  localparam logic [4:0] STATE_INIT = 5'd1;

  if (LSX != 0) begin : g_fold
    localparam logic [MQ_SLOTS-1:0] LOWER_HALF = MQ_SLOTS'((1 << MQ_FOLD_SLOT) - 1);

    a_write_in_one_half :
    assert property (@(posedge clk) disable iff (!rst_n)
        mem_wr_valid && cfg_two_patches && !job_measured && engine_state != STATE_INIT |->
        !(|(mem_wr_mask & LOWER_HALF) && |(mem_wr_mask & ~LOWER_HALF)));
  end else begin : g_one_stride
    wire unused_two_patches = ^{cfg_two_patches, job_measured};
  end

  // Edge scoreboard, cleared with each job. The slow path reports grown edges
  // again in later passes, so the check stops once a job has fallen back.
  bit reported[longint unsigned];
  int unsigned boundary_edges[int unsigned];
  longint unsigned edge_key;
  int unsigned near_end;
  int unsigned far_end;

  // Blocking updates let the second lane see an edge the first lane reported
  // in the same cycle.
  /* verilator lint_off BLKSEQ */
  always_ff @(posedge clk) begin
    if (!rst_n || load_start) begin
      reported.delete();
      boundary_edges.delete();
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if (un_valid[lane] && un_ready[lane]) begin
          near_end = int'(un_a[lane*VA+:VA]);
          far_end  = int'(un_b[lane*VA+:VA]);
          if (un_boundary[lane]) begin
            if (!scan_mode) begin
              a_boundary_edges :
              assert (!boundary_edges.exists(
                  near_end
              ) || boundary_edges[near_end] < MAX_BOUNDARY_EDGES);
            end
            if (boundary_edges.exists(near_end))
              boundary_edges[near_end] = boundary_edges[near_end] + 1;
            else boundary_edges[near_end] = 1;
          end else begin
            edge_key = (near_end < far_end) ? {near_end, far_end} : {far_end, near_end};
            if (!scan_mode) begin
              a_edge_once : assert (!reported.exists(edge_key));
            end
            reported[edge_key] = 1'b1;
          end
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule
