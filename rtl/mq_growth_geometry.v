// Geometry and layer classes of a growth visit, from its layer, row and slot.
// The mem build keeps the one-patch rule, where every layer is split, and
// there mq_neighbour_modes gives the one-patch neighbours.
module mq_growth_geometry (
    cfg_distance,
    job_layers,
    job_top_open,
    job_bottom_open,
    job_first,
    job_final,
    job_measured,
    job_merge_layer,
    job_split_layer,
    layer,
    row,
    slot,
    exists,
    boundary,
    far_erased,
    weight_class,
    weight_class_up
);

  parameter D_MAX = 17;
  parameter LSX = 0;
  `include "mq_defs.vh"

  input wire [MQ_D_W-1:0] cfg_distance;
  input wire [MQ_LAYER_W-1:0] job_layers;
  input wire job_top_open;
  input wire job_bottom_open;
  input wire job_first;
  input wire job_final;
  input wire job_measured;
  input wire [MQ_MLAYER_W-1:0] job_merge_layer;
  input wire [MQ_MLAYER_W-1:0] job_split_layer;
  input wire [MQ_LAYER_W-1:0] layer;
  input wire [MQ_ROW_W-1:0] row;
  input wire [MQ_SLOT_W-1:0] slot;
  output reg [MQ_DIRS-1:0] exists;
  output reg [MQ_DIRS-1:0] boundary;
  output reg [MQ_DIRS-1:0] far_erased;
  output reg [1:0] weight_class;
  output reg [1:0] weight_class_up;

  integer direction;

  wire [MQ_LAYER_W-1:0] top_layer = job_layers - 1'b1;
  wire measured = (LSX != 0) && job_measured;
  wire [MQ_MODES_W-1:0] modes = mq_layer_modes(layer, job_merge_layer, job_split_layer);
  reg [MQ_NBR_MODES_W-1:0] neighbour;

  // Neighbours
  always @(*) begin
    for (direction = 0; direction < MQ_DIRS; direction = direction + 1) begin
      neighbour = mq_neighbour_modes(
        cfg_distance,
        job_layers,
        job_top_open,
        job_bottom_open,
        measured,
        modes,
        layer,
        row,
        slot,
        direction[MQ_DIR_W-1:0]
      );
      exists[direction] = neighbour[MQ_NBR_MODES_W-1];
      boundary[direction] = neighbour[MQ_NBR_MODES_W-2];
      far_erased[direction] = (LSX != 0) && mq_far_erased_used(neighbour, direction[MQ_DIR_W-1:0]);
    end
  end

  // Layer classes
  always @(*) begin
    if (job_first && (layer == {MQ_LAYER_W{1'b0}})) weight_class = MQ_CLASS_FIRST;
    else if (job_final && (layer == top_layer)) weight_class = MQ_CLASS_FINAL;
    else weight_class = MQ_CLASS_BULK;
    if (job_final && (layer + 1'b1 == top_layer)) weight_class_up = MQ_CLASS_FINAL;
    else weight_class_up = MQ_CLASS_BULK;
  end

endmodule
