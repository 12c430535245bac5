// Header checks of the ingress and the per-distance decodes they depend on:
// the live slot mask and the index of the last payload beat of a round or
// FINAL packet, registered from the configured distance.
module mq_ingress_header #(
    parameter D_MAX  = 17,
    parameter LSX    = 0,
    parameter BEAT_W = 4
) (
    clk,
    rst_n,
    cfg_distance,
    cfg_rounds,
    two_patches,
    merge_flagged,
    running,
    next_round,
    beat_header,
    beat_last,
    kind_first,
    kind_bulk,
    kind_final,
    kind_merge,
    kind_split,
    kind_round,
    header_code,
    header_good,
    slot_mask,
    stab_last,
    data_last
);

  `include "mq_defs.vh"

  localparam DISTANCES = (D_MAX - 1) / 2;
  localparam CODE_W = 8;
  localparam [CODE_W-1:0] ERR_BAD_MERGE = 8'd7;

  input wire clk;
  input wire rst_n;
  input wire [MQ_D_W-1:0] cfg_distance;
  input wire [MQ_ROUND_W-1:0] cfg_rounds;
  input wire two_patches;
  input wire merge_flagged;
  input wire running;
  input wire [MQ_ROUND_W-1:0] next_round;
  input wire [23:0] beat_header;
  input wire beat_last;
  output wire kind_first;
  output wire kind_bulk;
  output wire kind_final;
  output wire kind_merge;
  output wire kind_split;
  output wire kind_round;
  output reg [CODE_W-1:0] header_code;
  output wire header_good;
  output wire [MQ_PATCH_SLOTS-1:0] slot_mask;
  output wire [BEAT_W-1:0] stab_last;
  output wire [BEAT_W-1:0] data_last;

  reg [MQ_PATCH_SLOTS-1:0] slot_mask_reg;
  reg [BEAT_W-1:0] stab_last_reg;
  reg [BEAT_W-1:0] data_last_reg;

  // Distance decode
  wire [MQ_PATCH_SLOTS-1:0] slot_mask_next;
  wire [BEAT_W*DISTANCES-1:0] stab_last_terms;
  wire [BEAT_W*DISTANCES-1:0] data_last_terms;
  reg [BEAT_W-1:0] stab_last_next;
  reg [BEAT_W-1:0] data_last_next;

  genvar gd;
  generate
    for (gd = 0; gd < DISTANCES; gd = gd + 1) begin : g_distance_decode
      localparam [MQ_D_W-1:0] DISTANCE = 2 * gd + 3;
      localparam integer STAB_LAST = mq_stab_beats(2 * gd + 3) - 1;
      localparam integer DATA_LAST = mq_data_beats(2 * gd + 3) - 1;
      localparam integer PAIR_STAB_LAST = mq_pair_stab_beats(2 * gd + 3) - 1;
      localparam integer PAIR_DATA_LAST = mq_pair_data_beats(2 * gd + 3) - 1;
      wire selected = (cfg_distance == DISTANCE);
      wire [BEAT_W-1:0] stab_last_here = two_patches ? PAIR_STAB_LAST[BEAT_W-1:0] : STAB_LAST[BEAT_W-1:0];
      wire [BEAT_W-1:0] data_last_here = two_patches ? PAIR_DATA_LAST[BEAT_W-1:0] : DATA_LAST[BEAT_W-1:0];
      assign slot_mask_next[gd] = (cfg_distance >= DISTANCE);
      assign stab_last_terms[gd*BEAT_W+:BEAT_W] = selected ? stab_last_here : {BEAT_W{1'b0}};
      assign data_last_terms[gd*BEAT_W+:BEAT_W] = selected ? data_last_here : {BEAT_W{1'b0}};
    end
  endgenerate

  integer k;

  always @* begin
    stab_last_next = {BEAT_W{1'b0}};
    data_last_next = {BEAT_W{1'b0}};
    for (k = 0; k < DISTANCES; k = k + 1) begin
      stab_last_next = stab_last_next | stab_last_terms[k*BEAT_W+:BEAT_W];
      data_last_next = data_last_next | data_last_terms[k*BEAT_W+:BEAT_W];
    end
  end

  // Header checks
  wire [3:0] beat_kind = beat_header[3:0];
  wire [MQ_ROUND_W-1:0] beat_round = beat_header[23:8];
  wire unused_header_bits = ^beat_header[7:4];
  wire kind_abort = (beat_kind == MQ_KIND_ABORT);
  assign kind_first = (beat_kind == MQ_KIND_FIRST);
  assign kind_bulk  = (beat_kind == MQ_KIND_BULK);
  assign kind_final = (beat_kind == MQ_KIND_FINAL);
  assign kind_merge = two_patches && (beat_kind == MQ_KIND_MERGE);
  assign kind_split = two_patches && (beat_kind == MQ_KIND_SPLIT);
  assign kind_round = kind_bulk || kind_merge || kind_split;

  // The merge sequence is the last header check
  always @* begin
    header_code = {CODE_W{1'b0}};
    if (!(kind_abort || kind_first || kind_round || kind_final)) header_code = MQ_ERR_BAD_KIND;
    else if (kind_abort) header_code = beat_last ? {CODE_W{1'b0}} : MQ_ERR_LATE_TLAST;
    else if (kind_first) begin
      if (running || (beat_round != {MQ_ROUND_W{1'b0}})) header_code = MQ_ERR_BAD_ROUND;
    end else if (!running) header_code = MQ_ERR_NO_FIRST;
    else if (kind_round) begin
      if ((beat_round != next_round) || (next_round >= cfg_rounds)) header_code = MQ_ERR_BAD_ROUND;
    end else if ((beat_round != next_round) || (next_round != cfg_rounds)) header_code = MQ_ERR_BAD_ROUND;
    if (merge_flagged && !kind_abort && (header_code == {CODE_W{1'b0}})) header_code = ERR_BAD_MERGE;
  end

  assign header_good = !kind_abort && (header_code == {CODE_W{1'b0}});

  // State
  always @(posedge clk) begin
    if (!rst_n) begin
      slot_mask_reg <= {MQ_PATCH_SLOTS{1'b0}};
      stab_last_reg <= {BEAT_W{1'b0}};
      data_last_reg <= {BEAT_W{1'b0}};
    end else begin
      slot_mask_reg <= slot_mask_next;
      stab_last_reg <= stab_last_next;
      data_last_reg <= data_last_next;
    end
  end

  assign slot_mask = slot_mask_reg;
  assign stab_last = stab_last_reg;
  assign data_last = data_last_reg;

endmodule
