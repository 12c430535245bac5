// Detector geometry of the peeler. A window address is turned into layer, row
// and slot in two cycles by reciprocal multiplication, or coordinates that
// are already known are loaded in one, and the result is held for a
// prefetched detector that waits for its turn. The neighbour table holds the
// detector's own coordinates and address and gives, two cycles after its
// start, the existence and boundary flag of every direction. It has two
// register sets, so the search can fill the next detector's table while the
// current one is still in use and swap the two when it moves on. Far ends are
// not kept. The step output derives the coordinates of one of them at a time
// from the selected set. In the lsx build an M job of two-patch mode has rows
// of MQ_SLOTS, so its row comes from a second reciprocal, and the table takes
// the layer modes of the job.
module mq_peeler_locate (
    clk,
    rst_n,
    cfg_distance,
    job_layers,
    job_top_open,
    job_bottom_open,
    job_measured,
    job_merge_layer,
    job_split_layer,
    conv_start,
    conv_addr,
    conv_load,
    conv_load_layer,
    conv_load_row,
    conv_load_slot,
    conv_done,
    conv_layer,
    conv_row,
    conv_slot,
    nt_start,
    nt_ahead,
    nt_swap,
    nt_layer_next,
    nt_row_next,
    nt_slot_next,
    nt_done,
    nt_layer,
    nt_row,
    nt_slot,
    nt_exists,
    nt_boundary,
    nt_erased_used,
    nt_addr,
    step_dir,
    step_layer,
    step_row,
    step_slot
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

  // Address to coordinates. The power of two in each divisor is shifted out
  // first, which keeps the reciprocal products short.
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
  input wire [MQ_D_W-1:0] cfg_distance;
  input wire [MQ_LAYER_W-1:0] job_layers;
  input wire job_top_open;
  input wire job_bottom_open;
  input wire job_measured;
  input wire [MQ_MLAYER_W-1:0] job_merge_layer;
  input wire [MQ_MLAYER_W-1:0] job_split_layer;

  input wire conv_start;
  input wire [MQ_VADDR_W-1:0] conv_addr;
  input wire conv_load;
  input wire [MQ_LAYER_W-1:0] conv_load_layer;
  input wire [MQ_ROW_W-1:0] conv_load_row;
  input wire [MQ_SLOT_W-1:0] conv_load_slot;
  output wire conv_done;
  output wire [MQ_LAYER_W-1:0] conv_layer;
  output wire [MQ_ROW_W-1:0] conv_row;
  output wire [MQ_SLOT_W-1:0] conv_slot;

  input wire nt_start;
  input wire nt_ahead;
  input wire nt_swap;
  input wire [MQ_LAYER_W-1:0] nt_layer_next;
  input wire [MQ_ROW_W-1:0] nt_row_next;
  input wire [MQ_SLOT_W-1:0] nt_slot_next;
  output wire nt_done;
  output wire [MQ_LAYER_W-1:0] nt_layer;
  output wire [MQ_ROW_W-1:0] nt_row;
  output wire [MQ_SLOT_W-1:0] nt_slot;
  output wire [MQ_DIRS-1:0] nt_exists;
  output wire [MQ_DIRS-1:0] nt_boundary;
  output wire [MQ_DIRS-1:0] nt_erased_used;
  output wire [MQ_VADDR_W-1:0] nt_addr;

  input wire [MQ_DIR_W-1:0] step_dir;
  output wire [MQ_LAYER_W-1:0] step_layer;
  output wire [MQ_ROW_W-1:0] step_row;
  output wire [MQ_SLOT_W-1:0] step_slot;

  genvar direction;

  // Address to coordinates
  reg [1:0] conv_valid_reg;
  reg [REM_W-1:0] conv_addr_reg;
  reg [MQ_LAYER_W-1:0] conv_layer_reg;
  reg [MQ_ROW_W-1:0] conv_row_reg;
  reg [MQ_SLOT_W-1:0] conv_slot_reg;
  // Only the integer part of each reciprocal product and the low bits of each
  // remainder are used.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [LAYER_PROD_W-1:0] conv_layer_prod_reg;
  wire [LAYER_PROD_W-1:0] layer_prod = {{LAYER_MUL_W{1'b0}}, conv_addr[MQ_VADDR_W-1:LAYER_TZ]} *
      {{LAYER_IN_W{1'b0}}, LAYER_MUL_C};
  wire [LAYER_PROD_W-1:0] layer_quotient_full = conv_layer_prod_reg >> LAYER_SHIFT;
  wire [MQ_LAYER_W-1:0] layer_quotient = layer_quotient_full[MQ_LAYER_W-1:0];
  wire [MQ_VADDR_W-1:0] layer_start = {{(MQ_VADDR_W - MQ_LAYER_W) {1'b0}}, layer_quotient} * VPL_C;
  wire [REM_W-1:0] layer_rem = conv_addr_reg - layer_start[REM_W-1:0];
  wire [ROW_PROD_W-1:0] row_prod = {{ROW_MUL_W{1'b0}}, layer_rem[REM_W-1:ROW_TZ]} * {{ROW_IN_W{1'b0}}, ROW_MUL_C};
  wire [ROW_PROD_W-1:0] row_quotient_full = row_prod >> ROW_SHIFT;
  wire [WIDE_PROD_W-1:0] wide_prod = {{WIDE_MUL_W{1'b0}}, layer_rem[REM_W-1:WIDE_TZ]} * {{WIDE_IN_W{1'b0}}, WIDE_MUL_C};
  wire [WIDE_PROD_W-1:0] wide_quotient_full = wide_prod >> WIDE_SHIFT;
  wire conv_wide = MEASURED_ROWS && job_measured;
  wire [MQ_ROW_W-1:0] row_quotient = conv_wide ? wide_quotient_full[MQ_ROW_W-1:0] : row_quotient_full[MQ_ROW_W-1:0];
  wire [REM_W-1:0] row_start = conv_wide ? {{(REM_W - MQ_ROW_W) {1'b0}}, row_quotient} * WIDE_SLOTS_C :
      {{(REM_W - MQ_ROW_W) {1'b0}}, row_quotient} * SLOTS_C;
  wire [MQ_SLOT_W-1:0] slot_rem = layer_rem[MQ_SLOT_W-1:0] - row_start[MQ_SLOT_W-1:0];
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) conv_valid_reg <= 2'b00;
    else conv_valid_reg <= {conv_valid_reg[0] || conv_load, conv_start};
  end

  always @(posedge clk) begin
    if (conv_start) begin
      conv_layer_prod_reg <= layer_prod;
      conv_addr_reg <= conv_addr[REM_W-1:0];
    end
    if (conv_valid_reg[0]) begin
      conv_layer_reg <= layer_quotient;
      conv_row_reg <= row_quotient;
      conv_slot_reg <= slot_rem;
    end
    if (conv_load) begin
      conv_layer_reg <= conv_load_layer;
      conv_row_reg <= conv_load_row;
      conv_slot_reg <= conv_load_slot;
    end
  end

  assign conv_done = conv_valid_reg[1];
  assign conv_layer = conv_layer_reg;
  assign conv_row = conv_row_reg;
  assign conv_slot = conv_slot_reg;

  // Neighbour table, two sets. The outputs show the selected set, and a start
  // ahead fills the other one.
  reg nt_select_reg;
  reg nt_target_reg;
  reg [MQ_LAYER_W-1:0] nt_layer_reg[0:1];
  reg [MQ_ROW_W-1:0] nt_row_reg[0:1];
  reg [MQ_SLOT_W-1:0] nt_slot_reg[0:1];
  reg [MQ_VADDR_W-1:0] nt_addr_reg[0:1];
  reg [1:0] nt_stage_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      nt_stage_reg <= 2'd0;
      nt_select_reg <= 1'b0;
      nt_target_reg <= 1'b0;
    end else begin
      if (nt_start || nt_ahead) nt_stage_reg <= 2'd2;
      else if (nt_stage_reg != 2'd0) nt_stage_reg <= nt_stage_reg - 1'b1;

      if (nt_start) nt_target_reg <= nt_select_reg;
      if (nt_ahead) nt_target_reg <= !nt_select_reg;
      if (nt_swap) nt_select_reg <= !nt_select_reg;
    end
  end

  wire nt_start_set = nt_ahead ? !nt_select_reg : nt_select_reg;

  always @(posedge clk) begin
    if (nt_start || nt_ahead) begin
      nt_layer_reg[nt_start_set] <= nt_layer_next;
      nt_row_reg[nt_start_set] <= nt_row_next;
      nt_slot_reg[nt_start_set] <= nt_slot_next;
      nt_addr_reg[nt_start_set] <= mq_vaddr_stride(conv_wide, nt_layer_next, nt_row_next, nt_slot_next);
    end
  end

  wire [MQ_LAYER_W-1:0] fill_layer = nt_layer_reg[nt_target_reg];
  wire [MQ_ROW_W-1:0] fill_row = nt_row_reg[nt_target_reg];
  wire [MQ_SLOT_W-1:0] fill_slot = nt_slot_reg[nt_target_reg];

  function [MQ_LAYER_W-1:0] far_layer_of;
    input [MQ_LAYER_W-1:0] f_layer;
    input [1:0] f_step;
    begin
      if (f_step == MQ_STEP_DOWN) far_layer_of = f_layer - 1'b1;
      else if (f_step == MQ_STEP_UP) far_layer_of = f_layer + 1'b1;
      else far_layer_of = f_layer;
    end
  endfunction

  // Modes of the fill layer and its two neighbours
  wire [MQ_MODES_W-1:0] fill_modes = mq_layer_modes(fill_layer, job_merge_layer, job_split_layer);

  generate
    for (direction = 0; direction < MQ_DIRS; direction = direction + 1) begin : g_nt
      localparam [MQ_DIR_W-1:0] DIR = direction;
      reg exists_reg[0:1];
      reg boundary_reg[0:1];
      wire fill_exists;
      wire fill_boundary;

      if (LSX != 0) begin : g_modes
        reg erased_used_reg[0:1];
        // only the flags are kept
        /* verilator lint_off UNUSEDSIGNAL */
        wire [MQ_NBR_MODES_W-1:0] info = mq_neighbour_modes(
            cfg_distance,
            job_layers,
            job_top_open,
            job_bottom_open,
            job_measured,
            fill_modes,
            fill_layer,
            fill_row,
            fill_slot,
            DIR
        );
        /* verilator lint_on UNUSEDSIGNAL */

        // The far erased bit counts on an edge between two detectors and on a
        // boundary edge that replaces one.
        always @(posedge clk) begin
          if (nt_stage_reg == 2'd2) begin
            erased_used_reg[nt_target_reg] <= !info[MQ_NBR_MODES_W-2] || mq_far_erased_used(info, DIR);
          end
        end

        assign fill_exists = info[MQ_NBR_MODES_W-1];
        assign fill_boundary = info[MQ_NBR_MODES_W-2];
        assign nt_erased_used[direction] = erased_used_reg[nt_select_reg];
      end else begin : g_one_patch
        // only the flags are kept
        /* verilator lint_off UNUSEDSIGNAL */
        wire [MQ_NBR_W-1:0] info = mq_neighbour(
            cfg_distance, job_layers, job_top_open, job_bottom_open, fill_layer, fill_row, fill_slot, DIR
        );
        /* verilator lint_on UNUSEDSIGNAL */

        assign fill_exists = info[MQ_NBR_W-1];
        assign fill_boundary = info[MQ_NBR_W-2];
        assign nt_erased_used[direction] = 1'b1;
      end

      always @(posedge clk) begin
        if (nt_stage_reg == 2'd2) begin
          exists_reg[nt_target_reg] <= fill_exists;
          boundary_reg[nt_target_reg] <= fill_boundary;
        end
      end

      assign nt_exists[direction] = exists_reg[nt_select_reg];
      assign nt_boundary[direction] = boundary_reg[nt_select_reg];
    end
  endgenerate

  assign nt_done = (nt_stage_reg == 2'd1);
  assign nt_layer = nt_layer_reg[nt_select_reg];
  assign nt_row = nt_row_reg[nt_select_reg];
  assign nt_slot = nt_slot_reg[nt_select_reg];
  assign nt_addr = nt_addr_reg[nt_select_reg];

  // Far end of one direction of the selected set
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MQ_NBR_W-1:0] step_info = mq_neighbour(
      cfg_distance, job_layers, job_top_open, job_bottom_open, nt_layer, nt_row, nt_slot, step_dir
  );
  /* verilator lint_on UNUSEDSIGNAL */

  // The mem build has no layer modes.
  generate
    if (LSX == 0) begin : g_no_modes
      wire unused_modes = ^{fill_modes, job_measured};
    end
  endgenerate

  assign step_layer = far_layer_of(nt_layer, step_info[MQ_ROW_W+MQ_SLOT_W+:2]);
  assign step_row = step_info[MQ_SLOT_W+:MQ_ROW_W];
  assign step_slot = step_info[0+:MQ_SLOT_W];

endmodule
