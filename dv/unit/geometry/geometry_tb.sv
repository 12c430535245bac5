// Geometry functions of mq_defs.vh, driven from geometry_tb.cpp
module geometry_tb #(
    parameter integer D_MAX = 11,
    parameter integer LSX   = 1
) (
    input  logic [ 5:0] distance,
    input  logic [ 7:0] square,
    input  logic [ 4:0] layers,
    input  logic        top_open,
    input  logic        bottom_open,
    input  logic        two_patches,
    input  logic        graph_type,
    input  logic        measured,
    input  logic [ 5:0] modes,
    input  logic [ 4:0] layer,
    input  logic [ 4:0] row,
    input  logic [ 3:0] slot,
    input  logic [ 3:0] dir,
    input  logic [ 5:0] merge_layer,
    input  logic [ 5:0] split_layer,
    output logic [ 5:0] layer_modes,
    output logic [13:0] neighbour,
    output logic        far_erased,
    output logic [11:0] vaddr,
    output logic [11:0] far_offset,
    output logic [ 7:0] qubit
);

  `include "mq_defs.vh"

  // The ports above are sized for the lsx build.
  initial begin
    if ((MQ_LAYER_W != 5) || (MQ_ROW_W != 5) || (MQ_SLOT_W != 4) || (MQ_VADDR_W != 12) ||
        (MQ_QADDR_W != 8) || (MQ_NBR_MODES_W != 14))
      $fatal(1, "geometry_tb: port widths do not match D_MAX = %0d, LSX = %0d", D_MAX, LSX);
  end

  always_comb begin
    layer_modes = mq_layer_modes(layer, merge_layer, split_layer);
    neighbour = mq_neighbour_modes(distance, layers, top_open, bottom_open, measured, modes, layer,
                                   row, slot, dir);
    far_erased = mq_far_erased_used(neighbour, dir);
    vaddr = mq_vaddr_stride(measured, layer, row, slot);
    far_offset = mq_far_offset_stride(measured, row[0], dir);
    qubit = mq_data_qubit_role(distance, square, two_patches, graph_type, measured, row, slot, dir);
  end

endmodule
