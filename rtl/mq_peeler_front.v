// Front of the peeler's search pipeline. A detector issued in cycle 0 has its
// neighbourhood read sent from the peeler's request register in cycle 1 and
// its weight word requested in cycle 2. Both answers are registered in cycle
// 4, together with the existence, boundary and far-erased flags of its ten
// directions, and cycle 5 finds the grown edges. Start points take the same
// way in the cycles the search leaves free, marked as such.
module mq_peeler_front (
    clk,
    rst_n,
    cfg_distance,
    job_type,
    job_layers,
    job_top_open,
    job_bottom_open,
    job_first,
    job_final,
    job_measured,
    job_merge_layer,
    job_split_layer,
    issue_valid,
    issue_start,
    issue_layer,
    issue_row,
    issue_slot,
    issue_parent_dir,
    issue_addr,
    nb_self,
    nb_radius,
    nb_erased,
    wrd_valid,
    wrd_type,
    wrd_row,
    wrd_slot,
    wrd_class,
    wrd_class_up,
    wrd_weights,
    in_flight,
    eval_valid,
    eval_start,
    eval_addr,
    eval_layer,
    eval_row,
    eval_slot,
    eval_parent_dir,
    eval_children,
    eval_defect,
    eval_bound_dir
);

  parameter D_MAX = 17;
  parameter LSX = 0;
  `include "mq_defs.vh"

  // neighbourhood entry
  localparam SELF_W = 7;
  localparam SELF_ERASED_BIT = 4;
  localparam SELF_DEFECT_BIT = 5;

  // radius + radius + weight complement + 1
  localparam MARGIN_W = MQ_WEIGHT_W + 2;

  localparam STAGES = 5;
  localparam ANSWER_STAGE = 4;
  localparam WEIGHT_STAGE = 2;

  input wire clk;
  input wire rst_n;
  input wire [MQ_D_W-1:0] cfg_distance;
  input wire job_type;
  input wire [MQ_LAYER_W-1:0] job_layers;
  input wire job_top_open;
  input wire job_bottom_open;
  input wire job_first;
  input wire job_final;
  input wire job_measured;
  input wire [MQ_MLAYER_W-1:0] job_merge_layer;
  input wire [MQ_MLAYER_W-1:0] job_split_layer;

  input wire issue_valid;
  input wire issue_start;
  input wire [MQ_LAYER_W-1:0] issue_layer;
  input wire [MQ_ROW_W-1:0] issue_row;
  input wire [MQ_SLOT_W-1:0] issue_slot;
  input wire [MQ_DIR_W-1:0] issue_parent_dir;
  output wire [MQ_VADDR_W-1:0] issue_addr;

  input wire [SELF_W-1:0] nb_self;
  input wire [MQ_DIRS*MQ_RADIUS_W-1:0] nb_radius;
  input wire [MQ_DIRS-1:0] nb_erased;

  output wire wrd_valid;
  output wire wrd_type;
  output wire [MQ_ROW_W-1:0] wrd_row;
  output wire [MQ_SLOT_W-1:0] wrd_slot;
  output wire [1:0] wrd_class;
  output wire [1:0] wrd_class_up;
  input wire [MQ_DIRS*MQ_WEIGHT_W-1:0] wrd_weights;

  output wire [2:0] in_flight;

  output wire eval_valid;
  output wire eval_start;
  output wire [MQ_VADDR_W-1:0] eval_addr;
  output wire [MQ_LAYER_W-1:0] eval_layer;
  output wire [MQ_ROW_W-1:0] eval_row;
  output wire [MQ_SLOT_W-1:0] eval_slot;
  output wire [MQ_DIR_W-1:0] eval_parent_dir;
  output wire [MQ_DIRS-1:0] eval_children;
  output wire eval_defect;
  output wire [MQ_DIR_W-1:0] eval_bound_dir;

  genvar direction;
  integer dir;

  wire measured = (LSX != 0) && job_measured;
  wire [MQ_LAYER_W-1:0] top_layer = job_layers - 1'b1;

  function [1:0] layer_class;
    input [MQ_LAYER_W-1:0] f_layer;
    begin
      if ((f_layer == 0) && job_first) layer_class = MQ_CLASS_FIRST;
      else if ((f_layer == top_layer) && job_final) layer_class = MQ_CLASS_FINAL;
      else layer_class = MQ_CLASS_BULK;
    end
  endfunction

  // Detector of each stage
  reg [STAGES:1] valid_reg;
  reg [STAGES:1] start_reg;
  reg [MQ_VADDR_W-1:0] addr_reg[1:STAGES];
  reg [MQ_LAYER_W-1:0] layer_reg[1:STAGES];
  reg [MQ_ROW_W-1:0] row_reg[1:STAGES];
  reg [MQ_SLOT_W-1:0] slot_reg[1:STAGES];
  reg [MQ_DIR_W-1:0] parent_dir_reg[1:STAGES];

  // Direction flags, registered in cycle 3
  reg [MQ_DIRS-1:0] exists_reg;
  reg [MQ_DIRS-1:0] boundary_reg;
  reg [MQ_DIRS-1:0] erased_used_reg;

  // Answers, registered in cycle 3
  reg [SELF_W-1:0] self_reg;
  reg [MQ_DIRS*MQ_RADIUS_W-1:0] radius_reg;
  reg [MQ_DIRS-1:0] erased_reg;
  reg [MQ_DIRS*MQ_WEIGHT_W-1:0] weights_reg;

  assign issue_addr = mq_vaddr_stride(measured, issue_layer, issue_row, issue_slot);

  // Direction flags of the cycle-4 detector
  wire [MQ_MODES_W-1:0] modes = (LSX != 0) ? mq_layer_modes(
      layer_reg[ANSWER_STAGE], job_merge_layer, job_split_layer
  ) : {MQ_MODES_W{1'b0}};
  wire [MQ_DIRS-1:0] exists_next;
  wire [MQ_DIRS-1:0] boundary_next;
  wire [MQ_DIRS-1:0] erased_used_next;

  generate
    for (direction = 0; direction < MQ_DIRS; direction = direction + 1) begin : g_dir
      localparam [MQ_DIR_W-1:0] DIR = direction;
      // only the flags are kept
      /* verilator lint_off UNUSEDSIGNAL */
      wire [MQ_NBR_MODES_W-1:0] info = mq_neighbour_modes(
          cfg_distance,
          job_layers,
          job_top_open,
          job_bottom_open,
          measured,
          modes,
          layer_reg[ANSWER_STAGE],
          row_reg[ANSWER_STAGE],
          slot_reg[ANSWER_STAGE],
          DIR
      );
      /* verilator lint_on UNUSEDSIGNAL */

      // The far erased bit counts on an edge between two detectors and on a
      // boundary edge that replaces one.
      assign exists_next[direction] = info[MQ_NBR_MODES_W-1];
      assign boundary_next[direction] = info[MQ_NBR_MODES_W-2];
      assign erased_used_next[direction] = !info[MQ_NBR_MODES_W-2] || mq_far_erased_used(info, DIR);
    end
  endgenerate

  // Stage registers
  always @(posedge clk) begin
    if (!rst_n) valid_reg <= {STAGES{1'b0}};
    else valid_reg <= {valid_reg[STAGES-1:1], issue_valid};
  end

  always @(posedge clk) start_reg <= {start_reg[STAGES-1:1], issue_start};

  integer stage;

  always @(posedge clk) begin
    addr_reg[1] <= issue_addr;
    layer_reg[1] <= issue_layer;
    row_reg[1] <= issue_row;
    slot_reg[1] <= issue_slot;
    parent_dir_reg[1] <= issue_parent_dir;
    for (stage = 2; stage <= STAGES; stage = stage + 1) begin
      addr_reg[stage] <= addr_reg[stage-1];
      layer_reg[stage] <= layer_reg[stage-1];
      row_reg[stage] <= row_reg[stage-1];
      slot_reg[stage] <= slot_reg[stage-1];
      parent_dir_reg[stage] <= parent_dir_reg[stage-1];
    end

    // answers and flags of the cycle-4 detector
    exists_reg <= exists_next;
    boundary_reg <= boundary_next;
    erased_used_reg <= erased_used_next;
    self_reg <= nb_self;
    radius_reg <= nb_radius;
    erased_reg <= nb_erased;
    weights_reg <= wrd_weights;
  end

  // Weight word of the cycle-2 detector. The layer above is never layer 0,
  // and a detector never lies above the top.
  assign wrd_valid = valid_reg[WEIGHT_STAGE];
  assign wrd_type = job_type;
  assign wrd_row = row_reg[WEIGHT_STAGE];
  assign wrd_slot = slot_reg[WEIGHT_STAGE];
  assign wrd_class = layer_class(layer_reg[WEIGHT_STAGE]);
  assign wrd_class_up = ((layer_reg[WEIGHT_STAGE] == top_layer - 1'b1) && job_final) ? MQ_CLASS_FINAL :
      MQ_CLASS_BULK;

  assign in_flight = {2'b00, valid_reg[1]} + {2'b00, valid_reg[2]} + {2'b00, valid_reg[3]} + {2'b00, valid_reg[4]} +
      {2'b00, valid_reg[5]};

  // Grown edges of the cycle-5 detector. A boundary edge has no far end, so
  // its far radius is taken as zero and the same test serves both kinds. An
  // edge of weight 0 needs growth 1, and x + f >= t is made as
  // x + f + ~t + 1 >= 2^MQ_WEIGHT_W, which needs one carry chain.
  reg [MQ_DIRS-1:0] grown;
  reg [MQ_WEIGHT_W-1:0] weight;
  reg [MQ_RADIUS_W-1:0] far_radius;
  reg [MQ_WEIGHT_W-1:0] threshold;
  // only the carry out of the low bits is used
  /* verilator lint_off UNUSEDSIGNAL */
  reg [MARGIN_W-1:0] margin;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MQ_RADIUS_W-1:0] own_radius = self_reg[MQ_RADIUS_W-1:0];
  wire own_erased = self_reg[SELF_ERASED_BIT];
  wire unused_self = self_reg[SELF_W-1];
  wire [MQ_DIRS-1:0] far_erased = erased_reg & erased_used_reg;
  wire [MQ_DIRS-1:0] edge_exists = exists_reg;
  wire [MQ_DIRS-1:0] edge_boundary = boundary_reg;

  always @(*) begin
    for (dir = 0; dir < MQ_DIRS; dir = dir + 1) begin
      weight = (own_erased || far_erased[dir]) ? {MQ_WEIGHT_W{1'b0}} : weights_reg[dir*MQ_WEIGHT_W+:MQ_WEIGHT_W];
      far_radius = edge_boundary[dir] ? {MQ_RADIUS_W{1'b0}} : radius_reg[dir*MQ_RADIUS_W+:MQ_RADIUS_W];
      threshold = (weight == {MQ_WEIGHT_W{1'b0}}) ? {{(MQ_WEIGHT_W - 1) {1'b0}}, 1'b1} : weight;
      margin = {2'b00, own_radius} + {2'b00, far_radius} + {2'b00, ~threshold} + 1'b1;
      grown[dir] = edge_exists[dir] && (margin[MARGIN_W-1:MQ_WEIGHT_W] != 0);
    end
  end

  assign eval_valid = valid_reg[STAGES];
  assign eval_start = start_reg[STAGES];
  assign eval_addr = addr_reg[STAGES];
  assign eval_layer = layer_reg[STAGES];
  assign eval_row = row_reg[STAGES];
  assign eval_slot = slot_reg[STAGES];
  assign eval_parent_dir = parent_dir_reg[STAGES];
  assign eval_children = grown & ~edge_boundary & ~mq_dir_bit(parent_dir_reg[STAGES]);
  assign eval_defect = self_reg[SELF_DEFECT_BIT];
  assign eval_bound_dir = mq_first_dir(grown & edge_boundary);

endmodule
