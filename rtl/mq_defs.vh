// Shared geometry, encodings and helper functions. Included inside a module
// body after the module's D_MAX parameter.

// Each unit uses only some of these constants, so unused-parameter warnings
// are switched off for this file alone.
/* verilator lint_off UNUSEDPARAM */

// geometry at the build's largest distance
localparam MQ_PATCH_SLOTS = (D_MAX - 1) / 2;
localparam MQ_PATCH_ROWS = D_MAX + 1;
localparam MQ_SLOTS = (LSX != 0) ? D_MAX : MQ_PATCH_SLOTS;
localparam MQ_ROWS = (LSX != 0) ? 2 * D_MAX + 2 : MQ_PATCH_ROWS;
localparam MQ_LAYERS = 2 * D_MAX;
localparam MQ_VPL = (LSX != 0) ? D_MAX * (D_MAX + 1) : MQ_ROWS * MQ_SLOTS;
localparam MQ_VERTS = MQ_LAYERS * MQ_VPL;
localparam MQ_HIST_LAYERS = 3 * D_MAX + 1;
localparam MQ_QUBITS = (LSX != 0) ? 2 * D_MAX * D_MAX + D_MAX : D_MAX * D_MAX;
localparam MQ_ANCILLAS = MQ_QUBITS - 1;

// Two-patch O rows from MQ_PATCH_ROWS on sit in the upper entries of the
// row word MQ_PATCH_ROWS below.
localparam MQ_FOLD_SLOT = (D_MAX + 1) / 2;
localparam MQ_STAB_BEATS = (2 * MQ_ANCILLAS + 63) / 64;
localparam MQ_DATA_BEATS = (MQ_QUBITS + 63) / 64;

// field widths
localparam MQ_D_W = 6;
localparam MQ_ROUND_W = 16;
localparam MQ_ROW_W = $clog2(MQ_ROWS);
localparam MQ_SLOT_W = (MQ_SLOTS > 1) ? $clog2(MQ_SLOTS) : 1;
localparam MQ_PATCH_ROW_W = $clog2(MQ_PATCH_ROWS);
localparam MQ_LAYER_W = $clog2(MQ_LAYERS + 1);
localparam MQ_HLAYER_W = $clog2(MQ_HIST_LAYERS + 1);
localparam MQ_VADDR_W = $clog2(MQ_VERTS);
localparam MQ_QADDR_W = ($clog2(MQ_QUBITS) > MQ_D_W) ? $clog2(MQ_QUBITS) : MQ_D_W;
localparam MQ_DIR_W = 4;
localparam MQ_WEIGHT_W = 4;
localparam MQ_RADIUS_W = 4;
localparam MQ_RADIUS_MAX = 15;
localparam MQ_CYCLE_W = 24;
localparam MQ_SEQ_W = 16;

// graph types and layer classes
localparam MQ_TYPE_X = 1'b0;
localparam MQ_TYPE_Z = 1'b1;
localparam MQ_CLASS_FIRST = 2'd0;
localparam MQ_CLASS_BULK = 2'd1;
localparam MQ_CLASS_FINAL = 2'd2;

// edge directions, in peeling order
localparam MQ_DIR_NW = 4'd0;
localparam MQ_DIR_NE = 4'd1;
localparam MQ_DIR_SW = 4'd2;
localparam MQ_DIR_SE = 4'd3;
localparam MQ_DIR_DN = 4'd4;
localparam MQ_DIR_UP = 4'd5;
localparam MQ_DIR_DNW = 4'd6;
localparam MQ_DIR_DNE = 4'd7;
localparam MQ_DIR_USW = 4'd8;
localparam MQ_DIR_USE = 4'd9;
localparam MQ_DIRS = 10;
localparam MQ_DIR_NONE = 4'd15;

// directions whose far end is in the layer below
localparam [MQ_DIRS-1:0] MQ_DIRS_BELOW = (1 << MQ_DIR_DN) | (1 << MQ_DIR_DNW) | (1 << MQ_DIR_DNE);

