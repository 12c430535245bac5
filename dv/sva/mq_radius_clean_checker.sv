// Radius memory is clean at every load
module mq_radius_clean_checker #(
    parameter int D_MAX = 17,
    parameter int LSX = 0
) (
    clk,
    rst_n,
    load_start,
    mem_wr_valid,
    mem_wr_layer_quotient,
    mem_wr_layer_remainder,
    mem_wr_row_quotient,
    mem_wr_row_remainder,
    mem_wr_mask,
    mem_wr_data
);

  `include "mq_defs.vh"

  localparam int ENTRY_W = 7;
  localparam int WORD_W = MQ_SLOTS * ENTRY_W;
  localparam int ROW_WORDS = MQ_LAYERS * MQ_ROWS;

  input logic clk;
  input logic rst_n;
  input logic load_start;
  input logic mem_wr_valid;
  input logic [MQ_LAYER_W-1:0] mem_wr_layer_quotient;
  input logic [1:0] mem_wr_layer_remainder;
  input logic [MQ_ROW_W-1:0] mem_wr_row_quotient;
  input logic [1:0] mem_wr_row_remainder;
  input logic [MQ_SLOTS-1:0] mem_wr_mask;
  input logic [WORD_W-1:0] mem_wr_data;

  // Shadow of every row word written since rst_n
  logic [WORD_W-1:0] shadow[ROW_WORDS];
  bit written[ROW_WORDS];
  int unsigned row_word;

  logic [WORD_W-1:0] merged_word;

  // Words are kept by their folded row, as the radius memory holds them
  int unsigned row_quotient;

  always_comb begin
    row_quotient = int'(mem_wr_row_quotient);
    if (LSX != 0 && row_quotient >= MQ_PATCH_ROWS / 3) row_quotient = row_quotient - MQ_PATCH_ROWS / 3;
    row_word = (int'(mem_wr_layer_quotient) * 3 + int'(mem_wr_layer_remainder)) * MQ_ROWS
             + row_quotient * 3 + int'(mem_wr_row_remainder);
    merged_word = '0;
    if (row_word < ROW_WORDS && written[row_word]) merged_word = shadow[row_word];
    for (int slot = 0; slot < MQ_SLOTS; slot++) begin
      if (mem_wr_mask[slot]) merged_word[slot*ENTRY_W+:ENTRY_W] = mem_wr_data[slot*ENTRY_W+:ENTRY_W];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int row = 0; row < ROW_WORDS; row++) written[row] <= 1'b0;
    end else if (mem_wr_valid && row_word < ROW_WORDS) begin
      shadow[row_word]  <= merged_word;
      written[row_word] <= 1'b1;
    end
  end

  // A word left behind by the last job, such as an erased bit brought back by
  // a late radius clear, would change the next job's growth.
  always_ff @(posedge clk) begin
    if (rst_n && load_start) begin
      for (int row = 0; row < ROW_WORDS; row++) begin
        a_clean_at_load :
        assert (!written[row] || shadow[row] == '0)
        else $error("radius row word %0d is %h at load_start", row, shadow[row]);
      end
    end
  end

endmodule
