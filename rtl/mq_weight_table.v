// Edge weight table. Each detector has one word per class with the six weights
// it owns (NW, NE, DN, DNW, DNE, SB) for both types, and the words sit in twelve
// banks by class, row parity and slot parity. A lane read fetches its own word
// and its two south neighbours in the class of its layer and the class above,
// which always fall in different banks, and picks each of the ten weights from
// one field. An APB write replaces its field through the write mask. In
// two-patch mode each half of a word follows its type's role, and O rows from
// MQ_PATCH_ROWS on are folded into the upper slots of the rows below.
module mq_weight_table (
    clk,
    rst_n,
    cfg_two_patches,
    cfg_merge_xx,
    cfg_distance,
    wrd_valid,
    wrd_type,
    wrd_row,
    wrd_slot,
    wrd_class,
    wrd_class_up,
    wrd_rvalid,
    wrd_weights,
    wt_req_valid,
    wt_req_ready,
    wt_req_write,
    wt_req_addr,
    wt_req_data,
    wt_rsp_valid,
    wt_rsp_data,
    wt_init_busy,
    wt_gap
);

  parameter D_MAX = 17;
  parameter LSX = 0;
  `include "mq_defs.vh"

  // word layout
  localparam [2:0] FIELD_NW = 3'd0;
  localparam [2:0] FIELD_NE = 3'd1;
  localparam [2:0] FIELD_DN = 3'd2;
  localparam [2:0] FIELD_DNW = 3'd3;
  localparam [2:0] FIELD_DNE = 3'd4;
  localparam [2:0] FIELD_SB = 3'd5;
  localparam FIELDS = 6;
  localparam FIELD_W = 3;
  localparam [FIELD_W:0] FIELDS_WIDE = FIELDS;
  localparam HALF_W = FIELDS * MQ_WEIGHT_W;
  localparam WORD_W = 2 * HALF_W;

  // Banks are {class, row parity, slot parity}. Indices 12 to 15 are padding.
  localparam BANKS = 12;
  localparam BANK_W = 4;
  localparam BANK_SPAN = 16;
  localparam HALF_ROWS = (MQ_PATCH_ROWS + 1) / 2;
  localparam EVEN_SLOTS = (MQ_SLOTS + 1) / 2;
  localparam ODD_SLOTS = MQ_SLOTS / 2;
  localparam DEPTH_MAX = HALF_ROWS * EVEN_SLOTS;
  localparam ADDR_W = $clog2(DEPTH_MAX);
  localparam [ADDR_W-1:0] HALF_ROWS_WIDE = HALF_ROWS[ADDR_W-1:0];
  localparam [ADDR_W-1:0] LAST_WORD = DEPTH_MAX[ADDR_W-1:0] - 1'b1;
  localparam [MQ_ROW_W:0] ROWS = MQ_ROWS[MQ_ROW_W:0];
  localparam [MQ_SLOT_W:0] SLOTS = MQ_SLOTS[MQ_SLOT_W:0];

  // folded O rows, lsx build only
  localparam FOLD = LSX != 0;
  localparam [MQ_ROW_W:0] FOLD_ROW = MQ_PATCH_ROWS[MQ_ROW_W:0];
  localparam [MQ_ROW_W-1:0] FOLD_ROW_HALF = MQ_PATCH_ROWS[MQ_ROW_W:1];
  localparam [MQ_SLOT_W:0] FOLD_SLOT = MQ_FOLD_SLOT[MQ_SLOT_W:0];
  localparam [MQ_SLOT_W-1:0] FOLD_SLOT_HALF = MQ_FOLD_SLOT[MQ_SLOT_W:1];

  // WEIGHT_ADDR fields
  localparam WT_ADDR_W = 15;
  localparam WT_INDEX_W = 5;
  localparam WT_LOW_LSB = 0;
  localparam WT_HIGH_LSB = 5;
  localparam WT_KIND_LSB = 10;
  localparam WT_CLASS_LSB = 12;
  localparam WT_TYPE_BIT = 14;
  localparam [1:0] KIND_SPACE = 2'd0;
  localparam [1:0] KIND_TIME = 2'd1;

  // APB access states
  localparam ACCESS_W = 3;
  localparam [ACCESS_W-1:0] ACCESS_IDLE = 3'd0;
  localparam [ACCESS_W-1:0] ACCESS_DECODE = 3'd1;
  localparam [ACCESS_W-1:0] ACCESS_ISSUE = 3'd2;
  localparam [ACCESS_W-1:0] ACCESS_READ = 3'd3;
  localparam [ACCESS_W-1:0] ACCESS_MODIFY = 3'd4;

  // Weight 2 everywhere grows every edge by half edges
  localparam [MQ_WEIGHT_W-1:0] WEIGHT_RESET = 2;
  localparam [WORD_W-1:0] WORD_RESET = {(2 * FIELDS) {WEIGHT_RESET}};

  input wire clk;
  input wire rst_n;
  input wire cfg_two_patches;
  input wire cfg_merge_xx;
  input wire [MQ_D_W-1:0] cfg_distance;

  input wire wrd_valid;
  input wire wrd_type;
  input wire [MQ_ROW_W-1:0] wrd_row;
  input wire [MQ_SLOT_W-1:0] wrd_slot;
  input wire [1:0] wrd_class;
  input wire [1:0] wrd_class_up;
  output wire wrd_rvalid;
  output wire [MQ_DIRS*MQ_WEIGHT_W-1:0] wrd_weights;

  input wire wt_req_valid;
  output wire wt_req_ready;
  input wire wt_req_write;
  input wire [WT_ADDR_W-1:0] wt_req_addr;
  input wire [MQ_WEIGHT_W-1:0] wt_req_data;
  output wire wt_rsp_valid;
  output wire [MQ_WEIGHT_W-1:0] wt_rsp_data;
  output wire wt_init_busy;
  output wire wt_gap;

  integer field;
  genvar bank;
  genvar lane_field;
  genvar position;

  // Word address of (row, slot) inside its bank. Banks of equal depth take
  // the words row by row, which is a plain concatenation when the slots of a
  // row are a power of two (d = 17), and the lsx build's banks slot by slot.
  localparam ROW_MAJOR = EVEN_SLOTS == ODD_SLOTS;
  localparam [ADDR_W-1:0] ROW_STRIDE = EVEN_SLOTS[ADDR_W-1:0];

  function [ADDR_W-1:0] word_address;
    input [MQ_ROW_W-1:0] row_half;
    input [MQ_SLOT_W-1:0] slot_half;
    begin
      if (ROW_MAJOR) begin
        word_address = {{(ADDR_W - MQ_ROW_W) {1'b0}}, row_half} * ROW_STRIDE + {{(ADDR_W - MQ_SLOT_W) {1'b0}}, slot_half};
      end else begin
        word_address = {{(ADDR_W - MQ_SLOT_W) {1'b0}}, slot_half} * HALF_ROWS_WIDE + {{(ADDR_W - MQ_ROW_W) {1'b0}}, row_half};
      end
    end
  endfunction

  // RAM ports
  wire [BANKS*WORD_W-1:0] bank_data;
  reg [BANKS-1:0] ram_rd_en;
  reg [ADDR_W-1:0] ram_rd_addr[0:BANKS-1];
  reg [BANKS-1:0] ram_wr_en;
  reg [ADDR_W-1:0] ram_wr_addr;
  reg [WORD_W-1:0] ram_wr_data;
  reg [WORD_W-1:0] ram_wr_mask;
  wire [BANKS-1:0] lane_rd_en;
  reg [BANK_W-1:0] access_bank_reg;
  reg access_type_reg;

  // Lane read, cycle 0: own word and the two south words
  wire lane_odd = wrd_row[0];
  wire [MQ_ROW_W:0] south_row = {1'b0, wrd_row} + 1'b1;
  wire [MQ_SLOT_W:0] east_slot = {1'b0, wrd_slot} + {{MQ_SLOT_W{1'b0}}, !lane_odd};
  wire east_odd = east_slot[0];

  // Fold. Each word computes it from its own row, so a lane in row 11 can
  // read its own word unfolded and its south words folded.
  wire own_fold = FOLD && ({1'b0, wrd_row} >= FOLD_ROW);
  wire south_fold = FOLD && (south_row >= FOLD_ROW);
  wire [MQ_SLOT_W:0] east_place = south_fold ? east_slot + FOLD_SLOT : east_slot;
  wire [MQ_ROW_W-1:0] own_row_half = own_fold ? (wrd_row >> 1) - FOLD_ROW_HALF : wrd_row >> 1;
  wire [MQ_ROW_W-1:0] south_row_half = south_fold ? south_row[MQ_ROW_W:1] - FOLD_ROW_HALF : south_row[MQ_ROW_W:1];
  wire [MQ_SLOT_W-1:0] own_slot_half = own_fold ? (wrd_slot >> 1) + FOLD_SLOT_HALF : wrd_slot >> 1;

  // The bottom M row of d = 11 has south words in row 12, which would fold
  // past the last slot, so both south reads check the slot after the fold.
  wire south_in_range = south_row < ROWS;
  wire east_in_range = east_place < SLOTS;
  wire west_in_range = (east_slot != {(MQ_SLOT_W + 1) {1'b0}}) && (!FOLD || (east_place <= SLOTS));
  wire [MQ_SLOT_W-1:0] east_half = east_place[MQ_SLOT_W:1];
  wire [MQ_SLOT_W-1:0] odd_south_half = east_half - {{(MQ_SLOT_W - 1) {1'b0}}, !east_odd};

  wire [ADDR_W-1:0] own_addr = word_address(own_row_half, own_slot_half);
  wire [ADDR_W-1:0] south_even_addr = word_address(south_row_half, east_half);
  wire [ADDR_W-1:0] south_odd_addr = word_address(south_row_half, odd_south_half);

  // role of the lane's type, M is X for an XX merge
  wire lane_measured = FOLD && cfg_two_patches && (wrd_type ^ cfg_merge_xx);

  // Lane read, cycle 1: bank selects
  reg lane_valid_reg;
  reg lane_type_reg;
  reg [1:0] lane_class_reg;
  reg [1:0] lane_class_up_reg;
  reg lane_odd_reg;
  reg lane_slot_odd_reg;
  reg lane_east_odd_reg;
  reg lane_west_bound_reg;
  reg lane_east_bound_reg;
  wire [MQ_SLOT_W:0] patch_last_slot = cfg_distance[MQ_SLOT_W+1:1] - 1'b1;
  wire [MQ_SLOT_W:0] last_slot = lane_measured ? cfg_distance[MQ_SLOT_W:0] - 1'b1 : patch_last_slot;

  always @(posedge clk) begin
    if (!rst_n) lane_valid_reg <= 1'b0;
    else lane_valid_reg <= wrd_valid;
  end

  always @(posedge clk) begin
    if (wrd_valid) begin
      lane_type_reg <= wrd_type;
      lane_class_reg <= wrd_class;
      lane_class_up_reg <= wrd_class_up;
      lane_odd_reg <= lane_odd;
      lane_slot_odd_reg <= wrd_slot[0];
      lane_east_odd_reg <= east_odd;
      lane_west_bound_reg <= lane_odd && (wrd_slot == {MQ_SLOT_W{1'b0}});
      lane_east_bound_reg <= !lane_odd && ({1'b0, wrd_slot} == last_slot);
    end
  end

  wire [BANK_W-1:0] own_bank = {lane_class_reg, lane_odd_reg, lane_slot_odd_reg};

  // An APB access reads only when no lane read follows it, so it borrows the
  // type cut and the own-word select to pick up its half word.
  wire type_select = lane_valid_reg ? lane_type_reg : access_type_reg;
  wire [BANK_W-1:0] own_select = lane_valid_reg ? own_bank : access_bank_reg;
  wire [BANK_W-1:0] west_bank = {lane_class_reg, !lane_odd_reg, !lane_east_odd_reg};
  wire [BANK_W-1:0] east_bank = {lane_class_reg, !lane_odd_reg, lane_east_odd_reg};
  wire [BANK_W-1:0] up_bank = {lane_class_up_reg, lane_odd_reg, lane_slot_odd_reg};
  wire [BANK_W-1:0] up_west_bank = {lane_class_up_reg, !lane_odd_reg, !lane_east_odd_reg};
  wire [BANK_W-1:0] up_east_bank = {lane_class_up_reg, !lane_odd_reg, lane_east_odd_reg};

  // Every bank cut to the half of one type, once for all selects
  wire [HALF_W-1:0] bank_halves[0:BANK_SPAN-1];
  wire [MQ_WEIGHT_W-1:0] nw_fields[0:BANK_SPAN-1];
  wire [MQ_WEIGHT_W-1:0] ne_fields[0:BANK_SPAN-1];
  wire [MQ_WEIGHT_W-1:0] dn_fields[0:BANK_SPAN-1];
  wire [MQ_WEIGHT_W-1:0] dnw_fields[0:BANK_SPAN-1];
  wire [MQ_WEIGHT_W-1:0] dne_fields[0:BANK_SPAN-1];

  generate
    for (position = 0; position < BANK_SPAN; position = position + 1) begin : g_position
      if (position < BANKS) begin : g_used
        assign bank_halves[position] = type_select ? bank_data[position*WORD_W+HALF_W+:HALF_W] :
            bank_data[position*WORD_W+:HALF_W];
      end else begin : g_pad
        assign bank_halves[position] = {HALF_W{1'b0}};
      end
      assign nw_fields[position]  = bank_halves[position][FIELD_NW*MQ_WEIGHT_W+:MQ_WEIGHT_W];
      assign ne_fields[position]  = bank_halves[position][FIELD_NE*MQ_WEIGHT_W+:MQ_WEIGHT_W];
      assign dn_fields[position]  = bank_halves[position][FIELD_DN*MQ_WEIGHT_W+:MQ_WEIGHT_W];
      assign dnw_fields[position] = bank_halves[position][FIELD_DNW*MQ_WEIGHT_W+:MQ_WEIGHT_W];
      assign dne_fields[position] = bank_halves[position][FIELD_DNE*MQ_WEIGHT_W+:MQ_WEIGHT_W];
    end
  endgenerate

  // Lane read, cycle 2: ten weights
  wire [HALF_W-1:0] own_half = bank_halves[own_select];
  wire [MQ_WEIGHT_W-1:0] own_nw = own_half[FIELD_NW*MQ_WEIGHT_W+:MQ_WEIGHT_W];
  wire [MQ_WEIGHT_W-1:0] own_ne = own_half[FIELD_NE*MQ_WEIGHT_W+:MQ_WEIGHT_W];
  wire [MQ_WEIGHT_W-1:0] own_dn = own_half[FIELD_DN*MQ_WEIGHT_W+:MQ_WEIGHT_W];
  wire [MQ_WEIGHT_W-1:0] own_dnw = own_half[FIELD_DNW*MQ_WEIGHT_W+:MQ_WEIGHT_W];
  wire [MQ_WEIGHT_W-1:0] own_dne = own_half[FIELD_DNE*MQ_WEIGHT_W+:MQ_WEIGHT_W];
  wire [MQ_WEIGHT_W-1:0] own_sb = own_half[FIELD_SB*MQ_WEIGHT_W+:MQ_WEIGHT_W];
  wire [MQ_WEIGHT_W-1:0] west_ne = ne_fields[west_bank];
  wire [MQ_WEIGHT_W-1:0] east_nw = nw_fields[east_bank];
  wire [MQ_WEIGHT_W-1:0] up_dn = dn_fields[up_bank];
  wire [MQ_WEIGHT_W-1:0] up_west_dne = dne_fields[up_west_bank];
  wire [MQ_WEIGHT_W-1:0] up_east_dnw = dnw_fields[up_east_bank];

  reg wrd_rvalid_reg;
  reg [MQ_DIRS*MQ_WEIGHT_W-1:0] wrd_weights_reg;
  reg [MQ_DIRS*MQ_WEIGHT_W-1:0] weights_next;

  always @(*) begin
    weights_next[MQ_DIR_NW*MQ_WEIGHT_W+:MQ_WEIGHT_W]  = own_nw;
    weights_next[MQ_DIR_NE*MQ_WEIGHT_W+:MQ_WEIGHT_W]  = own_ne;
    weights_next[MQ_DIR_SW*MQ_WEIGHT_W+:MQ_WEIGHT_W]  = lane_west_bound_reg ? own_sb : west_ne;
    weights_next[MQ_DIR_SE*MQ_WEIGHT_W+:MQ_WEIGHT_W]  = lane_east_bound_reg ? own_sb : east_nw;
    weights_next[MQ_DIR_DN*MQ_WEIGHT_W+:MQ_WEIGHT_W]  = own_dn;
    weights_next[MQ_DIR_UP*MQ_WEIGHT_W+:MQ_WEIGHT_W]  = up_dn;
    weights_next[MQ_DIR_DNW*MQ_WEIGHT_W+:MQ_WEIGHT_W] = own_dnw;
    weights_next[MQ_DIR_DNE*MQ_WEIGHT_W+:MQ_WEIGHT_W] = own_dne;
    weights_next[MQ_DIR_USW*MQ_WEIGHT_W+:MQ_WEIGHT_W] = up_west_dne;
    weights_next[MQ_DIR_USE*MQ_WEIGHT_W+:MQ_WEIGHT_W] = up_east_dnw;
  end

  always @(posedge clk) begin
    if (!rst_n) wrd_rvalid_reg <= 1'b0;
    else wrd_rvalid_reg <= lane_valid_reg;
  end

  always @(posedge clk) begin
    if (lane_valid_reg) wrd_weights_reg <= weights_next;
  end

  // Initialization sweep
  reg init_busy_reg;
  reg [ADDR_W-1:0] init_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_busy_reg <= 1'b1;
      init_addr_reg <= {ADDR_W{1'b0}};
    end else if (init_busy_reg) begin
      init_addr_reg <= init_addr_reg + 1'b1;
      if (init_addr_reg == LAST_WORD) init_busy_reg <= 1'b0;
    end
  end

  // APB access: request fields
  reg [ACCESS_W-1:0] access_state_reg;
  reg access_write_reg;
  reg [WT_ADDR_W-1:0] access_addr_reg;
  reg [MQ_WEIGHT_W-1:0] access_data_reg;

  wire [WT_INDEX_W-1:0] access_low = access_addr_reg[WT_LOW_LSB+:WT_INDEX_W];
  wire [WT_INDEX_W-1:0] access_high = access_addr_reg[WT_HIGH_LSB+:WT_INDEX_W];
  wire [1:0] access_kind = access_addr_reg[WT_KIND_LSB+:2];
  wire [1:0] access_class = access_addr_reg[WT_CLASS_LSB+:2];
  wire access_type = access_addr_reg[WT_TYPE_BIT];

  // APB access: owning field of the entry
  reg decode_ok;
  // The index field is wider than a row number at the smaller builds.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [WT_INDEX_W:0] decode_row;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [MQ_SLOT_W:0] decode_slot;
  reg [FIELD_W-1:0] decode_field;
  reg decode_west_case;
  reg decode_owner_below;
  localparam [WT_INDEX_W:0] THREE = 3;
  wire [WT_INDEX_W:0] distance_wide = {{(WT_INDEX_W + 1 - MQ_D_W) {1'b0}}, cfg_distance};

  // Zero-extended fields for the slot selects, wider than the fields in the lsx build
  localparam FIELD_WIDE_W = (MQ_SLOT_W + 2 > WT_INDEX_W) ? MQ_SLOT_W + 2 : WT_INDEX_W;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [FIELD_WIDE_W-1:0] access_low_wide;
  reg [FIELD_WIDE_W-1:0] access_high_wide;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    access_low_wide = {FIELD_WIDE_W{1'b0}};
    access_low_wide[WT_INDEX_W-1:0] = access_low;
    access_high_wide = {FIELD_WIDE_W{1'b0}};
    access_high_wide[WT_INDEX_W-1:0] = access_high;
  end

  // Ranges of the entry's role. M has a < d, b <= 2d, u <= d and s < d, O has
  // a <= 2d, b < d, u <= 2d + 1 and s <= (d - 3) / 2, and one patch has the
  // one-patch ranges.
  wire access_measured = FOLD && cfg_two_patches && (access_type ^ cfg_merge_xx);
  wire access_other = FOLD && cfg_two_patches && !access_measured;
  wire [WT_INDEX_W:0] distance_twice = {distance_wide[WT_INDEX_W-1:0], 1'b0};
  wire [WT_INDEX_W:0] column_limit = access_measured ? distance_twice : distance_wide - 1'b1;
  wire [WT_INDEX_W:0] high_limit = access_other ? distance_twice + 1'b1 : distance_wide;
  wire [WT_INDEX_W:0] low_limit = access_measured ? distance_twice + 1'b1 : distance_wide;
  wire [WT_INDEX_W:0] row_last = access_other ? distance_twice + 1'b1 : distance_wide;
  wire [WT_INDEX_W:0] slot_last = access_measured ? distance_wide - 1'b1 : (distance_wide - THREE) >> 1;

  always @(*) begin
    decode_west_case = access_high[0] == access_low[0];
    decode_owner_below = decode_west_case ? ({1'b0, access_low} != column_limit) : (access_low != 0);
    decode_ok = (access_class != 2'd3) && (access_kind != 2'd3);
    decode_row = {(WT_INDEX_W + 1) {1'b0}};
    decode_field = FIELD_DN;
    decode_slot = {(MQ_SLOT_W + 1) {1'b0}};
    if (access_kind == KIND_TIME) begin
      decode_ok = decode_ok && ({1'b0, access_high} <= row_last) && ({1'b0, access_low} <= slot_last);
      decode_row = {1'b0, access_high};
      decode_slot = access_low[MQ_SLOT_W:0];
    end else begin
      decode_ok = decode_ok && ({1'b0, access_high} < high_limit) && ({1'b0, access_low} < low_limit);
      if (decode_owner_below) begin
        // the detector in row a + 1 has this qubit as NW or NE
        decode_row = {1'b0, access_high} + 1'b1;
        if (!decode_west_case && access_high[0]) decode_slot = access_low_wide[MQ_SLOT_W+1:1] - 1'b1;
        else decode_slot = access_low_wide[MQ_SLOT_W+1:1];
        if (access_kind == KIND_SPACE) decode_field = decode_west_case ? FIELD_NW : FIELD_NE;
        else decode_field = decode_west_case ? FIELD_DNW : FIELD_DNE;
      end else if (access_kind == KIND_SPACE) begin
        // south boundary edge of the detector in row a
        decode_row = {1'b0, access_high};
        if (decode_west_case) decode_slot = access_low_wide[MQ_SLOT_W+1:1] - 1'b1;
        else decode_slot = access_low_wide[MQ_SLOT_W+1:1];
        decode_field = FIELD_SB;
      end else begin
        // Diagonal entries of boundary qubits with no row a + 1 detector are
        // never read. They are kept in the unused north fields of row 0 so that
        // every entry still reads back what was written.
        decode_row  = {(WT_INDEX_W + 1) {1'b0}};
        decode_slot = {1'b0, access_high_wide[MQ_SLOT_W+1:2]};
        case (access_high[1:0])
          2'd0: decode_field = FIELD_NW;
          2'd1: decode_field = FIELD_NE;
          2'd2: decode_field = FIELD_DNW;
          default: decode_field = FIELD_DNE;
        endcase
      end
    end
  end

  // APB access: registered target
  reg access_ok_reg;
  reg [FIELD_W-1:0] access_half_field_reg;
  reg [ADDR_W-1:0] access_word_reg;
  reg [FIELD_W:0] access_field_reg;
  reg [MQ_WEIGHT_W-1:0] access_hold_reg;
  reg wt_rsp_valid_reg;
  reg [MQ_WEIGHT_W-1:0] wt_rsp_data_reg;
  // fold of an O entry
  localparam [WT_INDEX_W:0] FOLD_ENTRY_ROW = MQ_PATCH_ROWS[WT_INDEX_W:0];
  wire decode_fold = FOLD && (decode_row >= FOLD_ENTRY_ROW);
  wire [WT_INDEX_W:0] place_row = decode_fold ? decode_row - FOLD_ENTRY_ROW : decode_row;
  wire [MQ_SLOT_W:0] place_slot = decode_fold ? decode_slot + FOLD_SLOT : decode_slot;
  wire [ADDR_W-1:0] decode_word = word_address(place_row[MQ_ROW_W:1], place_slot[MQ_SLOT_W:1]);
  wire [MQ_WEIGHT_W-1:0] own_fields[0:FIELDS-1];

  generate
    for (lane_field = 0; lane_field < FIELDS; lane_field = lane_field + 1) begin : g_own_field
      assign own_fields[lane_field] = own_half[lane_field*MQ_WEIGHT_W+:MQ_WEIGHT_W];
    end
  endgenerate

  wire access_issue = (access_state_reg == ACCESS_ISSUE) && access_ok_reg && !wrd_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      access_state_reg <= ACCESS_IDLE;
      wt_rsp_valid_reg <= 1'b0;
    end else begin
      wt_rsp_valid_reg <= 1'b0;
      case (access_state_reg)
        ACCESS_IDLE:   if (wt_req_valid && !init_busy_reg) access_state_reg <= ACCESS_DECODE;
        ACCESS_DECODE: access_state_reg <= ACCESS_ISSUE;
        ACCESS_ISSUE: begin
          if (!access_ok_reg) begin
            wt_rsp_valid_reg <= 1'b1;
            access_state_reg <= ACCESS_IDLE;
          end else if (!wrd_valid) begin
            access_state_reg <= ACCESS_READ;
          end
        end
        ACCESS_READ:   access_state_reg <= ACCESS_MODIFY;
        default: begin
          wt_rsp_valid_reg <= 1'b1;
          access_state_reg <= ACCESS_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (wt_req_valid && wt_req_ready) begin
      access_write_reg <= wt_req_write;
      access_addr_reg  <= wt_req_addr;
      access_data_reg  <= wt_req_data;
    end
    if (access_state_reg == ACCESS_DECODE) begin
      access_ok_reg <= decode_ok;
      access_bank_reg <= {access_class, place_row[0], place_slot[0]};
      access_type_reg <= access_type;
      access_word_reg <= decode_word;
      access_field_reg <= decode_field + (access_type ? FIELDS_WIDE : {(FIELD_W + 1) {1'b0}});
      access_half_field_reg <= decode_field;
    end
    if (access_state_reg == ACCESS_READ) access_hold_reg <= own_fields[access_half_field_reg];
    if (access_state_reg == ACCESS_ISSUE && !access_ok_reg) wt_rsp_data_reg <= {MQ_WEIGHT_W{1'b0}};
    if (access_state_reg == ACCESS_MODIFY) begin
      if (access_write_reg) wt_rsp_data_reg <= access_data_reg;
      else wt_rsp_data_reg <= access_hold_reg;
    end
  end

  // APB access: write mask of the field
  reg [WORD_W-1:0] access_mask;

  always @(*) begin
    for (field = 0; field < 2 * FIELDS; field = field + 1) begin
      access_mask[field*MQ_WEIGHT_W+:MQ_WEIGHT_W] = {MQ_WEIGHT_W{access_field_reg == field[FIELD_W:0]}};
    end
  end

  // Banks
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      localparam [BANK_W-1:0] BANK_SEL = bank;
      localparam [1:0] BANK_CLASS = BANK_SEL[3:2];
      localparam BANK_ROW_ODD = BANK_SEL[1];
      localparam BANK_SLOT_ODD = BANK_SEL[0];
      localparam BANK_DEPTH = HALF_ROWS * (BANK_SLOT_ODD ? ODD_SLOTS : EVEN_SLOTS);
      localparam BANK_ADDR_W = $clog2(BANK_DEPTH);
      localparam [ADDR_W:0] BANK_END = BANK_DEPTH[ADDR_W:0];

      wire class_read = (wrd_class == BANK_CLASS) || (wrd_class_up == BANK_CLASS);
      wire own_row = BANK_ROW_ODD == lane_odd;
      wire own_read = own_row && (BANK_SLOT_ODD == wrd_slot[0]);
      wire south_read = !own_row && south_in_range && ((BANK_SLOT_ODD == east_odd) ? east_in_range : west_in_range);
      wire [ADDR_W-1:0] lane_addr = own_row ? own_addr : (BANK_SLOT_ODD ? south_odd_addr : south_even_addr);

      // An APB access reads only without a lane request, so the lane address
      // can take every bank of a parity pair whether or not it is read.

      assign lane_rd_en[bank] = wrd_valid && class_read && (own_read || south_read);

      always @(*) begin
        ram_rd_en[bank]   = lane_rd_en[bank] || (access_issue && (access_bank_reg == BANK_SEL));
        ram_rd_addr[bank] = wrd_valid ? lane_addr : access_word_reg;
        // the sweep runs to the depth of the even-slot banks
        if (init_busy_reg) ram_wr_en[bank] = {1'b0, init_addr_reg} < BANK_END;
        else ram_wr_en[bank] = (access_state_reg == ACCESS_MODIFY) && access_write_reg && (access_bank_reg == BANK_SEL);
      end

      // Addresses above BANK_ADDR_W bits are zero for every word this bank holds.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [ADDR_W-1:0] bank_rd_addr = ram_rd_addr[bank];
      wire [ADDR_W-1:0] bank_wr_addr = ram_wr_addr;
      /* verilator lint_on UNUSEDSIGNAL */

      mq_ram_1r1w_mask #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(WORD_W)
      ) word_ram (
          .clk    (clk),
          .wr_en  (ram_wr_en[bank]),
          .wr_addr(bank_wr_addr[BANK_ADDR_W-1:0]),
          .wr_data(ram_wr_data),
          .wr_mask(ram_wr_mask),
          .rd_en  (ram_rd_en[bank]),
          .rd_addr(bank_rd_addr[BANK_ADDR_W-1:0]),
          .rd_data(bank_data[bank*WORD_W+:WORD_W])
      );
    end
  endgenerate

  // Write port
  always @(*) begin
    if (init_busy_reg) begin
      ram_wr_addr = init_addr_reg;
      ram_wr_data = WORD_RESET;
      ram_wr_mask = {WORD_W{1'b1}};
    end else begin
      ram_wr_addr = access_word_reg;
      ram_wr_data = {(2 * FIELDS) {access_data_reg}};
      ram_wr_mask = access_mask;
    end
  end

  assign wrd_rvalid   = wrd_rvalid_reg;
  assign wrd_weights  = wrd_weights_reg;
  assign wt_req_ready = (access_state_reg == ACCESS_IDLE) && !init_busy_reg;
  assign wt_rsp_valid = wt_rsp_valid_reg;
  assign wt_rsp_data  = wt_rsp_data_reg;
  assign wt_init_busy = init_busy_reg;

  // The lanes leave a read slot free while an access waits for one
  assign wt_gap       = (access_state_reg == ACCESS_ISSUE) && access_ok_reg;

endmodule
