// Edge weight table. Six 1R1W RAMs (class times row parity) hold one word per
// type and row, with six 4-bit fields per slot: NW, NE, DN, DNW, DNE and SB.
// A lane read gets rows u and u + 1 in the class of its layer and the class
// above and assembles the ten direction weights from the owning fields. APB
// accesses map each table entry onto its one owning field and write it back
// with a read-modify-write that waits for a cycle where its RAM is free.
module mq_weight_table (
    clk,
    rst_n,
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
    wt_init_busy
);

  parameter D_MAX = 17;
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
  localparam SLOT_BITS = FIELDS * MQ_WEIGHT_W;
  localparam WORD_W = MQ_SLOTS * SLOT_BITS;

  // RAM organization
  localparam RAMS = 6;
  localparam RAM_SEL_W = 3;
  localparam HALF_ROWS = (MQ_ROWS + 1) / 2;
  localparam RAM_DEPTH = 2 * HALF_ROWS;
  localparam RAM_ADDR_W = (RAM_DEPTH > 2) ? $clog2(RAM_DEPTH) : 1;
  localparam [RAM_ADDR_W-1:0] LAST_WORD = RAM_DEPTH[RAM_ADDR_W-1:0] - 1'b1;
  localparam [MQ_ROW_W:0] ROWS = MQ_ROWS[MQ_ROW_W:0];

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

  // every field at weight 1
  localparam [MQ_WEIGHT_W-1:0] WEIGHT_ONE = 1;
  localparam [WORD_W-1:0] WORD_ONES = {(WORD_W / MQ_WEIGHT_W) {WEIGHT_ONE}};

  input wire clk;
  input wire rst_n;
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

  integer index;
  integer field;
  genvar ram_index;

  // Field f of slot `slot` in `word`, as an AND-OR select. A slot outside the
  // word reads 0.
  function [MQ_WEIGHT_W-1:0] slot_field;
    input [WORD_W-1:0] word;
    input [MQ_SLOT_W:0] slot;
    input [FIELD_W-1:0] f;
    integer position;
    integer kind;
    begin
      slot_field = {MQ_WEIGHT_W{1'b0}};
      for (position = 0; position < MQ_SLOTS; position = position + 1) begin
        for (kind = 0; kind < FIELDS; kind = kind + 1) begin
          slot_field = slot_field | (word[position*SLOT_BITS+kind*MQ_WEIGHT_W+:MQ_WEIGHT_W] &
              {MQ_WEIGHT_W{(slot == position[MQ_SLOT_W:0]) && (f == kind[FIELD_W-1:0])}});
        end
      end
    end
  endfunction

  // word address of a type and row
  function [RAM_ADDR_W-1:0] word_address;
    input word_type;
    input [MQ_ROW_W-1:0] half;
    begin
      word_address = word_type ? half + HALF_ROWS[RAM_ADDR_W-1:0] : half;
    end
  endfunction

  // RAM ports
  reg [RAMS-1:0] ram_rd_en;
  reg [RAM_ADDR_W-1:0] ram_rd_addr[0:RAMS-1];
  wire [WORD_W-1:0] ram_rd_data[0:RAMS-1];
  reg [RAMS-1:0] ram_wr_en;
  reg [RAM_ADDR_W-1:0] ram_wr_addr;
  reg [WORD_W-1:0] ram_wr_data;

  // Lane read, cycle 0: address both row parities of both classes
  wire [MQ_ROW_W:0] lane_row_next = {1'b0, wrd_row} + 1'b1;
  wire [MQ_ROW_W:0] lane_row_even = wrd_row[0] ? lane_row_next : {1'b0, wrd_row};
  wire [MQ_ROW_W:0] lane_row_odd = wrd_row[0] ? {1'b0, wrd_row} : lane_row_next;
  wire lane_even_in_range = lane_row_even < ROWS;
  wire lane_odd_in_range = lane_row_odd < ROWS;
  wire [RAM_ADDR_W-1:0] lane_addr_even = word_address(wrd_type, lane_row_even[MQ_ROW_W:1]);
  wire [RAM_ADDR_W-1:0] lane_addr_odd = word_address(wrd_type, lane_row_odd[MQ_ROW_W:1]);
  wire [RAMS-1:0] lane_rd_en;

  // Lane read, cycle 1: selects for the field assembly
  reg lane_valid_reg;
  reg [1:0] lane_class_reg;
  reg [1:0] lane_class_up_reg;
  reg lane_odd_reg;
  reg [MQ_SLOT_W:0] lane_slot_reg;
  reg [MQ_SLOT_W:0] lane_west_reg;
  reg [MQ_SLOT_W:0] lane_east_reg;
  reg lane_west_bound_reg;
  reg lane_east_bound_reg;
  wire [MQ_SLOT_W:0] last_slot = cfg_distance[MQ_SLOT_W+1:1] - 1'b1;

  always @(posedge clk) begin
    if (!rst_n) lane_valid_reg <= 1'b0;
    else lane_valid_reg <= wrd_valid;
  end

  always @(posedge clk) begin
    if (wrd_valid) begin
      lane_class_reg <= wrd_class;
      lane_class_up_reg <= wrd_class_up;
      lane_odd_reg <= wrd_row[0];
      lane_slot_reg <= {1'b0, wrd_slot};
      lane_west_reg <= wrd_row[0] ? {1'b0, wrd_slot} - 1'b1 : {1'b0, wrd_slot};
      lane_east_reg <= wrd_row[0] ? {1'b0, wrd_slot} : {1'b0, wrd_slot} + 1'b1;
      lane_west_bound_reg <= wrd_row[0] && (wrd_slot == 0);
      lane_east_bound_reg <= !wrd_row[0] && ({1'b0, wrd_slot} == last_slot);
    end
  end

  // Row words seen by the lane
  reg [WORD_W-1:0] word_here;
  reg [WORD_W-1:0] word_south;
  reg [WORD_W-1:0] word_up_here;
  reg [WORD_W-1:0] word_up_south;

  always @(*) begin
    case ({lane_class_reg, lane_odd_reg})
      3'd0: {word_here, word_south} = {ram_rd_data[0], ram_rd_data[1]};
      3'd1: {word_here, word_south} = {ram_rd_data[1], ram_rd_data[0]};
      3'd2: {word_here, word_south} = {ram_rd_data[2], ram_rd_data[3]};
      3'd3: {word_here, word_south} = {ram_rd_data[3], ram_rd_data[2]};
      3'd4: {word_here, word_south} = {ram_rd_data[4], ram_rd_data[5]};
      3'd5: {word_here, word_south} = {ram_rd_data[5], ram_rd_data[4]};
      default: {word_here, word_south} = {2 * WORD_W{1'b0}};
    endcase
    case ({lane_class_up_reg, lane_odd_reg})
      3'd0: {word_up_here, word_up_south} = {ram_rd_data[0], ram_rd_data[1]};
      3'd1: {word_up_here, word_up_south} = {ram_rd_data[1], ram_rd_data[0]};
      3'd2: {word_up_here, word_up_south} = {ram_rd_data[2], ram_rd_data[3]};
      3'd3: {word_up_here, word_up_south} = {ram_rd_data[3], ram_rd_data[2]};
      3'd4: {word_up_here, word_up_south} = {ram_rd_data[4], ram_rd_data[5]};
      3'd5: {word_up_here, word_up_south} = {ram_rd_data[5], ram_rd_data[4]};
      default: {word_up_here, word_up_south} = {2 * WORD_W{1'b0}};
    endcase
  end

  // Lane read, cycle 2: ten weights
  reg wrd_rvalid_reg;
  reg [MQ_DIRS*MQ_WEIGHT_W-1:0] wrd_weights_reg;
  reg [MQ_DIRS*MQ_WEIGHT_W-1:0] weights_next;

  always @(*) begin
    weights_next[MQ_DIR_NW*MQ_WEIGHT_W+:MQ_WEIGHT_W] = slot_field(word_here, lane_slot_reg, FIELD_NW);
    weights_next[MQ_DIR_NE*MQ_WEIGHT_W+:MQ_WEIGHT_W] = slot_field(word_here, lane_slot_reg, FIELD_NE);
    weights_next[MQ_DIR_SW*MQ_WEIGHT_W+:MQ_WEIGHT_W] = lane_west_bound_reg ?
        slot_field(word_here, lane_slot_reg, FIELD_SB) : slot_field(word_south, lane_west_reg, FIELD_NE);
    weights_next[MQ_DIR_SE*MQ_WEIGHT_W+:MQ_WEIGHT_W] = lane_east_bound_reg ?
        slot_field(word_here, lane_slot_reg, FIELD_SB) : slot_field(word_south, lane_east_reg, FIELD_NW);
    weights_next[MQ_DIR_DN*MQ_WEIGHT_W+:MQ_WEIGHT_W] = slot_field(word_here, lane_slot_reg, FIELD_DN);
    weights_next[MQ_DIR_UP*MQ_WEIGHT_W+:MQ_WEIGHT_W] = slot_field(word_up_here, lane_slot_reg, FIELD_DN);
    weights_next[MQ_DIR_DNW*MQ_WEIGHT_W+:MQ_WEIGHT_W] = slot_field(word_here, lane_slot_reg, FIELD_DNW);
    weights_next[MQ_DIR_DNE*MQ_WEIGHT_W+:MQ_WEIGHT_W] = slot_field(word_here, lane_slot_reg, FIELD_DNE);
    weights_next[MQ_DIR_USW*MQ_WEIGHT_W+:MQ_WEIGHT_W] = slot_field(word_up_south, lane_west_reg, FIELD_DNE);
    weights_next[MQ_DIR_USE*MQ_WEIGHT_W+:MQ_WEIGHT_W] = slot_field(word_up_south, lane_east_reg, FIELD_DNW);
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
  reg [RAM_ADDR_W-1:0] init_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_busy_reg <= 1'b1;
      init_addr_reg <= {RAM_ADDR_W{1'b0}};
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

  always @(*) begin
    decode_west_case = access_high[0] == access_low[0];
    decode_owner_below = decode_west_case ? ({1'b0, access_low} != distance_wide - 1'b1) : (access_low != 0);
    decode_ok = (access_class != 2'd3) && (access_kind != 2'd3);
    decode_row = {(WT_INDEX_W + 1) {1'b0}};
    decode_field = FIELD_DN;
    decode_slot = {(MQ_SLOT_W + 1) {1'b0}};
    if (access_kind == KIND_TIME) begin
      decode_ok = decode_ok && ({1'b0, access_high} <= distance_wide) &&
          ({1'b0, access_low} <= (distance_wide - THREE) >> 1);
      decode_row = {1'b0, access_high};
      decode_slot = access_low[MQ_SLOT_W:0];
    end else begin
      decode_ok = decode_ok && ({1'b0, access_high} < distance_wide) && ({1'b0, access_low} < distance_wide);
      if (decode_owner_below) begin
        // the detector in row a + 1 has this qubit as NW or NE
        decode_row = {1'b0, access_high} + 1'b1;
        if (!decode_west_case && access_high[0]) decode_slot = access_low[MQ_SLOT_W+1:1] - 1'b1;
        else decode_slot = access_low[MQ_SLOT_W+1:1];
        if (access_kind == KIND_SPACE) decode_field = decode_west_case ? FIELD_NW : FIELD_NE;
        else decode_field = decode_west_case ? FIELD_DNW : FIELD_DNE;
      end else if (access_kind == KIND_SPACE) begin
        // south boundary edge of the detector in row a
        decode_row = {1'b0, access_high};
        if (decode_west_case) decode_slot = access_low[MQ_SLOT_W+1:1] - 1'b1;
        else decode_slot = access_low[MQ_SLOT_W+1:1];
        decode_field = FIELD_SB;
      end else begin
        // Diagonal entries of boundary qubits with no row a + 1 detector are
        // never read. They are kept in the unused north fields of row 0 so that
        // every entry still reads back what was written.
        decode_row = {(WT_INDEX_W + 1) {1'b0}};
        decode_slot = {1'b0, access_high[MQ_SLOT_W+1:2]};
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
  reg [RAM_SEL_W-1:0] access_ram_reg;
  reg [RAM_ADDR_W-1:0] access_word_reg;
  reg [MQ_SLOT_W:0] access_slot_reg;
  reg [FIELD_W-1:0] access_field_reg;
  reg [WORD_W-1:0] access_hold_reg;
  reg wt_rsp_valid_reg;
  reg [MQ_WEIGHT_W-1:0] wt_rsp_data_reg;
  wire [RAM_ADDR_W-1:0] decode_word = word_address(access_type, decode_row[MQ_ROW_W:1]);
  wire [MQ_WEIGHT_W-1:0] access_field_value = slot_field(access_hold_reg, access_slot_reg, access_field_reg);
  wire access_conflict = lane_rd_en[access_ram_reg];
  wire access_issue = (access_state_reg == ACCESS_ISSUE) && access_ok_reg && !access_conflict;

  always @(posedge clk) begin
    if (!rst_n) begin
      access_state_reg <= ACCESS_IDLE;
      wt_rsp_valid_reg <= 1'b0;
    end else begin
      wt_rsp_valid_reg <= 1'b0;
      case (access_state_reg)
        ACCESS_IDLE: if (wt_req_valid && !init_busy_reg) access_state_reg <= ACCESS_DECODE;
        ACCESS_DECODE: access_state_reg <= ACCESS_ISSUE;
        ACCESS_ISSUE: begin
          if (!access_ok_reg) begin
            wt_rsp_valid_reg <= 1'b1;
            access_state_reg <= ACCESS_IDLE;
          end else if (!access_conflict) begin
            access_state_reg <= ACCESS_READ;
          end
        end
        ACCESS_READ: access_state_reg <= ACCESS_MODIFY;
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
      access_addr_reg <= wt_req_addr;
      access_data_reg <= wt_req_data;
    end
    if (access_state_reg == ACCESS_DECODE) begin
      access_ok_reg <= decode_ok;
      access_ram_reg <= {access_class, decode_row[0]};
      access_word_reg <= decode_word;
      access_slot_reg <= decode_slot;
      access_field_reg <= decode_field;
    end
    if (access_state_reg == ACCESS_READ) access_hold_reg <= ram_rd_data[access_ram_reg];
    if (access_state_reg == ACCESS_ISSUE && !access_ok_reg) wt_rsp_data_reg <= {MQ_WEIGHT_W{1'b0}};
    if (access_state_reg == ACCESS_MODIFY) begin
      if (access_write_reg) wt_rsp_data_reg <= access_data_reg;
      else wt_rsp_data_reg <= access_field_value;
    end
  end

  // APB access: field replaced in the held word
  reg [WORD_W-1:0] access_merged;

  always @(*) begin
    access_merged = access_hold_reg;
    for (index = 0; index < MQ_SLOTS; index = index + 1) begin
      for (field = 0; field < FIELDS; field = field + 1) begin
        if ((access_slot_reg == index[MQ_SLOT_W:0]) && (access_field_reg == field[FIELD_W-1:0]))
          access_merged[index*SLOT_BITS+field*MQ_WEIGHT_W+:MQ_WEIGHT_W] = access_data_reg;
      end
    end
  end

  // Row RAMs
  generate
    for (ram_index = 0; ram_index < RAMS; ram_index = ram_index + 1) begin : g_ram
      localparam [RAM_SEL_W-1:0] RAM_SEL = ram_index;
      localparam [1:0] RAM_CLASS = RAM_SEL[2:1];
      localparam RAM_ODD = RAM_SEL[0];

      assign lane_rd_en[ram_index] = wrd_valid && ((wrd_class == RAM_CLASS) || (wrd_class_up == RAM_CLASS)) &&
          (RAM_ODD ? lane_odd_in_range : lane_even_in_range);

      always @(*) begin
        ram_rd_en[ram_index] = lane_rd_en[ram_index] || (access_issue && (access_ram_reg == RAM_SEL));
        if (lane_rd_en[ram_index]) ram_rd_addr[ram_index] = RAM_ODD ? lane_addr_odd : lane_addr_even;
        else ram_rd_addr[ram_index] = access_word_reg;
      end

      mq_ram_1r1w #(
          .DEPTH(RAM_DEPTH),
          .WIDTH(WORD_W)
      ) row_ram (
          .clk    (clk),
          .wr_en  (ram_wr_en[ram_index]),
          .wr_addr(ram_wr_addr),
          .wr_data(ram_wr_data),
          .rd_en  (ram_rd_en[ram_index]),
          .rd_addr(ram_rd_addr[ram_index]),
          .rd_data(ram_rd_data[ram_index])
      );
    end
  endgenerate

  // RAM port muxing
  always @(*) begin
    if (init_busy_reg) begin
      ram_wr_en = {RAMS{1'b1}};
      ram_wr_addr = init_addr_reg;
      ram_wr_data = WORD_ONES;
    end else begin
      ram_wr_en = {RAMS{1'b0}};
      if ((access_state_reg == ACCESS_MODIFY) && access_write_reg) ram_wr_en[access_ram_reg] = 1'b1;
      ram_wr_addr = access_word_reg;
      ram_wr_data = access_merged;
    end
  end

  assign wrd_rvalid = wrd_rvalid_reg;
  assign wrd_weights = wrd_weights_reg;
  assign wt_req_ready = (access_state_reg == ACCESS_IDLE) && !init_busy_reg;
  assign wt_rsp_valid = wt_rsp_valid_reg;
  assign wt_rsp_data = wt_rsp_data_reg;
  assign wt_init_busy = init_busy_reg;

endmodule
