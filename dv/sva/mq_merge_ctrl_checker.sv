// Bound checker for mq_merge_ctrl
module mq_merge_ctrl_checker #(
    parameter int D_MAX = 11,
    parameter int LSX   = 1
) (
    clk,
    rst_n,
    cfg_two_patches,
    hd_valid,
    hd_bad_merge,
    hd_accept,
    ing_first,
    ing_seam_valid,
    cf_corr,
    mc_merged_due,
    mc_merged_taken,
    mc_clear,
    merge_layer_x,
    merge_layer_z,
    split_layer_x,
    split_layer_z,
    state_reg,
    corr_reg,
    sent_reg
);

  `include "mq_defs.vh"

  localparam int MODE_LAYER_W = MQ_LAYER_W + 1;
  localparam logic [1:0] ST_SPLIT = 2'd0;
  localparam logic [1:0] ST_MERGED = 2'd1;
  localparam logic [1:0] ST_AFTER = 2'd2;

  input logic clk;
  input logic rst_n;
  input logic cfg_two_patches;
  input logic hd_valid;
  input logic hd_bad_merge;
  input logic hd_accept;
  input logic ing_first;
  input logic ing_seam_valid;
  input logic cf_corr;
  input logic mc_merged_due;
  input logic mc_merged_taken;
  input logic mc_clear;
  input logic [MODE_LAYER_W-1:0] merge_layer_x;
  input logic [MODE_LAYER_W-1:0] merge_layer_z;
  input logic [MODE_LAYER_W-1:0] split_layer_x;
  input logic [MODE_LAYER_W-1:0] split_layer_z;
  input logic [1:0] state_reg;
  input logic corr_reg;
  input logic sent_reg;

  // RAW and MERGED records seen since the experiment began
  logic raw_seen;
  logic merged_seen;
  logic started;

  wire  restart = ing_first || mc_clear;

  always_ff @(posedge clk) begin
    started <= rst_n;
    if (!rst_n || restart) begin
      raw_seen    <= 1'b0;
      merged_seen <= 1'b0;
    end else begin
      if (ing_seam_valid) raw_seen <= 1'b1;
      if (mc_merged_taken) merged_seen <= 1'b1;
    end
  end

  function automatic logic layer_in_range(input logic [MODE_LAYER_W-1:0] layer);
    return 32'($signed(layer)) >= -1 && 32'($signed(layer)) <= MQ_LAYERS + 1;
  endfunction

  // State
  a_state_known :
  assert property (@(posedge clk) disable iff (!rst_n) state_reg != 2'd3);

  a_state_moves_on_accept :
  assert property (@(posedge clk) disable iff (!rst_n || !started) state_reg != $past(
      state_reg
  ) |-> $past(
      hd_accept || restart
  ));

  a_state_forward :
  assert property (@(posedge clk) disable iff (!rst_n || !started) state_reg != $past(
      state_reg
  ) && !$past(
      restart
  ) |-> ($past(
      state_reg
  ) == ST_SPLIT && state_reg == ST_MERGED) || ($past(
      state_reg
  ) == ST_MERGED && state_reg == ST_AFTER));

  a_restart_split :
  assert property (@(posedge clk) disable iff (!rst_n) restart |=> state_reg == ST_SPLIT && !corr_reg && !sent_reg);

  a_one_patch_split :
  assert property (@(posedge clk) disable iff (!rst_n) !cfg_two_patches |-> !hd_bad_merge);

  a_bad_merge_with_header :
  assert property (@(posedge clk) disable iff (!rst_n) hd_bad_merge |-> hd_valid);

  // CORR
  a_corr_moves_on_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !started) corr_reg != $past(
      corr_reg
  ) |-> $past(
      cf_corr || restart
  ));

  // MERGED record, once per experiment and after RAW
  a_merged_when_due :
  assert property (@(posedge clk) disable iff (!rst_n) mc_merged_taken |-> mc_merged_due);

  a_merged_once :
  assert property (@(posedge clk) disable iff (!rst_n) mc_merged_taken |-> !merged_seen && !sent_reg);

  a_raw_before_merged :
  assert property (@(posedge clk) disable iff (!rst_n) mc_merged_taken |-> raw_seen);

  // Every edge that enters CORR has its lower layer at or below t_m, and the
  // job that commits t_m decides them all, so none comes after the record.
  a_no_corr_after_merged :
  assert property (@(posedge clk) disable iff (!rst_n) cf_corr |-> !sent_reg);

  // Layers stay within -1 to MQ_LAYERS + 1
  a_layers_clamped :
  assert property (@(posedge clk) disable iff (!rst_n) layer_in_range(
      merge_layer_x
  ) && layer_in_range(
      merge_layer_z
  ) && layer_in_range(
      split_layer_x
  ) && layer_in_range(
      split_layer_z
  ));

endmodule
