// Bank addresses of the radius memory. A read of (l, u) addresses all nine
// banks, each at the centre word plus a layer and a row step chosen by the two
// remainders, and a bank whose row lies outside the memory is not read. A
// write goes to the one bank of its remainders.
module mq_radius_address (
    rd_valid,
    rd_layer_quotient,
    rd_layer_remainder,
    rd_row_quotient,
    rd_row_remainder,
    read_enable,
    read_address,
    read_half,
    wr_layer_quotient,
    wr_layer_remainder,
    wr_row_quotient,
    wr_row_remainder,
    write_bank,
    write_address
);

  parameter D_MAX = 17;
  parameter LSX = 0;
  `include "mq_defs.vh"

  localparam BANKS = 9;
  localparam ROWS_PER_BANK = (MQ_PATCH_ROWS + 2) / 3;
  localparam LAYERS_BANK0 = (MQ_LAYERS + 2) / 3;
  localparam LAYERS_BANK1 = (MQ_LAYERS + 1) / 3;
  localparam LAYERS_BANK2 = MQ_LAYERS / 3;
  localparam BANK_ADDR_W = $clog2(LAYERS_BANK0 * ROWS_PER_BANK);
  localparam RANGE_QUOTIENT = MQ_ROWS / 3;

  input wire rd_valid;
  input wire [MQ_LAYER_W-1:0] rd_layer_quotient;
  input wire [1:0] rd_layer_remainder;
  input wire [MQ_ROW_W-1:0] rd_row_quotient;
  input wire [1:0] rd_row_remainder;
  output reg [BANKS-1:0] read_enable;
  output reg [BANKS*BANK_ADDR_W-1:0] read_address;
  output reg [2:0] read_half;
  input wire [MQ_LAYER_W-1:0] wr_layer_quotient;
  input wire [1:0] wr_layer_remainder;
  input wire [MQ_ROW_W-1:0] wr_row_quotient;
  input wire [1:0] wr_row_remainder;
  output wire [3:0] write_bank;
  output wire [BANK_ADDR_W-1:0] write_address;

  integer layer_residue;
  integer row_residue;

  function automatic integer bank_layers;
    input integer residue;
    begin
      if (residue == 0) bank_layers = LAYERS_BANK0;
      else if (residue == 1) bank_layers = LAYERS_BANK1;
      else bank_layers = LAYERS_BANK2;
    end
  endfunction

  // Bank addresses of the read. One bit above the bank address lets a row
  // below zero wrap past every depth.
  localparam CALC_W = BANK_ADDR_W + 1;
  localparam [CALC_W-1:0] ROWS_PER_BANK_C = ROWS_PER_BANK[CALC_W-1:0];

  wire [CALC_W-1:0] centre_word = {{(CALC_W - MQ_LAYER_W) {1'b0}}, rd_layer_quotient} *
      ROWS_PER_BANK_C + {{(CALC_W - MQ_ROW_W) {1'b0}}, rd_row_quotient};

  reg [CALC_W-1:0] bank_word;
  /* verilator lint_off UNUSEDSIGNAL */
  integer depth_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Row of each residue around the read, before and after the fold
  reg [CALC_W-1:0] residue_quotient[0:2];
  reg [CALC_W-1:0] residue_folded[0:2];
  reg [2:0] residue_live;

  always @(*) begin
    for (row_residue = 0; row_residue < 3; row_residue = row_residue + 1) begin
      residue_quotient[row_residue] = {{(CALC_W - MQ_ROW_W) {1'b0}}, rd_row_quotient};
      if ((rd_row_remainder == 2'd2) && (row_residue == 0))
        residue_quotient[row_residue] = residue_quotient[row_residue] + 1'b1;
      if ((rd_row_remainder == 2'd0) && (row_residue == 2))
        residue_quotient[row_residue] = residue_quotient[row_residue] - 1'b1;
      read_half[row_residue] = (LSX != 0) && (residue_quotient[row_residue] >= ROWS_PER_BANK_C);
      residue_folded[row_residue] = read_half[row_residue] ?
          residue_quotient[row_residue] - ROWS_PER_BANK_C : residue_quotient[row_residue];
      residue_live[row_residue] = (residue_quotient[row_residue] < RANGE_QUOTIENT[CALC_W-1:0]);
    end
  end

  wire [CALC_W-1:0] centre_layer_word = {{(CALC_W - MQ_LAYER_W) {1'b0}}, rd_layer_quotient} *
      ROWS_PER_BANK_C;

  always @(*) begin
    for (layer_residue = 0; layer_residue < 3; layer_residue = layer_residue + 1) begin
      for (row_residue = 0; row_residue < 3; row_residue = row_residue + 1) begin
        depth_count = bank_layers(layer_residue) * ROWS_PER_BANK;
        if (LSX != 0) begin
          // the range check takes the row before the fold
          bank_word = centre_layer_word;
          if ((rd_layer_remainder == 2'd2) && (layer_residue == 0))
            bank_word = bank_word + ROWS_PER_BANK_C;
          if ((rd_layer_remainder == 2'd0) && (layer_residue == 2))
            bank_word = bank_word - ROWS_PER_BANK_C;
          bank_word = bank_word + residue_folded[row_residue];
          read_enable[layer_residue*3+row_residue] = rd_valid && residue_live[row_residue] &&
              (bank_word < depth_count[CALC_W-1:0]);
        end else begin
          bank_word = centre_word;
          if ((rd_layer_remainder == 2'd2) && (layer_residue == 0))
            bank_word = bank_word + ROWS_PER_BANK_C;
          if ((rd_layer_remainder == 2'd0) && (layer_residue == 2))
            bank_word = bank_word - ROWS_PER_BANK_C;
          if ((rd_row_remainder == 2'd2) && (row_residue == 0)) bank_word = bank_word + 1'b1;
          if ((rd_row_remainder == 2'd0) && (row_residue == 2)) bank_word = bank_word - 1'b1;
          read_enable[layer_residue*3+row_residue] = rd_valid && (bank_word < depth_count[CALC_W-1:0]);
        end
        read_address[(layer_residue*3+row_residue)*BANK_ADDR_W+:BANK_ADDR_W] = bank_word[BANK_ADDR_W-1:0];
      end
    end
  end

  // Write bank and word
  wire write_half = (LSX != 0) && (wr_row_quotient >= ROWS_PER_BANK[MQ_ROW_W-1:0]);
  wire [MQ_ROW_W-1:0] write_row_quotient = write_half ? wr_row_quotient - ROWS_PER_BANK[MQ_ROW_W-1:0] :
      wr_row_quotient;
  assign write_bank = {2'b00, wr_layer_remainder} * 4'd3 + {2'b00, wr_row_remainder};
  wire [CALC_W-1:0] write_word = {{(CALC_W - MQ_LAYER_W) {1'b0}}, wr_layer_quotient} *
      ROWS_PER_BANK_C + {{(CALC_W - MQ_ROW_W) {1'b0}}, write_row_quotient};
  assign write_address = write_word[BANK_ADDR_W-1:0];
  wire unused_write_word = write_word[CALC_W-1];

endmodule
