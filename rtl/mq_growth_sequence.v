// Part sequencing of the growth engine. We run the phases the window manager
// starts, and within the grow phase the parts of each pass: status, grow,
// drain, rewake and settle, or the scan parts once a list has overflowed. The
// pass ends with its settle part or, when nothing is left to settle, with its
// drain, and the tracker's verdict then starts the next pass or ends the phase.
module mq_growth_sequence (
    clk,
    rst_n,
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
    fallback,
    init_last,
    load_finished,
    load_defect,
    frontier_room,
    touched_full,
    overflow,
    stream_idle,
    settle_caught_up,
    probes_idle,
    finds_idle,
    find_waiting,
    issue_idle,
    issue_busy,
    issue_retire,
    drained,
    cd_valid,
    cd_stop,
    cd_wake,
    rc_idle,
    verdict_valid,
    verdict_stop,
    verdict_error,
    next_step,
    state,
    state_next,
    pass_begin,
    pass_finish,
    scan_mode,
    peel_active,
    peeled,
    step
);

  parameter D_MAX = 17;
  parameter LSX = 0;
  // 0 only in the growth testbench, which has no peeler to retire clusters
  parameter PEEL_RETIRES = 1;
  `include "mq_defs.vh"

  // engine states, shared with mq_growth and mq_growth_frontier
  localparam STATE_W = 5;
  localparam [STATE_W-1:0] S_IDLE = 5'd0;
  localparam [STATE_W-1:0] S_INIT = 5'd1;
  localparam [STATE_W-1:0] S_LOAD = 5'd2;
  localparam [STATE_W-1:0] S_STATUS = 5'd3;
  localparam [STATE_W-1:0] S_GROW = 5'd4;
  localparam [STATE_W-1:0] S_DRAIN = 5'd5;
  localparam [STATE_W-1:0] S_REWAKE = 5'd6;
  localparam [STATE_W-1:0] S_SETTLE = 5'd7;
  localparam [STATE_W-1:0] S_VERDICT = 5'd8;
  localparam [STATE_W-1:0] S_FLUSH = 5'd9;
  localparam [STATE_W-1:0] S_SCAN_GROW = 5'd10;
  localparam [STATE_W-1:0] S_SCAN_REPORT = 5'd11;
  localparam [STATE_W-1:0] S_SCAN_DRAIN = 5'd12;
  localparam [STATE_W-1:0] S_SCAN_SETTLE = 5'd13;
  localparam [STATE_W-1:0] S_CLEAR = 5'd14;

  input wire clk;
  input wire rst_n;
  input wire init_start;
  output reg init_done;
  input wire load_start;
  output reg load_done;
  input wire grow_start;
  input wire grow_abandon;
  output reg grow_done;
  output reg grow_error;
  input wire peel_start;
  input wire peel_done;
  input wire clear_start;
  output reg clear_done;
  output reg fallback;

  input wire init_last;
  input wire load_finished;
  input wire load_defect;
  input wire frontier_room;
  input wire touched_full;
  input wire overflow;
  input wire stream_idle;
  input wire settle_caught_up;
  input wire probes_idle;
  input wire finds_idle;
  input wire find_waiting;
  input wire issue_idle;
  input wire issue_busy;
  input wire issue_retire;
  input wire drained;
  input wire cd_valid;
  input wire cd_stop;
  input wire cd_wake;
  input wire rc_idle;
  input wire verdict_valid;
  input wire verdict_stop;
  input wire verdict_error;
  input wire [MQ_RADIUS_W-1:0] next_step;

  output wire [STATE_W-1:0] state;
  output reg [STATE_W-1:0] state_next;
  output reg pass_begin;
  output reg pass_finish;
  output wire scan_mode;
  output wire peel_active;
  output wire peeled;
  output wire [MQ_RADIUS_W-1:0] step;

  reg [STATE_W-1:0] state_reg;
  reg scan_mode_reg;
  reg peel_active_reg;
  reg peeled_reg;
  reg [MQ_RADIUS_W-1:0] step_reg;
  reg [STATE_W-1:0] flush_target_reg;
  reg wake_seen_reg;
  reg abandon_reg;
  reg drain_seen_reg;
  reg stop_seen_reg;
  reg retire_seen_reg;
  reg entering;

  assign state = state_reg;
  assign scan_mode = scan_mode_reg;
  assign peel_active = peel_active_reg;
  assign peeled = peeled_reg;
  assign step = step_reg;

  // The pass ends with its settle part, or with the drain when no cluster woke
  // and every join has settled, and the verdict is taken in that cycle when the
  // union-find unit is idle by then.
  wire drain_finished = (state_reg == S_DRAIN) && drained && drain_seen_reg;
  wire drain_to_scan = overflow || scan_mode_reg;
  wire drain_ends_pass = drain_finished && !drain_to_scan && settle_caught_up && !wake_seen_reg;
  wire settle_finished = ((state_reg == S_SETTLE) || (state_reg == S_SCAN_SETTLE)) && stream_idle && issue_idle;
  wire verdict_take = verdict_valid && (settle_finished || drain_ends_pass || (state_reg == S_VERDICT));
  reg [STATE_W-1:0] verdict_target;

  // A status part only drops detectors whose flag a lane cleared and moves
  // clusters that stopped growing, and every stop lowers the growing count.
  // After a pass with neither, the next pass starts with its grow part.
  wire stop_now = cd_valid && cd_stop;
  wire status_needed = stop_seen_reg || retire_seen_reg || stop_now || issue_retire;

  always @(*) begin
    pass_finish = settle_finished || drain_ends_pass;
    verdict_target = S_VERDICT;
    if (verdict_take) begin
      if (verdict_stop || abandon_reg) verdict_target = S_IDLE;
      else if (scan_mode_reg) verdict_target = S_SCAN_GROW;
      else verdict_target = status_needed ? S_STATUS : S_GROW;
    end
  end

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      S_IDLE: begin
        if (init_start) state_next = S_INIT;
        else if (load_start) state_next = S_LOAD;
        else if (grow_start) state_next = scan_mode_reg ? S_SCAN_GROW : S_GROW;
        else if (clear_start) state_next = S_CLEAR;
      end
      S_INIT: if (init_last) state_next = S_IDLE;
      S_LOAD: if (load_finished) state_next = S_IDLE;
      S_STATUS: begin
        if (overflow) begin
          if (!find_waiting) state_next = S_FLUSH;
        end else if (stream_idle && probes_idle && finds_idle) begin
          state_next = S_GROW;
        end
      end
      S_GROW: if (stream_idle) state_next = S_DRAIN;
      S_DRAIN: begin
        if (drain_finished && drain_to_scan) state_next = S_SCAN_SETTLE;
        else if (drain_finished && settle_caught_up) state_next = wake_seen_reg ? S_REWAKE : verdict_target;
      end
      S_REWAKE: begin
        if (overflow) begin
          if (!find_waiting) state_next = S_FLUSH;
        end else if (stream_idle && probes_idle && finds_idle) begin
          state_next = S_SETTLE;
        end
      end
      S_SETTLE: if (stream_idle && issue_idle) state_next = verdict_target;
      S_FLUSH: if (stream_idle && finds_idle && issue_idle) state_next = flush_target_reg;
      S_SCAN_GROW: if (stream_idle && finds_idle && issue_idle) state_next = S_SCAN_REPORT;
      S_SCAN_REPORT: if (stream_idle && issue_idle) state_next = S_SCAN_DRAIN;
      S_SCAN_DRAIN: if (drained && drain_seen_reg) state_next = S_SCAN_SETTLE;
      S_SCAN_SETTLE: if (stream_idle && issue_idle) state_next = verdict_target;
      S_VERDICT: state_next = verdict_target;
      S_CLEAR: if (stream_idle && !issue_busy && rc_idle) state_next = S_IDLE;
      default: state_next = S_IDLE;
    endcase
  end

  // A pass starts with its first status or scan grow part, or with its grow
  // part after the status part was skipped. The first pass of a job has only
  // singleton defects on the frontier, which all grow, so it starts with the
  // grow part.
  always @(*) begin
    entering = (state_next != state_reg);
    pass_begin = entering && ((state_next == S_STATUS) || (state_next == S_SCAN_GROW) ||
                              ((state_next == S_GROW) && (state_reg != S_STATUS)));
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= S_IDLE;
      peel_active_reg <= 1'b0;
      peeled_reg <= 1'b0;
      scan_mode_reg <= 1'b0;
      wake_seen_reg <= 1'b0;
      abandon_reg <= 1'b0;
      step_reg <= {MQ_RADIUS_W{1'b0}};
      flush_target_reg <= S_SCAN_GROW;
      drain_seen_reg <= 1'b0;
      stop_seen_reg <= 1'b0;
      retire_seen_reg <= 1'b0;
      init_done <= 1'b0;
      load_done <= 1'b0;
      grow_done <= 1'b0;
      grow_error <= 1'b0;
      clear_done <= 1'b0;
      fallback <= 1'b0;
    end else begin
      state_reg <= state_next;
      init_done <= (state_reg == S_INIT) && init_last;
      load_done <= load_finished;
      clear_done <= (state_reg == S_CLEAR) && (state_next == S_IDLE);
      grow_done <= 1'b0;
      grow_error <= 1'b0;
      fallback <= 1'b0;
      drain_seen_reg <= drained;

      // events of the pass in flight
      if (pass_begin) begin
        stop_seen_reg   <= 1'b0;
        retire_seen_reg <= 1'b0;
      end else begin
        if (stop_now) stop_seen_reg <= 1'b1;
        if (issue_retire) retire_seen_reg <= 1'b1;
      end

      if (peel_start) peel_active_reg <= 1'b1;
      if (peel_done) peel_active_reg <= 1'b0;

      // the peeler retires every cluster, so the clear only has the defect list left
      if (peel_done) peeled_reg <= (PEEL_RETIRES != 0);
      if (load_start) peeled_reg <= 1'b0;
      if (grow_abandon) abandon_reg <= 1'b1;
      if (cd_valid && cd_wake) wake_seen_reg <= 1'b1;

      // a job starts clean
      if (load_start) begin
        scan_mode_reg <= 1'b0;
        abandon_reg <= grow_abandon;
        step_reg <= {MQ_RADIUS_W{1'b0}};
      end

      // a loaded defect that misses the frontier sends the job to scan mode
      if ((state_reg == S_LOAD) && load_defect && !scan_mode_reg && !frontier_room) begin
        scan_mode_reg <= 1'b1;
        fallback <= 1'b1;
      end

      if (touched_full) fallback <= 1'b1;

      if (entering) begin
        case (state_next)
          S_STATUS, S_GROW: begin
            wake_seen_reg  <= 1'b0;
            drain_seen_reg <= 1'b0;
          end
          S_DRAIN, S_SCAN_DRAIN: drain_seen_reg <= 1'b0;
          S_SCAN_GROW: wake_seen_reg <= 1'b0;
          S_FLUSH: begin
            flush_target_reg <= (state_reg == S_STATUS) ? S_SCAN_GROW : S_SCAN_SETTLE;
            scan_mode_reg <= 1'b1;
            fallback <= !scan_mode_reg;
          end
          S_SCAN_SETTLE: begin
            if (!scan_mode_reg) fallback <= 1'b1;
            scan_mode_reg <= 1'b1;
          end
          default: ;
        endcase
      end

      if (verdict_take) begin
        step_reg <= next_step;
        if (verdict_stop || abandon_reg) begin
          grow_done   <= 1'b1;
          grow_error  <= verdict_error;
          abandon_reg <= 1'b0;
        end
      end
    end
  end

endmodule
