// Merge controller of the lsx build's two-patch mode. We check each MERGE,
// SPLIT and FINAL header against the merge state, keep t_m and t_s and turn
// them into window layers of each type. RAW comes from the ingress and CORR
// from the commit filter, and both are held until the MERGED record is taken.
module mq_merge_ctrl #(
    parameter D_MAX = 11,
    parameter LSX   = 1
) (
    clk,
    rst_n,
    cfg_two_patches,
    cfg_merge_xx,
    cfg_rounds,
    hd_valid,
    hd_kind,
    hd_round,
    hd_bad_merge,
    hd_accept,
    ing_first,
    ing_seam_valid,
    ing_seam_parity,
    mc_merged,
    line_x,
    line_z,
    merge_layer_x,
    merge_layer_z,
    split_layer_x,
    split_layer_z,
    cf_corr,
    job_measured,
    job_merge_layer,
    job_commit_layers,
    mc_merged_due,
    mc_merged_taken,
    mc_merge_round,
    mc_raw,
    mc_corr,
    mc_clear
);

  `include "mq_defs.vh"

  localparam LINE_W = MQ_ROUND_W + 1;
  localparam MODE_LAYER_W = MQ_LAYER_W + 1;
  localparam DIFF_W = LINE_W + 1;

  // merge states
  localparam [1:0] ST_SPLIT = 2'd0;
  localparam [1:0] ST_MERGED = 2'd1;
  localparam [1:0] ST_AFTER = 2'd2;

  // A round not yet seen lies above every window.
  localparam [MODE_LAYER_W-1:0] LAYER_NOT_SEEN = MQ_LAYERS + 1;
  localparam [MODE_LAYER_W-1:0] LAYER_BELOW = {MODE_LAYER_W{1'b1}};
  localparam signed [DIFF_W-1:0] DIFF_LOW = -1;
  localparam signed [DIFF_W-1:0] DIFF_HIGH = MQ_LAYERS + 1;

  input wire clk;
  input wire rst_n;
  input wire cfg_two_patches;
  input wire cfg_merge_xx;
  input wire [MQ_ROUND_W-1:0] cfg_rounds;
  input wire hd_valid;
  input wire [3:0] hd_kind;
  input wire [MQ_ROUND_W-1:0] hd_round;
  output wire hd_bad_merge;
  input wire hd_accept;
  input wire ing_first;
  input wire ing_seam_valid;
  input wire ing_seam_parity;
  output wire mc_merged;
  input wire [LINE_W-1:0] line_x;
  input wire [LINE_W-1:0] line_z;
  output wire [MODE_LAYER_W-1:0] merge_layer_x;
  output wire [MODE_LAYER_W-1:0] merge_layer_z;
  output wire [MODE_LAYER_W-1:0] split_layer_x;
  output wire [MODE_LAYER_W-1:0] split_layer_z;
  input wire cf_corr;
  input wire job_measured;
  input wire [MODE_LAYER_W-1:0] job_merge_layer;
  input wire [MQ_LAYER_W-1:0] job_commit_layers;
  output wire mc_merged_due;
  input wire mc_merged_taken;
  output wire [MQ_ROUND_W-1:0] mc_merge_round;
  output wire mc_raw;
  output wire mc_corr;
  input wire mc_clear;

  reg [1:0] state_reg;
  reg [MQ_ROUND_W-1:0] merge_round_reg;
  reg [MQ_ROUND_W-1:0] split_round_reg;
  reg [MQ_ROUND_W-1:0] last_round_reg;
  reg raw_reg;
  reg corr_reg;
  reg sent_reg;
  reg [MODE_LAYER_W-1:0] merge_layer_x_reg;
  reg [MODE_LAYER_W-1:0] merge_layer_z_reg;
  reg [MODE_LAYER_W-1:0] split_layer_x_reg;
  reg [MODE_LAYER_W-1:0] split_layer_z_reg;

  // Header sequence
  wire is_merge = (hd_kind == MQ_KIND_MERGE);
  wire is_split = (hd_kind == MQ_KIND_SPLIT);
  wire is_final = (hd_kind == MQ_KIND_FINAL);
  wire in_split = (state_reg == ST_SPLIT);
  wire in_merged = (state_reg == ST_MERGED);
  wire last_round = (hd_round == last_round_reg);

  wire sequence_bad = (is_merge && (!in_split || last_round)) || (is_split && !in_merged) || (is_final && in_merged);

  assign hd_bad_merge = hd_valid && cfg_two_patches && sequence_bad;

  wire take_merge = hd_accept && cfg_two_patches && !sequence_bad && is_merge;
  wire take_split = hd_accept && cfg_two_patches && !sequence_bad && is_split;
  wire restart = ing_first || mc_clear;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg       <= ST_SPLIT;
      merge_round_reg <= {MQ_ROUND_W{1'b0}};
      split_round_reg <= {MQ_ROUND_W{1'b0}};
      last_round_reg  <= {MQ_ROUND_W{1'b0}};
      raw_reg         <= 1'b0;
      corr_reg        <= 1'b0;
      sent_reg        <= 1'b0;
    end else begin
      last_round_reg <= cfg_rounds - 1'b1;

      if (restart) begin
        state_reg <= ST_SPLIT;
        raw_reg   <= 1'b0;
        corr_reg  <= 1'b0;
        sent_reg  <= 1'b0;
      end else begin
        if (take_merge) begin
          state_reg       <= ST_MERGED;
          merge_round_reg <= hd_round;
        end
        if (take_split) begin
          state_reg       <= ST_AFTER;
          split_round_reg <= hd_round;
        end
        if (ing_seam_valid) raw_reg <= ing_seam_parity;
        if (cf_corr) corr_reg <= !corr_reg;
        if (mc_merged_taken) sent_reg <= 1'b1;
      end
    end
  end

  // Window layers of t_m and t_s
  function [MODE_LAYER_W-1:0] clamp_layer;
    input [MQ_ROUND_W-1:0] f_round;
    input [LINE_W-1:0] f_line;
    reg signed [DIFF_W-1:0] f_diff;
    begin
      f_diff = $signed({2'b00, f_round}) - $signed({1'b0, f_line});
      if (f_diff < DIFF_LOW) clamp_layer = LAYER_BELOW;
      else if (f_diff > DIFF_HIGH) clamp_layer = LAYER_NOT_SEEN;
      else clamp_layer = f_diff[MODE_LAYER_W-1:0];
    end
  endfunction

  wire merge_seen = !in_split;
  wire split_seen = (state_reg == ST_AFTER);

  always @(posedge clk) begin
    if (!rst_n) begin
      merge_layer_x_reg <= LAYER_NOT_SEEN;
      merge_layer_z_reg <= LAYER_NOT_SEEN;
      split_layer_x_reg <= LAYER_NOT_SEEN;
      split_layer_z_reg <= LAYER_NOT_SEEN;
    end else begin
      merge_layer_x_reg <= merge_seen ? clamp_layer(merge_round_reg, line_x) : LAYER_NOT_SEEN;
      merge_layer_z_reg <= merge_seen ? clamp_layer(merge_round_reg, line_z) : LAYER_NOT_SEEN;
      split_layer_x_reg <= split_seen ? clamp_layer(split_round_reg, line_x) : LAYER_NOT_SEEN;
      split_layer_z_reg <= split_seen ? clamp_layer(split_round_reg, line_z) : LAYER_NOT_SEEN;
    end
  end

  // MERGED record
  wire merge_in_job = !job_merge_layer[MODE_LAYER_W-1] && (job_merge_layer[MQ_LAYER_W-1:0] < job_commit_layers);

  assign mc_merged_due  = job_measured && merge_seen && !sent_reg && merge_in_job;
  assign mc_merged      = in_merged;
  assign mc_merge_round = merge_round_reg;
  assign mc_raw         = raw_reg;
  assign mc_corr        = corr_reg;
  assign merge_layer_x  = merge_layer_x_reg;
  assign merge_layer_z  = merge_layer_z_reg;
  assign split_layer_x  = split_layer_x_reg;
  assign split_layer_z  = split_layer_z_reg;

  // The frame sets TYPE of the MERGED record from its own copy
  wire unused_inputs = cfg_merge_xx;

endmodule
