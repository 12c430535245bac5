// Bound checker for mq_ingress
module mq_ingress_checker #(
    parameter int ROW_W = 5,
    parameter int SLOTS = 8,
    parameter int PATCH_SLOTS = 8,
    parameter int DEFECT_COUNT_W = 4
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [               5:0] cfg_distance,
    input logic                      two_patches,
    input logic                      measured_type,
    input logic                      hd_valid,
    input logic                      hd_accept,
    input logic                      ing_seam_valid,
    input logic                      apb_write_active,
    input logic                      soft_reset_req,
    input logic                      ing_hold,
    input logic                      hist_space,
    input logic                      s_axis_tvalid,
    input logic                      s_axis_tready,
    input logic                      in_packet,
    input logic                      state_idle,
    input logic                      beat_empty,
    input logic                      walk_step,
    input logic [         ROW_W-1:0] walk_row,
    input logic [               2:0] walk_old_corners,
    input logic                      row_valid,
    input logic                      row_ready,
    input logic                      row_type,
    input logic [         ROW_W-1:0] row_index,
    input logic [         SLOTS-1:0] row_events,
    input logic [         SLOTS-1:0] row_erasures,
    input logic                      row_last,
    input logic                      row_final,
    input logic                      row_early,
    input logic                      ing_first,
    input logic                      ing_round_done,
    input logic                      ing_final_done,
    input logic                      ing_abort,
    input logic [               7:0] ing_error_code,
    input logic                      ev_round,
    input logic                      ev_defects,
    input logic [DEFECT_COUNT_W-1:0] ev_defects_count
);

  logic header_taken;
  logic row_measured;
  logic [SLOTS-1:0] slot_mask;
  int last_row;

  assign header_taken = s_axis_tvalid && s_axis_tready && !in_packet;

  // Rows of the measured type in two-patch mode have d slots, and O rows run to 2d + 1
  assign row_measured = two_patches && (row_type == measured_type);
  assign last_row = (two_patches && !row_measured) ? 2 * int'(cfg_distance) + 1 : int'(cfg_distance);

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_mask[s] = row_measured ? (int'(cfg_distance) > s) : (s < PATCH_SLOTS && int'(cfg_distance) >= 2 * s + 3);
    end
  end

  // Stream slave
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready);

  a_header_needs_space :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axis_tready && !in_packet |-> hist_space && !ing_hold && !soft_reset_req);

  // apb_write_active covers the setup phase, so a write in its access phase
  // was already visible in the cycle before.
  a_header_outside_apb_write :
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_tready && !in_packet |-> !$past(apb_write_active));

  a_header_after_idle :
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_tready && !in_packet |-> state_idle && $past(state_idle));

  a_header_checked_without_soft_reset :
  assert property (@(posedge clk) disable iff (!rst_n) header_taken |=> !soft_reset_req);

  a_payload_into_empty_beat :
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_tready && in_packet |-> beat_empty);

  a_ready_low_after_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_round_done || ing_final_done || ing_abort |-> !s_axis_tready ##1 !s_axis_tready);

  a_header_with_rows_idle :
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_tready && !in_packet |-> !row_valid);

  a_first_on_handshake :
  assert property (@(posedge clk) disable iff (!rst_n) ing_first |-> header_taken);

  // Row handshake. Soft reset may withdraw a row.
  a_row_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    row_valid && !row_ready && !soft_reset_req |=> row_valid || soft_reset_req);

  a_row_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    row_valid && !row_ready && !soft_reset_req |=> soft_reset_req ||
      $stable(
      {row_type, row_index, row_events, row_erasures, row_last, row_final}
  ));

  a_row_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) row_valid |-> int'(row_index) <= last_row);

  a_row_last_at_edge :
  assert property (@(posedge clk) disable iff (!rst_n) row_valid |-> row_last == (int'(row_index) == last_row));

  // Both roles wait in the round RAMs until the packet has passed its checks
  a_two_patch_rows_late :
  assert property (@(posedge clk) disable iff (!rst_n) row_valid && two_patches |-> !row_early);

  a_row_slots_masked :
  assert property (@(posedge clk) disable iff (!rst_n) row_valid |-> ((row_events | row_erasures) & ~slot_mask) == '0);

  a_early_row_not_last :
  assert property (@(posedge clk) disable iff (!rst_n) row_valid && row_early |-> !row_last && row_type == 1'b0);

  a_final_row_no_erasure :
  assert property (@(posedge clk) disable iff (!rst_n) row_valid && row_final |-> row_erasures == '0);

  // Data row -1 reads as zeros, so the X plaquettes of global row 0 see only
  // their corners in data row 0.
  a_walk_row_zero_old_clear :
  assert property (@(posedge clk) disable iff (!rst_n) walk_step && walk_row == '0 |-> walk_old_corners == '0);

  // Pulses
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_round_done || ing_final_done || ing_abort |=> !(ing_round_done || ing_final_done || ing_abort));

  a_done_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({ing_round_done, ing_final_done, ing_abort}));

  a_error_code_known :
  assert property (@(posedge clk) disable iff (!rst_n) ing_abort |-> ing_error_code <= 8'd7 && ing_error_code != 8'd6);

  // Merge controller port
  a_accept_with_header :
  assert property (@(posedge clk) disable iff (!rst_n) hd_accept |-> hd_valid);

  a_one_patch_seam_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !two_patches |-> !ing_seam_valid);

  a_seam_with_round_done :
  assert property (@(posedge clk) disable iff (!rst_n) ing_seam_valid |-> ing_round_done);

  a_round_counted :
  assert property (@(posedge clk) disable iff (!rst_n) ev_round == (ing_round_done || ing_final_done));

  a_defects_range :
  assert property (@(posedge clk) disable iff (!rst_n) ev_defects |-> int'(ev_defects_count) <= SLOTS);

endmodule

bind mq_ingress mq_ingress_checker #(
    .ROW_W(MQ_ROW_W),
    .SLOTS(MQ_SLOTS),
    .PATCH_SLOTS(MQ_PATCH_SLOTS),
    .DEFECT_COUNT_W(DEFECT_COUNT_W)
) ingress_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .cfg_distance    (cfg_distance),
    .two_patches     (two_patches),
    .measured_type   (measured_type),
    .hd_valid        (hd_valid),
    .hd_accept       (hd_accept),
    .ing_seam_valid  (ing_seam_valid),
    .apb_write_active(apb_write_active),
    .soft_reset_req  (soft_reset_req),
    .ing_hold        (ing_hold),
    .hist_space      (hist_space),
    .s_axis_tvalid   (s_axis_tvalid),
    .s_axis_tready   (s_axis_tready),
    .in_packet       (in_packet_reg),
    .state_idle      (state_reg == S_IDLE),
    .beat_empty      (beat_count_reg == '0 || state_reg == S_DISCARD),
    .walk_step       (step_go),
    .walk_row        (walk_row_reg),
    .walk_old_corners(walk_old_corners),
    .row_valid       (row_valid),
    .row_ready       (row_ready),
    .row_type        (row_type),
    .row_index       (row_index),
    .row_events      (row_events),
    .row_erasures    (row_erasures),
    .row_last        (row_last),
    .row_final       (row_final),
    .row_early       (row_early_reg),
    .ing_first       (ing_first),
    .ing_round_done  (ing_round_done),
    .ing_final_done  (ing_final_done),
    .ing_abort       (ing_abort),
    .ing_error_code  (ing_error_code),
    .ev_round        (ev_round),
    .ev_defects      (ev_defects),
    .ev_defects_count(ev_defects_count)
);
