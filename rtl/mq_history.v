// Detection history. Each type keeps a ring of 3d + 1 layers of row words in its
// own 1R1W RAM, tracked by a commit base, a count of complete layers and a write
// base. Reads and toggles are addressed by layer offset from the commit line and
// share the read port. A toggle writes back two cycles after its read, and rows
// wait for that cycle.
module mq_history #(
    parameter D_MAX = 17
) (
    clk,
    rst_n,
    cfg_distance,
    row_valid,
    row_ready,
    row_type,
    row_index,
    row_events,
    row_erasures,
    row_last,
    row_final,
    hist_space,
    hrd_valid,
    hrd_type,
    hrd_layer,
    hrd_row,
    hrd_rvalid,
    hrd_events,
    hrd_erasures,
    htg_valid,
    htg_ready,
    htg_type,
    htg_layer,
    htg_row,
    htg_slot,
    hcm_valid,
    hcm_type,
    hcm_layers,
    hist_flush,
    hist_layers_x,
    hist_layers_z,
    hist_full
);

  `include "mq_defs.vh"

  localparam WORD_W = 2 * MQ_SLOTS;
  localparam DEPTH = MQ_HIST_LAYERS * MQ_ROWS;
  localparam ADDR_W = $clog2(DEPTH);
  localparam PTR_W = MQ_HLAYER_W;
  localparam DISTANCES = (D_MAX - 1) / 2;
  localparam integer ROWS = MQ_ROWS;
  localparam [ADDR_W-1:0] ROW_STRIDE = ROWS[ADDR_W-1:0];
  localparam SPAN_W = ADDR_W + 2;

  input wire clk;
  input wire rst_n;
  input wire [MQ_D_W-1:0] cfg_distance;
  input wire row_valid;
  output wire row_ready;
  input wire row_type;
  input wire [MQ_ROW_W-1:0] row_index;
  input wire [MQ_SLOTS-1:0] row_events;
  input wire [MQ_SLOTS-1:0] row_erasures;
  input wire row_last;
  /* verilator lint_off UNUSEDSIGNAL */
  // The class of a layer is tracked by the window manager
  input wire row_final;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire hist_space;
  input wire hrd_valid;
  input wire hrd_type;
  input wire [MQ_LAYER_W-1:0] hrd_layer;
  input wire [MQ_ROW_W-1:0] hrd_row;
  output wire hrd_rvalid;
  output wire [MQ_SLOTS-1:0] hrd_events;
  output wire [MQ_SLOTS-1:0] hrd_erasures;
  input wire htg_valid;
  output wire htg_ready;
  input wire htg_type;
  input wire [MQ_LAYER_W-1:0] htg_layer;
  input wire [MQ_ROW_W-1:0] htg_row;
  input wire [MQ_SLOT_W-1:0] htg_slot;
  input wire hcm_valid;
  input wire hcm_type;
  input wire [MQ_LAYER_W-1:0] hcm_layers;
  input wire hist_flush;
  output wire [MQ_HLAYER_W-1:0] hist_layers_x;
  output wire [MQ_HLAYER_W-1:0] hist_layers_z;
  output wire hist_full;

  // Words from a layer offset and row, in the width of the wrap arithmetic
  function [SPAN_W-1:0] layer_words;
    input [MQ_LAYER_W-1:0] layer;
    input [MQ_ROW_W-1:0] row;
    reg [SPAN_W-1:0] layer_wide;
    reg [SPAN_W-1:0] row_wide;
    begin
      layer_wide = {SPAN_W{1'b0}};
      row_wide = {SPAN_W{1'b0}};
      layer_wide[MQ_LAYER_W-1:0] = layer;
      row_wide[MQ_ROW_W-1:0] = row;
      layer_words = layer_wide * {2'b00, ROW_STRIDE} + row_wide;
    end
  endfunction

  // Ring length from the live distance
  reg [MQ_D_W-1:0] distance_reg;
  reg [PTR_W-1:0] ring_layers_reg;
  reg [ADDR_W:0] ring_words_reg;
  wire [PTR_W*DISTANCES-1:0] ring_layers_terms;
  wire [(ADDR_W+1)*DISTANCES-1:0] ring_words_terms;
  reg [PTR_W-1:0] ring_layers_next;
  reg [ADDR_W:0] ring_words_next;

  genvar gd;
  generate
    for (gd = 0; gd < DISTANCES; gd = gd + 1) begin : g_ring_length
      localparam [MQ_D_W-1:0] DISTANCE = 2 * gd + 3;
      localparam integer LAYERS = 3 * (2 * gd + 3) + 1;
      localparam integer WORDS = LAYERS * MQ_ROWS;
      wire hit = (cfg_distance == DISTANCE);
      assign ring_layers_terms[gd*PTR_W+:PTR_W] = hit ? LAYERS[PTR_W-1:0] : {PTR_W{1'b0}};
      assign ring_words_terms[gd*(ADDR_W+1)+:ADDR_W+1] = hit ? WORDS[ADDR_W:0] : {(ADDR_W + 1) {1'b0}};
    end
  endgenerate

  integer k;

  always @* begin
    ring_layers_next = {PTR_W{1'b0}};
    ring_words_next  = {(ADDR_W + 1) {1'b0}};
    for (k = 0; k < DISTANCES; k = k + 1) begin
      ring_layers_next = ring_layers_next | ring_layers_terms[k*PTR_W+:PTR_W];
      ring_words_next  = ring_words_next | ring_words_terms[k*(ADDR_W+1)+:ADDR_W+1];
    end
  end
  // A new distance means new ring bounds, so the rings restart at zero. The
  // distance changes only between experiments, when both rings are empty.
  wire ring_restart = (distance_reg != cfg_distance) || hist_flush;

  // Toggle pipeline and port sharing
  reg toggle_read_reg;
  reg toggle_write_reg;
  reg toggle_type_write_reg;
  reg [ADDR_W-1:0] toggle_addr_read_reg;
  reg [ADDR_W-1:0] toggle_addr_write_reg;
  reg [MQ_SLOTS-1:0] toggle_mask_read_reg;
  reg [MQ_SLOTS-1:0] toggle_mask_write_reg;
  reg [WORD_W-1:0] toggle_word_reg;

  assign htg_ready = !toggle_read_reg && !toggle_write_reg && !hrd_valid;
  assign row_ready = !toggle_write_reg;

  wire toggle_fire = htg_valid && htg_ready;
  wire row_fire = row_valid && row_ready;
  wire access_valid = hrd_valid || toggle_fire;
  wire access_type = hrd_valid ? hrd_type : htg_type;
  wire [MQ_LAYER_W-1:0] access_layer = hrd_valid ? hrd_layer : htg_layer;
  wire [MQ_ROW_W-1:0] access_row = hrd_valid ? hrd_row : htg_row;

  // Per-type ring state
  reg [ADDR_W-1:0] commit_base_reg[0:1];
  reg [PTR_W-1:0] count_reg[0:1];
  reg [ADDR_W-1:0] write_base_reg[0:1];
  wire [ADDR_W-1:0] commit_base_next[0:1];
  wire [PTR_W-1:0] count_next[0:1];
  wire [ADDR_W-1:0] write_base_next[0:1];
  wire [SPAN_W-1:0] ring_span = {1'b0, ring_words_reg};
  wire [SPAN_W-1:0] commit_span = layer_words(hcm_layers, {MQ_ROW_W{1'b0}});
  wire [PTR_W-1:0] commit_layers;

  generate
    if (PTR_W > MQ_LAYER_W) begin : g_count_wide
      assign commit_layers = {{(PTR_W - MQ_LAYER_W) {1'b0}}, hcm_layers};
    end else begin : g_count_narrow
      assign commit_layers = hcm_layers[PTR_W-1:0];
    end
  endgenerate

  genvar gr;
  generate
    for (gr = 0; gr < 2; gr = gr + 1) begin : g_ring
      wire committing = hcm_valid && (hcm_type == gr);
      wire filled = row_fire && row_last && (row_type == gr);
      wire [SPAN_W-1:0] commit_sum = {2'b00, commit_base_reg[gr]} + commit_span;
      wire [SPAN_W-1:0] commit_wrap = commit_sum - ring_span;
      wire [ADDR_W-1:0] commit_moved = commit_wrap[SPAN_W-1] ? commit_sum[ADDR_W-1:0] : commit_wrap[ADDR_W-1:0];
      wire [ADDR_W:0] base_step = {1'b0, write_base_reg[gr]} + {1'b0, ROW_STRIDE};
      wire [ADDR_W-1:0] base_moved = (base_step == ring_words_reg) ? {ADDR_W{1'b0}} : base_step[ADDR_W-1:0];
      wire [PTR_W-1:0] count_add = filled ? {{(PTR_W - 1) {1'b0}}, 1'b1} : {PTR_W{1'b0}};
      wire [PTR_W-1:0] count_sub = committing ? commit_layers : {PTR_W{1'b0}};

      assign commit_base_next[gr] = ring_restart ? {ADDR_W{1'b0}} : committing ? commit_moved : commit_base_reg[gr];
      assign count_next[gr] = ring_restart ? {PTR_W{1'b0}} : count_reg[gr] + count_add - count_sub;
      assign write_base_next[gr] = ring_restart ? {ADDR_W{1'b0}} : filled ? base_moved : write_base_reg[gr];
    end
  endgenerate

  // Read and toggle address
  wire [SPAN_W-1:0] access_sum = {2'b00, commit_base_reg[access_type]} + layer_words(access_layer, access_row);
  wire [SPAN_W-1:0] access_wrap = access_sum - ring_span;
  wire [ADDR_W-1:0] access_addr = access_wrap[SPAN_W-1] ? access_sum[ADDR_W-1:0] : access_wrap[ADDR_W-1:0];

  // Row write address
  wire [ADDR_W-1:0] row_addr = write_base_reg[row_type] + {{(ADDR_W - MQ_ROW_W) {1'b0}}, row_index};

  // Read pipeline
  reg read_stage1_reg;
  reg read_stage2_reg;
  reg read_type_reg;
  reg [WORD_W-1:0] read_word_reg;
  wire [WORD_W-1:0] ram_rd_data[0:1];
  wire [MQ_SLOTS-1:0] toggle_mask = {{(MQ_SLOTS - 1) {1'b0}}, 1'b1} << htg_slot;

  always @(posedge clk) begin
    if (!rst_n) begin
      distance_reg <= {MQ_D_W{1'b0}};
      ring_layers_reg <= {PTR_W{1'b0}};
      ring_words_reg <= {(ADDR_W + 1) {1'b0}};
      commit_base_reg[0] <= {ADDR_W{1'b0}};
      commit_base_reg[1] <= {ADDR_W{1'b0}};
      count_reg[0] <= {PTR_W{1'b0}};
      count_reg[1] <= {PTR_W{1'b0}};
      write_base_reg[0] <= {ADDR_W{1'b0}};
      write_base_reg[1] <= {ADDR_W{1'b0}};
      read_stage1_reg <= 1'b0;
      read_stage2_reg <= 1'b0;
      toggle_read_reg <= 1'b0;
      toggle_write_reg <= 1'b0;
    end else begin
      distance_reg <= cfg_distance;
      ring_layers_reg <= ring_layers_next;
      ring_words_reg <= ring_words_next;
      commit_base_reg[0] <= commit_base_next[0];
      commit_base_reg[1] <= commit_base_next[1];
      count_reg[0] <= count_next[0];
      count_reg[1] <= count_next[1];
      write_base_reg[0] <= write_base_next[0];
      write_base_reg[1] <= write_base_next[1];
      read_stage1_reg <= hrd_valid;
      read_stage2_reg <= read_stage1_reg;
      toggle_read_reg <= toggle_fire && !hist_flush;
      toggle_write_reg <= toggle_read_reg && !hist_flush;
    end
  end

  always @(posedge clk) begin
    read_type_reg <= access_type;
    toggle_type_write_reg <= read_type_reg;
    toggle_addr_read_reg <= access_addr;
    toggle_addr_write_reg <= toggle_addr_read_reg;
    toggle_mask_read_reg <= toggle_mask;
    toggle_mask_write_reg <= toggle_mask_read_reg;
    read_word_reg <= ram_rd_data[read_type_reg];
    toggle_word_reg <= ram_rd_data[read_type_reg];
  end

  // Layer stores
  genvar gt;
  generate
    for (gt = 0; gt < 2; gt = gt + 1) begin : g_store
      wire toggle_here = toggle_write_reg && (toggle_type_write_reg == gt);
      wire row_here = row_fire && (row_type == gt) && !hist_flush;
      wire write_enable = toggle_here || row_here;
      wire [ADDR_W-1:0] write_addr = toggle_here ? toggle_addr_write_reg : row_addr;
      wire [WORD_W-1:0] write_data = toggle_here ? (toggle_word_reg ^ {{MQ_SLOTS{1'b0}}, toggle_mask_write_reg}) :
                                                   {row_erasures, row_events};

      mq_ram_1r1w #(
          .DEPTH(DEPTH),
          .WIDTH(WORD_W)
      ) layer_ram (
          .clk(clk),
          .wr_en(write_enable),
          .wr_addr(write_addr),
          .wr_data(write_data),
          .rd_en(access_valid && (access_type == gt)),
          .rd_addr(access_addr),
          .rd_data(ram_rd_data[gt])
      );
    end
  endgenerate

  // Status
  assign hist_space = (count_reg[0] < ring_layers_reg) && (count_reg[1] < ring_layers_reg);
  assign hist_full = !hist_space;
  assign hist_layers_x = count_reg[0];
  assign hist_layers_z = count_reg[1];
  assign hrd_rvalid = read_stage2_reg;
  assign hrd_events = read_word_reg[MQ_SLOTS-1:0];
  assign hrd_erasures = read_word_reg[WORD_W-1:MQ_SLOTS];

endmodule
