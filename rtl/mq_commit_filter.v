// Commit filter of the window manager. Every correction edge from the peeler
// is classed by its direction and lower layer against the job's commit
// region, and turned into a data-qubit flip for the frame, an event toggle for
// the history, both or neither. While discard is high, edges are taken and
// dropped and nothing is held.
module mq_commit_filter #(
    parameter D_MAX = 17,
    parameter LSX   = 0
) (
    clk,
    rst_n,
    cfg_distance,
    cfg_basis,
    job_type,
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
    htg_slot
);

  `include "mq_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [MQ_D_W-1:0] cfg_distance;
  input wire cfg_basis;
  input wire job_type;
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
  output wire fl_cut;
  output wire htg_valid;
  input wire htg_ready;
  output wire htg_type;
  output wire [MQ_LAYER_W-1:0] htg_layer;
  output wire [MQ_ROW_W-1:0] htg_row;
  output wire [MQ_SLOT_W-1:0] htg_slot;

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
  reg                   fl_cut_reg;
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
  wire [MQ_NBR_W-1:0] neighbour = mq_neighbour(
      cfg_distance, job_layers, job_top_open, job_bottom_open, edge_layer_reg, edge_row_reg, edge_slot_reg, edge_dir_reg
  );
  wire neighbour_boundary = neighbour[MQ_NBR_W-2];
  wire [MQ_ROW_W-1:0] far_row = neighbour[MQ_SLOT_W+:MQ_ROW_W];
  wire [MQ_SLOT_W-1:0] far_slot = neighbour[MQ_SLOT_W-1:0];

  wire is_space = (edge_dir_reg <= MQ_DIR_SE);
  wire is_down = (edge_dir_reg == MQ_DIR_DN) || (edge_dir_reg == MQ_DIR_DNW) || (edge_dir_reg == MQ_DIR_DNE);
  wire is_time = (edge_dir_reg == MQ_DIR_DN) || (edge_dir_reg == MQ_DIR_UP);
  wire is_diagonal = (edge_dir_reg >= MQ_DIR_DNW) && (edge_dir_reg <= MQ_DIR_USE);
  wire is_west = (edge_dir_reg == MQ_DIR_NW) || (edge_dir_reg == MQ_DIR_SW) ||
      (edge_dir_reg == MQ_DIR_DNW) || (edge_dir_reg == MQ_DIR_USW);
  wire is_time_boundary = is_time && neighbour_boundary;

  // lower layer of the edge, and whether it lies in the commit region
  wire [MQ_LAYER_W-1:0] lower_layer = is_down ? edge_layer_reg - 1'b1 : edge_layer_reg;
  wire [MQ_LAYER_W-1:0] upper_layer = lower_layer + 1'b1;
  wire lower_committed = (lower_layer < job_commit_layers);
  wire upper_at_line = (upper_layer == job_commit_layers);

  wire make_flip = (is_space || is_diagonal) && lower_committed;
  wire make_toggle = (is_time || is_diagonal) && !is_time_boundary && upper_at_line;

  // The toggled detector is the upper end: the edge's own detector for the
  // downward directions and its far end for the upward ones.
  wire [MQ_ROW_W-1:0] toggle_row = is_down ? edge_row_reg : far_row;
  wire [MQ_SLOT_W-1:0] toggle_slot = is_down ? edge_slot_reg : far_slot;

  // local b = 0 holds only for a western edge from slot 0 of an odd row
  wire on_cut = (job_type == cfg_basis) && edge_row_reg[0] && (edge_slot_reg == 0) && is_west;

  wire [MQ_QADDR_W-1:0] qubit = mq_data_qubit(cfg_distance, job_type, edge_row_reg, edge_slot_reg, edge_dir_reg);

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
      fl_cut_reg    <= on_cut;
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

  wire unused_neighbour = ^{neighbour[MQ_NBR_W-1], neighbour[MQ_NBR_W-3:MQ_NBR_W-4]};

endmodule
