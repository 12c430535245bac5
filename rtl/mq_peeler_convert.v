// Window address to layer, row and slot for the peeler's start points. The
// layer and the row come from rounded-up reciprocals that are exact for every
// address of the window, with the power of two in each divisor shifted out
// first. It takes one address per cycle and answers two cycles later. In the
// lsx build an M job of two-patch mode has rows of MQ_SLOTS.
module mq_peeler_convert (
    clk,
    rst_n,
    job_measured,
    in_valid,
    in_addr,
    out_valid,
    out_layer,
    out_row,
    out_slot
);

  parameter D_MAX = 17;
  parameter LSX = 0;
  `include "mq_defs.vh"

  // Smallest shift for which the rounded-up reciprocal of f_divisor gives the
  // exact quotient of every value up to f_max
  function integer reciprocal_shift;
    input integer f_divisor;
    input integer f_max;
    integer f_shift;
    integer f_mul;
    integer f_excess;
    begin
      reciprocal_shift = 24;
      for (f_shift = 24; f_shift >= 0; f_shift = f_shift - 1) begin
        f_mul = ((1 << f_shift) + f_divisor - 1) / f_divisor;
        f_excess = f_mul * f_divisor - (1 << f_shift);
        if ((f_max / f_divisor) * f_excess + (f_divisor - 1) * f_mul < (1 << f_shift)) reciprocal_shift = f_shift;
      end
    end
  endfunction

  function integer trailing_zeros;
    input integer f_value;
    integer f_bit;
    begin
      trailing_zeros = 0;
      for (f_bit = 30; f_bit >= 0; f_bit = f_bit - 1) begin
        if (f_value[f_bit]) trailing_zeros = f_bit;
      end
    end
  endfunction

  localparam REM_W = $clog2(MQ_VPL);
  localparam LAYER_TZ = trailing_zeros(MQ_VPL);
  localparam LAYER_DIV = MQ_VPL >> LAYER_TZ;
  localparam LAYER_IN_W = MQ_VADDR_W - LAYER_TZ;
  localparam LAYER_SHIFT = reciprocal_shift(LAYER_DIV, (MQ_VERTS - 1) >> LAYER_TZ);
  localparam LAYER_MUL = ((1 << LAYER_SHIFT) + LAYER_DIV - 1) / LAYER_DIV;
  localparam LAYER_MUL_W = $clog2(LAYER_MUL + 1);
  localparam LAYER_PROD_W = LAYER_IN_W + LAYER_MUL_W;
  localparam ROW_TZ = trailing_zeros(MQ_PATCH_SLOTS);
  localparam ROW_DIV = MQ_PATCH_SLOTS >> ROW_TZ;
  localparam ROW_IN_W = REM_W - ROW_TZ;
  localparam ROW_SHIFT = reciprocal_shift(ROW_DIV, (MQ_VPL - 1) >> ROW_TZ);
  localparam ROW_MUL = ((1 << ROW_SHIFT) + ROW_DIV - 1) / ROW_DIV;
  localparam ROW_MUL_W = $clog2(ROW_MUL + 1);
  localparam ROW_PROD_W = ROW_IN_W + ROW_MUL_W;
  localparam [LAYER_MUL_W-1:0] LAYER_MUL_C = LAYER_MUL[LAYER_MUL_W-1:0];
  localparam [ROW_MUL_W-1:0] ROW_MUL_C = ROW_MUL[ROW_MUL_W-1:0];
  localparam [MQ_VADDR_W-1:0] VPL_C = MQ_VPL[MQ_VADDR_W-1:0];
  localparam [REM_W-1:0] SLOTS_C = MQ_PATCH_SLOTS[REM_W-1:0];

  // rows of an M job, lsx build only
  localparam MEASURED_ROWS = LSX != 0;
  localparam WIDE_TZ = trailing_zeros(MQ_SLOTS);
  localparam WIDE_DIV = MQ_SLOTS >> WIDE_TZ;
  localparam WIDE_IN_W = REM_W - WIDE_TZ;
  localparam WIDE_SHIFT = reciprocal_shift(WIDE_DIV, (MQ_VPL - 1) >> WIDE_TZ);
  localparam WIDE_MUL = ((1 << WIDE_SHIFT) + WIDE_DIV - 1) / WIDE_DIV;
  localparam WIDE_MUL_W = $clog2(WIDE_MUL + 1);
  localparam WIDE_PROD_W = WIDE_IN_W + WIDE_MUL_W;
  localparam [WIDE_MUL_W-1:0] WIDE_MUL_C = WIDE_MUL[WIDE_MUL_W-1:0];
  localparam [REM_W-1:0] WIDE_SLOTS_C = MQ_SLOTS[REM_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire job_measured;
  input wire in_valid;
  input wire [MQ_VADDR_W-1:0] in_addr;
  output wire out_valid;
  output wire [MQ_LAYER_W-1:0] out_layer;
  output wire [MQ_ROW_W-1:0] out_row;
  output wire [MQ_SLOT_W-1:0] out_slot;

  reg [1:0] valid_reg;
  reg [REM_W-1:0] addr_reg;
  reg [MQ_LAYER_W-1:0] layer_reg;
  reg [MQ_ROW_W-1:0] row_reg;
  reg [MQ_SLOT_W-1:0] slot_reg;

  // Only the integer part of each reciprocal product and the low bits of each
  // remainder are used.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [LAYER_PROD_W-1:0] layer_prod_reg;
  wire [LAYER_PROD_W-1:0] layer_prod = {{LAYER_MUL_W{1'b0}}, in_addr[MQ_VADDR_W-1:LAYER_TZ]} *
      {{LAYER_IN_W{1'b0}}, LAYER_MUL_C};
  wire [LAYER_PROD_W-1:0] layer_quotient_full = layer_prod_reg >> LAYER_SHIFT;
  wire [MQ_LAYER_W-1:0] layer_quotient = layer_quotient_full[MQ_LAYER_W-1:0];
  wire [MQ_VADDR_W-1:0] layer_start = {{(MQ_VADDR_W - MQ_LAYER_W) {1'b0}}, layer_quotient} * VPL_C;
  wire [REM_W-1:0] layer_rem = addr_reg - layer_start[REM_W-1:0];
  wire [ROW_PROD_W-1:0] row_prod = {{ROW_MUL_W{1'b0}}, layer_rem[REM_W-1:ROW_TZ]} * {{ROW_IN_W{1'b0}}, ROW_MUL_C};
  wire [ROW_PROD_W-1:0] row_quotient_full = row_prod >> ROW_SHIFT;
  wire [WIDE_PROD_W-1:0] wide_prod = {{WIDE_MUL_W{1'b0}}, layer_rem[REM_W-1:WIDE_TZ]} * {{WIDE_IN_W{1'b0}}, WIDE_MUL_C};
  wire [WIDE_PROD_W-1:0] wide_quotient_full = wide_prod >> WIDE_SHIFT;
  wire wide = MEASURED_ROWS && job_measured;
  wire [MQ_ROW_W-1:0] row_quotient = wide ? wide_quotient_full[MQ_ROW_W-1:0] : row_quotient_full[MQ_ROW_W-1:0];
  wire [REM_W-1:0] row_start = wide ? {{(REM_W - MQ_ROW_W) {1'b0}}, row_quotient} * WIDE_SLOTS_C :
      {{(REM_W - MQ_ROW_W) {1'b0}}, row_quotient} * SLOTS_C;
  wire [MQ_SLOT_W-1:0] slot_rem = layer_rem[MQ_SLOT_W-1:0] - row_start[MQ_SLOT_W-1:0];
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) valid_reg <= 2'b00;
    else valid_reg <= {valid_reg[0], in_valid};
  end

  always @(posedge clk) begin
    layer_prod_reg <= layer_prod;
    addr_reg <= in_addr[REM_W-1:0];
    layer_reg <= layer_quotient;
    row_reg <= row_quotient;
    slot_reg <= slot_rem;
  end

  assign out_valid = valid_reg[1];
  assign out_layer = layer_reg;
  assign out_row   = row_reg;
  assign out_slot  = slot_reg;

endmodule
