// Radius memory of the growth engine. Nine 1R1W banks are selected by (layer
// mod 3, row mod 3) and each word holds one row of MQ_SLOTS entries, so the
// seven rows around a detector sit in seven different banks. A read takes one
// even and one odd slot from every bank, which together are the slots w and
// w + 1 the visit needs, and moves them to their row positions. Writes are
// masked per entry, and a write in any of the three cycles of a read is merged
// into the entries it hits. In the lsx build the O rows from MQ_PATCH_ROWS on
// are folded into the upper entries of the word MQ_PATCH_ROWS rows below, so a
// row quotient from ROWS_PER_BANK on sets the half bit of its row position.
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
  parameter LSX = 0;
  `include "mq_defs.vh"

  localparam ENTRY_W = 7;
  localparam WORD_W = MQ_SLOTS * ENTRY_W;
  localparam PAD_SLOTS = 1 << MQ_SLOT_W;
  localparam HALF_SLOTS = PAD_SLOTS / 2;
  localparam HALF_W = (MQ_SLOT_W > 1) ? MQ_SLOT_W - 1 : 1;
  localparam BANKS = 9;
  localparam ROWS_PER_BANK = (MQ_PATCH_ROWS + 2) / 3;
  localparam LAYERS_BANK0 = (MQ_LAYERS + 2) / 3;
  localparam LAYERS_BANK1 = (MQ_LAYERS + 1) / 3;
  localparam LAYERS_BANK2 = MQ_LAYERS / 3;
  localparam BANK_ADDR_W = $clog2(LAYERS_BANK0 * ROWS_PER_BANK);
  localparam PAIR_W = 2 * ENTRY_W;
  localparam HALF_OFFSET = MQ_FOLD_SLOT / 2;

  // {quotient, remainder} of a layer or a row, rows padded to the layer width
  localparam CODE_W = MQ_LAYER_W + 2;

  // Row positions around the visit. Self, down and up need the slot s, the
  // others the even and the odd entry of the pair (w, w + 1).
  localparam POSITIONS = 7;
  localparam POS_SELF = 0;
  localparam POS_DOWN = 1;
  localparam POS_UP = 2;
  localparam POS_NORTH = 3;
  localparam POS_SOUTH = 4;
  localparam POS_DOWN_NORTH = 5;
  localparam POS_UP_SOUTH = 6;
  localparam SINGLE_POSITIONS = 3;

  // cells 0 to 2 hold the single entries, then an even and an odd cell per pair
  localparam CELLS = SINGLE_POSITIONS + 2 * (POSITIONS - SINGLE_POSITIONS);
  localparam CELL_SLOT = 0;
  localparam CELL_EVEN = 1;
  localparam CELL_ODD = 2;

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

  integer cell_index;
  integer direction;
  integer layer_residue;
  integer row_residue;
  genvar layer_index;
  genvar row_index;

  function automatic integer cell_position;
    input integer index;
    begin
      if (index < SINGLE_POSITIONS) cell_position = index;
      else cell_position = SINGLE_POSITIONS + (index - SINGLE_POSITIONS) / 2;
    end
  endfunction

  function automatic integer cell_kind;
    input integer index;
    begin
      if (index < SINGLE_POSITIONS) cell_kind = CELL_SLOT;
      else if ((index - SINGLE_POSITIONS) % 2 == 0) cell_kind = CELL_EVEN;
      else cell_kind = CELL_ODD;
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

  // Slots 2 * index + parity of a padded row word, picked by a mux tree
  function automatic [ENTRY_W-1:0] half_entry;
    input [PAD_SLOTS*ENTRY_W-1:0] word;
    input parity;
    input [HALF_W-1:0] index;
    reg [HALF_SLOTS*ENTRY_W-1:0] level;
    integer depth;
    integer item;
    begin
      for (item = 0; item < HALF_SLOTS; item = item + 1) begin
        level[item*ENTRY_W+:ENTRY_W] = parity ? word[(2*item+1)*ENTRY_W+:ENTRY_W] :
            word[(2*item)*ENTRY_W+:ENTRY_W];
      end
      for (depth = 0; depth < MQ_SLOT_W - 1; depth = depth + 1) begin
        for (item = 0; item < (HALF_SLOTS >> (depth + 1)); item = item + 1) begin
          level[item*ENTRY_W+:ENTRY_W] = index[depth] ? level[(2*item+1)*ENTRY_W+:ENTRY_W] :
              level[(2*item)*ENTRY_W+:ENTRY_W];
        end
      end
      half_entry = level[0+:ENTRY_W];
    end
  endfunction

  // West slot of a visit. Slot -1 and slot MQ_SLOTS wrap, and only directions
  // without a detector point there.
  function automatic [MQ_SLOT_W-1:0] west_slot;
    input odd;
    input [MQ_SLOT_W-1:0] slot;
    begin
      west_slot = odd ? slot - 1'b1 : slot;
    end
  endfunction

  // Halves of (w, w + 1): the even slot is (w + 1) / 2 and the odd one w / 2
  function automatic [HALF_W-1:0] even_index;
    input odd;
    input [MQ_SLOT_W-1:0] slot;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [MQ_SLOT_W-1:0] east;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      east = west_slot(odd, slot) + 1'b1;
      even_index = east[MQ_SLOT_W-1:MQ_SLOT_W-HALF_W];
    end
  endfunction

  function automatic [HALF_W-1:0] odd_index;
    input odd;
    input [MQ_SLOT_W-1:0] slot;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [MQ_SLOT_W-1:0] west;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      west = west_slot(odd, slot);
      odd_index = west[MQ_SLOT_W-1:MQ_SLOT_W-HALF_W];
    end
  endfunction

  // {odd, even} entries of a row position with its half bit
  function automatic [PAIR_W-1:0] slot_pair_half;
    input [PAD_SLOTS*ENTRY_W-1:0] word;
    input odd;
    input [MQ_SLOT_W-1:0] slot;
    input half;
    reg [HALF_W-1:0] offset;
    begin
      offset = half ? HALF_OFFSET[HALF_W-1:0] : {HALF_W{1'b0}};
      slot_pair_half = {
        half_entry(word, 1'b1, odd_index(odd, slot) + offset),
        half_entry(word, 1'b0, even_index(odd, slot) + offset)
      };
    end
  endfunction

  // Row code of the word that holds a row, with its half bit on top. A row
  // below zero or past the graph stays out of reach of every write.
  function automatic [CODE_W:0] fold_code;
    input [CODE_W-1:0] code;
    reg [CODE_W-3:0] quotient;
    reg half;
    begin
      quotient = code[CODE_W-1:2];
      half = (LSX != 0) && (quotient >= ROWS_PER_BANK[CODE_W-3:0]);
      if (half) quotient = quotient - ROWS_PER_BANK[CODE_W-3:0];
      fold_code = {half, quotient, code[1:0]};
    end
  endfunction

  function automatic [ENTRY_W-1:0] pair_cell;
    input [PAIR_W-1:0] pair;
    input integer kind;
    input slot_odd;
    begin
      if ((kind == CELL_ODD) || ((kind == CELL_SLOT) && slot_odd))
        pair_cell = pair[ENTRY_W+:ENTRY_W];
      else pair_cell = pair[0+:ENTRY_W];
    end
  endfunction

  function automatic [PAIR_W-1:0] pick_pair;
    input [1:0] select;
    input [PAIR_W-1:0] first;
    input [PAIR_W-1:0] second;
    input [PAIR_W-1:0] third;
    begin
      case (select)
        2'd0: pick_pair = first;
        2'd1: pick_pair = second;
        default: pick_pair = third;
      endcase
    end
  endfunction

  // Bank addresses
  wire [BANKS-1:0] read_enable;
  wire [BANKS*BANK_ADDR_W-1:0] read_address;
  wire [2:0] residue_half;
  wire [3:0] write_bank;
  wire [BANK_ADDR_W-1:0] write_address;

  mq_radius_address #(
      .D_MAX(D_MAX),
      .LSX  (LSX)
  ) address (
      .rd_valid(rd_valid),
      .rd_layer_quotient(rd_layer_quotient),
      .rd_layer_remainder(rd_layer_remainder),
      .rd_row_quotient(rd_row_quotient),
      .rd_row_remainder(rd_row_remainder),
      .read_enable(read_enable),
      .read_address(read_address),
      .read_half(residue_half),
      .wr_layer_quotient(wr_layer_quotient),
      .wr_layer_remainder(wr_layer_remainder),
      .wr_row_quotient(wr_row_quotient),
      .wr_row_remainder(wr_row_remainder),
      .write_bank(write_bank),
      .write_address(write_address)
  );

  reg [WORD_W-1:0] write_bit_mask;

  always @(*) begin
    for (cell_index = 0; cell_index < MQ_SLOTS; cell_index = cell_index + 1) begin
      write_bit_mask[cell_index*ENTRY_W+:ENTRY_W] = {ENTRY_W{wr_mask[cell_index]}};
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
            .rd_addr(read_address[(layer_index*3+row_index)*BANK_ADDR_W+:BANK_ADDR_W]),
            .rd_data(bank_data[layer_index*3+row_index])
        );
      end
    end
  endgenerate

  // Write forwarding. A read compares the write's layer and row with its own
  // three layers and rows, and takes the written cells of the pair it needs.
  wire [CODE_W-1:0] write_layer_code = {wr_layer_quotient, wr_layer_remainder};
  wire [CODE_W-1:0] write_row_code = {
    {(MQ_LAYER_W - MQ_ROW_W) {1'b0}}, wr_row_quotient, wr_row_remainder
  };
  wire [CODE_W-1:0] write_layer_down = code_step(write_layer_code, -1);
  wire [CODE_W-1:0] write_layer_up = code_step(write_layer_code, 1);
  wire [CODE_W-1:0] write_row_down = code_step(write_row_code, -1);
  wire [CODE_W-1:0] write_row_up = code_step(write_row_code, 1);
  // Every write that can meet a read in flight carries one entry in all its
  // slots (a lane's entry, or the zeros of a clear), so the forwarded value
  // is the first entry. The row writes of the init and the load carry other
  // words, but no read is in flight in those phases.
  wire [ENTRY_W-1:0] write_entry = wr_data[ENTRY_W-1:0];
  wire [PAD_SLOTS-1:0] write_mask_padded = {{(PAD_SLOTS - MQ_SLOTS) {1'b0}}, wr_mask};
  // a write's own half is already in its mask
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CODE_W:0] write_row_fold = fold_code(write_row_code);
  /* verilator lint_on UNUSEDSIGNAL */

  // Half bits of the row positions of a read
  function automatic [POSITIONS-1:0] position_halves;
    input [CODE_W-1:0] row_code;
    reg [CODE_W:0] folded;
    integer position;
    begin
      for (position = 0; position < POSITIONS; position = position + 1) begin
        folded = fold_code(code_step(row_code, row_step(position)));
        position_halves[position] = folded[CODE_W];
      end
    end
  endfunction

  // Forwarding compares the folded words, and the mask bits of a position's
  // own half decide which of its entries are taken.
  function automatic [CELLS-1:0] forward_hits;
    input [CODE_W-1:0] layer_code;
    input [CODE_W-1:0] row_code;
    input odd;
    input [MQ_SLOT_W-1:0] slot;
    reg [2:0] layer_match;
    reg [2:0] row_match;
    reg [POSITIONS-1:0] position_hit;
    reg [POSITIONS-1:0] position_half;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [CODE_W:0] position_fold;
    /* verilator lint_on UNUSEDSIGNAL */
    reg [HALF_W-1:0] offset;
    reg even_written;
    reg odd_written;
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
      position_half  = position_halves(row_code);
      for (position = 0; position < POSITIONS; position = position + 1) begin
        position_hit[position] = wr_valid && layer_match[layer_step(position)+1] &&
            row_match[row_step(position)+1];
        if (LSX != 0) begin
          position_fold = fold_code(code_step(row_code, row_step(position)));
          position_hit[position] = wr_valid && layer_match[layer_step(position)+1] &&
              (position_fold[CODE_W-1:0] == write_row_fold[CODE_W-1:0]);
        end
      end
      for (index = 0; index < CELLS; index = index + 1) begin
        offset = position_half[cell_position(index)] ? HALF_OFFSET[HALF_W-1:0] : {HALF_W{1'b0}};
        even_written = write_mask_padded[{even_index(odd, slot)+offset, 1'b0}];
        odd_written = write_mask_padded[{odd_index(odd, slot)+offset, 1'b1}];
        forward_hits[index] = position_hit[cell_position(index)] &&
            ((cell_kind(index) == CELL_ODD) || ((cell_kind(index) == CELL_SLOT) && slot[0]) ?
             odd_written : even_written);
      end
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
  reg [CELLS-1:0] stage1_pending_reg;
  reg [ENTRY_W-1:0] stage1_pending_entry_reg;
  reg [2:0] stage1_residue_half_reg;
  reg [CELLS*ENTRY_W-1:0] stage2_cells_reg;

  wire [CODE_W-1:0] read_layer_code = {rd_layer_quotient, rd_layer_remainder};
  wire [CODE_W-1:0] read_row_code = {
    {(MQ_LAYER_W - MQ_ROW_W) {1'b0}}, rd_row_quotient, rd_row_remainder
  };
  wire [CELLS-1:0] hit0 = forward_hits(read_layer_code, read_row_code, rd_row_odd, rd_slot);
  wire [CELLS-1:0] hit1 = forward_hits(
      stage1_layer_code_reg, stage1_row_code_reg, stage1_odd_reg, stage1_slot_reg
  );
  wire [CELLS-1:0] hit2 = forward_hits(
      stage2_layer_code_reg, stage2_row_code_reg, stage2_odd_reg, stage2_slot_reg
  );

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
    stage1_pending_entry_reg <= write_entry;
    stage1_residue_half_reg <= residue_half;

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
  reg [CELLS*ENTRY_W-1:0] cells_next;
  reg [ENTRY_W-1:0] stage1_cell;
  integer row_position;
  integer step_index;

  always @(*) begin
    for (layer_residue = 0; layer_residue < 3; layer_residue = layer_residue + 1) begin
      for (row_residue = 0; row_residue < 3; row_residue = row_residue + 1) begin
        bank_pair[layer_residue][row_residue] = slot_pair_half(
          {
            {((PAD_SLOTS - MQ_SLOTS) * ENTRY_W) {1'b0}}, bank_data[layer_residue*3+row_residue]
          },
          stage1_odd_reg,
          stage1_slot_reg,
          stage1_residue_half_reg[row_residue]
        );
      end
    end

    // layer step first, then row step
    for (step_index = 0; step_index < 3; step_index = step_index + 1) begin
      for (row_residue = 0; row_residue < 3; row_residue = row_residue + 1) begin
        layer_pair[step_index][row_residue] = pick_pair(
          residue_step(
            stage1_layer_code_reg[1:0], step_index - 1
          ),
          bank_pair[0][row_residue],
          bank_pair[1][row_residue],
          bank_pair[2][row_residue]
        );
      end
    end

    for (row_position = 0; row_position < POSITIONS; row_position = row_position + 1) begin
      position_pair[row_position] = pick_pair(
        residue_step(
          stage1_row_code_reg[1:0], row_step(row_position)
        ),
        layer_pair[layer_step(
          row_position
        )+1][0],
        layer_pair[layer_step(
          row_position
        )+1][1],
        layer_pair[layer_step(
          row_position)+1][2]
      );
    end

    for (cell_index = 0; cell_index < CELLS; cell_index = cell_index + 1) begin
      stage1_cell = pair_cell(position_pair[cell_position(cell_index)], cell_kind(cell_index),
                              stage1_slot_reg[0]);
      if (stage1_pending_reg[cell_index]) stage1_cell = stage1_pending_entry_reg;
      if (hit1[cell_index]) stage1_cell = write_entry;
      cells_next[cell_index*ENTRY_W+:ENTRY_W] = stage1_cell;
    end
  end

  always @(posedge clk) begin
    stage2_cells_reg <= cells_next;
  end

  // Last write, the cells put in direction order, and directions without a
  // detector read as zero
  reg [CELLS*ENTRY_W-1:0] cells_final;
  reg [ENTRY_W-1:0] stage2_cell;
  reg [ENTRY_W-1:0] self_next;
  reg [MQ_DIRS*ENTRY_W-1:0] near_next;
  reg west_odd;

  // {east, west} of a pair position, from its even and odd cells
  function automatic [PAIR_W-1:0] west_east;
    input [CELLS*ENTRY_W-1:0] cells;
    input integer position;
    input west_odd_slot;
    reg [ENTRY_W-1:0] even_cell;
    reg [ENTRY_W-1:0] odd_cell;
    begin
      even_cell = cells[(SINGLE_POSITIONS+2*(position-SINGLE_POSITIONS))*ENTRY_W+:ENTRY_W];
      odd_cell  = cells[(SINGLE_POSITIONS+2*(position-SINGLE_POSITIONS)+1)*ENTRY_W+:ENTRY_W];
      west_east = west_odd_slot ? {even_cell, odd_cell} : {odd_cell, even_cell};
    end
  endfunction

  always @(*) begin
    for (cell_index = 0; cell_index < CELLS; cell_index = cell_index + 1) begin
      stage2_cell = stage2_cells_reg[cell_index*ENTRY_W+:ENTRY_W];
      if (hit2[cell_index]) stage2_cell = write_entry;
      cells_final[cell_index*ENTRY_W+:ENTRY_W] = stage2_cell;
    end

    west_odd = stage2_odd_reg ^ stage2_slot_reg[0];
    self_next = cells_final[POS_SELF*ENTRY_W+:ENTRY_W];
    near_next[MQ_DIR_DN*ENTRY_W+:ENTRY_W] = cells_final[POS_DOWN*ENTRY_W+:ENTRY_W];
    near_next[MQ_DIR_UP*ENTRY_W+:ENTRY_W] = cells_final[POS_UP*ENTRY_W+:ENTRY_W];
    {near_next[MQ_DIR_NE*ENTRY_W+:ENTRY_W], near_next[MQ_DIR_NW*ENTRY_W+:ENTRY_W]} =
        west_east(cells_final, POS_NORTH, west_odd);
    {near_next[MQ_DIR_SE*ENTRY_W+:ENTRY_W], near_next[MQ_DIR_SW*ENTRY_W+:ENTRY_W]} =
        west_east(cells_final, POS_SOUTH, west_odd);
    {near_next[MQ_DIR_DNE*ENTRY_W+:ENTRY_W], near_next[MQ_DIR_DNW*ENTRY_W+:ENTRY_W]} =
        west_east(cells_final, POS_DOWN_NORTH, west_odd);
    {near_next[MQ_DIR_USE*ENTRY_W+:ENTRY_W], near_next[MQ_DIR_USW*ENTRY_W+:ENTRY_W]} =
        west_east(cells_final, POS_UP_SOUTH, west_odd);
    for (direction = 0; direction < MQ_DIRS; direction = direction + 1) begin
      if (!stage2_exists_reg[direction]) near_next[direction*ENTRY_W+:ENTRY_W] = {ENTRY_W{1'b0}};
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
