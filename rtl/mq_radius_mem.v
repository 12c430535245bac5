// Radius memory of the growth engine. Nine 1R1W banks are selected by (layer
// mod 3, row mod 3), and each word holds one row of MQ_SLOTS detectors, so a
// read of detector (l, u, s) gets rows u - 1 to u + 1 of layers l - 1 to l + 1
// in a single cycle. The read is three cycles deep and merges every row write
// up to and including its third cycle, so the caller only has to watch writes
// that come after the data is out.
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
    rd_row_word,
    wr_valid,
    wr_layer_quotient,
    wr_layer_remainder,
    wr_row_quotient,
    wr_row_remainder,
    wr_data
);

  parameter D_MAX = 17;
  `include "mq_defs.vh"

  localparam ENTRY_W = 7;
  localparam WORD_W = MQ_SLOTS * ENTRY_W;
  localparam BANKS = 9;
  localparam ROWS_PER_BANK = (MQ_ROWS + 2) / 3;
  localparam LAYERS_BANK0 = (MQ_LAYERS + 2) / 3;
  localparam LAYERS_BANK1 = (MQ_LAYERS + 1) / 3;
  localparam LAYERS_BANK2 = MQ_LAYERS / 3;
  localparam BANK_ADDR_W = $clog2(LAYERS_BANK0 * ROWS_PER_BANK);

  // neighbourhood positions, (layer step + 1) * 3 + (row step + 1)
  localparam POS_DOWN_NORTH = 0;
  localparam POS_DOWN = 1;
  localparam POS_NORTH = 3;
  localparam POS_SELF = 4;
  localparam POS_SOUTH = 5;
  localparam POS_UP = 7;
  localparam POS_UP_SOUTH = 8;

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
  output reg [WORD_W-1:0] rd_row_word;

  input wire wr_valid;
  input wire [MQ_LAYER_W-1:0] wr_layer_quotient;
  input wire [1:0] wr_layer_remainder;
  input wire [MQ_ROW_W-1:0] wr_row_quotient;
  input wire [1:0] wr_row_remainder;
  input wire [WORD_W-1:0] wr_data;

  integer bank;
  integer position;
  genvar layer_index;
  genvar row_index;

  // Quotient of the neighbouring layer or row with residue `target`, seen from
  // a centre with residue `centre`. The top bit is set when it falls below 0.
  function [MQ_LAYER_W:0] near_quotient;
    input [MQ_LAYER_W-1:0] quotient;
    input [1:0] centre;
    input [1:0] target;
    reg [MQ_LAYER_W:0] result;
    begin
      result = {1'b0, quotient};
      if ((target == centre + 2'd1) || ((centre == 2'd2) && (target == 2'd0))) begin
        if (centre == 2'd2) result = result + 1'b1;
      end else if (target != centre) begin
        if (centre == 2'd0) result = result - 1'b1;
      end
      near_quotient = result;
    end
  endfunction

  function [1:0] residue_step;
    input [1:0] centre;
    input integer step;
    begin
      if (step > 0) residue_step = (centre == 2'd2) ? 2'd0 : centre + 2'd1;
      else if (step < 0) residue_step = (centre == 2'd0) ? 2'd2 : centre - 2'd1;
      else residue_step = centre;
    end
  endfunction

  function [ENTRY_W-1:0] slot_entry;
    input [WORD_W-1:0] word;
    input [MQ_SLOT_W:0] index;
    integer slot;
    begin
      slot_entry = {ENTRY_W{1'b0}};
      for (slot = 0; slot < MQ_SLOTS; slot = slot + 1) begin
        if (index == slot[MQ_SLOT_W:0]) slot_entry = word[slot*ENTRY_W+:ENTRY_W];
      end
    end
  endfunction

  function integer bank_layers;
    input integer residue;
    begin
      if (residue == 0) bank_layers = LAYERS_BANK0;
      else if (residue == 1) bank_layers = LAYERS_BANK1;
      else bank_layers = LAYERS_BANK2;
    end
  endfunction

  // Bank addresses of the read
  localparam CALC_W = 16;
  localparam [CALC_W-1:0] ROWS_PER_BANK_C = ROWS_PER_BANK[CALC_W-1:0];

  reg [BANK_ADDR_W-1:0] read_address[0:BANKS-1];
  reg [MQ_LAYER_W:0] bank_layer_quotient;
  reg [MQ_LAYER_W:0] bank_row_quotient;
  reg [CALC_W-1:0] bank_word;
  reg [CALC_W-1:0] bank_depth;
  /* verilator lint_off UNUSEDSIGNAL */
  integer depth_count;
  /* verilator lint_on UNUSEDSIGNAL */
  integer layer_residue;
  integer row_residue;

  always @(*) begin
    for (layer_residue = 0; layer_residue < 3; layer_residue = layer_residue + 1) begin
      for (row_residue = 0; row_residue < 3; row_residue = row_residue + 1) begin
        bank = layer_residue * 3 + row_residue;
        bank_layer_quotient =
            near_quotient(rd_layer_quotient, rd_layer_remainder, layer_residue[1:0]);
        bank_row_quotient = near_quotient({{(MQ_LAYER_W - MQ_ROW_W) {1'b0}}, rd_row_quotient},
                                          rd_row_remainder, row_residue[1:0]);
        bank_word = {{(CALC_W - MQ_LAYER_W - 1) {1'b0}}, bank_layer_quotient} * ROWS_PER_BANK_C
                  + {{(CALC_W - MQ_LAYER_W - 1) {1'b0}}, bank_row_quotient};
        depth_count = bank_layers(layer_residue) * ROWS_PER_BANK;
        bank_depth = depth_count[CALC_W-1:0];
        // Rows below the window or past the last row are masked later, but the
        // address is kept in range for the RAM model.
        if (bank_layer_quotient[MQ_LAYER_W] || bank_row_quotient[MQ_LAYER_W] ||
            (bank_row_quotient >= ROWS_PER_BANK_C[MQ_LAYER_W:0]) || (bank_word >= bank_depth)) begin
          read_address[bank] = {BANK_ADDR_W{1'b0}};
        end else begin
          read_address[bank] = bank_word[BANK_ADDR_W-1:0];
        end
      end
    end
  end

  // Write decode
  wire [3:0] write_bank = {2'b00, wr_layer_remainder} * 4'd3 + {2'b00, wr_row_remainder};
  wire [CALC_W-1:0] write_word = {{(CALC_W - MQ_LAYER_W) {1'b0}}, wr_layer_quotient} * ROWS_PER_BANK_C
                               + {{(CALC_W - MQ_ROW_W) {1'b0}}, wr_row_quotient};
  wire [BANK_ADDR_W-1:0] write_address = write_word[BANK_ADDR_W-1:0];
  wire unused_write_word = |write_word[CALC_W-1:BANK_ADDR_W];

  // Banks
  wire [WORD_W-1:0] bank_data[0:BANKS-1];

  generate
    for (layer_index = 0; layer_index < 3; layer_index = layer_index + 1) begin : g_layer
      for (row_index = 0; row_index < 3; row_index = row_index + 1) begin : g_row
        mq_ram_1r1w #(
            .DEPTH (bank_layers(layer_index) * ROWS_PER_BANK),
            .WIDTH (WORD_W),
            .ADDR_W(BANK_ADDR_W)
        ) ram (
            .clk(clk),
            .wr_en(wr_valid && (write_bank == layer_index * 3 + row_index)),
            .wr_addr(write_address),
            .wr_data(wr_data),
            .rd_en(rd_valid),
            .rd_addr(read_address[layer_index*3+row_index]),
            .rd_data(bank_data[layer_index*3+row_index])
        );
      end
    end
  endgenerate

  // Read pipeline state
  reg stage1_valid_reg;
  reg stage2_valid_reg;
  reg [1:0] stage1_layer_remainder_reg;
  reg [1:0] stage2_layer_remainder_reg;
  reg [1:0] stage1_row_remainder_reg;
  reg [1:0] stage2_row_remainder_reg;
  reg stage1_odd_reg;
  reg stage2_odd_reg;
  reg [MQ_SLOT_W-1:0] stage1_slot_reg;
  reg [MQ_SLOT_W-1:0] stage2_slot_reg;
  reg [MQ_DIRS-1:0] stage1_exists_reg;
  reg [MQ_DIRS-1:0] stage2_exists_reg;
  reg [BANK_ADDR_W-1:0] stage1_address_reg[0:BANKS-1];
  reg [BANK_ADDR_W-1:0] stage2_address_reg[0:BANKS-1];
  reg [BANKS-1:0] stage1_pending_reg;
  reg [BANKS-1:0] stage2_pending_reg;
  reg [WORD_W-1:0] stage1_pending_data_reg[0:BANKS-1];
  reg [WORD_W-1:0] stage2_pending_data_reg[0:BANKS-1];
  reg [WORD_W-1:0] stage2_data_reg[0:BANKS-1];

  // Write hits in each stage
  reg [BANKS-1:0] hit0;
  reg [BANKS-1:0] hit1;
  reg [BANKS-1:0] hit2;

  always @(*) begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      hit0[bank] = wr_valid && (write_bank == bank[3:0]) && (write_address == read_address[bank]);
      hit1[bank] = wr_valid && (write_bank == bank[3:0]) && (write_address == stage1_address_reg[bank]);
      hit2[bank] = wr_valid && (write_bank == bank[3:0]) && (write_address == stage2_address_reg[bank]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid_reg <= 1'b0;
      stage2_valid_reg <= 1'b0;
    end else begin
      stage1_valid_reg <= rd_valid;
      stage2_valid_reg <= stage1_valid_reg;
    end
  end

  // The RAM returns old data for a write in the request cycle, so that write
  // and the one in the next cycle are held beside the RAM word.
  always @(posedge clk) begin
    stage1_layer_remainder_reg <= rd_layer_remainder;
    stage1_row_remainder_reg <= rd_row_remainder;
    stage1_odd_reg <= rd_row_odd;
    stage1_slot_reg <= rd_slot;
    stage1_exists_reg <= rd_exists;
    stage1_pending_reg <= hit0;
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      stage1_address_reg[bank] <= read_address[bank];
      stage1_pending_data_reg[bank] <= wr_data;
    end

    stage2_layer_remainder_reg <= stage1_layer_remainder_reg;
    stage2_row_remainder_reg <= stage1_row_remainder_reg;
    stage2_odd_reg <= stage1_odd_reg;
    stage2_slot_reg <= stage1_slot_reg;
    stage2_exists_reg <= stage1_exists_reg;
    stage2_pending_reg <= stage1_pending_reg | hit1;
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      stage2_address_reg[bank] <= stage1_address_reg[bank];
      stage2_data_reg[bank] <= bank_data[bank];
      stage2_pending_data_reg[bank] <= hit1[bank] ? wr_data : stage1_pending_data_reg[bank];
    end
  end

  // Merge, rotate and pick the slots
  reg [WORD_W-1:0] merged[0:BANKS-1];
  reg [WORD_W-1:0] near_word[0:BANKS-1];
  reg [MQ_SLOT_W:0] slot_west;
  reg [MQ_SLOT_W:0] slot_east;
  reg [MQ_SLOT_W:0] slot_centre;
  reg [3:0] source_bank;
  reg [ENTRY_W-1:0] self_next;
  reg [MQ_DIRS*ENTRY_W-1:0] near_next;

  always @(*) begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      if (hit2[bank]) merged[bank] = wr_data;
      else if (stage2_pending_reg[bank]) merged[bank] = stage2_pending_data_reg[bank];
      else merged[bank] = stage2_data_reg[bank];
    end

    for (layer_residue = 0; layer_residue < 3; layer_residue = layer_residue + 1) begin
      for (row_residue = 0; row_residue < 3; row_residue = row_residue + 1) begin
        source_bank = {2'b00, residue_step(stage2_layer_remainder_reg, layer_residue - 1)} * 4'd3 +
            {2'b00, residue_step(stage2_row_remainder_reg, row_residue - 1)};
        near_word[layer_residue*3+row_residue] = merged[source_bank];
      end
    end

    slot_centre = {1'b0, stage2_slot_reg};
    slot_west = stage2_odd_reg ? slot_centre - 1'b1 : slot_centre;
    slot_east = stage2_odd_reg ? slot_centre : slot_centre + 1'b1;

    self_next = slot_entry(near_word[POS_SELF], slot_centre);
    near_next[MQ_DIR_NW*ENTRY_W+:ENTRY_W] = slot_entry(near_word[POS_NORTH], slot_west);
    near_next[MQ_DIR_NE*ENTRY_W+:ENTRY_W] = slot_entry(near_word[POS_NORTH], slot_east);
    near_next[MQ_DIR_SW*ENTRY_W+:ENTRY_W] = slot_entry(near_word[POS_SOUTH], slot_west);
    near_next[MQ_DIR_SE*ENTRY_W+:ENTRY_W] = slot_entry(near_word[POS_SOUTH], slot_east);
    near_next[MQ_DIR_DN*ENTRY_W+:ENTRY_W] = slot_entry(near_word[POS_DOWN], slot_centre);
    near_next[MQ_DIR_UP*ENTRY_W+:ENTRY_W] = slot_entry(near_word[POS_UP], slot_centre);
    near_next[MQ_DIR_DNW*ENTRY_W+:ENTRY_W] = slot_entry(near_word[POS_DOWN_NORTH], slot_west);
    near_next[MQ_DIR_DNE*ENTRY_W+:ENTRY_W] = slot_entry(near_word[POS_DOWN_NORTH], slot_east);
    near_next[MQ_DIR_USW*ENTRY_W+:ENTRY_W] = slot_entry(near_word[POS_UP_SOUTH], slot_west);
    near_next[MQ_DIR_USE*ENTRY_W+:ENTRY_W] = slot_entry(near_word[POS_UP_SOUTH], slot_east);
    for (position = 0; position < MQ_DIRS; position = position + 1) begin
      if (!stage2_exists_reg[position]) near_next[position*ENTRY_W+:ENTRY_W] = {ENTRY_W{1'b0}};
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
    rd_row_word <= near_word[POS_SELF];
  end

endmodule
