// Round RAMs of the ingress and the rows sent from them. The previous X round
// sits in a RAM of row words while X rows leave during the walk. Z rows, or M
// and O rows in two-patch mode, collect in round RAMs with their previous
// outcomes and are sent once the packet has passed its checks, row u + 1 being
// read while row u is sent.
module mq_ingress_rows #(
    parameter D_MAX = 17,
    parameter LSX   = 0
) (
    clk,
    cfg_distance,
    cfg_basis,
    two_patches,
    other_type,
    basis_measured,
    packet_first,
    packet_final,
    slot_mask,
    round_mode,
    strip_row_a,
    strip_row_b,
    measured_mask,
    seam_select,
    step_go,
    walk_row_index,
    x_row_outcomes,
    x_row_erasures,
    x_round_read,
    x_round_read_row,
    x_round_write,
    z_present,
    z_outcome,
    z_erasure,
    z_slot,
    o_row,
    m_present,
    m_outcome,
    m_erasure,
    m_slot,
    z_first_read,
    emit_active,
    emit_more,
    emit_measured,
    emit_row_index,
    row_advance,
    emit_issue,
    emit_pad,
    emit_wrap,
    emit_turn,
    emit_at_last,
    emit_row_step,
    x_events,
    x_erasures,
    emit_row_events,
    emit_row_erasures
);

  `include "mq_defs.vh"

  localparam Z_WORD_W = 3 * MQ_PATCH_SLOTS;
  localparam M_WORD_W = 3 * MQ_SLOTS;

  input wire clk;
  input wire [MQ_D_W-1:0] cfg_distance;
  input wire cfg_basis;
  input wire two_patches;
  input wire other_type;
  input wire basis_measured;
  input wire packet_first;
  input wire packet_final;
  input wire [MQ_PATCH_SLOTS-1:0] slot_mask;
  input wire [1:0] round_mode;
  input wire [MQ_PATCH_SLOTS-1:0] strip_row_a;
  input wire [MQ_PATCH_SLOTS-1:0] strip_row_b;
  input wire [MQ_SLOTS-1:0] measured_mask;
  input wire [MQ_SLOTS-1:0] seam_select;
  input wire step_go;
  input wire [MQ_PATCH_ROW_W-1:0] walk_row_index;
  input wire [MQ_PATCH_SLOTS-1:0] x_row_outcomes;
  input wire [MQ_PATCH_SLOTS-1:0] x_row_erasures;
  input wire x_round_read;
  input wire [MQ_PATCH_ROW_W-1:0] x_round_read_row;
  input wire x_round_write;
  input wire z_present;
  input wire z_outcome;
  input wire z_erasure;
  input wire [MQ_D_W-1:0] z_slot;
  input wire [MQ_D_W-1:0] o_row;
  input wire m_present;
  input wire m_outcome;
  input wire m_erasure;
  input wire [MQ_D_W-1:0] m_slot;
  input wire z_first_read;
  input wire emit_active;
  input wire emit_more;
  input wire emit_measured;
  input wire [MQ_ROW_W-1:0] emit_row_index;
  input wire row_advance;
  output wire emit_issue;
  output wire emit_pad;
  output wire emit_wrap;
  output wire emit_turn;
  output wire emit_at_last;
  output wire [MQ_ROW_W-1:0] emit_row_step;
  output wire [MQ_SLOTS-1:0] x_events;
  output wire [MQ_SLOTS-1:0] x_erasures;
  output wire [MQ_SLOTS-1:0] emit_row_events;
  output wire [MQ_SLOTS-1:0] emit_row_erasures;

  function [MQ_SLOTS-1:0] patch_row;
    input [MQ_PATCH_SLOTS-1:0] f_row;
    begin
      patch_row = {MQ_SLOTS{1'b0}};
      patch_row[MQ_PATCH_SLOTS-1:0] = f_row;
    end
  endfunction

  wire unused_place_bits = ^{z_slot[MQ_D_W-1:MQ_SLOT_W], m_slot[MQ_D_W-1:MQ_SLOT_W], o_row[MQ_D_W-1:MQ_ROW_W]};

  // X rows against the previous X round
  wire [MQ_PATCH_SLOTS-1:0] x_previous_head;
  wire x_silent = packet_first && (cfg_basis != MQ_TYPE_X);
  wire [MQ_PATCH_SLOTS-1:0] x_row_events = (x_row_outcomes ^ (packet_first ? {MQ_PATCH_SLOTS{1'b0}} : x_previous_head)) & slot_mask;

  assign x_events   = patch_row(x_silent ? {MQ_PATCH_SLOTS{1'b0}} : x_row_events);
  assign x_erasures = patch_row(packet_final ? {MQ_PATCH_SLOTS{1'b0}} : (x_row_erasures & slot_mask));

  // Z rows, and in two-patch mode M rows 0 to d and then O rows 0 to 2d + 1
  wire [MQ_D_W-1:0] emit_row = {{(MQ_D_W - MQ_ROW_W) {1'b0}}, emit_row_index};
  wire [MQ_D_W-1:0] emit_last_row = (two_patches && !emit_measured) ? {cfg_distance[MQ_D_W-2:0], 1'b1} : cfg_distance;
  assign emit_at_last = (emit_row == emit_last_row);
  assign emit_pad = !two_patches && (emit_row > cfg_distance);
  assign emit_issue = emit_more && (emit_pad || row_advance);
  wire [MQ_ROW_W:0] emit_row_sum = {1'b0, emit_row_index} + {{(MQ_ROW_W - 1) {1'b0}}, emit_pad, !emit_pad};
  assign emit_row_step = emit_row_sum[MQ_ROW_W-1:0];
  assign emit_wrap = two_patches ? emit_at_last : (emit_row_sum == MQ_PATCH_ROWS);
  assign emit_turn = emit_measured && !packet_final;

  wire [Z_WORD_W-1:0] z_word;
  wire [MQ_PATCH_SLOTS-1:0] emit_outcomes = z_word[MQ_PATCH_SLOTS-1:0];
  wire [MQ_PATCH_SLOTS-1:0] emit_erasures = z_word[2*MQ_PATCH_SLOTS-1:MQ_PATCH_SLOTS];
  wire [MQ_PATCH_SLOTS-1:0] emit_previous = z_word[Z_WORD_W-1:2*MQ_PATCH_SLOTS];

  // A FIRST SPLIT round adds the strip corners to the seam O rows d and d + 1
  wire strip_round = two_patches && (round_mode == MQ_MODE_FIRST_SPLIT);
  wire [MQ_PATCH_SLOTS-1:0] emit_strip = !strip_round ? {MQ_PATCH_SLOTS{1'b0}} :
      (emit_row == cfg_distance) ? strip_row_a : (emit_row == cfg_distance + 1'b1) ? strip_row_b : {MQ_PATCH_SLOTS{1'b0}};

  // The other type's first outcomes are random, so its layer 0 is empty
  wire emit_silent = packet_first && (cfg_basis != other_type);
  wire [MQ_PATCH_SLOTS-1:0] emit_events = (emit_outcomes ^ (packet_first ? {MQ_PATCH_SLOTS{1'b0}} : emit_previous) ^ emit_strip) & slot_mask;

  // M rows. The seam slot keeps its erasure flag in a FIRST MERGED round and
  // its event only in MERGED rounds, and holds no detector while split.
  wire [M_WORD_W-1:0] m_word;
  wire [MQ_SLOTS-1:0] m_outcomes = m_word[MQ_SLOTS-1:0];
  wire [MQ_SLOTS-1:0] m_erasures = m_word[2*MQ_SLOTS-1:MQ_SLOTS];
  wire [MQ_SLOTS-1:0] m_previous = m_word[M_WORD_W-1:2*MQ_SLOTS];
  wire seam_event_kept = (round_mode == MQ_MODE_MERGED);
  wire seam_erasure_kept = seam_event_kept || (round_mode == MQ_MODE_FIRST_MERGED);
  wire [MQ_SLOTS-1:0] m_event_mask = measured_mask & ~(seam_select &{MQ_SLOTS{!seam_event_kept}});
  wire [MQ_SLOTS-1:0] m_erasure_mask = measured_mask & ~(seam_select &{MQ_SLOTS{!seam_erasure_kept}});
  wire m_silent = packet_first && !basis_measured;
  wire [MQ_SLOTS-1:0] m_events = (m_outcomes ^ (packet_first ? {MQ_SLOTS{1'b0}} : m_previous)) & m_event_mask;

  assign emit_row_events = emit_measured ? (m_silent ? {MQ_SLOTS{1'b0}} : m_events) : patch_row(
      emit_silent ? {MQ_PATCH_SLOTS{1'b0}} : emit_events
  );
  assign emit_row_erasures = emit_measured ? (packet_final ? {MQ_SLOTS{1'b0}} : (m_erasures & m_erasure_mask)) :
      patch_row(
      packet_final ? {MQ_PATCH_SLOTS{1'b0}} : (emit_erasures & slot_mask)
  );

  wire emit_step = emit_active && emit_issue;
  genvar gs;

  generate
    if (LSX != 0) begin : g_measured_ram
      // M rounds in the fields of the Z round RAM. One-patch mode keeps only
      // the previous X round, in the prev field.
      wire [MQ_SLOTS-1:0] m_slot_select;

      for (gs = 0; gs < MQ_SLOTS; gs = gs + 1) begin : g_m_slot
        assign m_slot_select[gs] = (m_slot[MQ_SLOT_W-1:0] == gs);
      end

      wire m_walk_write = two_patches && step_go && m_present;
      wire m_emit_write = emit_measured && emit_step;
      wire m_first_read = two_patches && z_first_read;
      wire m_next_read = emit_measured && emit_step && !emit_wrap;
      wire [MQ_SLOTS-1:0] m_previous_data = two_patches ? m_outcomes : patch_row(x_row_outcomes);
      wire [M_WORD_W-1:0] m_write_data = m_walk_write ? {{MQ_SLOTS{1'b0}}, {MQ_SLOTS{m_erasure}}, {MQ_SLOTS{m_outcome}}} :
          {m_previous_data, {(2 * MQ_SLOTS) {1'b0}}};
      wire [M_WORD_W-1:0] m_write_mask = m_walk_write ? {{MQ_SLOTS{1'b0}}, m_slot_select, m_slot_select} :
          {{MQ_SLOTS{1'b1}}, {(2 * MQ_SLOTS) {1'b0}}};
      wire [MQ_PATCH_ROW_W-1:0] m_write_row = m_emit_write ? emit_row_index[MQ_PATCH_ROW_W-1:0] : walk_row_index;
      wire m_read = two_patches ? (m_first_read || m_next_read) : x_round_read;
      wire [MQ_PATCH_ROW_W-1:0] m_read_row = !two_patches ? x_round_read_row :
          m_first_read ? {MQ_PATCH_ROW_W{1'b0}} : emit_row_step[MQ_PATCH_ROW_W-1:0];

      mq_ram_1r1w_mask #(
          .DEPTH(MQ_PATCH_ROWS),
          .WIDTH(M_WORD_W)
      ) measured_ram (
          .clk    (clk),
          .wr_en  (m_walk_write || m_emit_write || x_round_write),
          .wr_addr(m_write_row),
          .wr_data(m_write_data),
          .wr_mask(m_write_mask),
          .rd_en  (m_read),
          .rd_addr(m_read_row),
          .rd_data(m_word)
      );

      assign x_previous_head = m_previous[MQ_PATCH_SLOTS-1:0];
      wire unused_previous_bits = ^m_previous;
    end else begin : g_x_ram
      assign m_word = {M_WORD_W{1'b0}};
      wire unused_two_patch_terms = ^{m_present, m_outcome, m_erasure, m_slot[MQ_SLOT_W-1:0]};

      mq_ram_1r1w #(
          .DEPTH(MQ_PATCH_ROWS),
          .WIDTH(MQ_PATCH_SLOTS)
      ) x_round_ram (
          .clk    (clk),
          .wr_en  (x_round_write),
          .wr_addr(walk_row_index),
          .wr_data(x_row_outcomes),
          .rd_en  (x_round_read),
          .rd_addr(x_round_read_row),
          .rd_data(x_previous_head)
      );
    end
  endgenerate

  // Z rounds, or O rounds in two-patch mode. The walk writes one plaquette per
  // step, and each row sent moves its outcomes into the previous field. Row
  // u + 1 is read while row u is sent.
  wire [MQ_PATCH_SLOTS-1:0] z_slot_select;

  generate
    for (gs = 0; gs < MQ_PATCH_SLOTS; gs = gs + 1) begin : g_z_slot
      assign z_slot_select[gs] = (z_slot[MQ_SLOT_W-1:0] == gs);
    end
  endgenerate

  wire z_walk_write = step_go && z_present;
  wire z_emit_write = emit_step && !emit_pad && !emit_measured;
  wire [MQ_ROW_W-1:0] z_walk_row = o_row[MQ_ROW_W-1:0];
  wire [Z_WORD_W-1:0] z_write_data = z_walk_write ? {{MQ_PATCH_SLOTS{1'b0}}, {MQ_PATCH_SLOTS{z_erasure}}, {MQ_PATCH_SLOTS{z_outcome}}} :
      {emit_outcomes, {(2 * MQ_PATCH_SLOTS) {1'b0}}};
  wire [Z_WORD_W-1:0] z_write_mask = z_walk_write ? {{MQ_PATCH_SLOTS{1'b0}}, z_slot_select, z_slot_select} :
      {{MQ_PATCH_SLOTS{1'b1}}, {(2 * MQ_PATCH_SLOTS) {1'b0}}};
  wire z_next_read = emit_step && !emit_wrap && !emit_measured;

  mq_ram_1r1w_mask #(
      .DEPTH(MQ_ROWS),
      .WIDTH(Z_WORD_W)
  ) z_round_ram (
      .clk    (clk),
      .wr_en  (z_walk_write || z_emit_write),
      .wr_addr(z_walk_write ? z_walk_row : emit_row_index),
      .wr_data(z_write_data),
      .wr_mask(z_write_mask),
      .rd_en  (z_first_read || z_next_read),
      .rd_addr(z_first_read ? {MQ_ROW_W{1'b0}} : emit_row_step),
      .rd_data(z_word)
  );

endmodule
