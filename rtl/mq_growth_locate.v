// Window address to layer, row and slot, with the mod-3 bank split of each.
// The row comes from a constant row table whose stride is picked by the job's
// role.
module mq_growth_locate (
    measured,
    addr,
    layer,
    layer_quotient,
    layer_remainder,
    row,
    row_quotient,
    row_remainder,
    slot
);

  parameter D_MAX = 17;
  parameter LSX = 0;
  `include "mq_defs.vh"

  input wire measured;
  input wire [MQ_VADDR_W-1:0] addr;
  output reg [MQ_LAYER_W-1:0] layer;
  output reg [MQ_LAYER_W-1:0] layer_quotient;
  output reg [1:0] layer_remainder;
  output reg [MQ_ROW_W-1:0] row;
  output reg [MQ_ROW_W-1:0] row_quotient;
  output reg [1:0] row_remainder;
  output reg [MQ_SLOT_W-1:0] slot;

  localparam ROW_BASE_W = MQ_VADDR_W;

  integer index;
  integer quotient;
  integer remainder;
  // only the low bits of each constant bound are compared
  /* verilator lint_off UNUSEDSIGNAL */
  integer start;
  /* verilator lint_on UNUSEDSIGNAL */

  // the mem build has no measured type
  wire measured_rows = (LSX != 0) && measured;

  localparam TABLE_ROWS = (MQ_ROWS > MQ_PATCH_ROWS) ? MQ_ROWS : MQ_PATCH_ROWS;

  reg [MQ_LAYERS:0] layer_above;
  reg [TABLE_ROWS:0] row_above;
  reg [MQ_VADDR_W-1:0] layer_base;
  reg [ROW_BASE_W-1:0] in_layer;
  reg [ROW_BASE_W-1:0] row_base;

  // Every comparison is against a constant and all of them run in parallel.
  // The one-hot picks then OR constant fields together, so the decode is two
  // compare levels deep and has no priority chain.
  always @(*) begin
    layer_above = {(MQ_LAYERS + 1) {1'b0}};
    for (index = 0; index < MQ_LAYERS; index = index + 1) begin
      start = index * MQ_VPL;
      layer_above[index] = (addr >= start[MQ_VADDR_W-1:0]);
    end

    layer = {MQ_LAYER_W{1'b0}};
    layer_quotient = {MQ_LAYER_W{1'b0}};
    layer_remainder = 2'd0;
    layer_base = {MQ_VADDR_W{1'b0}};
    quotient = 0;
    remainder = 0;
    for (index = 0; index < MQ_LAYERS; index = index + 1) begin
      if (layer_above[index] && !layer_above[index+1]) begin
        layer = layer | index[MQ_LAYER_W-1:0];
        layer_quotient = layer_quotient | quotient[MQ_LAYER_W-1:0];
        layer_remainder = layer_remainder | remainder[1:0];
        start = index * MQ_VPL;
        layer_base = layer_base | start[MQ_VADDR_W-1:0];
      end
      remainder = remainder + 1;
      if (remainder == 3) begin
        remainder = 0;
        quotient  = quotient + 1;
      end
    end

    in_layer = addr - layer_base;

    row = {MQ_ROW_W{1'b0}};
    row_quotient = {MQ_ROW_W{1'b0}};
    row_remainder = 2'd0;
    row_base = {ROW_BASE_W{1'b0}};

    // rows at the stride of the role, d slots for the measured type
    row_above = {(TABLE_ROWS + 1) {1'b0}};
    for (index = 0; index < TABLE_ROWS; index = index + 1) begin
      start = measured_rows ? index * MQ_SLOTS : index * MQ_PATCH_SLOTS;
      if (measured_rows ? (index < MQ_PATCH_ROWS) : (index < MQ_ROWS))
        row_above[index] = (in_layer >= start[ROW_BASE_W-1:0]);
    end
    quotient  = 0;
    remainder = 0;
    for (index = 0; index < TABLE_ROWS; index = index + 1) begin
      if (row_above[index] && !row_above[index+1]) begin
        row = row | index[MQ_ROW_W-1:0];
        row_quotient = row_quotient | quotient[MQ_ROW_W-1:0];
        row_remainder = row_remainder | remainder[1:0];
        start = measured_rows ? index * MQ_SLOTS : index * MQ_PATCH_SLOTS;
        row_base = row_base | start[ROW_BASE_W-1:0];
      end
      remainder = remainder + 1;
      if (remainder == 3) begin
        remainder = 0;
        quotient  = quotient + 1;
      end
    end

    slot = in_layer[MQ_SLOT_W-1:0] - row_base[MQ_SLOT_W-1:0];
  end

endmodule
