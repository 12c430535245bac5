// Registers of the ingress that only two-patch mode needs: the pass of the
// walk, the round's mode, the strip readout of the SPLIT packet with the XOR
// terms of O rows d and d + 1, the seam and B parities and a few distance
// decodes. Only the lsx build instantiates it.
module mq_ingress_merge #(
    parameter D_MAX  = 11,
    parameter LSX    = 1,
    parameter BEAT_W = 4
) (
    clk,
    rst_n,
    two_patches,
    cfg_distance,
    basis_measured,
    walk_start,
    kind_first,
    kind_merge,
    kind_split,
    kind_bulk,
    mc_merged,
    pass_turn,
    emit_measured_next,
    final_load,
    final_step_b,
    cut_bit,
    seam_step,
    seam_element,
    strip_load,
    strip_data,
    round_done,
    pass,
    round_mode,
    packet_split,
    emit_measured,
    raw_parity_b,
    strip_row_a,
    strip_row_b,
    measured_mask,
    seam_select,
    split_last,
    ing_seam_valid,
    ing_seam_parity
);

  `include "mq_defs.vh"

  localparam DISTANCES = (D_MAX - 1) / 2;

  localparam [1:0] PASS_A = 2'd0;

  input wire clk;
  input wire rst_n;
  input wire two_patches;
  input wire [MQ_D_W-1:0] cfg_distance;
  input wire basis_measured;
  input wire walk_start;
  input wire kind_first;
  input wire kind_merge;
  input wire kind_split;
  input wire kind_bulk;
  input wire mc_merged;
  input wire pass_turn;
  input wire emit_measured_next;
  input wire final_load;
  input wire final_step_b;
  input wire cut_bit;
  input wire seam_step;
  input wire seam_element;
  input wire strip_load;
  input wire [D_MAX-1:0] strip_data;
  input wire round_done;
  output wire [1:0] pass;
  output wire [1:0] round_mode;
  output wire packet_split;
  output wire emit_measured;
  output wire raw_parity_b;
  output wire [MQ_PATCH_SLOTS-1:0] strip_row_a;
  output wire [MQ_PATCH_SLOTS-1:0] strip_row_b;
  output wire [MQ_SLOTS-1:0] measured_mask;
  output wire [MQ_SLOTS-1:0] seam_select;
  output wire [BEAT_W-1:0] split_last;
  output wire ing_seam_valid;
  output wire ing_seam_parity;

  reg [1:0] pass_reg;
  reg [1:0] round_mode_reg;
  reg packet_split_reg;
  reg emit_measured_reg;
  reg split_seen_reg;
  reg raw_parity_b_reg;
  reg raw_parity_b_next;
  reg seam_parity_reg;
  reg [D_MAX-1:0] strip_reg;
  reg strip_last_reg;
  reg strip_last_next;
  reg [MQ_PATCH_SLOTS-1:0] strip_row_a_reg;
  reg [MQ_PATCH_SLOTS-1:0] strip_row_a_next;
  reg [MQ_PATCH_SLOTS-1:0] strip_row_b_reg;
  reg [MQ_PATCH_SLOTS-1:0] strip_row_b_next;
  reg [MQ_SLOTS-1:0] measured_mask_reg;
  reg [MQ_SLOTS-1:0] seam_select_reg;
  reg [BEAT_W-1:0] split_last_reg;
  reg [BEAT_W-1:0] split_last_next;
  wire [MQ_SLOTS-1:0] measured_mask_next;
  wire [MQ_SLOTS-1:0] seam_select_next;
  wire [MQ_PATCH_SLOTS*DISTANCES-1:0] strip_row_a_terms;
  wire [MQ_PATCH_SLOTS*DISTANCES-1:0] strip_row_b_terms;
  wire [DISTANCES-1:0] strip_last_terms;
  wire [BEAT_W*DISTANCES-1:0] split_last_terms;
  integer distance_index;
  genvar gd;
  genvar gs;

  generate

    // Live M slots and the seam slot
    for (gs = 0; gs < MQ_SLOTS; gs = gs + 1) begin : g_measured_slot
      assign measured_mask_next[gs] = (cfg_distance > gs);
      assign seam_select_next[gs]   = (cfg_distance == 2 * gs + 1);
    end

    // Strip corners of A's seam plaquette (d - 1 - 2s, d) in O row d and of
    // B's (d - 2 - 2s, d + 1) in O row d + 1
    for (gd = 0; gd < DISTANCES; gd = gd + 1) begin : g_strip_decode
      localparam [MQ_D_W-1:0] DISTANCE = 2 * gd + 3;
      localparam integer SPLIT_LAST = mq_pair_stab_beats(2 * gd + 3);
      wire selected = (cfg_distance == DISTANCE);
      assign strip_last_terms[gd] = selected && strip_reg[2*gd+2];
      assign split_last_terms[gd*BEAT_W+:BEAT_W] = selected ? SPLIT_LAST[BEAT_W-1:0] : {BEAT_W{1'b0}};
      for (gs = 0; gs < MQ_PATCH_SLOTS; gs = gs + 1) begin : g_strip_slot
        if (gs <= gd) begin : g_live
          assign strip_row_a_terms[gd*MQ_PATCH_SLOTS+gs] = selected && (strip_reg[2*gd+1-2*gs] ^ strip_reg[2*gd+2-2*gs]);
          assign strip_row_b_terms[gd*MQ_PATCH_SLOTS+gs] = selected && (strip_reg[2*gd-2*gs] ^ strip_reg[2*gd+1-2*gs]);
        end else begin : g_idle
          assign strip_row_a_terms[gd*MQ_PATCH_SLOTS+gs] = 1'b0;
          assign strip_row_b_terms[gd*MQ_PATCH_SLOTS+gs] = 1'b0;
        end
      end
    end

  endgenerate

  always @* begin
    strip_last_next  = |strip_last_terms;
    strip_row_a_next = {MQ_PATCH_SLOTS{1'b0}};
    strip_row_b_next = {MQ_PATCH_SLOTS{1'b0}};
    split_last_next  = {BEAT_W{1'b0}};
    for (distance_index = 0; distance_index < DISTANCES; distance_index = distance_index + 1) begin
      strip_row_a_next = strip_row_a_next | strip_row_a_terms[distance_index*MQ_PATCH_SLOTS+:MQ_PATCH_SLOTS];
      strip_row_b_next = strip_row_b_next | strip_row_b_terms[distance_index*MQ_PATCH_SLOTS+:MQ_PATCH_SLOTS];
      split_last_next  = split_last_next | split_last_terms[distance_index*BEAT_W+:BEAT_W];
    end
  end

  // Pass and mode
  wire [1:0] pass_next = walk_start ? PASS_A : pass_turn ? pass_reg + 1'b1 : pass_reg;
  wire [1:0] mode_of_header = kind_merge ? MQ_MODE_FIRST_MERGED : kind_split ? MQ_MODE_FIRST_SPLIT :
      (kind_bulk && mc_merged) ? MQ_MODE_MERGED : MQ_MODE_SPLIT;

  // B's raw parity takes the strip row d - 1 when the basis is O after a split
  always @* begin
    raw_parity_b_next = raw_parity_b_reg;
    if (final_load) raw_parity_b_next = two_patches && !basis_measured && split_seen_reg && strip_last_reg;
    else if (final_step_b) raw_parity_b_next = raw_parity_b_reg ^ cut_bit;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pass_reg <= PASS_A;
      round_mode_reg <= MQ_MODE_SPLIT;
      packet_split_reg <= 1'b0;
      emit_measured_reg <= 1'b0;
      split_seen_reg <= 1'b0;
      raw_parity_b_reg <= 1'b0;
      seam_parity_reg <= 1'b0;
    end else begin
      pass_reg <= pass_next;
      if (walk_start) begin
        round_mode_reg   <= mode_of_header;
        packet_split_reg <= kind_split;
        if (kind_first || kind_split) split_seen_reg <= kind_split;
      end
      emit_measured_reg <= emit_measured_next;
      raw_parity_b_reg  <= raw_parity_b_next;
      if (walk_start) seam_parity_reg <= 1'b0;
      else if (seam_step) seam_parity_reg <= seam_parity_reg ^ seam_element;
    end
  end

  always @(posedge clk) begin
    if (strip_load) strip_reg <= strip_data;
    strip_last_reg <= strip_last_next;
    strip_row_a_reg <= strip_row_a_next;
    strip_row_b_reg <= strip_row_b_next;
    measured_mask_reg <= measured_mask_next;
    seam_select_reg <= seam_select_next;
    split_last_reg <= split_last_next;
  end

  assign pass = pass_reg;
  assign round_mode = round_mode_reg;
  assign packet_split = packet_split_reg;
  assign emit_measured = emit_measured_reg;
  assign raw_parity_b = raw_parity_b_reg;
  assign strip_row_a = strip_row_a_reg;
  assign strip_row_b = strip_row_b_reg;
  assign measured_mask = measured_mask_reg;
  assign seam_select = seam_select_reg;
  assign split_last = split_last_reg;
  assign ing_seam_valid = two_patches && round_done && (round_mode_reg == MQ_MODE_FIRST_MERGED);
  assign ing_seam_parity = seam_parity_reg;

endmodule
