// Formal harness for the window manager with an abstract engine, ingress,
// frame and, with TWO_PATCHES set in the lsx build, merge controller
module mq_window_manager_formal (
    clk,
    rst_n,
    cfg_rounds,
    cfg_basis,
    cfg_watchdog,
    soft_request,
    wt_init_busy,
    ing_first,
    ing_round_done,
    ing_final_done,
    ing_raw_parity,
    ing_abort,
    ing_error_code,
    ing_error_round,
    load_done,
    grow_done,
    grow_error,
    peel_done,
    clear_done,
    init_done,
    uf_init_done,
    ce_valid,
    ce_layer,
    ce_row,
    ce_slot,
    ce_dir,
    fl_ready,
    htg_ready,
    rq_ready,
    fr_idle,
    merge_xx_in,
    merge_seen_in,
    merge_layer_in,
    split_layer_in,
    merge_round_in,
    merged_raw_in,
    merged_corr_in
);

  parameter D_MAX = 3;
  parameter LSX = 0;
  parameter ROUNDS_MAX = 8;
  parameter TWO_PATCHES = 0;
  `include "mq_defs.vh"

  localparam LINE_W = MQ_ROUND_W + 1;
  localparam [MQ_D_W-1:0] DISTANCE = D_MAX;
  localparam [LINE_W-1:0] RING_LINE = 3 * D_MAX + 1;

  input logic clk;
  input logic rst_n;
  input logic [MQ_ROUND_W-1:0] cfg_rounds;
  input logic cfg_basis;
  input logic [MQ_CYCLE_W-1:0] cfg_watchdog;
  input logic soft_request;
  input logic wt_init_busy;
  input logic ing_first;
  input logic ing_round_done;
  input logic ing_final_done;
  input logic [1:0] ing_raw_parity;
  input logic ing_abort;
  input logic [7:0] ing_error_code;
  input logic [MQ_ROUND_W-1:0] ing_error_round;
  input logic load_done;
  input logic grow_done;
  input logic grow_error;
  input logic peel_done;
  input logic clear_done;
  input logic init_done;
  input logic uf_init_done;
  input logic ce_valid;
  input logic [MQ_LAYER_W-1:0] ce_layer;
  input logic [MQ_ROW_W-1:0] ce_row;
  input logic [MQ_SLOT_W-1:0] ce_slot;
  input logic [MQ_DIR_W-1:0] ce_dir;
  input logic fl_ready;
  input logic htg_ready;
  input logic rq_ready;
  input logic fr_idle;
  input logic merge_xx_in;
  input logic merge_seen_in;
  input logic [MQ_MLAYER_W-1:0] merge_layer_in;
  input logic [MQ_MLAYER_W-1:0] split_layer_in;
  input logic [MQ_ROUND_W-1:0] merge_round_in;
  input logic merged_raw_in;
  input logic merged_corr_in;

  logic soft_reset_req;
  logic soft_reset_done;
  logic ing_hold;
  logic hcm_valid;
  logic hcm_type;
  logic [MQ_LAYER_W-1:0] hcm_layers;
  logic hist_flush;
  logic job_type;
  logic [MQ_LAYER_W-1:0] job_layers;
  logic job_top_open;
  logic job_first;
  logic job_final;
  logic [MQ_LAYER_W-1:0] job_commit_layers;
  logic load_start;
  logic grow_start;
  logic grow_abandon;
  logic peel_start;
  logic clear_start;
  logic init_start;
  logic uf_init_start;
  logic ce_ready;
  logic fl_valid;
  logic fl_type;
  logic [MQ_LAYER_W-1:0] fl_round;
  logic [MQ_QADDR_W-1:0] fl_qubit;
  logic [1:0] fl_cut;
  logic htg_valid;
  logic htg_type;
  logic [MQ_LAYER_W-1:0] htg_layer;
  logic [MQ_ROW_W-1:0] htg_row;
  logic [MQ_SLOT_W-1:0] htg_slot;
  logic rq_valid;
  logic [3:0] rq_kind;
  logic rq_type;
  logic [MQ_ROUND_W-1:0] rq_round;
  logic [MQ_LAYER_W-1:0] rq_count;
  logic [7:0] rq_code;
  logic rq_raw_parity;
  logic [MQ_SEQ_W-1:0] rq_seq;
  logic fr_start;
  logic fr_drop;
  logic st_busy;
  logic st_backlog_high;
  logic st_aborting;
  logic st_init_busy;
  logic ev_backlog;
  logic ev_window;
  logic ev_window_cycles;
  logic [31:0] ev_window_cycles_value;
  logic ev_error;
  logic ev_abort;

  // In one-patch mode no merge round is ever seen. With two patches the
  // layers, rounds and parities of the merge controller are free and held for
  // an experiment, and the harness keeps its MERGED rule.
  localparam [MQ_MLAYER_W-1:0] LAYER_NOT_SEEN = MQ_LAYERS + 1;
  localparam logic TWO = (LSX != 0) && (TWO_PATCHES != 0);

  wire cfg_two_patches = TWO;
  wire cfg_merge_xx = TWO && merge_xx_in;
  wire [MQ_MLAYER_W-1:0] merge_layer = TWO && merge_seen_in ? merge_layer_in : LAYER_NOT_SEEN;
  wire [MQ_MLAYER_W-1:0] split_layer = TWO && merge_seen_in ? split_layer_in : LAYER_NOT_SEEN;
  logic merged_sent;
  logic mc_merged_due;

  logic [MQ_ROUND_W:0] line_x;
  logic [MQ_ROUND_W:0] line_z;
  logic job_measured;
  logic [MQ_MLAYER_W-1:0] job_merge_layer;
  logic [MQ_MLAYER_W-1:0] job_split_layer;
  logic mc_merged_taken;
  logic cf_corr;
  logic rq_patch;
  logic rq_corr;

  mq_window_manager #(
      .D_MAX(D_MAX),
      .LSX  (LSX)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cfg_two_patches       (cfg_two_patches),
      .cfg_merge_xx          (cfg_merge_xx),
      .merge_layer_x         (merge_layer),
      .merge_layer_z         (merge_layer),
      .split_layer_x         (split_layer),
      .split_layer_z         (split_layer),
      .mc_merged_due         (mc_merged_due),
      .mc_merge_round        (merge_round_in),
      .mc_raw                (merged_raw_in),
      .mc_corr               (merged_corr_in),
      .line_x                (line_x),
      .line_z                (line_z),
      .job_measured          (job_measured),
      .job_merge_layer       (job_merge_layer),
      .job_split_layer       (job_split_layer),
      .mc_merged_taken       (mc_merged_taken),
      .cf_corr               (cf_corr),
      .rq_patch              (rq_patch),
      .rq_corr               (rq_corr),
      .cfg_distance          (DISTANCE),
      .cfg_rounds            (cfg_rounds),
      .cfg_basis             (cfg_basis),
      .cfg_backlog_limit     (DISTANCE),
      .cfg_watchdog          (cfg_watchdog),
      .soft_reset_req        (soft_reset_req),
      .soft_reset_done       (soft_reset_done),
      .wt_init_busy          (wt_init_busy),
      .ing_first             (ing_first),
      .ing_round_done        (ing_round_done),
      .ing_final_done        (ing_final_done),
      .ing_raw_parity        (ing_raw_parity),
      .ing_abort             (ing_abort),
      .ing_error_code        (ing_error_code),
      .ing_error_round       (ing_error_round),
      .ing_hold              (ing_hold),
      .hcm_valid             (hcm_valid),
      .hcm_type              (hcm_type),
      .hcm_layers            (hcm_layers),
      .hist_flush            (hist_flush),
      .job_type              (job_type),
      .job_layers            (job_layers),
      .job_top_open          (job_top_open),
      .job_first             (job_first),
      .job_final             (job_final),
      .job_commit_layers     (job_commit_layers),
      .load_start            (load_start),
      .load_done             (load_done),
      .grow_start            (grow_start),
      .grow_done             (grow_done),
      .grow_abandon          (grow_abandon),
      .grow_error            (grow_error),
      .peel_start            (peel_start),
      .peel_done             (peel_done),
      .clear_start           (clear_start),
      .clear_done            (clear_done),
      .init_start            (init_start),
      .init_done             (init_done),
      .uf_init_start         (uf_init_start),
      .uf_init_done          (uf_init_done),
      .ce_valid              (ce_valid),
      .ce_ready              (ce_ready),
      .ce_layer              (ce_layer),
      .ce_row                (ce_row),
      .ce_slot               (ce_slot),
      .ce_dir                (ce_dir),
      .fl_valid              (fl_valid),
      .fl_ready              (fl_ready),
      .fl_type               (fl_type),
      .fl_round              (fl_round),
      .fl_qubit              (fl_qubit),
      .fl_cut                (fl_cut),
      .htg_valid             (htg_valid),
      .htg_ready             (htg_ready),
      .htg_type              (htg_type),
      .htg_layer             (htg_layer),
      .htg_row               (htg_row),
      .htg_slot              (htg_slot),
      .rq_valid              (rq_valid),
      .rq_ready              (rq_ready),
      .rq_kind               (rq_kind),
      .rq_type               (rq_type),
      .rq_round              (rq_round),
      .rq_count              (rq_count),
      .rq_code               (rq_code),
      .rq_raw_parity         (rq_raw_parity),
      .rq_seq                (rq_seq),
      .fr_start              (fr_start),
      .fr_drop               (fr_drop),
      .fr_idle               (fr_idle),
      .st_busy               (st_busy),
      .st_backlog_high       (st_backlog_high),
      .st_aborting           (st_aborting),
      .st_init_busy          (st_init_busy),
      .ev_backlog            (ev_backlog),
      .ev_window             (ev_window),
      .ev_window_cycles      (ev_window_cycles),
      .ev_window_cycles_value(ev_window_cycles_value),
      .ev_error              (ev_error),
      .ev_abort              (ev_abort)
  );

  wire unused = ^{hist_flush, job_layers, job_top_open, job_first, job_final, job_commit_layers, grow_abandon,
      ce_ready, fl_valid, fl_type, fl_round, fl_qubit, fl_cut, htg_valid, htg_type, htg_layer, htg_row, htg_slot,
      rq_code, rq_raw_parity, rq_seq, fr_start, fr_drop, st_backlog_high, st_aborting, st_init_busy, ev_backlog,
      ev_window, ev_window_cycles, ev_window_cycles_value, ev_error, ev_abort, uf_init_start, line_x, line_z};

  // Reset in the first cycle. The solver starts every trace from this
  // initial value, which is how the first cycle is found.
  /* verilator lint_off PROCASSINIT */
  logic started = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Soft reset is a level from the register until the window manager answers
  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset_done) soft_reset_req <= 1'b0;
    else if (soft_request) soft_reset_req <= 1'b1;
  end

  // Phases of the abstract engine, each answered once
  logic load_busy;
  logic grow_busy;
  logic peel_busy;
  logic clear_busy;
  logic init_busy;
  logic uf_init_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_busy    <= 1'b0;
      grow_busy    <= 1'b0;
      peel_busy    <= 1'b0;
      clear_busy   <= 1'b0;
      init_busy    <= 1'b0;
      uf_init_busy <= 1'b0;
    end else begin
      load_busy    <= load_start || (load_busy && !load_done);
      grow_busy    <= grow_start || (grow_busy && !grow_done);
      peel_busy    <= peel_start || (peel_busy && !peel_done);
      clear_busy   <= clear_start || (clear_busy && !clear_done);
      init_busy    <= init_start || (init_busy && !init_done);
      uf_init_busy <= init_start || (uf_init_busy && !uf_init_done);
    end
  end

  always_comb begin
    if (started && rst_n) begin
      assume (!load_done || load_busy);
      assume (!grow_done || grow_busy);
      assume (!grow_error || grow_done);
      assume (!peel_done || peel_busy);
      assume (!clear_done || clear_busy);
      assume (!init_done || init_busy);
      assume (!uf_init_done || uf_init_busy);
      assume (!ce_valid);
      assume (ing_error_code <= 8'd1 && ing_error_round == '0);
    end
  end

  // Ingress, which sends nothing while held and keeps R rounds and the
  // history ring
  logic [LINE_W-1:0] rounds_in;
  logic [LINE_W-1:0] committed_x;
  logic [LINE_W-1:0] committed_z;
  logic [MQ_ROUND_W-1:0] rounds_hold;
  logic basis_hold;
  logic [MQ_CYCLE_W-1:0] watchdog_hold;

  always_ff @(posedge clk) begin
    if (!rst_n || ing_first) begin
      rounds_in   <= '0;
      committed_x <= '0;
      committed_z <= '0;
    end else begin
      if (ing_round_done) rounds_in <= rounds_in + 1'b1;
      if (hcm_valid && hcm_type == MQ_TYPE_X) committed_x <= committed_x + LINE_W'(hcm_layers);
      if (hcm_valid && hcm_type == MQ_TYPE_Z) committed_z <= committed_z + LINE_W'(hcm_layers);
    end
    rounds_hold   <= cfg_rounds;
    basis_hold    <= cfg_basis;
    watchdog_hold <= cfg_watchdog;
  end

  wire [LINE_W-1:0] held_x = rounds_in - committed_x;
  wire [LINE_W-1:0] held_z = rounds_in - committed_z;
  wire [LINE_W-1:0] held_basis = cfg_basis ? held_z : held_x;
  wire any_packet = ing_first || ing_round_done || ing_final_done || ing_abort;

  always_comb begin
    assume (cfg_rounds != 0 && int'(cfg_rounds) <= ROUNDS_MAX);
    if (started) begin
      assume (cfg_watchdog == watchdog_hold && cfg_watchdog < 24'd16);
      if (st_busy || ing_first) assume (cfg_rounds == rounds_hold && cfg_basis == basis_hold);
    end
    if (started && rst_n) begin
      assume (!(any_packet && ing_hold));
      assume (int'(ing_first) + int'(ing_round_done) + int'(ing_final_done) + int'(ing_abort) <= 1);
      assume (!ing_first || !st_busy);
      assume (!(ing_round_done || ing_final_done) || st_busy);
      assume (!ing_round_done || (rounds_in < LINE_W'(cfg_rounds) && held_x < RING_LINE && held_z < RING_LINE));
      assume (!ing_final_done || (rounds_in == LINE_W'(cfg_rounds) && held_basis < RING_LINE));
    end
  end

  // Merge controller: one MERGED record per experiment, due while the job
  // of the measured type commits the merge layer
  logic merge_xx_hold;
  logic merge_seen_hold;
  logic [MQ_MLAYER_W-1:0] merge_layer_hold;
  logic [MQ_MLAYER_W-1:0] split_layer_hold;
  logic [MQ_ROUND_W-1:0] merge_round_hold;
  logic merged_raw_hold;
  logic merged_corr_hold;
  logic [1:0] raw_parity_hold;
  logic logical_b_owed;

  wire stopping_now = dut.stopping;
  wire merge_in_job = !job_merge_layer[MQ_MLAYER_W-1] && (job_merge_layer[MQ_LAYER_W-1:0] < job_commit_layers);
  wire logical_take = rq_valid && rq_ready && rq_kind == MQ_REC_LOGICAL;
  wire merged_take = rq_valid && rq_ready && rq_kind == MQ_REC_MERGED;

  assign mc_merged_due = TWO && job_measured && merge_seen_in && !merged_sent && merge_in_job;

  always_ff @(posedge clk) begin
    merge_xx_hold    <= merge_xx_in;
    merge_seen_hold  <= merge_seen_in;
    merge_layer_hold <= merge_layer_in;
    split_layer_hold <= split_layer_in;
    merge_round_hold <= merge_round_in;
    merged_raw_hold  <= merged_raw_in;
    merged_corr_hold <= merged_corr_in;
    if (!rst_n || ing_first || st_aborting || soft_reset_req) merged_sent <= 1'b0;
    else if (mc_merged_taken) merged_sent <= 1'b1;
    if (ing_final_done) raw_parity_hold <= ing_raw_parity;
    if (!rst_n || st_aborting || soft_reset_req) logical_b_owed <= 1'b0;
    else if (logical_take) logical_b_owed <= TWO && !rq_patch;
  end

  always_comb begin
    if (started) begin
      assume (merge_xx_in == merge_xx_hold && merge_seen_in == merge_seen_hold &&
              merge_layer_in == merge_layer_hold && split_layer_in == split_layer_hold &&
              merge_round_in == merge_round_hold && merged_raw_in == merged_raw_hold &&
              merged_corr_in == merged_corr_hold);
    end
  end

  wire measured_type = cfg_merge_xx ? MQ_TYPE_X : MQ_TYPE_Z;

  always_comb begin
    if (started && rst_n) begin
      if (!TWO) begin
        // one-patch mode keeps the two-patch outputs idle
        assert (!job_measured && job_merge_layer == LAYER_NOT_SEEN && job_split_layer == LAYER_NOT_SEEN);
        assert (!mc_merged_taken && !cf_corr && !rq_patch && !rq_corr);
        assert (!rq_valid || rq_kind != MQ_REC_MERGED);
      end else begin
        // the job descriptor of a running job
        if (load_busy || grow_busy || peel_busy) begin
          assert (job_measured == (job_type == measured_type));
          assert (job_merge_layer == merge_layer && job_split_layer == split_layer);
        end
        // MERGED of the measured job, once, with the controller's fields
        assert (mc_merged_taken == merged_take);
        assert (!merged_take || !merged_sent);
        assert (!(rq_valid && rq_kind == MQ_REC_MERGED) || (job_measured && rq_round == merge_round_in &&
                                                           rq_raw_parity == merged_raw_in && rq_corr == merged_corr_in));
        assert (!rq_corr || rq_kind == MQ_REC_MERGED);
        // LOGICAL of A, then of B, each with its own raw parity
        assert (!logical_take || (rq_patch == logical_b_owed && rq_raw_parity == raw_parity_hold[rq_patch]));
        assert (!(rq_valid && rq_ready && rq_kind != MQ_REC_LOGICAL) || !logical_b_owed || stopping_now);
      end
    end
  end

  // Reachability
  always_comb begin
    if (started && rst_n && TWO) begin
      cover (merged_take);
      cover (logical_take && rq_patch);
      cover (rq_valid && rq_ready && rq_kind == MQ_REC_FRAME && merged_sent && job_measured);
    end
    if (started && rst_n && !TWO) begin
      cover (dut.round_commit_checker.ended);
      cover (rq_valid && rq_ready && rq_kind == MQ_REC_FRAME && rq_round == 3);
      cover (rq_valid && rq_ready && rq_kind == MQ_REC_LOGICAL);
    end
  end

endmodule