// ingress header kinds
localparam MQ_KIND_FIRST = 4'd0;
localparam MQ_KIND_BULK = 4'd1;
localparam MQ_KIND_FINAL = 4'd2;
localparam MQ_KIND_MERGE = 4'd3;
localparam MQ_KIND_SPLIT = 4'd4;
localparam MQ_KIND_ABORT = 4'd5;

// record kinds and header fields
localparam MQ_REC_FRAME = 4'd1;
localparam MQ_REC_LOGICAL = 4'd2;
localparam MQ_REC_ABORT = 4'd3;
localparam MQ_REC_ERROR = 4'd4;
localparam MQ_REC_MERGED = 4'd5;
localparam MQ_HDR_KIND_LSB = 0;
localparam MQ_HDR_TYPE_BIT = 4;
localparam MQ_HDR_ROUND_LSB = 8;
localparam MQ_HDR_CODE_LSB = 24;
localparam MQ_HDR_SEQ_LSB = 32;
localparam MQ_HDR_OUTCOME_BIT = 48;
localparam MQ_HDR_RAW_BIT = 49;
localparam MQ_HDR_CORR_BIT = 50;

// error codes
localparam MQ_ERR_EARLY_TLAST = 8'd1;
localparam MQ_ERR_LATE_TLAST = 8'd2;
localparam MQ_ERR_BAD_KIND = 8'd3;
localparam MQ_ERR_BAD_ROUND = 8'd4;
localparam MQ_ERR_NO_FIRST = 8'd5;
localparam MQ_ERR_WATCHDOG = 8'd6;

// union-find word: free is all zeros
localparam MQ_UF_W = 16;
localparam MQ_UF_CHILD_BIT = 15;
localparam MQ_UF_BOUNDARY_BIT = 14;
localparam MQ_UF_PARITY_BIT = 13;
localparam MQ_UF_SIZE_W = 13;

// payload beats of a round and of a FINAL packet at distance d, one patch and two
function automatic integer mq_stab_beats;
  input integer f_distance;
  begin
    mq_stab_beats = (2 * (f_distance * f_distance - 1) + 63) / 64;
  end
endfunction

function automatic integer mq_data_beats;
  input integer f_distance;
  begin
    mq_data_beats = (f_distance * f_distance + 63) / 64;
  end
endfunction

function automatic integer mq_pair_stab_beats;
  input integer f_distance;
  begin
    mq_pair_stab_beats = (2 * (2 * f_distance * f_distance + f_distance - 1) + 63) / 64;
  end
endfunction

function automatic integer mq_pair_data_beats;
  input integer f_distance;
  begin
    mq_pair_data_beats = (2 * f_distance * f_distance + 63) / 64;
  end
endfunction

// layer step field of a neighbour result
localparam [1:0] MQ_STEP_DOWN = 2'b11;
localparam [1:0] MQ_STEP_SAME = 2'b00;
localparam [1:0] MQ_STEP_UP = 2'b01;

