// Commit filter of the window manager. Every correction edge from the peeler
// is classed by its direction and lower layer against the job's commit
// region, and turned into a data-qubit flip for the frame, an event toggle for
// the history, both or neither. While discard is high, edges are taken and
// dropped and nothing is held. In the lsx build's two-patch mode the class
// follows the job's layer modes, and edges that enter the merged parity
// pulse cf_corr as they pass.
module mq_commit_filter #(
    parameter D_MAX = 17,
    parameter LSX   = 0
) (
    clk,
    rst_n,
    cfg_distance,
    cfg_basis,
    cfg_two_patches,
    job_type,
    job_measured,
    job_merge_layer,
    job_split_layer,
    job_layers,
    job_top_open,
    job_bottom_open,
    job_commit_layers,
    discard,
    filter_empty,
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
    cf_corr
);

  `include "mq_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [MQ_D_W-1:0] cfg_distance;
  input wire cfg_basis;
  input wire cfg_two_patches;
  input wire job_type;
  input wire job_measured;
  input wire [MQ_MLAYER_W-1:0] job_merge_layer;
  input wire [MQ_MLAYER_W-1:0] job_split_layer;
  input wire [MQ_LAYER_W-1:0] job_layers;
  input wire job_top_open;
  input wire job_bottom_open;
  input wire [MQ_LAYER_W-1:0] job_commit_layers;
  input wire discard;
  output wire filter_empty;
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
  output wire cf_corr;

  // Input register
  reg                   edge_valid_reg;
  reg  [MQ_LAYER_W-1:0] edge_layer_reg;
  reg  [  MQ_ROW_W-1:0] edge_row_reg;
  reg  [ MQ_SLOT_W-1:0] edge_slot_reg;
  reg  [  MQ_DIR_W-1:0] edge_dir_reg;

  // output registers
  reg                   fl_valid_reg;
  reg  [MQ_LAYER_W-1:0] fl_round_reg;
  reg  [MQ_QADDR_W-1:0] fl_qubit_reg;
  reg  [           1:0] fl_cut_reg;
  reg                   htg_valid_reg;
  reg  [MQ_LAYER_W-1:0] htg_layer_reg;
  reg  [  MQ_ROW_W-1:0] htg_row_reg;
  reg  [ MQ_SLOT_W-1:0] htg_slot_reg;

  wire                  outputs_free = (!fl_valid_reg || fl_ready) && (!htg_valid_reg || htg_ready);
  wire                  edge_advance = edge_valid_reg && outputs_free;

  assign ce_ready = discard || !edge_valid_reg || outputs_free;

  always @(posedge clk) begin
    if (!rst_n) begin
      edge_valid_reg <= 1'b0;
    end else if (discard) begin
      edge_valid_reg <= 1'b0;
    end else if (ce_ready) begin
      edge_valid_reg <= ce_valid;
    end
  end

  always @(posedge clk) begin
    if (ce_ready) begin
      edge_layer_reg <= ce_layer;
      edge_row_reg   <= ce_row;
      edge_slot_reg  <= ce_slot;
      edge_dir_reg   <= ce_dir;
    end
  end

  // Edge class
  wire neighbour_boundary;
  wire neighbour_merge;
  wire [MQ_ROW_W-1:0] far_row;
  wire [MQ_SLOT_W-1:0] far_slot;
  wire [MQ_QADDR_W-1:0] qubit;
  wire [1:0] cut;
  wire toggle_blocked;
  wire corr_edge;

  wire is_space = (edge_dir_reg <= MQ_DIR_SE);
  wire is_down = (edge_dir_reg == MQ_DIR_DN) || (edge_dir_reg == MQ_DIR_DNW) || (edge_dir_reg == MQ_DIR_DNE);
  wire is_time = (edge_dir_reg == MQ_DIR_DN) || (edge_dir_reg == MQ_DIR_UP);
  wire is_diagonal = (edge_dir_reg >= MQ_DIR_DNW) && (edge_dir_reg <= MQ_DIR_USE);
  wire is_west = (edge_dir_reg == MQ_DIR_NW) || (edge_dir_reg == MQ_DIR_SW) ||
      (edge_dir_reg == MQ_DIR_DNW) || (edge_dir_reg == MQ_DIR_USW);

  // lower layer of the edge, and whether it lies in the commit region
  wire [MQ_LAYER_W-1:0] lower_layer = is_down ? edge_layer_reg - 1'b1 : edge_layer_reg;
  wire [MQ_LAYER_W-1:0] upper_layer = lower_layer + 1'b1;
  wire lower_committed = (lower_layer < job_commit_layers);
  wire upper_at_line = (upper_layer == job_commit_layers);

  wire make_flip = (is_space || is_diagonal) && lower_committed;
  wire make_toggle = (is_time || is_diagonal) && !toggle_blocked && upper_at_line;

  // Role and layer modes. The mem build has one patch, in which every layer
  // is split and the rules below reduce to those of one patch.
  wire two_patches = (LSX != 0) && cfg_two_patches;
  wire measured = (LSX != 0) && job_measured;
  wire [MQ_MODES_W-1:0] modes = (LSX != 0) ? mq_layer_modes(
      edge_layer_reg, job_merge_layer, job_split_layer
  ) : {3{MQ_MODE_SPLIT}};
  reg [MQ_QADDR_W-1:0] square_reg;

  always @(posedge clk) begin
    square_reg <= cfg_distance * cfg_distance;
  end

  wire [MQ_NBR_MODES_W-1:0] neighbour = mq_neighbour_modes(
      cfg_distance,
      job_layers,
      job_top_open,
      job_bottom_open,
      measured,
      modes,
      edge_layer_reg,
      edge_row_reg,
      edge_slot_reg,
      edge_dir_reg
  );

  assign neighbour_boundary = neighbour[MQ_NBR_MODES_W-2];
  assign neighbour_merge = neighbour[MQ_NBR_MODES_W-3];
  assign far_row = neighbour[MQ_SLOT_W+:MQ_ROW_W];
  assign far_slot = neighbour[MQ_SLOT_W-1:0];
  assign qubit = mq_data_qubit_role(
      cfg_distance, square_reg, two_patches, job_type, measured, edge_row_reg, edge_slot_reg, edge_dir_reg
  );

  // A merge-boundary DN toggles its own detector like a diagonal, while
  // the seam time boundary and the seam-end diagonals toggle nothing.
  assign toggle_blocked = neighbour_boundary && !neighbour_merge && (is_time || !is_down);

  // local (a, b) of the data qubit
  wire is_north = (edge_dir_reg == MQ_DIR_NW) || (edge_dir_reg == MQ_DIR_NE) ||
      (edge_dir_reg == MQ_DIR_DNW) || (edge_dir_reg == MQ_DIR_DNE);
  wire [MQ_D_W:0] distance = {1'b0, cfg_distance};
  wire [MQ_D_W:0] column = {{(MQ_D_W - MQ_SLOT_W) {1'b0}}, edge_slot_reg, 1'b0} +
      (edge_row_reg[0] ? 7'd1 : 7'd2) - (is_west ? 7'd1 : 7'd0);
  wire [MQ_D_W:0] row = {{(MQ_D_W + 1 - MQ_ROW_W) {1'b0}}, edge_row_reg} - (is_north ? 7'd1 : 7'd0);

  // logical cuts of A and B
  wire basis_job = (job_type == cfg_basis);
  wire column_zero = (column == {(MQ_D_W + 1) {1'b0}});
  wire column_past = (column == distance + 1'b1);
  wire row_in_a = (row < distance);
  assign cut[0] = basis_job && column_zero && (!two_patches || measured || row_in_a);
  assign cut[1] = basis_job && two_patches && (measured ? column_past : (column_zero && !row_in_a));

  // CORR terms of the M job
  wire seam_column = (column == distance - 1'b1) || column_past;
  wire signed [MQ_MLAYER_W-1:0] lower_signed = {1'b0, lower_layer};
  wire before_merge = (lower_signed < $signed(job_merge_layer));
  wire merge_committed = neighbour_boundary && neighbour_merge && lower_committed;
  wire seam_flip = make_flip && seam_column && before_merge;
  assign corr_edge = two_patches && measured && (merge_committed || seam_flip);

  wire unused_neighbour = ^neighbour[MQ_NBR_MODES_W-1];

  // The toggled detector is the upper end: the edge's own detector for the
  // downward directions and its far end for the upward ones.
  wire [MQ_ROW_W-1:0] toggle_row = is_down ? edge_row_reg : far_row;
  wire [MQ_SLOT_W-1:0] toggle_slot = is_down ? edge_slot_reg : far_slot;

  // Output registers
  always @(posedge clk) begin
    if (!rst_n) begin
      fl_valid_reg  <= 1'b0;
      htg_valid_reg <= 1'b0;
    end else if (discard) begin
      fl_valid_reg  <= 1'b0;
      htg_valid_reg <= 1'b0;
    end else begin
      if (fl_ready) fl_valid_reg <= 1'b0;
      if (htg_ready) htg_valid_reg <= 1'b0;
      if (edge_advance) begin
        fl_valid_reg  <= make_flip;
        htg_valid_reg <= make_toggle;
      end
    end
  end

  always @(posedge clk) begin
    if (edge_advance) begin
      fl_round_reg  <= lower_layer;
      fl_qubit_reg  <= qubit;
      fl_cut_reg    <= cut;
      htg_layer_reg <= upper_layer;
      htg_row_reg   <= toggle_row;
      htg_slot_reg  <= toggle_slot;
    end
  end

  assign fl_valid     = fl_valid_reg;
  assign fl_type      = job_type;
  assign fl_round     = fl_round_reg;
  assign fl_qubit     = fl_qubit_reg;
  assign fl_cut       = fl_cut_reg;
  assign htg_valid    = htg_valid_reg;
  assign htg_type     = job_type;
  assign htg_layer    = htg_layer_reg;
  assign htg_row      = htg_row_reg;
  assign htg_slot     = htg_slot_reg;
  assign filter_empty = !edge_valid_reg && !fl_valid_reg && !htg_valid_reg;

  // CORR moves as the edge leaves the input register
  assign cf_corr      = edge_advance && !discard && corr_edge;

endmodule
