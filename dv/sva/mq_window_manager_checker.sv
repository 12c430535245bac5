// Bound checker for mq_window_manager
module mq_window_manager_checker #(
    parameter int D_MAX = 17,
    parameter int LSX = 0
) (
    clk,
    rst_n,
    ing_first,
    hist_flush,
    soft_reset_req,
    soft_reset_done,
    stopping,
    start_abort,
    start_soft,
    load_start,
    load_done,
    grow_start,
    grow_done,
    grow_abandon,
    peel_start,
    peel_done,
    clear_start,
    clear_done,
    init_start,
    job_type,
    job_commit_layers,
    hcm_valid,
    hcm_type,
    hcm_layers,
    fl_valid,
    fl_round,
    htg_valid,
    htg_ready,
    htg_layer,
    rq_valid,
    rq_ready,
    rq_kind,
    rq_type,
    rq_round,
    rq_count,
    cfg_two_patches,
    job_measured,
    rq_patch,
    mc_merged_taken,
    st_aborting,
    ing_error_code,
    ing_error_round
);

  `include "mq_defs.vh"

  localparam int LINE_W = MQ_ROUND_W + 1;

  // phases as the engine sees them
  localparam logic [2:0] PHASE_IDLE = 3'd0;
  localparam logic [2:0] PHASE_LOAD = 3'd1;
  localparam logic [2:0] PHASE_LOADED = 3'd2;
  localparam logic [2:0] PHASE_GROW = 3'd3;
  localparam logic [2:0] PHASE_GROWN = 3'd4;
  localparam logic [2:0] PHASE_PEEL = 3'd5;
  localparam logic [2:0] PHASE_PEELED = 3'd6;
  localparam logic [2:0] PHASE_CLEAR = 3'd7;

  input logic clk;
  input logic rst_n;
  input logic ing_first;
  input logic hist_flush;
  input logic soft_reset_req;
  input logic soft_reset_done;
  input logic stopping;
  input logic start_abort;
  input logic start_soft;
  input logic load_start;
  input logic load_done;
  input logic grow_start;
  input logic grow_done;
  input logic grow_abandon;
  input logic peel_start;
  input logic peel_done;
  input logic clear_start;
  input logic clear_done;
  input logic init_start;
  input logic job_type;
  input logic [MQ_LAYER_W-1:0] job_commit_layers;
  input logic hcm_valid;
  input logic hcm_type;
  input logic [MQ_LAYER_W-1:0] hcm_layers;
  input logic fl_valid;
  input logic [MQ_LAYER_W-1:0] fl_round;
  input logic htg_valid;
  input logic htg_ready;
  input logic [MQ_LAYER_W-1:0] htg_layer;
  input logic rq_valid;
  input logic rq_ready;
  input logic [3:0] rq_kind;
  input logic rq_type;
  input logic [MQ_ROUND_W-1:0] rq_round;
  input logic [MQ_LAYER_W-1:0] rq_count;
  input logic cfg_two_patches;
  input logic job_measured;
  input logic rq_patch;
  input logic mc_merged_taken;
  input logic st_aborting;
  input logic [7:0] ing_error_code;
  input logic [MQ_ROUND_W-1:0] ing_error_round;

  logic [2:0] phase;
  logic [LINE_W-1:0] line[0:1];
  logic committed;
  logic frame_owed;
  logic owed_type;
  logic [LINE_W-1:0] owed_round;
  logic [MQ_LAYER_W-1:0] owed_count;
  logic request_wait_last;
  logic stopping_last;
  logic started;

  wire frame_take = rq_valid && rq_ready && (rq_kind == MQ_REC_FRAME);
  wire logical_take = rq_valid && rq_ready && (rq_kind == MQ_REC_LOGICAL);
  wire merged_take = rq_valid && rq_ready && (rq_kind == MQ_REC_MERGED);
  logic logical_b_owed;

  // the FRAME request may be taken in the commit cycle itself
  wire owed_now = frame_owed || hcm_valid;
  wire owed_type_now = hcm_valid ? hcm_type : owed_type;
  wire [LINE_W-1:0] owed_round_now = hcm_valid ? line[hcm_type] : owed_round;
  wire [MQ_LAYER_W-1:0] owed_count_now = hcm_valid ? hcm_layers : owed_count;
  wire [2:0] start_count = 3'(load_start) + 3'(grow_start) + 3'(peel_start) + 3'(clear_start) + 3'(init_start);

  always_ff @(posedge clk) begin
    started           <= rst_n;
    request_wait_last <= rq_valid && !rq_ready;
    stopping_last     <= stopping;
    if (!rst_n) begin
      phase      <= PHASE_IDLE;
      line[0]    <= '0;
      line[1]    <= '0;
      committed  <= 1'b0;
      frame_owed <= 1'b0;
      owed_type  <= 1'b0;
      owed_round <= '0;
      owed_count <= '0;
      logical_b_owed <= 1'b0;
    end else begin
      if (load_start) phase <= PHASE_LOAD;
      if (load_done) phase <= PHASE_LOADED;
      if (grow_start) phase <= PHASE_GROW;
      if (grow_done) phase <= PHASE_GROWN;
      if (peel_start) phase <= PHASE_PEEL;
      if (peel_done) phase <= PHASE_PEELED;
      if (clear_start) phase <= PHASE_CLEAR;
      if (clear_done) phase <= PHASE_IDLE;

      if (load_start) committed <= 1'b0;
      if (hcm_valid) begin
        committed      <= 1'b1;
        frame_owed     <= !frame_take;
        owed_type      <= hcm_type;
        owed_round     <= line[hcm_type];
        owed_count     <= hcm_layers;
        line[hcm_type] <= line[hcm_type] + LINE_W'(hcm_layers);
      end else if (frame_take) begin
        frame_owed <= 1'b0;
      end
      if (logical_take) logical_b_owed <= !rq_patch && cfg_two_patches;
      if (stopping) logical_b_owed <= 1'b0;
      if (ing_first || hist_flush) begin
        line[0]    <= '0;
        line[1]    <= '0;
        frame_owed <= 1'b0;
      end
    end
  end

  // Phase order
  a_one_start :
  assert property (@(posedge clk) disable iff (!rst_n) start_count <= 3'd1);

  a_load_from_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !load_start || phase == PHASE_IDLE);

  a_init_from_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !init_start || phase == PHASE_IDLE);

  a_grow_after_load :
  assert property (@(posedge clk) disable iff (!rst_n) !grow_start || phase == PHASE_LOADED);

  a_peel_after_grow :
  assert property (@(posedge clk) disable iff (!rst_n) !peel_start || phase == PHASE_GROWN);

  a_clear_after_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      !clear_start || phase == PHASE_LOADED || phase == PHASE_GROWN || phase == PHASE_PEELED);

  a_abandon_while_growing :
  assert property (@(posedge clk) disable iff (!rst_n) !grow_abandon || phase == PHASE_GROW);

  // Commit once per job, after its last phase and before its clear
  a_commit_point :
  assert property (@(posedge clk) disable iff (!rst_n)
      !hcm_valid || phase == PHASE_LOADED || phase == PHASE_GROWN || phase == PHASE_PEELED);

  a_commit_once :
  assert property (@(posedge clk) disable iff (!rst_n) !hcm_valid || !committed);

  a_commit_of_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      !hcm_valid || (hcm_type == job_type && hcm_layers == job_commit_layers && hcm_layers != 0));

  // Every commit gives one FRAME run over exactly its rounds
  a_run_per_commit :
  assert property (@(posedge clk) disable iff (!rst_n) !hcm_valid || !frame_owed);

  a_run_matches_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      !frame_take || (owed_now && rq_type == owed_type_now && rq_count == owed_count_now &&
                      LINE_W'(rq_round) == owed_round_now));

  // Flips and toggles stay in the commit region
  a_flip_during_peel :
  assert property (@(posedge clk) disable iff (!rst_n) !fl_valid || phase == PHASE_PEEL || phase == PHASE_PEELED);

  a_flip_committed_round :
  assert property (@(posedge clk) disable iff (!rst_n) !fl_valid || fl_round < job_commit_layers);

  a_toggle_at_line :
  assert property (@(posedge clk) disable iff (!rst_n) !htg_valid || htg_layer == job_commit_layers);

  // A waiting toggle holds until the history takes it, unless the commit
  // filter discards it while stopping
  a_toggle_held :
  assert property (@(posedge clk) disable iff (!rst_n) htg_valid && !htg_ready && !stopping |=> htg_valid);

  // Requests hold until taken. An abort or soft reset withdraws them from the
  // cycle it starts, before stopping rises.
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n || !started)
      !request_wait_last || rq_valid || stopping_last || start_abort || start_soft);

  // Two-patch records: MERGED between the commit and its FRAME run, then
  // LOGICAL of A and of B
  a_merged_taken :
  assert property (@(posedge clk) disable iff (!rst_n) mc_merged_taken == merged_take);

  a_merged_before_frame :
  assert property (@(posedge clk) disable iff (!rst_n) !merged_take || (owed_now && job_measured));

  a_merged_in_two_patches :
  assert property (@(posedge clk) disable iff (!rst_n) !(rq_valid && rq_kind == MQ_REC_MERGED) || cfg_two_patches);

  // MERGE_CFG may change between jobs, so the descriptor is checked only in a job
  a_measured_in_two_patches :
  assert property (@(posedge clk) disable iff (!rst_n) !job_measured || cfg_two_patches || phase == PHASE_IDLE);

  a_logical_patch_order :
  assert property (@(posedge clk) disable iff (!rst_n) !logical_take || (rq_patch == logical_b_owed));

  a_logical_b_before_frame :
  assert property (@(posedge clk) disable iff (!rst_n) !(frame_take || merged_take) || !logical_b_owed);

  // The ERROR record of an abort reads the ingress's code and round, which
  // must hold until the abort is over
  a_abort_error_held :
  assert property (@(posedge clk) disable iff (!rst_n) !st_aborting || $stable({ing_error_code, ing_error_round}));

  a_soft_reset_done_on_request :
  assert property (@(posedge clk) disable iff (!rst_n) !soft_reset_done || soft_reset_req);

endmodule
