// Radius memory of the growth engine. Nine 1R1W banks are selected by (layer
// mod 3, row mod 3) and each word holds one row of MQ_SLOTS entries, so the
// seven rows around a detector sit in seven different banks. A read takes the
// slot pair (w, w + 1) from every bank, moves the pairs to their row positions
// and keeps the eleven entries of a visit. Writes are masked per entry, and a
// write in any of the three cycles of a read is merged into the entries it hits.
module mq_radius_mem (
    clk,
    rst_n,
    rd_valid,
    rd_layer_quotient,
    rd_layer_remainder,
    rd_row_quotient,
    rd_row_remainder,
    rd_row_odd,
    rd_slot,
    rd_exists,
    rd_out_valid,
    rd_self,
    rd_near,
    wr_valid,
    wr_layer_quotient,
    wr_layer_remainder,
    wr_row_quotient,
    wr_row_remainder,
    wr_mask,
    wr_data
);

  parameter D_MAX = 17;
  `include "mq_defs.vh"

  localparam ENTRY_W = 7;
  localparam WORD_W = MQ_SLOTS * ENTRY_W;
  localparam PAD_SLOTS = 1 << MQ_SLOT_W;
  localparam BANKS = 9;
  localparam ROWS_PER_BANK = (MQ_ROWS + 2) / 3;
  localparam LAYERS_BANK0 = (MQ_LAYERS + 2) / 3;
  localparam LAYERS_BANK1 = (MQ_LAYERS + 1) / 3;
  localparam LAYERS_BANK2 = MQ_LAYERS / 3;
  localparam BANK_ADDR_W = $clog2(LAYERS_BANK0 * ROWS_PER_BANK);
  localparam PAIR_W = 2 * ENTRY_W;

  // {quotient, remainder} of a layer or a row, rows padded to the layer width
  localparam CODE_W = MQ_LAYER_W + 2;

  // row positions around the visit, and the entries taken from them
  localparam POSITIONS = 7;
  localparam POS_SELF = 0;
  localparam POS_NORTH = 1;
  localparam POS_SOUTH = 2;
  localparam POS_DOWN = 3;
  localparam POS_DOWN_NORTH = 4;
  localparam POS_UP = 5;
  localparam POS_UP_SOUTH = 6;
  localparam ENTRIES = MQ_DIRS + 1;
  localparam ENTRY_SELF = MQ_DIRS;
  localparam SIDE_WEST = 0;
  localparam SIDE_EAST = 1;
  localparam SIDE_SLOT = 2;

  input wire clk;
  input wire rst_n;

  input wire rd_valid;
  input wire [MQ_LAYER_W-1:0] rd_layer_quotient;
  input wire [1:0] rd_layer_remainder;
  input wire [MQ_ROW_W-1:0] rd_row_quotient;
  input wire [1:0] rd_row_remainder;
  input wire rd_row_odd;
  input wire [MQ_SLOT_W-1:0] rd_slot;
  input wire [MQ_DIRS-1:0] rd_exists;
  output reg rd_out_valid;
  output reg [ENTRY_W-1:0] rd_self;
  output reg [MQ_DIRS*ENTRY_W-1:0] rd_near;

  input wire wr_valid;
  input wire [MQ_LAYER_W-1:0] wr_layer_quotient;
  input wire [1:0] wr_layer_remainder;
  input wire [MQ_ROW_W-1:0] wr_row_quotient;
  input wire [1:0] wr_row_remainder;
  input wire [MQ_SLOTS-1:0] wr_mask;
  input wire [WORD_W-1:0] wr_data;

  integer entry;
  integer layer_residue;
  integer row_residue;
  genvar layer_index;
  genvar row_index;

  function automatic integer entry_position;
    /* verilator lint_off UNUSEDSIGNAL */
    input integer index;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      case (index[MQ_DIR_W-1:0])
        MQ_DIR_NW, MQ_DIR_NE: entry_position = POS_NORTH;
        MQ_DIR_SW, MQ_DIR_SE: entry_position = POS_SOUTH;
        MQ_DIR_DN: entry_position = POS_DOWN;
        MQ_DIR_UP: entry_position = POS_UP;
        MQ_DIR_DNW, MQ_DIR_DNE: entry_position = POS_DOWN_NORTH;
        MQ_DIR_USW, MQ_DIR_USE: entry_position = POS_UP_SOUTH;
        default: entry_position = POS_SELF;
      endcase
    end
  endfunction

  function automatic integer entry_side;
    /* verilator lint_off UNUSEDSIGNAL */
    input integer index;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      case (index[MQ_DIR_W-1:0])
        MQ_DIR_NW, MQ_DIR_SW, MQ_DIR_DNW, MQ_DIR_USW: entry_side = SIDE_WEST;
        MQ_DIR_NE, MQ_DIR_SE, MQ_DIR_DNE, MQ_DIR_USE: entry_side = SIDE_EAST;
        default: entry_side = SIDE_SLOT;
      endcase
    end
  endfunction

  function automatic integer layer_step;
    input integer position;
    begin
      case (position)
        POS_DOWN, POS_DOWN_NORTH: layer_step = -1;
        POS_UP, POS_UP_SOUTH: layer_step = 1;
        default: layer_step = 0;
      endcase
    end
  endfunction

  function automatic integer row_step;
    input integer position;
    begin
      case (position)
        POS_NORTH, POS_DOWN_NORTH: row_step = -1;
        POS_SOUTH, POS_UP_SOUTH: row_step = 1;
        default: row_step = 0;
      endcase
    end
  endfunction

  function automatic [1:0] residue_step;
    input [1:0] centre;
    input integer step;
    begin
      if (step > 0) residue_step = (centre == 2'd2) ? 2'd0 : centre + 2'd1;
      else if (step < 0) residue_step = (centre == 2'd0) ? 2'd2 : centre - 2'd1;
      else residue_step = centre;
    end
  endfunction

  // The quotient wraps below zero, which no write can match.
  function automatic [CODE_W-1:0] code_step;
    input [CODE_W-1:0] code;
    input integer step;
    reg [CODE_W-3:0] quotient;
    begin
      quotient = code[CODE_W-1:2];
      if ((step > 0) && (code[1:0] == 2'd2)) quotient = quotient + 1'b1;
      if ((step < 0) && (code[1:0] == 2'd0)) quotient = quotient - 1'b1;
      code_step = {quotient, residue_step(code[1:0], step)};
    end
  endfunction

  function automatic integer bank_layers;
    input integer residue;
    begin
      if (residue == 0) bank_layers = LAYERS_BANK0;
      else if (residue == 1) bank_layers = LAYERS_BANK1;
      else bank_layers = LAYERS_BANK2;
    end
  endfunction

  function automatic [ENTRY_W-1:0] slot_entry;
    input [PAD_SLOTS*ENTRY_W-1:0] word;
    input [MQ_SLOT_W-1:0] index;
    begin
      slot_entry = word[index*ENTRY_W+:ENTRY_W];
    end
  endfunction

  // West and east slot of a visit. Slot -1 and slot MQ_SLOTS wrap, and only
  // directions without a detector point there.
  function automatic [MQ_SLOT_W-1:0] west_slot;
    input odd;
    input [MQ_SLOT_W-1:0] slot;
    begin
      west_slot = odd ? slot - 1'b1 : slot;
    end
  endfunction

  // Bank addresses of the read
  localparam CALC_W = 16;
  localparam [CALC_W-1:0] ROWS_PER_BANK_C = ROWS_PER_BANK[CALC_W-1:0];

  wire [CALC_W-1:0] centre_word = {{(CALC_W - MQ_LAYER_W) {1'b0}}, rd_layer_quotient} *
      ROWS_PER_BANK_C + {{(CALC_W - MQ_ROW_W) {1'b0}}, rd_row_quotient};

  reg [BANK_ADDR_W-1:0] read_address[0:BANKS-1];
  reg [BANKS-1:0] read_enable;
  reg [CALC_W-1:0] bank_word;
  /* verilator lint_off UNUSEDSIGNAL */
  integer depth_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    for (layer_residue = 0; layer_residue < 3; layer_residue = layer_residue + 1) begin
      for (row_residue = 0; row_residue < 3; row_residue = row_residue + 1) begin
        bank_word = centre_word;
        if ((rd_layer_remainder == 2'd2) && (layer_residue == 0))
          bank_word = bank_word + ROWS_PER_BANK_C;
        if ((rd_layer_remainder == 2'd0) && (layer_residue == 2))
          bank_word = bank_word - ROWS_PER_BANK_C;
        if ((rd_row_remainder == 2'd2) && (row_residue == 0)) bank_word = bank_word + 1'b1;
        if ((rd_row_remainder == 2'd0) && (row_residue == 2)) bank_word = bank_word - 1'b1;
        depth_count = bank_layers(layer_residue) * ROWS_PER_BANK;
        // A row below zero wraps to a large word and is not read either.
        read_enable[layer_residue*3+row_residue] = rd_valid && (bank_word < depth_count[CALC_W-1:0]);
        read_address[layer_residue*3+row_residue] = bank_word[BANK_ADDR_W-1:0];
      end
    end
  end

  // Write decode
  wire [3:0] write_bank = {2'b00, wr_layer_remainder} * 4'd3 + {2'b00, wr_row_remainder};
  wire [CALC_W-1:0] write_word = {{(CALC_W - MQ_LAYER_W) {1'b0}}, wr_layer_quotient} *
      ROWS_PER_BANK_C + {{(CALC_W - MQ_ROW_W) {1'b0}}, wr_row_quotient};
  wire [BANK_ADDR_W-1:0] write_address = write_word[BANK_ADDR_W-1:0];
  wire unused_write_word = |write_word[CALC_W-1:BANK_ADDR_W];

  reg [WORD_W-1:0] write_bit_mask;

  always @(*) begin
    for (entry = 0; entry < MQ_SLOTS; entry = entry + 1) begin
      write_bit_mask[entry*ENTRY_W+:ENTRY_W] = {ENTRY_W{wr_mask[entry]}};
    end
  end

  // Banks
  wire [WORD_W-1:0] bank_data[0:BANKS-1];

  generate
    for (layer_index = 0; layer_index < 3; layer_index = layer_index + 1) begin : g_layer
      for (row_index = 0; row_index < 3; row_index = row_index + 1) begin : g_row
        mq_ram_1r1w_mask #(
            .DEPTH (bank_layers(layer_index) * ROWS_PER_BANK),
            .WIDTH (WORD_W),
            .ADDR_W(BANK_ADDR_W)
        ) ram (
            .clk(clk),
            .wr_en(wr_valid && (write_bank == layer_index * 3 + row_index)),
            .wr_addr(write_address),
            .wr_data(wr_data),
            .wr_mask(write_bit_mask),
            .rd_en(read_enable[layer_index*3+row_index]),
            .rd_addr(read_address[layer_index*3+row_index]),
            .rd_data(bank_data[layer_index*3+row_index])
        );
      end
    end
  endgenerate

  // Write forwarding. A read compares the write's layer and row with its own
  // three layers and rows, and takes the written entries of the pair it needs.
  wire [CODE_W-1:0] write_layer_code = {wr_layer_quotient, wr_layer_remainder};
  wire [CODE_W-1:0] write_row_code = {
    {(MQ_LAYER_W - MQ_ROW_W) {1'b0}}, wr_row_quotient, wr_row_remainder
  };
  wire [CODE_W-1:0] write_layer_down = code_step(write_layer_code, -1);
  wire [CODE_W-1:0] write_layer_up = code_step(write_layer_code, 1);
  wire [CODE_W-1:0] write_row_down = code_step(write_row_code, -1);
  wire [CODE_W-1:0] write_row_up = code_step(write_row_code, 1);
  wire [PAD_SLOTS*ENTRY_W-1:0] write_padded = {
    {((PAD_SLOTS - MQ_SLOTS) * ENTRY_W) {1'b0}}, wr_data
  };
  wire [PAD_SLOTS-1:0] write_mask_padded = {{(PAD_SLOTS - MQ_SLOTS) {1'b0}}, wr_mask};

  // entries of the write that a read at this centre takes, and their data pair
  function automatic [ENTRIES-1:0] forward_hits;
    input [CODE_W-1:0] layer_code;
    input [CODE_W-1:0] row_code;
    input odd;
    input [MQ_SLOT_W-1:0] slot;
    reg [2:0] layer_match;
    reg [2:0] row_match;
    reg [POSITIONS-1:0] position_hit;
    reg [MQ_SLOT_W-1:0] west;
    reg west_written;
    reg east_written;
    integer position;
    integer index;
    begin
      // a read layer one below the write sees it one layer up, and so on
      layer_match[0] = (layer_code == write_layer_up);
      layer_match[1] = (layer_code == write_layer_code);
      layer_match[2] = (layer_code == write_layer_down);
      row_match[0]   = (row_code == write_row_up);
      row_match[1]   = (row_code == write_row_code);
      row_match[2]   = (row_code == write_row_down);
      for (position = 0; position < POSITIONS; position = position + 1) begin
        position_hit[position] = wr_valid && layer_match[layer_step(position)+1] &&
            row_match[row_step(position)+1];
      end
      forward_hits = {ENTRIES{1'b0}};
      west = west_slot(odd, slot);
      west_written = write_mask_padded[west];
      east_written = write_mask_padded[west+1'b1];
      for (index = 0; index < ENTRIES; index = index + 1) begin
        case (entry_side(
            index
        ))
          SIDE_WEST: forward_hits[index] = position_hit[entry_position(index)] && west_written;
          SIDE_EAST: forward_hits[index] = position_hit[entry_position(index)] && east_written;
          default:
          forward_hits[index] = position_hit[entry_position(index)] &&
              (odd ? east_written : west_written);
        endcase
      end
    end
  endfunction

  function automatic [PAIR_W-1:0] slot_pair;
    input [PAD_SLOTS*ENTRY_W-1:0] word;
    input odd;
    input [MQ_SLOT_W-1:0] slot;
    reg [MQ_SLOT_W-1:0] west;
    begin
      west = west_slot(odd, slot);
      slot_pair = {slot_entry(word, west + 1'b1), slot_entry(word, west)};
    end
  endfunction

  function automatic [ENTRY_W-1:0] pair_entry;
    input [PAIR_W-1:0] pair;
    input integer side;
    input odd;
    begin
      if ((side == SIDE_EAST) || ((side == SIDE_SLOT) && odd)) pair_entry = pair[ENTRY_W+:ENTRY_W];
      else pair_entry = pair[0+:ENTRY_W];
    end
  endfunction

  // Read pipeline state
  reg stage1_valid_reg;
  reg stage2_valid_reg;
  reg [CODE_W-1:0] stage1_layer_code_reg;
  reg [CODE_W-1:0] stage2_layer_code_reg;
  reg [CODE_W-1:0] stage1_row_code_reg;
  reg [CODE_W-1:0] stage2_row_code_reg;
  reg stage1_odd_reg;
  reg stage2_odd_reg;
  reg [MQ_SLOT_W-1:0] stage1_slot_reg;
  reg [MQ_SLOT_W-1:0] stage2_slot_reg;
  reg [MQ_DIRS-1:0] stage1_exists_reg;
  reg [MQ_DIRS-1:0] stage2_exists_reg;
  reg [ENTRIES-1:0] stage1_pending_reg;
  reg [PAIR_W-1:0] stage1_pending_pair_reg;
  reg [ENTRIES*ENTRY_W-1:0] stage2_entries_reg;

  wire [CODE_W-1:0] read_layer_code = {rd_layer_quotient, rd_layer_remainder};
  wire [CODE_W-1:0] read_row_code = {
    {(MQ_LAYER_W - MQ_ROW_W) {1'b0}}, rd_row_quotient, rd_row_remainder
  };
  wire [ENTRIES-1:0] hit0 = forward_hits(read_layer_code, read_row_code, rd_row_odd, rd_slot);
  wire [ENTRIES-1:0] hit1 = forward_hits(
      stage1_layer_code_reg, stage1_row_code_reg, stage1_odd_reg, stage1_slot_reg
  );
  wire [ENTRIES-1:0] hit2 = forward_hits(
      stage2_layer_code_reg, stage2_row_code_reg, stage2_odd_reg, stage2_slot_reg
  );
  wire [PAIR_W-1:0] write_pair0 = slot_pair(write_padded, rd_row_odd, rd_slot);
  wire [PAIR_W-1:0] write_pair1 = slot_pair(write_padded, stage1_odd_reg, stage1_slot_reg);
  wire [PAIR_W-1:0] write_pair2 = slot_pair(write_padded, stage2_odd_reg, stage2_slot_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid_reg <= 1'b0;
      stage2_valid_reg <= 1'b0;
    end else begin
      stage1_valid_reg <= rd_valid;
      stage2_valid_reg <= stage1_valid_reg;
    end
  end

  always @(posedge clk) begin
    stage1_layer_code_reg <= read_layer_code;
    stage1_row_code_reg <= read_row_code;
    stage1_odd_reg <= rd_row_odd;
    stage1_slot_reg <= rd_slot;
    stage1_exists_reg <= rd_exists;
    stage1_pending_reg <= hit0;
    stage1_pending_pair_reg <= write_pair0;

    stage2_layer_code_reg <= stage1_layer_code_reg;
    stage2_row_code_reg <= stage1_row_code_reg;
    stage2_odd_reg <= stage1_odd_reg;
    stage2_slot_reg <= stage1_slot_reg;
    stage2_exists_reg <= stage1_exists_reg;
  end

  // Pairs of every bank, moved to the row positions
  reg [PAIR_W-1:0] bank_pair[0:2][0:2];
  reg [PAIR_W-1:0] layer_pair[0:2][0:2];
  reg [PAIR_W-1:0] position_pair[0:POSITIONS-1];
  reg [ENTRIES*ENTRY_W-1:0] entries_next;
  reg [ENTRY_W-1:0] stage1_entry;
  integer row_position;
  integer step_index;

  always @(*) begin
    for (layer_residue = 0; layer_residue < 3; layer_residue = layer_residue + 1) begin
      for (row_residue = 0; row_residue < 3; row_residue = row_residue + 1) begin
        bank_pair[layer_residue][row_residue] = slot_pair(
          {
            {((PAD_SLOTS - MQ_SLOTS) * ENTRY_W) {1'b0}}, bank_data[layer_residue*3+row_residue]
          },
          stage1_odd_reg,
          stage1_slot_reg
        );
      end
    end

    // layer step first, then row step
    for (step_index = 0; step_index < 3; step_index = step_index + 1) begin
      for (row_residue = 0; row_residue < 3; row_residue = row_residue + 1) begin
        layer_pair[step_index][row_residue] =
            bank_pair[residue_step(stage1_layer_code_reg[1:0], step_index-1)][row_residue];
      end
    end

    for (row_position = 0; row_position < POSITIONS; row_position = row_position + 1) begin
      position_pair[row_position] = layer_pair[layer_step(row_position)+1][
          residue_step(stage1_row_code_reg[1:0], row_step(row_position))];
    end

    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      stage1_entry =
          pair_entry(position_pair[entry_position(entry)], entry_side(entry), stage1_odd_reg);
      if (stage1_pending_reg[entry])
        stage1_entry = pair_entry(stage1_pending_pair_reg, entry_side(entry), stage1_odd_reg);
      if (hit1[entry]) stage1_entry = pair_entry(write_pair1, entry_side(entry), stage1_odd_reg);
      entries_next[entry*ENTRY_W+:ENTRY_W] = stage1_entry;
    end
  end

  always @(posedge clk) begin
    stage2_entries_reg <= entries_next;
  end

  // Last write, then directions without a detector read as zero
  reg [ENTRY_W-1:0] self_next;
  reg [MQ_DIRS*ENTRY_W-1:0] near_next;
  reg [ENTRY_W-1:0] entry_value;

  always @(*) begin
    self_next = stage2_entries_reg[ENTRY_SELF*ENTRY_W+:ENTRY_W];
    if (hit2[ENTRY_SELF]) self_next = pair_entry(write_pair2, SIDE_SLOT, stage2_odd_reg);
    for (entry = 0; entry < MQ_DIRS; entry = entry + 1) begin
      entry_value = stage2_entries_reg[entry*ENTRY_W+:ENTRY_W];
      if (hit2[entry]) entry_value = pair_entry(write_pair2, entry_side(entry), stage2_odd_reg);
      if (!stage2_exists_reg[entry]) entry_value = {ENTRY_W{1'b0}};
      near_next[entry*ENTRY_W+:ENTRY_W] = entry_value;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_out_valid <= 1'b0;
    end else begin
      rd_out_valid <= stage2_valid_reg;
    end
  end

  always @(posedge clk) begin
    rd_self <= self_next;
    rd_near <= near_next;
  end

endmodule
