// Ingress, history and merge controller of the lsx build, driven from ingress_tb.cpp
module ingress_tb (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         cfg_two_patches,
    input  logic         cfg_merge_xx,
    input  logic [  5:0] cfg_distance,
    input  logic [ 15:0] cfg_rounds,
    input  logic         cfg_basis,
    input  logic         soft_reset_req,
    input  logic [ 63:0] s_axis_tdata,
    input  logic         s_axis_tvalid,
    output logic         s_axis_tready,
    input  logic         s_axis_tlast,
    output logic         ing_first,
    output logic         ing_round_done,
    output logic         ing_final_done,
    output logic [  1:0] ing_raw_parity,
    output logic         ing_abort,
    output logic [  7:0] ing_error_code,
    output logic [ 15:0] ing_error_round,
    output logic         ev_round,
    output logic         ev_defects,
    output logic [  3:0] ev_defects_count,
    output logic         mc_merged,
    output logic         mc_raw,
    input  logic         hrd_valid,
    input  logic         hrd_type,
    input  logic [  4:0] hrd_layer,
    output logic         hrd_rvalid,
    output logic [131:0] hrd_events,
    output logic [131:0] hrd_erasures,
    input  logic         htg_valid,
    output logic         htg_ready,
    input  logic         htg_type,
    input  logic [  4:0] htg_layer,
    input  logic [  4:0] htg_row,
    input  logic [  3:0] htg_slot,
    input  logic         hcm_valid,
    input  logic         hcm_type,
    input  logic [  4:0] hcm_layers,
    input  logic         hist_flush,
    output logic [  5:0] hist_layers_x,
    output logic [  5:0] hist_layers_z
);

  logic        row_valid;
  logic        row_ready;
  logic        row_type;
  logic [ 4:0] row_index;
  logic [10:0] row_events;
  logic [10:0] row_erasures;
  logic        row_last;
  logic        row_final;
  logic        hist_space;
  logic        hist_full;
  logic        hd_valid;
  logic [ 3:0] hd_kind;
  logic [15:0] hd_round;
  logic        hd_bad_merge;
  logic        hd_accept;
  logic        ing_seam_valid;
  logic        ing_seam_parity;
  logic [ 5:0] merge_layer_x;
  logic [ 5:0] merge_layer_z;
  logic [ 5:0] split_layer_x;
  logic [ 5:0] split_layer_z;
  logic        mc_merged_due;
  logic [15:0] mc_merge_round;
  logic        mc_corr;
  logic        ing_packet_end;

  mq_ingress #(
      .D_MAX(11),
      .LSX  (1)
  ) ingress (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_two_patches (cfg_two_patches),
      .cfg_merge_xx    (cfg_merge_xx),
      .hd_bad_merge    (hd_bad_merge),
      .mc_merged       (mc_merged),
      .hd_valid        (hd_valid),
      .hd_kind         (hd_kind),
      .hd_round        (hd_round),
      .hd_accept       (hd_accept),
      .ing_seam_valid  (ing_seam_valid),
      .ing_seam_parity (ing_seam_parity),
      .cfg_distance    (cfg_distance),
      .cfg_rounds      (cfg_rounds),
      .cfg_basis       (cfg_basis),
      .apb_write_active(1'b0),
      .soft_reset_req  (soft_reset_req),
      .s_axis_tdata    (s_axis_tdata),
      .s_axis_tvalid   (s_axis_tvalid),
      .s_axis_tready   (s_axis_tready),
      .s_axis_tlast    (s_axis_tlast),
      .row_valid       (row_valid),
      .row_ready       (row_ready),
      .row_type        (row_type),
      .row_index       (row_index),
      .row_events      (row_events),
      .row_erasures    (row_erasures),
      .row_last        (row_last),
      .row_final       (row_final),
      .hist_space      (hist_space),
      .ing_first       (ing_first),
      .ing_packet_end  (ing_packet_end),
      .ing_round_done  (ing_round_done),
      .ing_final_done  (ing_final_done),
      .ing_raw_parity  (ing_raw_parity),
      .ing_abort       (ing_abort),
      .ing_error_code  (ing_error_code),
      .ing_error_round (ing_error_round),
      .ing_hold        (1'b0),
      .ev_round        (ev_round),
      .ev_defects      (ev_defects),
      .ev_defects_count(ev_defects_count)
  );

  mq_history #(
      .D_MAX(11),
      .LSX  (1)
  ) history (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_two_patches(cfg_two_patches),
      .cfg_merge_xx   (cfg_merge_xx),
      .cfg_distance   (cfg_distance),
      .row_valid      (row_valid),
      .row_ready      (row_ready),
      .row_type       (row_type),
      .row_index      (row_index),
      .row_events     (row_events),
      .row_erasures   (row_erasures),
      .row_last       (row_last),
      .row_final      (row_final),
      .hist_space     (hist_space),
      .hrd_valid      (hrd_valid),
      .hrd_type       (hrd_type),
      .hrd_layer      (hrd_layer),
      .hrd_rvalid     (hrd_rvalid),
      .hrd_events     (hrd_events),
      .hrd_erasures   (hrd_erasures),
      .htg_valid      (htg_valid),
      .htg_ready      (htg_ready),
      .htg_type       (htg_type),
      .htg_layer      (htg_layer),
      .htg_row        (htg_row),
      .htg_slot       (htg_slot),
      .hcm_valid      (hcm_valid),
      .hcm_type       (hcm_type),
      .hcm_layers     (hcm_layers),
      .hist_flush     (hist_flush),
      .hist_layers_x  (hist_layers_x),
      .hist_layers_z  (hist_layers_z),
      .hist_full      (hist_full)
  );

  mq_merge_ctrl #(
      .D_MAX(11),
      .LSX  (1)
  ) merge_ctrl (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_two_patches  (cfg_two_patches),
      .cfg_merge_xx     (cfg_merge_xx),
      .cfg_rounds       (cfg_rounds),
      .hd_valid         (hd_valid),
      .hd_kind          (hd_kind),
      .hd_round         (hd_round),
      .hd_bad_merge     (hd_bad_merge),
      .hd_accept        (hd_accept),
      .ing_first        (ing_first),
      .ing_seam_valid   (ing_seam_valid),
      .ing_seam_parity  (ing_seam_parity),
      .mc_merged        (mc_merged),
      .line_x           (17'd0),
      .line_z           (17'd0),
      .merge_layer_x    (merge_layer_x),
      .merge_layer_z    (merge_layer_z),
      .split_layer_x    (split_layer_x),
      .split_layer_z    (split_layer_z),
      .cf_corr          (1'b0),
      .job_measured     (1'b0),
      .job_merge_layer  (6'd23),
      .job_commit_layers(5'd11),
      .mc_merged_due    (mc_merged_due),
      .mc_merged_taken  (1'b0),
      .mc_merge_round   (mc_merge_round),
      .mc_raw           (mc_raw),
      .mc_corr          (mc_corr),
      .mc_clear         (ing_abort || soft_reset_req)
  );

  wire unused_outputs = ^{ing_packet_end, hist_full, merge_layer_x, merge_layer_z, split_layer_x, split_layer_z, mc_merged_due,
      mc_merge_round, mc_corr};

endmodule
