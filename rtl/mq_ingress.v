// Syndrome ingress. We frame the stream by TLAST alone, check each beat in the
// cycle after its handshake, and walk the payload in the controller's ancilla
// order with a global row and step counter, up to two plaquettes a cycle. X rows
// go to the history as soon as they are complete, and Z rows collect in a small
// RAM of row words until the packet has passed its checks. A FINAL packet runs
// the same walk over the readout and writes the corner parity of each plaquette
// instead. In two-patch mode the walk covers patch A, patch B and the seam in
// three passes, and both roles collect in round RAMs until the packet is clean.
module mq_ingress #(
    parameter D_MAX = 17,
    parameter LSX   = 0
) (
    clk,
    rst_n,
    cfg_two_patches,
    cfg_merge_xx,
    hd_bad_merge,
    mc_merged,
    hd_valid,
    hd_kind,
    hd_round,
    hd_accept,
    ing_seam_valid,
    ing_seam_parity,
    cfg_distance,
    cfg_rounds,
    cfg_basis,
    apb_write_active,
    soft_reset_req,
    s_axis_tdata,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tlast,
    row_valid,
    row_ready,
    row_type,
    row_index,
    row_events,
    row_erasures,
    row_last,
    row_final,
    hist_space,
    ing_first,
    ing_round_done,
    ing_final_done,
    ing_raw_parity,
    ing_abort,
    ing_error_code,
    ing_error_round,
    ing_hold,
    ev_round,
    ev_defects,
    ev_defects_count
);

  `include "mq_defs.vh"

  localparam DISTANCES = (D_MAX - 1) / 2;
  localparam BEAT_W = $clog2(MQ_STAB_BEATS + 1);
  localparam CODE_W = 8;
  localparam DEFECT_COUNT_W = $clog2(MQ_SLOTS + 1);
  localparam Z_WORD_W = 3 * MQ_PATCH_SLOTS;
  localparam M_WORD_W = 3 * MQ_SLOTS;
  localparam BACKLOG_W = $clog2(MQ_PATCH_SLOTS * MQ_PATCH_ROWS + 1);
  localparam STEPS = MQ_PATCH_ROWS / 2;
  localparam STEP_W = (STEPS > 1) ? $clog2(STEPS) : 1;
  localparam integer LAST_STEP = STEPS - 1;
  localparam COUNT_W = 7;
  localparam [COUNT_W-1:0] STAB_ELEMENTS = 7'd32;
  localparam [COUNT_W-1:0] DATA_ELEMENTS = 7'd64;
  localparam [CODE_W-1:0] ERR_BAD_MERGE = 8'd7;

  localparam [1:0] PASS_A = 2'd0;
  localparam [1:0] PASS_B = 2'd1;
  localparam [1:0] PASS_SEAM = 2'd2;

  localparam STATE_W = 3;
  localparam S_IDLE = 3'd0;
  localparam S_PAYLOAD = 3'd1;
  localparam S_DISCARD = 3'd2;
  localparam S_FINISH = 3'd3;
  localparam S_EMIT = 3'd4;
  localparam S_SETTLE = 3'd5;

  input wire clk;
  input wire rst_n;
  input wire cfg_two_patches;
  input wire cfg_merge_xx;
  input wire hd_bad_merge;
  input wire mc_merged;
  output wire hd_valid;
  output wire [3:0] hd_kind;
  output wire [MQ_ROUND_W-1:0] hd_round;
  output wire hd_accept;
  output wire ing_seam_valid;
  output wire ing_seam_parity;
  input wire [MQ_D_W-1:0] cfg_distance;
  input wire [MQ_ROUND_W-1:0] cfg_rounds;
  input wire cfg_basis;
  input wire apb_write_active;
  input wire soft_reset_req;
  input wire [63:0] s_axis_tdata;
  input wire s_axis_tvalid;
  output wire s_axis_tready;
  input wire s_axis_tlast;
  output wire row_valid;
  input wire row_ready;
  output wire row_type;
  output wire [MQ_ROW_W-1:0] row_index;
  output wire [MQ_SLOTS-1:0] row_events;
  output wire [MQ_SLOTS-1:0] row_erasures;
  output wire row_last;
  output wire row_final;
  input wire hist_space;
  output wire ing_first;
  output wire ing_round_done;
  output wire ing_final_done;
  output wire [1:0] ing_raw_parity;
  output wire ing_abort;
  output wire [CODE_W-1:0] ing_error_code;
  output wire [MQ_ROUND_W-1:0] ing_error_round;
  input wire ing_hold;
  output wire ev_round;
  output wire ev_defects;
  output wire [DEFECT_COUNT_W-1:0] ev_defects_count;

  function integer stab_beats;
    input integer distance;
    begin
      stab_beats = (2 * (distance * distance - 1) + 63) / 64;
    end
  endfunction

  function integer data_beats;
    input integer distance;
    begin
      data_beats = (distance * distance + 63) / 64;
    end
  endfunction

  function integer pair_stab_beats;
    input integer distance;
    begin
      pair_stab_beats = (2 * (2 * distance * distance + distance - 1) + 63) / 64;
    end
  endfunction

  function integer pair_data_beats;
    input integer distance;
    begin
      pair_data_beats = (2 * distance * distance + 63) / 64;
    end
  endfunction

  function [MQ_SLOTS-1:0] patch_row;
    input [MQ_PATCH_SLOTS-1:0] f_row;
    begin
      patch_row = {MQ_SLOTS{1'b0}};
      patch_row[MQ_PATCH_SLOTS-1:0] = f_row;
    end
  endfunction

  // Registers
  reg tready_reg;
  reg in_packet_reg;
  reg in_packet_next;
  reg beat_valid_reg;
  reg beat_header_reg;
  reg beat_last_reg;
  reg [63:0] beat_data_reg;
  reg [63:0] beat_data_next;
  reg [COUNT_W-1:0] beat_count_reg;
  reg [COUNT_W-1:0] beat_count_next;
  reg [STATE_W-1:0] state_reg;
  reg [STATE_W-1:0] state_next;
  reg running_reg;
  reg running_next;
  reg [MQ_ROUND_W-1:0] next_round_reg;
  reg [MQ_ROUND_W-1:0] next_round_next;
  reg packet_first_reg;
  reg packet_first_next;
  reg packet_final_reg;
  reg packet_final_next;
  reg [BEAT_W-1:0] payload_index_reg;
  reg [BEAT_W-1:0] payload_index_next;
  reg abort_pending_reg;
  reg abort_pending_next;
  reg [CODE_W-1:0] error_code_reg;
  reg [CODE_W-1:0] error_code_next;
  reg [MQ_ROUND_W-1:0] error_round_reg;
  reg [MQ_ROUND_W-1:0] error_round_next;
  reg abort_pulse_reg;
  reg abort_pulse_next;
  reg round_done_reg;
  reg round_done_next;
  reg final_done_reg;
  reg final_done_next;
  reg raw_parity_reg;
  reg raw_parity_next;

  reg walk_start;
  reg [MQ_ROW_W-1:0] walk_row_reg;
  reg [STEP_W-1:0] walk_step_reg;
  reg walk_done_reg;
  reg held_valid_reg;
  reg [1:0] held_reg;
  reg [MQ_PATCH_ROWS-1:0] data_row_reg;
  reg carry_new_reg;
  reg carry_old_reg;

  reg [MQ_PATCH_SLOTS-1:0] x_outcome_reg;
  reg [MQ_PATCH_SLOTS-1:0] x_erasure_reg;

  reg emit_more_reg;
  reg emit_more_next;
  reg emit_measured_next;
  reg [MQ_ROW_W-1:0] emit_row_reg;
  reg [MQ_ROW_W-1:0] emit_row_next;
  reg row_valid_reg;
  reg row_valid_next;
  reg row_type_reg;
  reg row_type_next;
  reg [MQ_ROW_W-1:0] row_index_reg;
  reg [MQ_ROW_W-1:0] row_index_next;
  reg [MQ_SLOTS-1:0] row_events_reg;
  reg [MQ_SLOTS-1:0] row_events_next;
  reg [MQ_SLOTS-1:0] row_erasures_reg;
  reg [MQ_SLOTS-1:0] row_erasures_next;
  reg row_last_reg;
  reg row_last_next;
  reg row_final_reg;
  reg row_final_next;
  reg row_early_reg;
  reg row_early_next;
  reg defects_valid_reg;
  reg [DEFECT_COUNT_W-1:0] defects_count_reg;
  reg [DEFECT_COUNT_W-1:0] defects_count_next;
  reg [DEFECT_COUNT_W-1:0] row_defects;
  reg [BACKLOG_W-1:0] backlog_reg;

  reg [MQ_PATCH_SLOTS-1:0] slot_mask_reg;
  reg [BEAT_W-1:0] stab_last_reg;
  reg [BEAT_W-1:0] data_last_reg;

  // Two-patch mode
  wire two_patches = (LSX != 0) && cfg_two_patches;
  wire measured_type = cfg_merge_xx ? MQ_TYPE_X : MQ_TYPE_Z;
  wire other_type = two_patches ? !measured_type : MQ_TYPE_Z;
  wire basis_measured = (cfg_basis == measured_type);
  wire merge_flagged = (LSX != 0) && hd_bad_merge;
  wire [1:0] pass;
  wire [1:0] round_mode;
  wire packet_split;
  wire emit_measured;
  wire raw_parity_b;
  wire [MQ_PATCH_SLOTS-1:0] strip_row_a;
  wire [MQ_PATCH_SLOTS-1:0] strip_row_b;
  wire [MQ_SLOTS-1:0] measured_mask;
  wire [MQ_SLOTS-1:0] seam_select;
  wire [BEAT_W-1:0] split_last;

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
      localparam integer STAB_LAST = stab_beats(2 * gd + 3) - 1;
      localparam integer DATA_LAST = data_beats(2 * gd + 3) - 1;
      localparam integer PAIR_STAB_LAST = pair_stab_beats(2 * gd + 3) - 1;
      localparam integer PAIR_DATA_LAST = pair_data_beats(2 * gd + 3) - 1;
      wire selected = (cfg_distance == DISTANCE);
      wire [BEAT_W-1:0] stab_last = two_patches ? PAIR_STAB_LAST[BEAT_W-1:0] : STAB_LAST[BEAT_W-1:0];
      wire [BEAT_W-1:0] data_last = two_patches ? PAIR_DATA_LAST[BEAT_W-1:0] : DATA_LAST[BEAT_W-1:0];
      assign slot_mask_next[gd] = (cfg_distance >= DISTANCE);
      assign stab_last_terms[gd*BEAT_W+:BEAT_W] = selected ? stab_last : {BEAT_W{1'b0}};
      assign data_last_terms[gd*BEAT_W+:BEAT_W] = selected ? data_last : {BEAT_W{1'b0}};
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

  // Input stage
  wire header_first = (s_axis_tdata[3:0] == MQ_KIND_FIRST);
  wire [MQ_ROUND_W-1:0] header_round = s_axis_tdata[23:8];
  wire beat_fire = s_axis_tvalid && s_axis_tready;

  // The reset term keeps TREADY low in reset before the first clock edge has
  // cleared the register.
  assign s_axis_tready = rst_n && tready_reg;

  // BUSY must already read 1 in the cycle after the handshake, so this pulse
  // comes straight from the handshake instead of from the checking stage.
  assign ing_first = beat_fire && !in_packet_reg && header_first && !running_reg && (header_round == {MQ_ROUND_W{1'b0}});

  always @* begin
    in_packet_next = in_packet_reg;
    if (beat_fire) in_packet_next = !s_axis_tlast;
  end

  // Header checks
  wire [3:0] beat_kind = beat_data_reg[3:0];
  wire [MQ_ROUND_W-1:0] beat_round = beat_data_reg[23:8];
  wire kind_abort = (beat_kind == MQ_KIND_ABORT);
  wire kind_first = (beat_kind == MQ_KIND_FIRST);
  wire kind_bulk = (beat_kind == MQ_KIND_BULK);
  wire kind_final = (beat_kind == MQ_KIND_FINAL);
  wire kind_merge = two_patches && (beat_kind == MQ_KIND_MERGE);
  wire kind_split = two_patches && (beat_kind == MQ_KIND_SPLIT);
  wire kind_round = kind_bulk || kind_merge || kind_split;
  reg [CODE_W-1:0] header_code;

  // The merge sequence is the last header check
  always @* begin
    header_code = {CODE_W{1'b0}};
    if (!(kind_abort || kind_first || kind_round || kind_final)) header_code = MQ_ERR_BAD_KIND;
    else if (kind_abort) header_code = beat_last_reg ? {CODE_W{1'b0}} : MQ_ERR_LATE_TLAST;
    else if (kind_first) begin
      if (running_reg || (beat_round != {MQ_ROUND_W{1'b0}})) header_code = MQ_ERR_BAD_ROUND;
    end else if (!running_reg) header_code = MQ_ERR_NO_FIRST;
    else if (kind_round) begin
      if ((beat_round != next_round_reg) || (next_round_reg >= cfg_rounds)) header_code = MQ_ERR_BAD_ROUND;
    end else if ((beat_round != next_round_reg) || (next_round_reg != cfg_rounds)) header_code = MQ_ERR_BAD_ROUND;
    if (merge_flagged && !kind_abort && (header_code == {CODE_W{1'b0}})) header_code = ERR_BAD_MERGE;
  end

  wire header_good = !kind_abort && (header_code == {CODE_W{1'b0}});
  wire header_step = (state_reg == S_IDLE) && beat_valid_reg && beat_header_reg;
  wire payload_step = (state_reg == S_PAYLOAD) && beat_valid_reg;
  wire [BEAT_W-1:0] payload_last = packet_final_reg ? data_last_reg : packet_split ? split_last : stab_last_reg;
  wire payload_end = (payload_index_reg == payload_last);

  // Walk position
  wire [MQ_D_W-1:0] walk_row = {{(MQ_D_W - MQ_ROW_W) {1'b0}}, walk_row_reg};
  wire [MQ_D_W-1:0] walk_step = {{(MQ_D_W - STEP_W) {1'b0}}, walk_step_reg};
  wire [MQ_D_W-1:0] half_distance = {1'b0, cfg_distance[MQ_D_W-1:1]};
  wire row_even = !walk_row_reg[0];
  wire row_in_code = (walk_row <= cfg_distance);
  wire row_inner = (walk_row != {MQ_D_W{1'b0}}) && (walk_row < cfg_distance);
  wire row_readout = (walk_row < cfg_distance);
  wire row_readout_last = (walk_row == cfg_distance - 1'b1);
  wire step_first = (walk_step_reg == {STEP_W{1'b0}});
  wire pass_b = (pass == PASS_B);
  wire pass_seam = (pass == PASS_SEAM);
  wire step_last = pass_seam || (walk_step_reg == LAST_STEP[STEP_W-1:0]);
  wire walk_row_end = (walk_row_reg == MQ_PATCH_ROWS - 1);
  wire pass_last = !two_patches || (packet_final_reg ? pass_b : pass_seam);
  wire step_to_half = (walk_step <= half_distance);
  wire step_below_half = (walk_step < half_distance);

  // Plaquettes of this step, at j = 2t and 2t + 1
  wire x_present = !pass_seam && row_in_code && (row_even ? (!step_first && step_to_half) : step_below_half);
  wire z_present = !pass_seam && row_inner && step_to_half;
  wire seam_present = pass_seam && row_in_code;
  wire first_needed = packet_final_reg ? (row_readout && step_to_half) : (x_present || z_present || seam_present);
  wire second_needed = packet_final_reg ? (row_readout && step_below_half) : (x_present && z_present);

  // X rows leave as soon as they are complete, so the step that ends one needs
  // the row register.
  wire x_rows_sent = !packet_final_reg || (cfg_basis == MQ_TYPE_X);
  wire x_row_end = !two_patches && step_last && row_in_code && x_rows_sent;
  wire x_row_last = (walk_row == cfg_distance);
  wire row_advance = !row_valid_reg || row_ready;
  wire row_fire = row_valid_reg && row_ready;

  // Element supply
  wire walk_enable = ((state_reg == S_PAYLOAD) || (state_reg == S_FINISH)) && !walk_done_reg;
  wire walk_run = walk_enable && !soft_reset_req;
  wire beat_has_one = (beat_count_reg != {COUNT_W{1'b0}});
  wire beat_has_two = (beat_count_reg > 7'd1);
  wire step_fed = !first_needed || (second_needed && !held_valid_reg ? beat_has_two : beat_has_one);
  wire step_go = walk_run && step_fed && (!x_row_end || row_advance);
  wire pass_turn = step_go && step_last && walk_row_end && !pass_last;
  wire park = walk_run && second_needed && !held_valid_reg && (beat_count_reg == 7'd1);
  wire [1:0] step_taken = {1'b0, first_needed} + {1'b0, second_needed} - {1'b0, held_valid_reg};
  wire [1:0] taken = step_go ? step_taken : {1'b0, park};

  wire [1:0] beat_first = packet_final_reg ? {1'b0, beat_data_reg[0]} : beat_data_reg[1:0];
  wire [1:0] beat_second = packet_final_reg ? {1'b0, beat_data_reg[1]} : beat_data_reg[3:2];
  wire [1:0] element_first = held_valid_reg ? held_reg : beat_first;
  wire [1:0] element_second = held_valid_reg ? beat_first : beat_second;

  // Stabilizer outcomes, lower j first
  wire [1:0] x_element = (!row_even && z_present) ? element_second : element_first;
  wire [1:0] z_element = (row_even && x_present) ? element_second : element_first;

  // Corner parity from data rows i - 1 (old) and i (new)
  wire new_low = first_needed && element_first[0];
  wire new_high = second_needed && element_second[0];
  wire old_low = data_row_reg[0];
  wire old_high = data_row_reg[1];
  wire parity_low = carry_new_reg ^ carry_old_reg ^ new_low ^ old_low;
  wire parity_high = new_low ^ new_high ^ old_low ^ old_high;

  wire x_outcome = packet_final_reg ? (row_even ? parity_low : parity_high) : x_element[0];
  wire z_outcome = packet_final_reg ? (row_even ? parity_high : parity_low) : z_element[0];
  wire x_erasure = !packet_final_reg && x_element[1];
  wire z_erasure = !packet_final_reg && z_element[1];

  wire [MQ_D_W-1:0] x_slot = row_even ? walk_step - 1'b1 : walk_step;
  wire [MQ_D_W-1:0] z_slot = (cfg_distance - 1'b1 - walk_row) >> 1;
  wire unused_slot_bits = ^{x_slot[MQ_D_W-1:MQ_SLOT_W], z_slot[MQ_D_W-1:MQ_SLOT_W]};

  // Placement by role in two-patch mode. Pass B moves M slots right by
  // (d + 1) / 2 and O rows down by d + 1, and the seam sits in M slot (d - 1) / 2.
  wire m_present = x_present || seam_present;
  wire m_outcome = pass_seam ? element_first[0] : x_outcome;
  wire m_erasure = pass_seam ? element_first[1] : x_erasure;
  wire [MQ_D_W-1:0] m_slot = pass_seam ? half_distance : pass_b ? x_slot + half_distance + 1'b1 : x_slot;
  wire [MQ_D_W-1:0] o_row_base = {{(MQ_D_W - STEP_W - 1) {1'b0}}, walk_step_reg, row_even};
  wire [MQ_D_W-1:0] o_row = pass_b ? o_row_base + cfg_distance + 1'b1 : o_row_base;
  wire unused_place_bits = ^{m_slot[MQ_D_W-1:MQ_SLOT_W], o_row[MQ_D_W-1:MQ_ROW_W]};

  // Beat register
  wire [2:0] shift_bits = packet_final_reg ? {1'b0, taken} : {taken, 1'b0};

  always @* begin
    case (shift_bits)
      3'd1: beat_data_next = {1'b0, beat_data_reg[63:1]};
      3'd2: beat_data_next = {2'b00, beat_data_reg[63:2]};
      3'd4: beat_data_next = {4'b0000, beat_data_reg[63:4]};
      default: beat_data_next = beat_data_reg;
    endcase
    if (beat_fire) beat_data_next = s_axis_tdata;
  end

  // X row assembly and the previous X round, one row word per global row
  wire [MQ_PATCH_SLOTS-1:0] x_write_mask;

  genvar gs;
  generate
    for (gs = 0; gs < MQ_PATCH_SLOTS; gs = gs + 1) begin : g_x_slot
      assign x_write_mask[gs] = step_go && x_present && (x_slot[MQ_SLOT_W-1:0] == gs);
    end
  endgenerate

  wire [MQ_PATCH_SLOTS-1:0] x_row_outcomes = (x_outcome_reg & ~x_write_mask) | ({MQ_PATCH_SLOTS{x_outcome}} & x_write_mask);
  wire [MQ_PATCH_SLOTS-1:0] x_row_erasures = (x_erasure_reg & ~x_write_mask) | ({MQ_PATCH_SLOTS{x_erasure}} & x_write_mask);
  wire [MQ_PATCH_SLOTS-1:0] x_previous_head;
  wire x_silent = packet_first_reg && (cfg_basis != MQ_TYPE_X);
  wire [MQ_PATCH_SLOTS-1:0] x_row_events = (x_row_outcomes ^ (packet_first_reg ? {MQ_PATCH_SLOTS{1'b0}} : x_previous_head)) & slot_mask_reg;

  // Z rows, and in two-patch mode M rows 0 to d and then O rows 0 to 2d + 1
  wire [MQ_D_W-1:0] emit_row = {{(MQ_D_W - MQ_ROW_W) {1'b0}}, emit_row_reg};
  wire [MQ_D_W-1:0] emit_last_row = (two_patches && !emit_measured) ? {cfg_distance[MQ_D_W-2:0], 1'b1} : cfg_distance;
  wire emit_at_last = (emit_row == emit_last_row);
  wire emit_pad = !two_patches && (emit_row > cfg_distance);
  wire emit_issue = emit_more_reg && (emit_pad || row_advance);
  wire [MQ_ROW_W:0] emit_row_step = {1'b0, emit_row_reg} + {{(MQ_ROW_W - 1) {1'b0}}, emit_pad, !emit_pad};
  wire emit_wrap = two_patches ? emit_at_last : (emit_row_step == MQ_PATCH_ROWS);
  wire emit_turn = emit_measured && !packet_final_reg;

  wire [Z_WORD_W-1:0] z_word;
  wire [MQ_PATCH_SLOTS-1:0] emit_outcomes = z_word[MQ_PATCH_SLOTS-1:0];
  wire [MQ_PATCH_SLOTS-1:0] emit_erasures = z_word[2*MQ_PATCH_SLOTS-1:MQ_PATCH_SLOTS];
  wire [MQ_PATCH_SLOTS-1:0] emit_previous = z_word[Z_WORD_W-1:2*MQ_PATCH_SLOTS];

  // A FIRST SPLIT round adds the strip corners to the seam O rows d and d + 1
  wire strip_round = two_patches && (round_mode == MQ_MODE_FIRST_SPLIT);
  wire [MQ_PATCH_SLOTS-1:0] emit_strip = !strip_round ? {MQ_PATCH_SLOTS{1'b0}} :
      (emit_row == cfg_distance) ? strip_row_a : (emit_row == cfg_distance + 1'b1) ? strip_row_b : {MQ_PATCH_SLOTS{1'b0}};

  // The other type's first outcomes are random, so its layer 0 is empty
  wire emit_silent = packet_first_reg && (cfg_basis != other_type);
  wire [MQ_PATCH_SLOTS-1:0] emit_events = (emit_outcomes ^ (packet_first_reg ? {MQ_PATCH_SLOTS{1'b0}} : emit_previous) ^ emit_strip) & slot_mask_reg;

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
  wire m_silent = packet_first_reg && !basis_measured;
  wire [MQ_SLOTS-1:0] m_events = (m_outcomes ^ (packet_first_reg ? {MQ_SLOTS{1'b0}} : m_previous)) & m_event_mask;

  // Packet control
  always @* begin
    state_next = state_reg;
    running_next = running_reg;
    next_round_next = next_round_reg;
    packet_first_next = packet_first_reg;
    packet_final_next = packet_final_reg;
    payload_index_next = payload_index_reg;
    abort_pending_next = abort_pending_reg;
    error_code_next = error_code_reg;
    error_round_next = error_round_reg;
    abort_pulse_next = 1'b0;
    round_done_next = 1'b0;
    final_done_next = 1'b0;
    walk_start = 1'b0;
    emit_more_next = emit_more_reg;
    emit_measured_next = emit_measured;
    emit_row_next = emit_row_reg;
    row_valid_next = row_valid_reg && !row_ready;
    row_type_next = row_type_reg;
    row_index_next = row_index_reg;
    row_events_next = row_events_reg;
    row_erasures_next = row_erasures_reg;
    row_last_next = row_last_reg;
    row_final_next = row_final_reg;
    row_early_next = row_early_reg;

    case (state_reg)
      S_IDLE: begin
        if (header_step) begin
          error_round_next = beat_round;
          if (!header_good) begin
            error_code_next = header_code;
            if (beat_last_reg) begin
              abort_pulse_next = 1'b1;
              running_next = 1'b0;
              state_next = S_SETTLE;
            end else begin
              abort_pending_next = 1'b1;
              state_next = S_DISCARD;
            end
          end else if (beat_last_reg) begin
            error_code_next = MQ_ERR_EARLY_TLAST;
            abort_pulse_next = 1'b1;
            running_next = 1'b0;
            state_next = S_SETTLE;
          end else begin
            packet_first_next = kind_first;
            packet_final_next = kind_final;
            payload_index_next = {BEAT_W{1'b0}};
            walk_start = 1'b1;
            if (kind_first) begin
              running_next = 1'b1;
              next_round_next = {{(MQ_ROUND_W - 1) {1'b0}}, 1'b1};
            end else if (kind_round) begin
              next_round_next = beat_round + 1'b1;
            end
            state_next = S_PAYLOAD;
          end
        end
      end

      S_PAYLOAD: begin
        if (payload_step) begin
          payload_index_next = payload_index_reg + 1'b1;
          if (soft_reset_req) begin
            state_next = beat_last_reg ? S_IDLE : S_DISCARD;
          end else if (payload_end && beat_last_reg) begin
            state_next = S_FINISH;
          end else if (payload_end) begin
            error_code_next = MQ_ERR_LATE_TLAST;
            abort_pending_next = 1'b1;
            state_next = S_DISCARD;
          end else if (beat_last_reg) begin
            error_code_next = MQ_ERR_EARLY_TLAST;
            abort_pulse_next = 1'b1;
            running_next = 1'b0;
            state_next = S_SETTLE;
          end
        end
      end

      S_FINISH: begin
        if (soft_reset_req) begin
          state_next = S_IDLE;
        end else if (walk_done_reg) begin
          // X row d has waited in the row register for the packet check
          row_valid_next = x_rows_sent && !two_patches;
          emit_more_next = two_patches || !packet_final_reg || (cfg_basis == MQ_TYPE_Z);
          emit_measured_next = two_patches && (!packet_final_reg || basis_measured);
          emit_row_next = {MQ_ROW_W{1'b0}};
          state_next = S_EMIT;
        end
      end

      S_DISCARD: begin
        if (beat_valid_reg && beat_last_reg) begin
          abort_pending_next = 1'b0;
          if (abort_pending_reg && !soft_reset_req) begin
            abort_pulse_next = 1'b1;
            running_next = 1'b0;
            state_next = S_SETTLE;
          end else begin
            state_next = S_IDLE;
          end
        end
      end

      S_EMIT: begin
        if (soft_reset_req) begin
          // The history is being emptied, so the rest of the layer is dropped
          row_valid_next = 1'b0;
          emit_more_next = 1'b0;
          state_next = S_IDLE;
        end else begin
          if (row_advance) begin
            row_valid_next = emit_issue && !emit_pad;
            row_type_next  = emit_measured ? measured_type : other_type;
            row_index_next = emit_row_reg;
            if (emit_measured) begin
              row_events_next   = m_silent ? {MQ_SLOTS{1'b0}} : m_events;
              row_erasures_next = packet_final_reg ? {MQ_SLOTS{1'b0}} : (m_erasures & m_erasure_mask);
            end else begin
              row_events_next = patch_row(emit_silent ? {MQ_PATCH_SLOTS{1'b0}} : emit_events);
              row_erasures_next =
                  patch_row(packet_final_reg ? {MQ_PATCH_SLOTS{1'b0}} : (emit_erasures & slot_mask_reg));
            end
            row_last_next  = emit_at_last;
            row_final_next = packet_final_reg;
            row_early_next = 1'b0;
          end
          if (emit_issue) begin
            if (!emit_wrap) begin
              emit_row_next = emit_row_step[MQ_ROW_W-1:0];
            end else if (emit_turn) begin
              emit_measured_next = 1'b0;
              emit_row_next = {MQ_ROW_W{1'b0}};
            end else begin
              emit_more_next = 1'b0;
            end
          end
          if (!emit_more_reg && !row_valid_reg && (backlog_reg == {BACKLOG_W{1'b0}})) begin
            round_done_next = !packet_final_reg;
            final_done_next = packet_final_reg;
            if (packet_final_reg) running_next = 1'b0;
            state_next = S_SETTLE;
          end
        end
      end

      default: begin
        state_next = S_IDLE;
      end
    endcase

    if (step_go && x_row_end) begin
      row_valid_next = !x_row_last;
      row_type_next = MQ_TYPE_X;
      row_index_next = walk_row_reg;
      row_events_next = patch_row(x_silent ? {MQ_PATCH_SLOTS{1'b0}} : x_row_events);
      row_erasures_next = patch_row(packet_final_reg ? {MQ_PATCH_SLOTS{1'b0}} : (x_row_erasures & slot_mask_reg));
      row_last_next = x_row_last;
      row_final_next = packet_final_reg;
      row_early_next = !x_row_last;
    end

    // The history is being emptied, so a waiting row is dropped
    if (soft_reset_req) begin
      row_valid_next = 1'b0;
      running_next   = 1'b0;
    end
  end

  // Beat occupancy and TREADY
  always @* begin
    if (beat_fire && in_packet_reg && (state_next == S_PAYLOAD)) begin
      beat_count_next = packet_final_next ? DATA_ELEMENTS : STAB_ELEMENTS;
    end else if (walk_enable) begin
      beat_count_next = beat_count_reg - {{(COUNT_W - 2) {1'b0}}, taken};
    end else begin
      beat_count_next = {COUNT_W{1'b0}};
    end
  end

  // A header waits for two idle cycles so that ing_hold and hist_space show the
  // ingress's own pulses, and for no APB write in its setup or access phase.
  wire header_open_next = (state_reg == S_IDLE) && (state_next == S_IDLE) && !beat_fire && !row_valid_next &&
      hist_space && !ing_hold && !soft_reset_req && !apb_write_active;
  wire payload_open_next = (state_next == S_DISCARD) || (beat_count_next == {COUNT_W{1'b0}});
  wire tready_next = in_packet_next ? payload_open_next : header_open_next;

  // Previous X round, word i read while row i is walked
  wire x_round_read = walk_start || (step_go && step_last && (walk_row_reg != MQ_PATCH_ROWS - 1));
  wire [MQ_PATCH_ROW_W-1:0] x_round_read_row = walk_start ? {MQ_PATCH_ROW_W{1'b0}} :
      walk_row_reg[MQ_PATCH_ROW_W-1:0] + 1'b1;
  wire x_round_write = !two_patches && step_go && step_last && row_in_code;
  wire z_first_read = (state_reg == S_FINISH) && !soft_reset_req && walk_done_reg;
  wire emit_step = (state_reg == S_EMIT) && !soft_reset_req && emit_issue;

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
      wire [MQ_PATCH_ROW_W-1:0] m_write_row = m_emit_write ? emit_row_reg[MQ_PATCH_ROW_W-1:0] : walk_row_reg[MQ_PATCH_ROW_W-1:0];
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

      mq_ram_1r1w #(
          .DEPTH(MQ_PATCH_ROWS),
          .WIDTH(MQ_PATCH_SLOTS)
      ) x_round_ram (
          .clk    (clk),
          .wr_en  (x_round_write),
          .wr_addr(walk_row_reg[MQ_PATCH_ROW_W-1:0]),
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
      .wr_addr(z_walk_write ? z_walk_row : emit_row_reg),
      .wr_data(z_write_data),
      .wr_mask(z_write_mask),
      .rd_en  (z_first_read || z_next_read),
      .rd_addr(z_first_read ? {MQ_ROW_W{1'b0}} : emit_row_step[MQ_ROW_W-1:0]),
      .rd_data(z_word)
  );

  // Raw parity on the cut, from column 0 of M or X, or from data row d - 1
  wire cut_column = two_patches ? basis_measured : (cfg_basis == MQ_TYPE_X);
  wire cut_bit = cut_column ? (step_first && new_low) : (row_readout_last && (new_low ^ new_high));
  wire final_load = header_step && header_good && !beat_last_reg && kind_final;

  always @* begin
    raw_parity_next = raw_parity_reg;
    if (final_load) raw_parity_next = 1'b0;
    else if (step_go && packet_final_reg && !pass_b) raw_parity_next = raw_parity_reg ^ cut_bit;
  end

  // Defect count. Early X rows are counted only once their packet has passed
  // its checks, by releasing their sum at most SLOTS at a time.
  integer c;

  always @* begin
    row_defects = {DEFECT_COUNT_W{1'b0}};
    for (c = 0; c < MQ_SLOTS; c = c + 1) begin
      row_defects = row_defects + {{(DEFECT_COUNT_W - 1) {1'b0}}, row_events_reg[c]};
    end
  end

  wire counted_fire = row_fire && !row_early_reg;
  wire backlog_open = (state_reg == S_FINISH) || (state_reg == S_EMIT);
  wire backlog_release = backlog_open && !counted_fire && (backlog_reg != {BACKLOG_W{1'b0}});
  wire [BACKLOG_W-1:0] backlog_chunk = (backlog_reg > MQ_PATCH_SLOTS) ? MQ_PATCH_SLOTS[BACKLOG_W-1:0] : backlog_reg;
  wire [BACKLOG_W-1:0] backlog_add = (row_fire && row_early_reg) ? {{(BACKLOG_W - DEFECT_COUNT_W) {1'b0}}, row_defects} : {BACKLOG_W{1'b0}};
  wire [BACKLOG_W-1:0] backlog_sub = backlog_release ? backlog_chunk : {BACKLOG_W{1'b0}};
  wire unused_chunk_bits = ^backlog_chunk[BACKLOG_W-1:DEFECT_COUNT_W];

  always @* begin
    defects_count_next = counted_fire ? row_defects : backlog_chunk[DEFECT_COUNT_W-1:0];
  end

  // State
  always @(posedge clk) begin
    if (!rst_n) begin
      tready_reg <= 1'b0;
      in_packet_reg <= 1'b0;
      beat_valid_reg <= 1'b0;
      beat_count_reg <= {COUNT_W{1'b0}};
      state_reg <= S_IDLE;
      running_reg <= 1'b0;
      next_round_reg <= {MQ_ROUND_W{1'b0}};
      packet_first_reg <= 1'b0;
      packet_final_reg <= 1'b0;
      payload_index_reg <= {BEAT_W{1'b0}};
      abort_pending_reg <= 1'b0;
      error_code_reg <= {CODE_W{1'b0}};
      error_round_reg <= {MQ_ROUND_W{1'b0}};
      abort_pulse_reg <= 1'b0;
      round_done_reg <= 1'b0;
      final_done_reg <= 1'b0;
      raw_parity_reg <= 1'b0;
      walk_row_reg <= {MQ_ROW_W{1'b0}};
      walk_step_reg <= {STEP_W{1'b0}};
      walk_done_reg <= 1'b0;
      held_valid_reg <= 1'b0;
      emit_more_reg <= 1'b0;
      emit_row_reg <= {MQ_ROW_W{1'b0}};
      row_valid_reg <= 1'b0;
      row_last_reg <= 1'b0;
      row_final_reg <= 1'b0;
      row_early_reg <= 1'b0;
      defects_valid_reg <= 1'b0;
      backlog_reg <= {BACKLOG_W{1'b0}};
      slot_mask_reg <= {MQ_PATCH_SLOTS{1'b0}};
      stab_last_reg <= {BEAT_W{1'b0}};
      data_last_reg <= {BEAT_W{1'b0}};
    end else begin
      tready_reg <= tready_next;
      in_packet_reg <= in_packet_next;
      beat_valid_reg <= beat_fire;
      beat_count_reg <= beat_count_next;
      state_reg <= state_next;
      running_reg <= running_next;
      next_round_reg <= next_round_next;
      packet_first_reg <= packet_first_next;
      packet_final_reg <= packet_final_next;
      payload_index_reg <= payload_index_next;
      abort_pending_reg <= abort_pending_next;
      error_code_reg <= error_code_next;
      error_round_reg <= error_round_next;
      abort_pulse_reg <= abort_pulse_next;
      round_done_reg <= round_done_next;
      final_done_reg <= final_done_next;
      raw_parity_reg <= raw_parity_next;
      if (walk_start) begin
        walk_row_reg   <= {MQ_ROW_W{1'b0}};
        walk_step_reg  <= {STEP_W{1'b0}};
        walk_done_reg  <= 1'b0;
        held_valid_reg <= 1'b0;
      end else if (step_go) begin
        walk_step_reg <= step_last ? {STEP_W{1'b0}} : walk_step_reg + 1'b1;
        if (step_last) walk_row_reg <= pass_turn ? {MQ_ROW_W{1'b0}} : walk_row_reg + 1'b1;
        if (step_last && walk_row_end && pass_last) walk_done_reg <= 1'b1;
        held_valid_reg <= 1'b0;
      end else if (park) begin
        held_valid_reg <= 1'b1;
      end
      emit_more_reg <= emit_more_next;
      emit_row_reg <= emit_row_next;
      row_valid_reg <= row_valid_next;
      row_last_reg <= row_last_next;
      row_final_reg <= row_final_next;
      row_early_reg <= row_early_next;
      defects_valid_reg <= counted_fire || backlog_release;
      backlog_reg <= walk_start ? {BACKLOG_W{1'b0}} : backlog_reg + backlog_add - backlog_sub;
      slot_mask_reg <= slot_mask_next;
      stab_last_reg <= stab_last_next;
      data_last_reg <= data_last_next;
    end
  end

  // Data path
  always @(posedge clk) begin
    if (beat_fire) begin
      beat_header_reg <= !in_packet_reg;
      beat_last_reg   <= s_axis_tlast;
    end
    beat_data_reg <= beat_data_next;
    if (park) held_reg <= beat_first;
    // In global row 0 the register stands for data row -1, which must read as
    // zeros, so every walk and every pass starts from a cleared register.
    if (walk_start || pass_turn) begin
      data_row_reg  <= {MQ_PATCH_ROWS{1'b0}};
      carry_new_reg <= 1'b0;
      carry_old_reg <= 1'b0;
    end else if (step_go) begin
      data_row_reg  <= {new_high, new_low, data_row_reg[MQ_PATCH_ROWS-1:2]};
      carry_new_reg <= !step_last && new_high;
      carry_old_reg <= !step_last && old_high;
    end
    x_outcome_reg <= x_row_outcomes;
    x_erasure_reg <= x_row_erasures;
    row_type_reg <= row_type_next;
    row_index_reg <= row_index_next;
    row_events_reg <= row_events_next;
    row_erasures_reg <= row_erasures_next;
    defects_count_reg <= defects_count_next;
  end

  // Outputs
  assign row_valid = row_valid_reg;
  assign row_type = row_type_reg;
  assign row_index = row_index_reg;
  assign row_last = row_last_reg;
  assign row_final = row_final_reg;
  assign ing_round_done = round_done_reg;
  assign ing_final_done = final_done_reg;
  assign ing_abort = abort_pulse_reg;
  assign ing_error_code = error_code_reg;
  assign ing_error_round = error_round_reg;
  assign ev_round = round_done_reg || final_done_reg;
  assign ev_defects = defects_valid_reg;
  assign ev_defects_count = defects_count_reg;


  // Two-patch state
  generate
    if (LSX != 0) begin : g_two_patch
      mq_ingress_merge #(
          .D_MAX (D_MAX),
          .LSX   (LSX),
          .BEAT_W(BEAT_W)
      ) merge (
          .clk               (clk),
          .rst_n             (rst_n),
          .two_patches       (two_patches),
          .cfg_distance      (cfg_distance),
          .basis_measured    (basis_measured),
          .walk_start        (walk_start),
          .kind_first        (kind_first),
          .kind_merge        (kind_merge),
          .kind_split        (kind_split),
          .kind_bulk         (kind_bulk),
          .mc_merged         (mc_merged),
          .pass_turn         (pass_turn),
          .emit_measured_next(emit_measured_next),
          .final_load        (final_load),
          .final_step_b      (step_go && packet_final_reg && pass_b),
          .cut_bit           (cut_bit),
          .seam_step         (step_go && seam_present),
          .seam_element      (element_first[0]),
          .strip_load        (payload_step && packet_split && payload_end),
          .strip_data        (beat_data_reg[D_MAX-1:0]),
          .round_done        (round_done_reg),
          .pass              (pass),
          .round_mode        (round_mode),
          .packet_split      (packet_split),
          .emit_measured     (emit_measured),
          .raw_parity_b      (raw_parity_b),
          .strip_row_a       (strip_row_a),
          .strip_row_b       (strip_row_b),
          .measured_mask     (measured_mask),
          .seam_select       (seam_select),
          .split_last        (split_last),
          .ing_seam_valid    (ing_seam_valid),
          .ing_seam_parity   (ing_seam_parity)
      );

      assign hd_valid  = header_step;
      assign hd_kind   = beat_kind;
      assign hd_round  = beat_round;
      assign hd_accept = walk_start;
    end else begin : g_one_patch
      assign pass = PASS_A;
      assign round_mode = MQ_MODE_SPLIT;
      assign packet_split = 1'b0;
      assign emit_measured = 1'b0;
      assign raw_parity_b = 1'b0;
      assign strip_row_a = {MQ_PATCH_SLOTS{1'b0}};
      assign strip_row_b = {MQ_PATCH_SLOTS{1'b0}};
      assign measured_mask = {MQ_SLOTS{1'b0}};
      assign seam_select = {MQ_SLOTS{1'b0}};
      assign split_last = {BEAT_W{1'b0}};

      assign hd_valid = 1'b0;
      assign hd_kind = 4'd0;
      assign hd_round = {MQ_ROUND_W{1'b0}};
      assign hd_accept = 1'b0;
      assign ing_seam_valid = 1'b0;
      assign ing_seam_parity = 1'b0;
      wire unused_two_patch_terms = ^{cfg_two_patches, cfg_merge_xx, hd_bad_merge, mc_merged, emit_measured_next, m_word,
          m_slot, m_outcome, m_erasure, m_present, basis_measured, kind_first, kind_split, kind_merge, final_load};
    end
  endgenerate

  assign ing_raw_parity = {raw_parity_b, raw_parity_reg};
  assign row_events = row_events_reg;
  assign row_erasures = row_erasures_reg;

endmodule
