// Window manager. We count received rounds, keep per type a commit line and
// the number of ready windows, and run one job at a time through load, grow,
// peel and clear, always taking the basis type's work first. After each job
// the commit filter's flips and toggles are in, the history commit line
// advances and the frame is asked for the job's records. A final readout
// preempts the other type's growing job, and an abort or soft reset stops the
// job, drops the frame's queued records and empties the histories. In the lsx
// build's two-patch mode a job also carries its role and layer modes, and the
// job that commits the merge round sends the MERGED record first.
module mq_window_manager #(
    parameter D_MAX = 17,
    parameter LSX   = 0
) (
    clk,
    rst_n,
    cfg_two_patches,
    cfg_merge_xx,
    merge_layer_x,
    merge_layer_z,
    split_layer_x,
    split_layer_z,
    mc_merged_due,
    mc_merge_round,
    mc_raw,
    mc_corr,
    line_x,
    line_z,
    job_measured,
    job_merge_layer,
    job_split_layer,
    mc_merged_taken,
    cf_corr,
    rq_patch,
    rq_corr,
    cfg_distance,
    cfg_rounds,
    cfg_basis,
    cfg_backlog_limit,
    cfg_watchdog,
    soft_reset_req,
    soft_reset_done,
    wt_init_busy,
    ing_first,
    ing_round_done,
    ing_final_done,
    ing_raw_parity,
    ing_abort,
    ing_error_code,
    ing_error_round,
    ing_hold,
    hcm_valid,
    hcm_type,
    hcm_layers,
    hist_flush,
    job_type,
    job_layers,
    job_top_open,
    job_bottom_open,
    job_first,
    job_final,
    job_commit_layers,
    load_start,
    load_done,
    grow_start,
    grow_done,
    grow_abandon,
    grow_error,
    peel_start,
    peel_done,
    clear_start,
    clear_done,
    init_start,
    init_done,
    uf_init_start,
    uf_init_done,
    ce_valid,
    ce_ready,
    ce_layer,
    ce_row,
    ce_slot,
    ce_dir,
    fl_valid,
    fl_ready,
    fl_type,
    fl_round,
    fl_qubit,
    fl_cut,
    htg_valid,
    htg_ready,
    htg_type,
    htg_layer,
    htg_row,
    htg_slot,
    rq_valid,
    rq_ready,
    rq_kind,
    rq_type,
    rq_round,
    rq_count,
    rq_code,
    rq_raw_parity,
    rq_seq,
    fr_start,
    fr_drop,
    fr_idle,
    st_busy,
    st_backlog_high,
    st_aborting,
    st_init_busy,
    ev_backlog,
    ev_window,
    ev_window_cycles,
    ev_window_cycles_value,
    ev_error,
    ev_abort
);

  `include "mq_defs.vh"
  `include "mq_ripple.vh"

  input wire clk;
  input wire rst_n;
  input wire cfg_two_patches;
  input wire cfg_merge_xx;
  input wire [MQ_MLAYER_W-1:0] merge_layer_x;
  input wire [MQ_MLAYER_W-1:0] merge_layer_z;
  input wire [MQ_MLAYER_W-1:0] split_layer_x;
  input wire [MQ_MLAYER_W-1:0] split_layer_z;
  input wire mc_merged_due;
  input wire [MQ_ROUND_W-1:0] mc_merge_round;
  input wire mc_raw;
  input wire mc_corr;
  output wire [MQ_ROUND_W:0] line_x;
  output wire [MQ_ROUND_W:0] line_z;
  output wire job_measured;
  output wire [MQ_MLAYER_W-1:0] job_merge_layer;
  output wire [MQ_MLAYER_W-1:0] job_split_layer;
  output wire mc_merged_taken;
  output wire cf_corr;
  output wire rq_patch;
  output wire rq_corr;
  input wire [MQ_D_W-1:0] cfg_distance;
  input wire [MQ_ROUND_W-1:0] cfg_rounds;
  input wire cfg_basis;
  input wire [MQ_D_W-1:0] cfg_backlog_limit;
  input wire [MQ_CYCLE_W-1:0] cfg_watchdog;
  input wire soft_reset_req;
  output wire soft_reset_done;
  input wire wt_init_busy;
  input wire ing_first;
  input wire ing_round_done;
  input wire ing_final_done;
  input wire [1:0] ing_raw_parity;
  input wire ing_abort;
  input wire [7:0] ing_error_code;
  input wire [MQ_ROUND_W-1:0] ing_error_round;
  output wire ing_hold;
  output wire hcm_valid;
  output wire hcm_type;
  output wire [MQ_LAYER_W-1:0] hcm_layers;
  output wire hist_flush;
  output wire job_type;
  output wire [MQ_LAYER_W-1:0] job_layers;
  output wire job_top_open;
  output wire job_bottom_open;
  output wire job_first;
  output wire job_final;
  output wire [MQ_LAYER_W-1:0] job_commit_layers;
  output wire load_start;
  input wire load_done;
  output wire grow_start;
  input wire grow_done;
  output wire grow_abandon;
  input wire grow_error;
  output wire peel_start;
  input wire peel_done;
  output wire clear_start;
  input wire clear_done;
  output wire init_start;
  input wire init_done;
  output wire uf_init_start;
  input wire uf_init_done;
  input wire ce_valid;
  output wire ce_ready;
  input wire [MQ_LAYER_W-1:0] ce_layer;
  input wire [MQ_ROW_W-1:0] ce_row;
  input wire [MQ_SLOT_W-1:0] ce_slot;
  input wire [MQ_DIR_W-1:0] ce_dir;
  output wire fl_valid;
  input wire fl_ready;
  output wire fl_type;
  output wire [MQ_LAYER_W-1:0] fl_round;
  output wire [MQ_QADDR_W-1:0] fl_qubit;
  output wire [1:0] fl_cut;
  output wire htg_valid;
  input wire htg_ready;
  output wire htg_type;
  output wire [MQ_LAYER_W-1:0] htg_layer;
  output wire [MQ_ROW_W-1:0] htg_row;
  output wire [MQ_SLOT_W-1:0] htg_slot;
  output wire rq_valid;
  input wire rq_ready;
  output wire [3:0] rq_kind;
  output wire rq_type;
  output wire [MQ_ROUND_W-1:0] rq_round;
  output wire [MQ_LAYER_W-1:0] rq_count;
  output wire [7:0] rq_code;
  output wire rq_raw_parity;
  output wire [MQ_SEQ_W-1:0] rq_seq;
  output wire fr_start;
  output wire fr_drop;
  input wire fr_idle;
  output wire st_busy;
  output wire st_backlog_high;
  output wire st_aborting;
  output wire st_init_busy;
  output wire ev_backlog;
  output wire ev_window;
  output wire ev_window_cycles;
  output wire [31:0] ev_window_cycles_value;
  output wire ev_error;
  output wire ev_abort;

  // Round numbers run to R + 1 once the basis type's final layer is committed.
  localparam LINE_W = MQ_ROUND_W + 1;

  // job sequencer states
  localparam [3:0] STATE_INIT = 4'd0;
  localparam [3:0] STATE_IDLE = 4'd1;
  localparam [3:0] STATE_LOAD = 4'd2;
  localparam [3:0] STATE_GROW = 4'd3;
  localparam [3:0] STATE_PEEL = 4'd4;
  localparam [3:0] STATE_DRAIN = 4'd5;
  localparam [3:0] STATE_COMMIT = 4'd6;
  localparam [3:0] STATE_LOGICAL = 4'd7;
  localparam [3:0] STATE_FRAME = 4'd8;
  localparam [3:0] STATE_JOB_ERROR = 4'd9;
  localparam [3:0] STATE_CLEAR = 4'd10;
  localparam [3:0] STATE_STOPPED = 4'd11;
  localparam [3:0] STATE_ABORT_ERROR = 4'd12;
  localparam [3:0] STATE_ABORT_RECORD = 4'd13;
  localparam [3:0] STATE_ABORT_WAIT = 4'd14;
  localparam [3:0] STATE_MERGED = 4'd15;

  reg  [           3:0] state_reg;

  // experiment
  reg                   running_reg;
  reg                   seq_seen_reg;
  reg  [  MQ_SEQ_W-1:0] seq_reg;

  // current job
  reg                   job_type_reg;
  reg  [    LINE_W-1:0] job_line_reg;
  reg  [MQ_LAYER_W-1:0] job_layers_reg;
  reg                   job_top_open_reg;
  reg                   job_bottom_open_reg;
  reg                   job_first_reg;
  reg                   job_final_reg;
  reg                   job_last_reg;
  reg  [MQ_LAYER_W-1:0] job_commit_layers_reg;
  reg                   job_watchdog_reg;
  reg                   preempt_reg;
  reg  [MQ_CYCLE_W-1:0] job_cycles_reg;
  reg                   job_expired_reg;
  wire                  job_expired;

  // abort and soft reset
  reg                   abort_reg;
  reg                   soft_reg;
  reg                   init_seen_reg;
  reg                   uf_init_seen_reg;

  // registered pulses
  reg                   load_start_reg;
  reg                   grow_start_reg;
  reg                   peel_start_reg;
  reg                   clear_start_reg;
  reg                   init_start_reg;
  reg                   hcm_valid_reg;
  reg                   hist_flush_reg;
  reg                   fr_drop_reg;
  reg                   soft_reset_done_reg;
  reg                   ev_window_reg;
  reg                   ev_error_reg;
  reg                   ev_abort_reg;

  wire                  basis = cfg_basis;
  wire                  stopping = abort_reg || soft_reg;
  wire                  filter_empty;

  // Job choice
  wire                  job_available;
  wire                  choose_type;
  wire [    LINE_W-1:0] choose_line;
  wire [MQ_LAYER_W-1:0] choose_layers;
  wire                  choose_final;
  wire                  choose_last;
  wire                  experiment_complete;
  wire                  final_seen;
  wire [           1:0] raw_parity;
  wire [    LINE_W-1:0] queue_line_x;
  wire [    LINE_W-1:0] queue_line_z;

  // two-patch job and record terms, constant in the mem build
  wire                  merged_due;
  wire                  logical_more;
  wire                  request_raw;
  wire [MQ_ROUND_W-1:0] rounds_accepted;
  wire [MQ_LAYER_W-1:0] distance_layers = cfg_distance[MQ_LAYER_W-1:0];

  wire                  in_job = (state_reg == STATE_LOAD) || (state_reg == STATE_GROW);
  wire                  preempt_now = ing_final_done && in_job && (job_type_reg != basis);
  wire                  commit_now = (state_reg == STATE_COMMIT);
  wire                  request_take = rq_valid && rq_ready;
  wire                  start_soft = soft_reset_req && !soft_reg && (state_reg != STATE_INIT);
  wire                  start_abort = ing_abort && !stopping && (state_reg != STATE_INIT);

  // A stop that starts in the cycle a phase ends must not start the next phase
  wire                  stop_now = stopping || start_abort || start_soft;

  // Sequencer
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg             <= STATE_INIT;
      job_type_reg          <= MQ_TYPE_X;
      job_line_reg          <= {LINE_W{1'b0}};
      job_layers_reg        <= {MQ_LAYER_W{1'b0}};
      job_top_open_reg      <= 1'b0;
      job_bottom_open_reg   <= 1'b0;
      job_first_reg         <= 1'b0;
      job_final_reg         <= 1'b0;
      job_last_reg          <= 1'b0;
      job_commit_layers_reg <= {MQ_LAYER_W{1'b0}};
      job_watchdog_reg      <= 1'b0;
      preempt_reg           <= 1'b0;
      init_seen_reg         <= 1'b0;
      uf_init_seen_reg      <= 1'b0;
      load_start_reg        <= 1'b0;
      grow_start_reg        <= 1'b0;
      peel_start_reg        <= 1'b0;
      clear_start_reg       <= 1'b0;
      init_start_reg        <= 1'b1;
      hcm_valid_reg         <= 1'b0;
      hist_flush_reg        <= 1'b0;
      soft_reset_done_reg   <= 1'b0;
    end else begin
      load_start_reg      <= 1'b0;
      grow_start_reg      <= 1'b0;
      peel_start_reg      <= 1'b0;
      clear_start_reg     <= 1'b0;
      init_start_reg      <= 1'b0;
      hcm_valid_reg       <= 1'b0;
      hist_flush_reg      <= 1'b0;
      soft_reset_done_reg <= 1'b0;

      if (preempt_now) preempt_reg <= 1'b1;

      case (state_reg)
        // init sweep after rst_n and soft reset
        STATE_INIT: begin
          if (init_done) init_seen_reg <= 1'b1;
          if (uf_init_done) uf_init_seen_reg <= 1'b1;
          if ((init_seen_reg || init_done) && (uf_init_seen_reg || uf_init_done) && fr_idle && !init_start_reg) begin
            init_seen_reg    <= 1'b0;
            uf_init_seen_reg <= 1'b0;
            state_reg        <= STATE_IDLE;
            if (soft_reg) begin
              hist_flush_reg      <= 1'b1;
              soft_reset_done_reg <= 1'b1;
            end
          end
        end

        STATE_IDLE: begin
          if (stop_now) begin
            state_reg <= STATE_STOPPED;
          end else if (job_available) begin
            job_type_reg          <= choose_type;
            job_line_reg          <= choose_line;
            job_layers_reg        <= choose_layers;
            job_top_open_reg      <= !choose_final;
            job_bottom_open_reg   <= (choose_line == 0) && (choose_type != basis);
            job_first_reg         <= (choose_line == 0);
            job_final_reg         <= choose_final;
            job_last_reg          <= choose_last;
            job_commit_layers_reg <= choose_last ? choose_layers : distance_layers;
            job_watchdog_reg      <= 1'b0;
            preempt_reg           <= 1'b0;
            load_start_reg        <= 1'b1;
            state_reg             <= STATE_LOAD;
          end
        end

        STATE_LOAD: begin
          if (load_done) begin
            if (stop_now || preempt_reg || preempt_now) begin
              clear_start_reg <= 1'b1;
              state_reg       <= STATE_CLEAR;
            end else if (job_expired) begin
              job_watchdog_reg <= 1'b1;
              state_reg        <= STATE_COMMIT;
            end else begin
              grow_start_reg <= 1'b1;
              state_reg      <= STATE_GROW;
            end
          end
        end

        STATE_GROW: begin
          if (grow_done) begin
            if (stop_now || preempt_reg || preempt_now) begin
              clear_start_reg <= 1'b1;
              state_reg       <= STATE_CLEAR;
            end else if (grow_error || job_expired) begin
              job_watchdog_reg <= 1'b1;
              state_reg        <= STATE_COMMIT;
            end else begin
              peel_start_reg <= 1'b1;
              state_reg      <= STATE_PEEL;
            end
          end
        end

        STATE_PEEL: begin
          if (peel_done) state_reg <= STATE_DRAIN;
        end

        // every flip and toggle of the job is out before the commit line moves
        STATE_DRAIN: begin
          if (stop_now) begin
            clear_start_reg <= 1'b1;
            state_reg       <= STATE_CLEAR;
          end else if (filter_empty) begin
            state_reg <= STATE_COMMIT;
          end
        end

        STATE_COMMIT: begin
          if (stop_now) begin
            clear_start_reg <= 1'b1;
            state_reg       <= STATE_CLEAR;
          end else begin
            hcm_valid_reg <= 1'b1;
            if (merged_due) state_reg <= STATE_MERGED;
            else if (job_last_reg && (job_type_reg == basis)) state_reg <= STATE_LOGICAL;
            else state_reg <= STATE_FRAME;
          end
        end

        // The mem build never reaches this state and keeps the default move.
        STATE_MERGED: begin
          if (LSX == 0) begin
            state_reg <= STATE_IDLE;
          end else if (stop_now) begin
            clear_start_reg <= 1'b1;
            state_reg       <= STATE_CLEAR;
          end else if (request_take) begin
            state_reg <= (job_last_reg && (job_type_reg == basis)) ? STATE_LOGICAL : STATE_FRAME;
          end
        end

        STATE_LOGICAL, STATE_FRAME, STATE_JOB_ERROR: begin
          if (stop_now) begin
            clear_start_reg <= 1'b1;
            state_reg       <= STATE_CLEAR;
          end else if (request_take) begin
            if (state_reg == STATE_LOGICAL) begin
              if (!logical_more) state_reg <= STATE_FRAME;
            end else if ((state_reg == STATE_FRAME) && job_watchdog_reg) begin
              state_reg <= STATE_JOB_ERROR;
            end else begin
              clear_start_reg <= 1'b1;
              state_reg       <= STATE_CLEAR;
            end
          end
        end

        STATE_CLEAR: begin
          if (clear_done) state_reg <= stop_now ? STATE_STOPPED : STATE_IDLE;
        end

        // no job left: finish the abort or start the soft reset sweep
        STATE_STOPPED: begin
          if (soft_reg) begin
            init_start_reg <= 1'b1;
            state_reg      <= STATE_INIT;
          end else if (abort_reg) begin
            state_reg <= (ing_error_code != 0) ? STATE_ABORT_ERROR : STATE_ABORT_RECORD;
          end else begin
            state_reg <= STATE_IDLE;
          end
        end

        STATE_ABORT_ERROR: begin
          if (soft_reg) state_reg <= STATE_STOPPED;
          else if (request_take) state_reg <= STATE_ABORT_RECORD;
        end

        STATE_ABORT_RECORD: begin
          if (soft_reg) state_reg <= STATE_STOPPED;
          else if (request_take) state_reg <= STATE_ABORT_WAIT;
        end

        STATE_ABORT_WAIT: begin
          if (soft_reg) begin
            state_reg <= STATE_STOPPED;
          end else if (fr_idle) begin
            hist_flush_reg <= 1'b1;
            state_reg      <= STATE_IDLE;
          end
        end

        default: state_reg <= STATE_IDLE;
      endcase
    end
  end

  // Watchdog. The job's cycles count down from WATCHDOG, which cannot change
  // while a job runs, so the job has expired from the cycle in which the count
  // reads zero. A load or grow phase that ends in that cycle ends the job, and
  // job_expired_reg holds the expiry for the cycles after it.
  wire [32:0] job_cycles_less = mq_ripple_add({{(32 - MQ_CYCLE_W) {1'b0}}, job_cycles_reg}, 32'hFFFF_FFFF, 1'b0);
  assign job_expired = job_expired_reg || (in_job && !load_start_reg && (job_cycles_reg == {MQ_CYCLE_W{1'b0}}));

  always @(posedge clk) begin
    if (!rst_n) begin
      job_cycles_reg  <= {MQ_CYCLE_W{1'b0}};
      job_expired_reg <= 1'b0;
    end else if (load_start_reg) begin
      job_cycles_reg  <= cfg_watchdog;
      job_expired_reg <= 1'b0;
    end else if (in_job) begin
      if (!job_expired_reg) job_cycles_reg <= job_cycles_less[MQ_CYCLE_W-1:0];
      job_expired_reg <= job_expired;
    end
  end

  // Abort and soft reset. The ERROR record takes its code and round from the
  // ingress, which holds them until the abort is over, because ing_hold keeps
  // every header out while stopping is high.
  wire abort_finish = (state_reg == STATE_ABORT_WAIT) && fr_idle && !soft_reg;
  wire soft_finish = soft_reset_done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      abort_reg    <= 1'b0;
      soft_reg     <= 1'b0;
      fr_drop_reg  <= 1'b0;
      ev_abort_reg <= 1'b0;
    end else begin
      fr_drop_reg  <= start_abort || start_soft;
      ev_abort_reg <= start_abort;
      if (start_abort) begin
        abort_reg <= 1'b1;
      end else if (abort_finish || soft_finish) begin
        abort_reg <= 1'b0;
      end
      if (start_soft) soft_reg <= 1'b1;
      else if (soft_finish) soft_reg <= 1'b0;
    end
  end

  // Experiment. SEQ counts FIRST headers, and the next one is the running
  // one's plus one, or 0 before the first.
  wire [31:0] seq_sum = mq_ripple_step({{(32 - MQ_SEQ_W) {1'b0}}, seq_reg}, seq_seen_reg);
  wire [MQ_SEQ_W-1:0] seq_next = seq_sum[MQ_SEQ_W-1:0];
  wire commit_valid = commit_now && !stop_now;
  wire experiment_end = (state_reg == STATE_IDLE) && experiment_complete && fr_idle && !stopping;

  always @(posedge clk) begin
    if (!rst_n) begin
      running_reg  <= 1'b0;
      seq_seen_reg <= 1'b0;
      seq_reg      <= {MQ_SEQ_W{1'b0}};
    end else if (soft_finish) begin
      running_reg <= 1'b0;
    end else if (ing_first) begin
      running_reg  <= 1'b1;
      seq_seen_reg <= 1'b1;
      seq_reg      <= seq_next;
    end else if (experiment_end || abort_finish) begin
      running_reg <= 1'b0;
    end
  end

  // Counter pulses
  always @(posedge clk) begin
    if (!rst_n) begin
      ev_window_reg <= 1'b0;
      ev_error_reg  <= 1'b0;
    end else begin
      ev_window_reg <= commit_valid;
      ev_error_reg  <= (start_abort && (ing_error_code != 0)) || (commit_valid && job_watchdog_reg);
    end
  end

  // Record requests
  reg [3:0] request_kind;
  reg [MQ_ROUND_W-1:0] request_round;
  reg [7:0] request_code;
  reg request_valid;

  always @(*) begin
    request_valid = 1'b0;
    request_kind  = MQ_REC_FRAME;
    request_round = job_line_reg[MQ_ROUND_W-1:0];
    request_code  = 8'd0;
    case (state_reg)
      STATE_LOGICAL: begin
        request_valid = !stop_now;
        request_kind  = MQ_REC_LOGICAL;
        request_round = cfg_rounds;
      end
      STATE_FRAME: request_valid = !stop_now;
      STATE_MERGED: begin
        if (LSX != 0) begin
          request_valid = !stop_now;
          request_kind  = MQ_REC_MERGED;
          request_round = mc_merge_round;
        end
      end
      STATE_JOB_ERROR: begin
        request_valid = !stop_now;
        request_kind  = MQ_REC_ERROR;
        request_code  = MQ_ERR_WATCHDOG;
      end
      STATE_ABORT_ERROR: begin
        request_valid = !soft_reg;
        request_kind  = MQ_REC_ERROR;
        request_round = ing_error_round;
        request_code  = ing_error_code;
      end
      STATE_ABORT_RECORD: begin
        request_valid = !soft_reg;
        request_kind  = MQ_REC_ABORT;
        request_round = running_reg ? rounds_accepted : {MQ_ROUND_W{1'b0}};
      end
      default: ;
    endcase
  end

  assign rq_valid      = request_valid;
  assign rq_kind       = request_kind;
  assign rq_type       = (state_reg == STATE_LOGICAL) ? basis : job_type_reg;
  assign rq_round      = request_round;
  assign rq_count      = job_commit_layers_reg;
  assign rq_code       = request_code;
  assign rq_raw_parity = request_raw;
  assign rq_seq        = running_reg ? seq_reg : seq_next;

  // Job queue
  mq_job_queue #(
      .D_MAX(D_MAX),
      .LSX  (LSX)
  ) job_queue (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cfg_distance          (cfg_distance),
      .cfg_rounds            (cfg_rounds),
      .cfg_basis             (cfg_basis),
      .cfg_backlog_limit     (cfg_backlog_limit),
      .restart               (abort_finish || soft_finish),
      .running               (running_reg),
      .ing_first             (ing_first),
      .ing_round_done        (ing_round_done),
      .ing_final_done        (ing_final_done),
      .ing_raw_parity        (ing_raw_parity),
      .commit_valid          (commit_valid),
      .commit_type           (job_type_reg),
      .commit_last           (job_last_reg),
      .commit_layers         (job_commit_layers_reg),
      .job_available         (job_available),
      .choose_type           (choose_type),
      .choose_line           (choose_line),
      .choose_layers         (choose_layers),
      .choose_final          (choose_final),
      .choose_last           (choose_last),
      .experiment_complete   (experiment_complete),
      .final_seen            (final_seen),
      .raw_parity            (raw_parity),
      .line_x                (queue_line_x),
      .line_z                (queue_line_z),
      .rounds_accepted       (rounds_accepted),
      .backlog_high          (st_backlog_high),
      .ev_backlog            (ev_backlog),
      .ev_window_cycles      (ev_window_cycles),
      .ev_window_cycles_value(ev_window_cycles_value)
  );

  // Commit filter
  mq_commit_filter #(
      .D_MAX(D_MAX),
      .LSX  (LSX)
  ) commit_filter (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_distance     (cfg_distance),
      .cfg_basis        (cfg_basis),
      .cfg_two_patches  (cfg_two_patches),
      .job_type         (job_type_reg),
      .job_measured     (job_measured),
      .job_merge_layer  (job_merge_layer),
      .job_split_layer  (job_split_layer),
      .job_layers       (job_layers_reg),
      .job_top_open     (job_top_open_reg),
      .job_bottom_open  (job_bottom_open_reg),
      .job_commit_layers(job_commit_layers_reg),
      .discard          (stopping),
      .filter_empty     (filter_empty),
      .ce_valid         (ce_valid),
      .ce_ready         (ce_ready),
      .ce_layer         (ce_layer),
      .ce_row           (ce_row),
      .ce_slot          (ce_slot),
      .ce_dir           (ce_dir),
      .fl_valid         (fl_valid),
      .fl_ready         (fl_ready),
      .fl_type          (fl_type),
      .fl_round         (fl_round),
      .fl_qubit         (fl_qubit),
      .fl_cut           (fl_cut),
      .htg_valid        (htg_valid),
      .htg_ready        (htg_ready),
      .htg_type         (htg_type),
      .htg_layer        (htg_layer),
      .htg_row          (htg_row),
      .htg_slot         (htg_slot),
      .cf_corr          (cf_corr)
  );

  // Outputs
  assign job_type          = job_type_reg;
  assign job_layers        = job_layers_reg;
  assign job_top_open      = job_top_open_reg;
  assign job_bottom_open   = job_bottom_open_reg;
  assign job_first         = job_first_reg;
  assign job_final         = job_final_reg;
  assign job_commit_layers = job_commit_layers_reg;
  assign load_start        = load_start_reg;
  assign grow_start        = grow_start_reg;
  assign grow_abandon      = (state_reg == STATE_GROW) && (stopping || preempt_reg || job_expired_reg);
  assign peel_start        = peel_start_reg;
  assign clear_start       = clear_start_reg;
  assign init_start        = init_start_reg;
  assign uf_init_start     = init_start_reg;
  assign hcm_valid         = hcm_valid_reg;
  assign hcm_type          = job_type_reg;
  assign hcm_layers        = job_commit_layers_reg;
  assign hist_flush        = hist_flush_reg;
  assign fr_start          = ing_first;
  assign fr_drop           = fr_drop_reg;
  assign soft_reset_done   = soft_reset_done_reg;
  assign ing_hold          = (state_reg == STATE_INIT) || wt_init_busy || stopping || (running_reg && final_seen);
  assign st_busy           = running_reg || stopping;
  assign st_aborting       = abort_reg;
  assign st_init_busy      = (state_reg == STATE_INIT);
  assign ev_window         = ev_window_reg;
  assign ev_error          = ev_error_reg;
  assign ev_abort          = ev_abort_reg;

  wire unused_bits = ^{job_line_reg[LINE_W-1], job_cycles_less[32:MQ_CYCLE_W], seq_sum[31:MQ_SEQ_W]};


  // Two-patch job descriptor, records and commit lines
  localparam [MQ_MLAYER_W-1:0] LAYER_NOT_SEEN = MQ_LAYERS + 1;

  generate
    if (LSX != 0) begin : g_two_patches
      reg measured_reg;
      reg [MQ_MLAYER_W-1:0] merge_layer_reg;
      reg [MQ_MLAYER_W-1:0] split_layer_reg;
      reg patch_reg;

      wire job_start = (state_reg == STATE_IDLE) && !stop_now && job_available;
      wire measured_type = cfg_merge_xx ? MQ_TYPE_X : MQ_TYPE_Z;

      always @(posedge clk) begin
        if (!rst_n) begin
          measured_reg    <= 1'b0;
          merge_layer_reg <= LAYER_NOT_SEEN;
          split_layer_reg <= LAYER_NOT_SEEN;
        end else if (job_start) begin
          measured_reg    <= cfg_two_patches && (choose_type == measured_type);
          merge_layer_reg <= !cfg_two_patches ? LAYER_NOT_SEEN : choose_type ? merge_layer_z : merge_layer_x;
          split_layer_reg <= !cfg_two_patches ? LAYER_NOT_SEEN : choose_type ? split_layer_z : split_layer_x;
        end
      end

      // LOGICAL of A, then of B
      always @(posedge clk) begin
        if (!rst_n || (state_reg != STATE_LOGICAL)) patch_reg <= 1'b0;
        else if (request_take) patch_reg <= logical_more;
      end

      assign merged_due      = mc_merged_due;
      assign logical_more    = cfg_two_patches && !patch_reg;
      assign request_raw     = (state_reg == STATE_MERGED) ? mc_raw : raw_parity[patch_reg];
      assign job_measured    = measured_reg;
      assign job_merge_layer = merge_layer_reg;
      assign job_split_layer = split_layer_reg;
      assign mc_merged_taken = (state_reg == STATE_MERGED) && request_take;
      assign rq_patch        = patch_reg;
      assign rq_corr         = (state_reg == STATE_MERGED) && mc_corr;
      assign line_x          = queue_line_x;
      assign line_z          = queue_line_z;
    end else begin : g_one_patch
      assign merged_due      = 1'b0;
      assign logical_more    = 1'b0;
      assign request_raw     = raw_parity[0];
      assign job_measured    = 1'b0;
      assign job_merge_layer = LAYER_NOT_SEEN;
      assign job_split_layer = LAYER_NOT_SEEN;
      assign mc_merged_taken = 1'b0;
      assign rq_patch        = 1'b0;
      assign rq_corr         = 1'b0;
      assign line_x          = {LINE_W{1'b0}};
      assign line_z          = {LINE_W{1'b0}};

      wire unused_two_patches = ^{cfg_two_patches, cfg_merge_xx, merge_layer_x, merge_layer_z, split_layer_x,
          split_layer_z, mc_merged_due, mc_raw, mc_corr, queue_line_x, queue_line_z, raw_parity[1]};
    end
  endgenerate

endmodule