// Growth test of an edge with its effective weight.
function automatic mq_edge_grown;
  input [MQ_RADIUS_W:0] f_growth;
  input [MQ_WEIGHT_W-1:0] f_weight;
  begin
    mq_edge_grown = (f_weight == {MQ_WEIGHT_W{1'b0}}) ? (f_growth != {(MQ_RADIUS_W + 1) {1'b0}})
        : (f_growth >= {1'b0, f_weight});
  end
endfunction

// Direction of the same edge seen from its far end
function automatic [MQ_DIR_W-1:0] mq_reverse_dir;
  input [MQ_DIR_W-1:0] f_dir;
  begin
    case (f_dir)
      MQ_DIR_NW: mq_reverse_dir = MQ_DIR_SE;
      MQ_DIR_NE: mq_reverse_dir = MQ_DIR_SW;
      MQ_DIR_SW: mq_reverse_dir = MQ_DIR_NE;
      MQ_DIR_SE: mq_reverse_dir = MQ_DIR_NW;
      MQ_DIR_DN: mq_reverse_dir = MQ_DIR_UP;
      MQ_DIR_UP: mq_reverse_dir = MQ_DIR_DN;
      MQ_DIR_DNW: mq_reverse_dir = MQ_DIR_USE;
      MQ_DIR_DNE: mq_reverse_dir = MQ_DIR_USW;
      MQ_DIR_USW: mq_reverse_dir = MQ_DIR_DNE;
      MQ_DIR_USE: mq_reverse_dir = MQ_DIR_DNW;
      default: mq_reverse_dir = MQ_DIR_NONE;
    endcase
  end
endfunction

// One-hot mask of a direction, empty for MQ_DIR_NONE
function automatic [MQ_DIRS-1:0] mq_dir_bit;
  input [MQ_DIR_W-1:0] f_dir;
  integer f_index;
  begin
    mq_dir_bit = {MQ_DIRS{1'b0}};
    for (f_index = 0; f_index < MQ_DIRS; f_index = f_index + 1) begin
      mq_dir_bit[f_index] = f_index[MQ_DIR_W-1:0] == f_dir;
    end
  end
endfunction

// Lowest direction set in a mask, MQ_DIR_NONE when empty
function automatic [MQ_DIR_W-1:0] mq_first_dir;
  input [MQ_DIRS-1:0] f_mask;
  integer f_index;
  begin
    mq_first_dir = MQ_DIR_NONE;
    for (f_index = MQ_DIRS - 1; f_index >= 0; f_index = f_index - 1) begin
      if (f_mask[f_index]) mq_first_dir = f_index[MQ_DIR_W-1:0];
    end
  end
endfunction

// Two-patch layer modes
localparam [1:0] MQ_MODE_SPLIT = 2'd0;
localparam [1:0] MQ_MODE_FIRST_MERGED = 2'd1;
localparam [1:0] MQ_MODE_MERGED = 2'd2;
localparam [1:0] MQ_MODE_FIRST_SPLIT = 2'd3;
localparam MQ_MODES_W = 6;
localparam MQ_MLAYER_W = MQ_LAYER_W + 1;

// Mode of one layer from the signed merge and split layers of the job
function automatic [1:0] mq_layer_mode;
  input signed [MQ_MLAYER_W:0] f_at;
  input signed [MQ_MLAYER_W:0] f_merge;
  input signed [MQ_MLAYER_W:0] f_split;
  begin
    if (f_at == f_merge) mq_layer_mode = MQ_MODE_FIRST_MERGED;
    else if (f_at == f_split) mq_layer_mode = MQ_MODE_FIRST_SPLIT;
    else if ((f_at > f_merge) && (f_at < f_split)) mq_layer_mode = MQ_MODE_MERGED;
    else mq_layer_mode = MQ_MODE_SPLIT;
  end
endfunction

// Modes of layers l - 1, l and l + 1, in bits 1:0, 3:2 and 5:4
function automatic [MQ_MODES_W-1:0] mq_layer_modes;
  input [MQ_LAYER_W-1:0] f_layer;
  input [MQ_MLAYER_W-1:0] f_merge_layer;
  input [MQ_MLAYER_W-1:0] f_split_layer;
  reg signed [MQ_MLAYER_W:0] f_merge;
  reg signed [MQ_MLAYER_W:0] f_split;
  reg signed [MQ_MLAYER_W:0] f_self;
  reg signed [MQ_MLAYER_W:0] f_one;
  begin
    f_one = {{MQ_MLAYER_W{1'b0}}, 1'b1};
    f_merge = {f_merge_layer[MQ_MLAYER_W-1], f_merge_layer};
    f_split = {f_split_layer[MQ_MLAYER_W-1], f_split_layer};
    f_self = {2'b00, f_layer};
    mq_layer_modes = {
      mq_layer_mode(f_self + f_one, f_merge, f_split),
      mq_layer_mode(f_self, f_merge, f_split),
      mq_layer_mode(f_self - f_one, f_merge, f_split)
    };
  end
endfunction

function automatic mq_mode_merged;
  input [1:0] f_mode;
  begin
    mq_mode_merged = (f_mode == MQ_MODE_FIRST_MERGED) || (f_mode == MQ_MODE_MERGED);
  end
endfunction

// A seam M detector exists only in merged layers
function automatic mq_seam_present;
  input f_measured;
  input [MQ_D_W-1:0] f_seam;
  input [1:0] f_mode;
  input [MQ_SLOT_W-1:0] f_slot;
  begin
    mq_seam_present = !f_measured || ({{(MQ_D_W - MQ_SLOT_W) {1'b0}}, f_slot} != f_seam) ||
        mq_mode_merged(f_mode);
  end
endfunction

// and has no event in the first merged layer
function automatic mq_seam_eventless;
  input f_measured;
  input [MQ_D_W-1:0] f_seam;
  input [1:0] f_mode;
  input [MQ_SLOT_W-1:0] f_slot;
  begin
    mq_seam_eventless = f_measured && ({{(MQ_D_W - MQ_SLOT_W) {1'b0}}, f_slot} == f_seam) &&
        (f_mode == MQ_MODE_FIRST_MERGED);
  end
endfunction

// Neighbour of (row, slot) in direction dir on the graph of the job's role,
// with the layer modes of l - 1, l and l + 1. The M graph (measured) has d
// slots with the seam at (d - 1) / 2 and the strip at column d of its frame.
// Every other graph has (d - 1) / 2 slots and its strip at data row d, which
// is never live while every mode is SPLIT, so one patch needs no flag of its
// own. Result fields: {exists, boundary, merge, layer step, far row, far
// slot}. A merge-boundary edge is a boundary edge with merge set, and its far
// end is the eventless detector it replaces.
localparam MQ_NBR_MODES_W = 3 + 2 + MQ_ROW_W + MQ_SLOT_W;

function automatic [MQ_NBR_MODES_W-1:0] mq_neighbour_modes;
  input [MQ_D_W-1:0] f_distance;
  input [MQ_LAYER_W-1:0] f_layers;
  input f_top_open;
  input f_bottom_open;
  input f_measured;
  input [MQ_MODES_W-1:0] f_modes;
  input [MQ_LAYER_W-1:0] f_layer;
  input [MQ_ROW_W-1:0] f_row;
  input [MQ_SLOT_W-1:0] f_slot;
  input [MQ_DIR_W-1:0] f_dir;
  reg [1:0] f_below;
  reg [1:0] f_here;
  reg [1:0] f_above;
  reg f_north;
  reg f_west;
  reg f_down;
  reg f_top;
  reg f_first;
  reg [1:0] f_step;
  reg [MQ_D_W:0] f_d;
  reg [MQ_D_W:0] f_u;
  reg [MQ_D_W:0] f_v;
  reg [MQ_D_W:0] f_a;
  reg [MQ_D_W:0] f_b;
  reg [MQ_D_W:0] f_far_v;
  reg [MQ_D_W:0] f_column_limit;
  reg [MQ_D_W-1:0] f_seam;
  reg f_qubit;
  reg f_strip;
  reg f_inside;
  reg f_self_live;
  reg f_strip_live;
  reg [1:0] f_lower;
  reg f_exists;
  reg f_boundary;
  reg f_merge;
  reg [MQ_ROW_W-1:0] f_far_row;
  reg [MQ_SLOT_W-1:0] f_far_slot;
  begin
    f_below = f_modes[1:0];
    f_here = f_modes[3:2];
    f_above = f_modes[5:4];
    f_top = (f_layer == f_layers - 1'b1);
    f_first = (f_layer == {{(MQ_LAYER_W - 1) {1'b0}}, 1'b1});
    f_north = (f_dir == MQ_DIR_NW) || (f_dir == MQ_DIR_NE) || (f_dir == MQ_DIR_DNW) || (f_dir == MQ_DIR_DNE);
    f_west = (f_dir == MQ_DIR_NW) || (f_dir == MQ_DIR_SW) || (f_dir == MQ_DIR_DNW) || (f_dir == MQ_DIR_USW);
    f_down = (f_dir == MQ_DIR_DNW) || (f_dir == MQ_DIR_DNE);
    case (f_dir)
      MQ_DIR_DN, MQ_DIR_DNW, MQ_DIR_DNE: f_step = MQ_STEP_DOWN;
      MQ_DIR_UP, MQ_DIR_USW, MQ_DIR_USE: f_step = MQ_STEP_UP;
      default: f_step = MQ_STEP_SAME;
    endcase

    // data qubit (a, b) of the space edge and its far column
    f_d = {1'b0, f_distance};
    f_u = {{(MQ_D_W + 1 - MQ_ROW_W) {1'b0}}, f_row};
    f_v = {{(MQ_D_W - MQ_SLOT_W) {1'b0}}, f_slot, 1'b0} + (f_row[0] ? 7'd1 : 7'd2);
    f_a = f_north ? f_u - 1'b1 : f_u;
    f_b = f_west ? f_v - 1'b1 : f_v;
    f_far_v = f_west ? f_v - 1'b1 : f_v + 1'b1;
    f_column_limit = f_measured ? {f_distance, 1'b0} : f_d - 1'b1;
    f_seam = (f_distance - 1'b1) >> 1;
    if (f_measured) f_qubit = (f_b < {f_distance, 1'b1}) && (f_a < f_d);
    else f_qubit = (f_b < f_d) && (f_a < {f_distance, 1'b1});
    if (f_north && (f_row == {MQ_ROW_W{1'b0}})) f_qubit = 1'b0;
    f_strip = f_measured ? (f_b == f_d) : (f_a == f_d);
    f_inside = (f_far_v != {(MQ_D_W + 1) {1'b0}}) && (f_far_v <= f_column_limit);

    // far row and slot of the space edge, slots shift between row parities
    f_far_row = f_north ? f_row - 1'b1 : f_row + 1'b1;
    if (f_row[0]) f_far_slot = f_west ? f_slot - 1'b1 : f_slot;
    else f_far_slot = f_west ? f_slot : f_slot + 1'b1;

    f_exists = 1'b0;
    f_boundary = 1'b0;
    f_merge = 1'b0;
    f_lower = f_down ? f_below : f_here;
    f_self_live = mq_seam_present(f_measured, f_seam, f_here, f_slot) &&
        !mq_seam_eventless(f_measured, f_seam, f_here, f_slot);
    if (!f_self_live) begin
      f_exists = 1'b0;
    end else if ((f_dir == MQ_DIR_DN) || (f_dir == MQ_DIR_UP)) begin
      f_far_row  = f_row;
      f_far_slot = f_slot;
      if (f_dir == MQ_DIR_DN) begin
        if (f_layer != {MQ_LAYER_W{1'b0}}) begin
          f_exists = 1'b1;
          if (f_first && f_bottom_open) begin
            f_boundary = 1'b1;
          end else if (mq_seam_eventless(f_measured, f_seam, f_below, f_slot)) begin
            f_boundary = 1'b1;
            f_merge = 1'b1;
          end
        end
      end else if (!f_top) begin
        f_exists = !((f_layer == {MQ_LAYER_W{1'b0}}) && f_bottom_open);
        f_boundary = !mq_seam_present(f_measured, f_seam, f_above, f_slot);
      end else begin
        f_exists = f_top_open;
        f_boundary = f_top_open;
      end
    end else if (f_step == MQ_STEP_SAME) begin
      // O strip qubits are read out in the first split layer
      f_strip_live = !f_strip || mq_mode_merged(f_here) || (!f_measured && (f_here == MQ_MODE_FIRST_SPLIT));
      if (f_qubit && f_strip_live) begin
        f_exists = 1'b1;
        if (!f_inside || !mq_seam_present(f_measured, f_seam, f_here, f_far_slot)) begin
          f_boundary = 1'b1;
        end else if (mq_seam_eventless(f_measured, f_seam, f_here, f_far_slot)) begin
          f_boundary = 1'b1;
          f_merge = 1'b1;
        end
      end
    end else if (f_dir < MQ_DIRS) begin
      f_exists = f_qubit && f_inside && (!f_strip || mq_mode_merged(f_lower)) &&
          mq_seam_present(f_measured, f_seam, f_lower, f_slot) &&
          mq_seam_present(f_measured, f_seam, f_lower, f_far_slot);
      if (f_down ? (f_layer == {MQ_LAYER_W{1'b0}}) : f_top) f_exists = 1'b0;
      if (!f_down && (f_layer == {MQ_LAYER_W{1'b0}}) && f_bottom_open) f_exists = 1'b0;
      if (f_exists) begin
        // a seam plaquette that ends at the split has no detector above
        if (!f_down && !mq_seam_present(f_measured, f_seam, f_above, f_far_slot)) begin
          f_boundary = 1'b1;
        end else if (f_down && f_first && f_bottom_open) begin
          f_boundary = 1'b1;
        end else if (f_down && mq_seam_eventless(f_measured, f_seam, f_below, f_far_slot)) begin
          f_boundary = 1'b1;
          f_merge = 1'b1;
        end
      end
    end
    mq_neighbour_modes = {f_exists, f_boundary, f_merge, f_step, f_far_row, f_far_slot};
  end
endfunction

// The far erased bit sets the weight of a boundary edge that replaces a
// detector, a merge-boundary edge in any direction or a bottom-boundary edge.
function automatic mq_far_erased_used;
  input [MQ_NBR_MODES_W-1:0] f_neighbour;
  input [MQ_DIR_W-1:0] f_dir;
  reg [MQ_DIRS-1:0] f_below;
  begin
    f_below = MQ_DIRS_BELOW & mq_dir_bit(f_dir);
    mq_far_erased_used = f_neighbour[MQ_NBR_MODES_W-1] && f_neighbour[MQ_NBR_MODES_W-2] &&
        (f_neighbour[MQ_NBR_MODES_W-3] || (|f_below));
  end
endfunction

// Window address with the row stride of the job's role
function automatic [MQ_VADDR_W-1:0] mq_vaddr_stride;
  input f_measured;
  input [MQ_LAYER_W-1:0] f_layer;
  input [MQ_ROW_W-1:0] f_row;
  input [MQ_SLOT_W-1:0] f_slot;
  // the upper bits of the sum are zero at every legal address
  /* verilator lint_off UNUSEDSIGNAL */
  reg [31:0] f_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  begin
    f_sum = {{(32 - MQ_LAYER_W) {1'b0}}, f_layer} * MQ_VPL + {{(32 - MQ_SLOT_W) {1'b0}}, f_slot};
    if (f_measured) f_sum = f_sum + {{(32 - MQ_ROW_W) {1'b0}}, f_row} * MQ_SLOTS;
    else f_sum = f_sum + {{(32 - MQ_ROW_W) {1'b0}}, f_row} * MQ_PATCH_SLOTS;
    mq_vaddr_stride = f_sum[MQ_VADDR_W-1:0];
  end
endfunction

// Window address step to the far end with the row stride of the job's role
function automatic [MQ_VADDR_W-1:0] mq_far_offset_stride;
  input f_measured;
  input f_odd;
  input [MQ_DIR_W-1:0] f_dir;
  reg [MQ_VADDR_W-1:0] f_stride;
  reg [MQ_VADDR_W-1:0] f_north_west;
  reg [MQ_VADDR_W-1:0] f_north_east;
  reg [MQ_VADDR_W-1:0] f_south_west;
  reg [MQ_VADDR_W-1:0] f_south_east;
  reg [MQ_VADDR_W-1:0] f_layer;
  begin
    f_layer = MQ_VPL[MQ_VADDR_W-1:0];
    f_stride = f_measured ? MQ_SLOTS[MQ_VADDR_W-1:0] : MQ_PATCH_SLOTS[MQ_VADDR_W-1:0];
    f_north_west = f_odd ? f_stride + 1'b1 : f_stride;
    f_north_east = f_odd ? f_stride : f_stride - 1'b1;
    f_south_west = f_odd ? f_stride - 1'b1 : f_stride;
    f_south_east = f_odd ? f_stride : f_stride + 1'b1;
    case (f_dir)
      MQ_DIR_NW: mq_far_offset_stride = -f_north_west;
      MQ_DIR_NE: mq_far_offset_stride = -f_north_east;
      MQ_DIR_SW: mq_far_offset_stride = f_south_west;
      MQ_DIR_SE: mq_far_offset_stride = f_south_east;
      MQ_DIR_DN: mq_far_offset_stride = -f_layer;
      MQ_DIR_UP: mq_far_offset_stride = f_layer;
      MQ_DIR_DNW: mq_far_offset_stride = -f_layer - f_north_west;
      MQ_DIR_DNE: mq_far_offset_stride = -f_layer - f_north_east;
      MQ_DIR_USW: mq_far_offset_stride = f_layer + f_south_west;
      default: mq_far_offset_stride = f_layer + f_south_east;
    endcase
  end
endfunction

// FRAME bit of the data qubit under a space or diagonal direction. The local
// (a, b) goes to the global (r, c) of the role's frame, which is turned for
// Z in one patch and for O in two, and then to A, B or the strip. The
// caller gives d^2.
function automatic [MQ_QADDR_W-1:0] mq_data_qubit_role;
  input [MQ_D_W-1:0] f_distance;
  input [MQ_QADDR_W-1:0] f_square;
  input f_two_patches;
  input f_type;
  input f_measured;
  input [MQ_ROW_W-1:0] f_row;
  input [MQ_SLOT_W-1:0] f_slot;
  input [MQ_DIR_W-1:0] f_dir;
  reg f_north;
  reg f_west;
  reg f_turned;
  reg [MQ_D_W:0] f_v;
  reg [MQ_D_W:0] f_a;
  reg [MQ_D_W:0] f_b;
  reg [MQ_D_W:0] f_d;
  reg [MQ_QADDR_W-1:0] f_r;
  reg [MQ_QADDR_W-1:0] f_c;
  reg [MQ_QADDR_W-1:0] f_wide_d;
  reg [MQ_QADDR_W-1:0] f_row_base;
  // the upper bits are zero at every legal position, and they keep the
  // padding positive where MQ_QADDR_W equals MQ_D_W (D_MAX = 3)
  /* verilator lint_off UNUSEDSIGNAL */
  reg [MQ_QADDR_W+MQ_D_W:0] f_r_wide;
  reg [MQ_QADDR_W+MQ_D_W:0] f_c_wide;
  /* verilator lint_on UNUSEDSIGNAL */
  begin
    f_north = (f_dir == MQ_DIR_NW) || (f_dir == MQ_DIR_NE) || (f_dir == MQ_DIR_DNW) || (f_dir == MQ_DIR_DNE);
    f_west = (f_dir == MQ_DIR_NW) || (f_dir == MQ_DIR_SW) || (f_dir == MQ_DIR_DNW) || (f_dir == MQ_DIR_USW);
    f_turned = f_two_patches ? !f_measured : (f_type == MQ_TYPE_Z);
    f_d = {1'b0, f_distance};
    f_v = {{(MQ_D_W - MQ_SLOT_W) {1'b0}}, f_slot, 1'b0} + (f_row[0] ? 7'd1 : 7'd2);
    f_a = {{(MQ_D_W + 1 - MQ_ROW_W) {1'b0}}, f_row} - (f_north ? 7'd1 : 7'd0);
    f_b = f_v - (f_west ? 7'd1 : 7'd0);
    f_wide_d = {{(MQ_QADDR_W - MQ_D_W) {1'b0}}, f_distance};
    if (f_turned) begin
      f_r_wide = {{MQ_QADDR_W{1'b0}}, f_d - 1'b1 - f_b};
      f_c_wide = {{MQ_QADDR_W{1'b0}}, f_a};
    end else begin
      f_r_wide = {{MQ_QADDR_W{1'b0}}, f_a};
      f_c_wide = {{MQ_QADDR_W{1'b0}}, f_b};
    end
    f_r = f_r_wide[MQ_QADDR_W-1:0];
    f_c = f_c_wide[MQ_QADDR_W-1:0];
    f_row_base = f_r * f_wide_d;
    // One patch has no column at or past d, so it takes the first form alone.
    if (!f_two_patches || (f_c < f_wide_d)) mq_data_qubit_role = f_row_base + f_c;
    else if (f_c > f_wide_d) mq_data_qubit_role = f_square + f_row_base + f_c - f_wide_d - 1'b1;
    else mq_data_qubit_role = {f_square[MQ_QADDR_W-2:0], 1'b0} + f_r;
  end
endfunction

/* verilator lint_on UNUSEDPARAM */
