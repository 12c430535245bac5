// Formal harness for the commit filter on a 4-layer window, fed by an abstract peeler
module mq_commit_filter_formal (
    clk,
    rst_n,
    cfg_basis,
    job_type,
    job_top_open,
    job_bottom_open,
    job_commit_layers,
    discard,
    ld_valid,
    ld_addr,
    ce_valid,
    ce_layer,
    ce_row,
    ce_slot,
    ce_dir,
    peel_end,
    fl_ready,
    htg_ready
);

  parameter D_MAX = 3;
  parameter LSX = 0;
  parameter WINDOW_LAYERS = 4;
  `include "mq_defs.vh"

  localparam [MQ_D_W-1:0] DISTANCE = D_MAX;
  localparam [MQ_LAYER_W-1:0] LAYERS = WINDOW_LAYERS;

  input logic clk;
  input logic rst_n;
  input logic cfg_basis;
  input logic job_type;
  input logic job_top_open;
  input logic job_bottom_open;
  input logic [MQ_LAYER_W-1:0] job_commit_layers;
  input logic discard;
  input logic ld_valid;
  input logic [MQ_VADDR_W-1:0] ld_addr;
  input logic ce_valid;
  input logic [MQ_LAYER_W-1:0] ce_layer;
  input logic [MQ_ROW_W-1:0] ce_row;
  input logic [MQ_SLOT_W-1:0] ce_slot;
  input logic [MQ_DIR_W-1:0] ce_dir;
  input logic peel_end;
  input logic fl_ready;
  input logic htg_ready;

  logic filter_empty;
  logic ce_ready;
  logic fl_valid;
  logic fl_type;
  logic [MQ_LAYER_W-1:0] fl_round;
  logic [MQ_QADDR_W-1:0] fl_qubit;
  logic [1:0] fl_cut;
  logic cf_corr;

  // one-patch mode: no merge round is ever seen
  localparam [MQ_MLAYER_W-1:0] LAYER_NOT_SEEN = MQ_LAYERS + 1;
  logic htg_valid;
  logic htg_type;
  logic [MQ_LAYER_W-1:0] htg_layer;
  logic [MQ_ROW_W-1:0] htg_row;
  logic [MQ_SLOT_W-1:0] htg_slot;

  mq_commit_filter #(
      .D_MAX(D_MAX)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_distance     (DISTANCE),
      .cfg_basis        (cfg_basis),
      .cfg_two_patches  (1'b0),
      .job_type         (job_type),
      .job_measured     (1'b0),
      .job_merge_layer  (LAYER_NOT_SEEN),
      .job_split_layer  (LAYER_NOT_SEEN),
      .job_layers       (LAYERS),
      .job_top_open     (job_top_open),
      .job_bottom_open  (job_bottom_open),
      .job_commit_layers(job_commit_layers),
      .discard          (discard),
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

  wire  unused = ^{fl_cut[0], htg_type};

  // Reset in the first cycle. The solver starts every trace from this
  // initial value, which is how the first cycle is found.
  /* verilator lint_off PROCASSINIT */
  logic started = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // One job: defects are loaded, the peeler sends its edges, and once the
  // filter has drained the window manager commits.
  localparam [1:0] PHASE_LOAD = 2'd0;
  localparam [1:0] PHASE_PEEL = 2'd1;
  localparam [1:0] PHASE_DRAIN = 2'd2;
  localparam [1:0] PHASE_DONE = 2'd3;

  logic [1:0] phase;
  logic load_start;
  logic hcm_valid;
  logic peel_done;

  assign load_start = !started || !rst_n;
  assign peel_done  = phase == PHASE_PEEL && peel_end;
  assign hcm_valid  = phase == PHASE_DRAIN && filter_empty;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= PHASE_LOAD;
    end else begin
      case (phase)
        PHASE_LOAD: if (!ld_valid) phase <= PHASE_PEEL;
        PHASE_PEEL: if (peel_end) phase <= PHASE_DRAIN;
        PHASE_DRAIN: if (filter_empty) phase <= PHASE_DONE;
        default: ;
      endcase
    end
  end

  // Job settings held for the whole trace
  logic basis_hold;
  logic type_hold;
  logic top_open_hold;
  logic bottom_open_hold;
  logic [MQ_LAYER_W-1:0] commit_hold;

  always_ff @(posedge clk) begin
    basis_hold    <= cfg_basis;
    type_hold     <= job_type;
    top_open_hold <= job_top_open;
    bottom_open_hold <= job_bottom_open;
    commit_hold   <= job_commit_layers;
  end

  // Peeler contract: edges of the window during the peel, held until taken,
  // whose boundary is the defect set when the peel ends
  logic ce_wait;
  logic [MQ_LAYER_W-1:0] layer_last;
  logic [MQ_ROW_W-1:0] row_last;
  logic [MQ_SLOT_W-1:0] slot_last;
  logic [MQ_DIR_W-1:0] dir_last;

  always_ff @(posedge clk) begin
    if (!rst_n) ce_wait <= 1'b0;
    else ce_wait <= ce_valid && !ce_ready;
    layer_last <= ce_layer;
    row_last   <= ce_row;
    slot_last  <= ce_slot;
    dir_last   <= ce_dir;
  end

  logic peel_due;

  always_comb begin
    peel_due = 1'b1;
    for (int v = 0; v < WINDOW_LAYERS * MQ_VPL; v++) begin
      if (boundary_checker.whole[v] != boundary_checker.defect[v]) peel_due = 1'b0;
    end
  end

  always_comb begin
    assume (job_commit_layers != 0 && job_commit_layers <= LAYERS);
    // An open bottom has layer 1, and every window that holds layer 1 commits at least two layers.
    assume (!job_bottom_open || job_commit_layers >= 2);
    assume (!discard);
    if (started) begin
      assume (cfg_basis == basis_hold && job_type == type_hold && job_top_open == top_open_hold &&
              job_bottom_open == bottom_open_hold &&
              job_commit_layers == commit_hold);
    end
    if (started && rst_n) begin
      assume (!ld_valid || (phase == PHASE_LOAD && int'(ld_addr) < WINDOW_LAYERS * MQ_VPL));
      assume (!ce_valid || phase == PHASE_PEEL);
      assume (!ce_valid || (ce_layer < LAYERS && int'(ce_row) <= D_MAX && int'(ce_slot) < MQ_SLOTS));
      assume (!ce_valid || boundary_checker.far_exists);
      assume (!ce_wait || (ce_valid && ce_layer == layer_last && ce_row == row_last && ce_slot == slot_last &&
                           ce_dir == dir_last));
      assume (!(peel_end && (ce_valid || ce_wait)));
      assume (!peel_done || peel_due);
    end
  end

  mq_commit_boundary_checker #(
      .D_MAX(D_MAX)
  ) boundary_checker (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_distance     (DISTANCE),
      .cfg_two_patches  (1'b0),
      .job_type         (job_type),
      .job_measured     (1'b0),
      .job_merge_layer  (LAYER_NOT_SEEN),
      .job_split_layer  (LAYER_NOT_SEEN),
      .job_layers       (LAYERS),
      .job_top_open     (job_top_open),
      .job_bottom_open  (job_bottom_open),
      .job_commit_layers(job_commit_layers),
      .load_start       (load_start),
      .ld_valid         (ld_valid),
      .ld_addr          (ld_addr),
      .peel_done        (peel_done),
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
      .htg_valid        (htg_valid),
      .htg_ready        (htg_ready),
      .htg_layer        (htg_layer),
      .htg_row          (htg_row),
      .htg_slot         (htg_slot),
      .hcm_valid        (hcm_valid)
  );

  // One patch has one cut and no merged parity
  always_comb begin
    if (started && rst_n) begin
      assert (!cf_corr);
      assert (!fl_valid || !fl_cut[1]);
    end
  end

  // Reachability
  always_comb begin
    if (started && rst_n) begin
      cover (boundary_checker.checked && job_commit_layers == 2 && boundary_checker.toggled[2*MQ_VPL+1]);
      cover (boundary_checker.checked && job_commit_layers == 3 && boundary_checker.flip_sent[MQ_QUBITS+4]);
    end
  end

endmodule
