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
    ing_packet_end,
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

  localparam BEAT_W = $clog2(MQ_STAB_BEATS + 1);
  localparam CODE_W = 8;
  localparam DEFECT_COUNT_W = $clog2(MQ_SLOTS + 1);
  localparam BACKLOG_W = $clog2(MQ_PATCH_SLOTS * MQ_PATCH_ROWS + 1);
  localparam COUNT_W = 7;
  localparam [COUNT_W-1:0] STAB_ELEMENTS = 7'd32;
  localparam [COUNT_W-1:0] DATA_ELEMENTS = 7'd64;

  localparam [1:0] PASS_A = 2'd0;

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
  output wire ing_packet_end;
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
  wire [MQ_ROUND_W-1:0] beat_round = beat_data_reg[23:8];
  wire kind_first;
  wire kind_bulk;
  wire kind_final;
  wire kind_merge;
  wire kind_split;
  wire kind_round;
  wire [CODE_W-1:0] header_code;
  wire header_good;
  wire [MQ_PATCH_SLOTS-1:0] slot_mask_reg;
  wire [BEAT_W-1:0] stab_last_reg;
  wire [BEAT_W-1:0] data_last_reg;

  mq_ingress_header #(
      .D_MAX (D_MAX),
      .LSX   (LSX),
      .BEAT_W(BEAT_W)
  ) header (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_distance (cfg_distance),
      .cfg_rounds   (cfg_rounds),
      .two_patches  (two_patches),
      .merge_flagged(merge_flagged),
      .running      (running_reg),
      .next_round   (next_round_reg),
      .beat_header  (beat_data_reg[23:0]),
      .beat_last    (beat_last_reg),
      .kind_first   (kind_first),
      .kind_bulk    (kind_bulk),
      .kind_final   (kind_final),
      .kind_merge   (kind_merge),
      .kind_split   (kind_split),
      .kind_round   (kind_round),
      .header_code  (header_code),
      .header_good  (header_good),
      .slot_mask    (slot_mask_reg),
      .stab_last    (stab_last_reg),
      .data_last    (data_last_reg)
  );

  wire header_step = (state_reg == S_IDLE) && beat_valid_reg && beat_header_reg;
  wire payload_step = (state_reg == S_PAYLOAD) && beat_valid_reg;
  wire [BEAT_W-1:0] payload_last = packet_final_reg ? data_last_reg : packet_split ? split_last : stab_last_reg;
  wire payload_end = (payload_index_reg == payload_last);

  wire row_advance = !row_valid_reg || row_ready;
  wire row_fire = row_valid_reg && row_ready;

  // Walk
  wire walk_enable;
  wire walk_done_reg;
  wire [MQ_ROW_W-1:0] walk_row_reg;
  wire [2:0] walk_old_corners;
  wire unused_walk_terms = ^{walk_old_corners, walk_row_reg};  // bound checker only
  wire step_go;
  wire pass_b;
  wire pass_turn;
  wire [1:0] taken;
  wire seam_element;
  wire cut_bit;
  wire x_rows_sent;
  wire x_row_end;
  wire x_row_last;
  wire [MQ_PATCH_SLOTS-1:0] x_row_outcomes;
  wire [MQ_PATCH_SLOTS-1:0] x_row_erasures;
  wire x_round_read;
  wire [MQ_PATCH_ROW_W-1:0] x_round_read_row;
  wire x_round_write;
  wire z_present;
  wire z_outcome;
  wire z_erasure;
  wire [MQ_D_W-1:0] z_slot;
  wire [MQ_D_W-1:0] o_row;
  wire seam_present;
  wire m_present;
  wire m_outcome;
  wire m_erasure;
  wire [MQ_D_W-1:0] m_slot;

  mq_ingress_walk #(
      .D_MAX(D_MAX),
      .LSX  (LSX)
  ) walk (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_distance    (cfg_distance),
      .cfg_basis       (cfg_basis),
      .two_patches     (two_patches),
      .basis_measured  (basis_measured),
      .pass            (pass),
      .packet_final    (packet_final_reg),
      .walk_active     ((state_reg == S_PAYLOAD) || (state_reg == S_FINISH)),
      .walk_start      (walk_start),
      .soft_reset_req  (soft_reset_req),
      .row_advance     (row_advance),
      .beat_data       (beat_data_reg[3:0]),
      .beat_count      (beat_count_reg),
      .walk_enable     (walk_enable),
      .walk_done       (walk_done_reg),
      .walk_row_index  (walk_row_reg),
      .walk_old_corners(walk_old_corners),
      .step_go         (step_go),
      .pass_b          (pass_b),
      .pass_turn       (pass_turn),
      .taken           (taken),
      .seam_element    (seam_element),
      .cut_bit         (cut_bit),
      .x_rows_sent     (x_rows_sent),
      .x_row_end       (x_row_end),
      .x_row_last      (x_row_last),
      .x_row_outcomes  (x_row_outcomes),
      .x_row_erasures  (x_row_erasures),
      .x_round_read    (x_round_read),
      .x_round_read_row(x_round_read_row),
      .x_round_write   (x_round_write),
      .z_present       (z_present),
      .z_outcome       (z_outcome),
      .z_erasure       (z_erasure),
      .z_slot          (z_slot),
      .o_row           (o_row),
      .seam_present    (seam_present),
      .m_present       (m_present),
      .m_outcome       (m_outcome),
      .m_erasure       (m_erasure),
      .m_slot          (m_slot)
  );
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

  // Round RAMs and row words
  wire z_first_read = (state_reg == S_FINISH) && !soft_reset_req && walk_done_reg;
  wire emit_issue;
  wire emit_pad;
  wire emit_wrap;
  wire emit_turn;
  wire emit_at_last;
  wire [MQ_ROW_W-1:0] emit_row_step;
  wire [MQ_SLOTS-1:0] x_events;
  wire [MQ_SLOTS-1:0] x_erasures;
  wire [MQ_SLOTS-1:0] emit_row_events;
  wire [MQ_SLOTS-1:0] emit_row_erasures;

  mq_ingress_rows #(
      .D_MAX(D_MAX),
      .LSX  (LSX)
  ) rows (
      .clk              (clk),
      .cfg_distance     (cfg_distance),
      .cfg_basis        (cfg_basis),
      .two_patches      (two_patches),
      .other_type       (other_type),
      .basis_measured   (basis_measured),
      .packet_first     (packet_first_reg),
      .packet_final     (packet_final_reg),
      .slot_mask        (slot_mask_reg),
      .round_mode       (round_mode),
      .strip_row_a      (strip_row_a),
      .strip_row_b      (strip_row_b),
      .measured_mask    (measured_mask),
      .seam_select      (seam_select),
      .step_go          (step_go),
      .walk_row_index   (walk_row_reg[MQ_PATCH_ROW_W-1:0]),
      .x_row_outcomes   (x_row_outcomes),
      .x_row_erasures   (x_row_erasures),
      .x_round_read     (x_round_read),
      .x_round_read_row (x_round_read_row),
      .x_round_write    (x_round_write),
      .z_present        (z_present),
      .z_outcome        (z_outcome),
      .z_erasure        (z_erasure),
      .z_slot           (z_slot),
      .o_row            (o_row),
      .m_present        (m_present),
      .m_outcome        (m_outcome),
      .m_erasure        (m_erasure),
      .m_slot           (m_slot),
      .z_first_read     (z_first_read),
      .emit_active      ((state_reg == S_EMIT) && !soft_reset_req),
      .emit_more        (emit_more_reg),
      .emit_measured    (emit_measured),
      .emit_row_index   (emit_row_reg),
      .row_advance      (row_advance),
      .emit_issue       (emit_issue),
      .emit_pad         (emit_pad),
      .emit_wrap        (emit_wrap),
      .emit_turn        (emit_turn),
      .emit_at_last     (emit_at_last),
      .emit_row_step    (emit_row_step),
      .x_events         (x_events),
      .x_erasures       (x_erasures),
      .emit_row_events  (emit_row_events),
      .emit_row_erasures(emit_row_erasures)
  );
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

      // The walk stops during a soft reset, so the rest of the packet is
      // discarded at once and TREADY opens for it.
      S_PAYLOAD: begin
        if (soft_reset_req) begin
          state_next = (payload_step && beat_last_reg) ? S_IDLE : S_DISCARD;
        end else if (payload_step) begin
          payload_index_next = payload_index_reg + 1'b1;
          if (payload_end && beat_last_reg) begin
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
            row_type_next = emit_measured ? measured_type : other_type;
            row_index_next = emit_row_reg;
            row_events_next = emit_row_events;
            row_erasures_next = emit_row_erasures;
            row_last_next = emit_at_last;
            row_final_next = packet_final_reg;
            row_early_next = 1'b0;
          end
          if (emit_issue) begin
            if (!emit_wrap) begin
              emit_row_next = emit_row_step;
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
      row_events_next = x_events;
      row_erasures_next = x_erasures;
      row_last_next = x_row_last;
      row_final_next = packet_final_reg;
      row_early_next = !x_row_last;
    end

    // The history is being emptied, so a waiting row is dropped, and a
    // packet discarded across the soft reset ends without an abort
    if (soft_reset_req) begin
      row_valid_next = 1'b0;
      running_next   = 1'b0;
      abort_pending_next = 1'b0;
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

  // Raw parity on the cut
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
      emit_more_reg <= 1'b0;
      emit_row_reg <= {MQ_ROW_W{1'b0}};
      row_valid_reg <= 1'b0;
      row_last_reg <= 1'b0;
      row_final_reg <= 1'b0;
      row_early_reg <= 1'b0;
      defects_valid_reg <= 1'b0;
      backlog_reg <= {BACKLOG_W{1'b0}};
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
      emit_more_reg <= emit_more_next;
      emit_row_reg <= emit_row_next;
      row_valid_reg <= row_valid_next;
      row_last_reg <= row_last_next;
      row_final_reg <= row_final_next;
      row_early_reg <= row_early_next;
      defects_valid_reg <= counted_fire || backlog_release;
      backlog_reg <= walk_start ? {BACKLOG_W{1'b0}} : backlog_reg + backlog_add - backlog_sub;
    end
  end

  // Data path
  always @(posedge clk) begin
    if (beat_fire) begin
      beat_header_reg <= !in_packet_reg;
      beat_last_reg   <= s_axis_tlast;
    end
    beat_data_reg <= beat_data_next;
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
  assign ing_packet_end = beat_fire && s_axis_tlast;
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
          .seam_element      (seam_element),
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
      assign hd_kind   = beat_data_reg[3:0];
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
      wire unused_two_patch_terms = ^{cfg_two_patches, cfg_merge_xx, hd_bad_merge, mc_merged, emit_measured_next,
          kind_first, kind_bulk, kind_split, kind_merge, final_load, pass_turn, seam_present, seam_element};
    end
  endgenerate

  assign ing_raw_parity = {raw_parity_b, raw_parity_reg};
  assign row_events = row_events_reg;
  assign row_erasures = row_erasures_reg;

endmodule
