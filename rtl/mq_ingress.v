// Syndrome ingress. We frame the stream by TLAST alone and check each beat in
// the cycle after its handshake. Payload bits go straight into per-type cells in
// the local frame through constant tables built for every odd distance, and each
// cell forms its detection event as it is written. After a clean packet we send
// the rows to the history one per cycle and take no new header until all are in.
module mq_ingress #(
    parameter D_MAX = 17
) (
    clk,
    rst_n,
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
  localparam CELLS = 2 * MQ_ROWS * MQ_SLOTS;
  localparam WORDS = 2 * MQ_ROWS;
  localparam WORD_W = $clog2(WORDS);
  localparam CODE_W = 8;
  localparam DEFECT_COUNT_W = $clog2(MQ_SLOTS + 1);
  localparam CUT_TERMS = DISTANCES * 2 * MQ_DATA_BEATS;

  localparam STATE_W = 3;
  localparam S_IDLE = 3'd0;
  localparam S_PAYLOAD = 3'd1;
  localparam S_DISCARD = 3'd2;
  localparam S_EMIT = 3'd3;
  localparam S_SETTLE = 3'd4;

  input wire clk;
  input wire rst_n;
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
  output wire ing_raw_parity;
  output wire ing_abort;
  output wire [CODE_W-1:0] ing_error_code;
  output wire [MQ_ROUND_W-1:0] ing_error_round;
  input wire ing_hold;
  output wire ev_round;
  output wire ev_defects;
  output wire [DEFECT_COUNT_W-1:0] ev_defects_count;

  // Geometry tables, evaluated at elaboration only

  // Ancilla number of local plaquette (row, slot) of a type, or -1 when the
  // plaquette does not exist at this distance
  function integer ancilla_index;
    input integer distance;
    input integer plaquette_type;
    input integer row;
    input integer slot;
    integer column;
    integer i;
    integer j;
    begin
      column = (row % 2 == 0) ? 2 * slot + 2 : 2 * slot + 1;
      if (plaquette_type == 0) begin
        i = row;
        j = column;
      end else begin
        i = distance - column;
        j = row;
      end
      if ((row > distance) || (2 * slot + 3 > distance)) ancilla_index = -1;
      else if (i == 0) ancilla_index = (j - 2) / 2;
      else if (i == distance) ancilla_index = (distance - 1) / 2 + (i - 1) * distance + (j - 1) / 2;
      else ancilla_index = (distance - 1) / 2 + (i - 1) * distance + j - 1 + i % 2;
    end
  endfunction

  // Raster index of corner 0 to 3 (NW, NE, SW, SE in global terms) of a
  // plaquette, or -1
  function integer corner_qubit;
    input integer distance;
    input integer plaquette_type;
    input integer row;
    input integer slot;
    input integer corner;
    integer column;
    integer i;
    integer j;
    integer qubit_row;
    integer qubit_column;
    begin
      column = (row % 2 == 0) ? 2 * slot + 2 : 2 * slot + 1;
      if (plaquette_type == 0) begin
        i = row;
        j = column;
      end else begin
        i = distance - column;
        j = row;
      end
      qubit_row = i - 1 + corner / 2;
      qubit_column = j - 1 + corner % 2;
      if ((row > distance) || (2 * slot + 3 > distance)) corner_qubit = -1;
      else if ((qubit_row < 0) || (qubit_row >= distance)) corner_qubit = -1;
      else if ((qubit_column < 0) || (qubit_column >= distance)) corner_qubit = -1;
      else corner_qubit = qubit_row * distance + qubit_column;
    end
  endfunction

  // Lanes of one readout beat that lie on the logical cut
  function [63:0] cut_mask;
    input integer distance;
    input integer basis;
    input integer beat;
    integer lane;
    integer qubit;
    begin
      cut_mask = 64'd0;
      for (lane = 0; lane < 64; lane = lane + 1) begin
        qubit = beat * 64 + lane;
        if (qubit < distance * distance) begin
          if ((basis == 0) && (qubit % distance == 0)) cut_mask[lane] = 1'b1;
          if ((basis == 1) && (qubit / distance == distance - 1)) cut_mask[lane] = 1'b1;
        end
      end
    end
  endfunction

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

  // Registers
  reg in_packet_reg;
  reg in_packet_next;
  reg beat_valid_reg;
  reg beat_header_reg;
  reg beat_last_reg;
  reg [63:0] beat_data_reg;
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

  reg emit_more_reg;
  reg emit_more_next;
  reg emit_type_reg;
  reg emit_type_next;
  reg [MQ_ROW_W-1:0] emit_row_reg;
  reg [MQ_ROW_W-1:0] emit_row_next;
  reg [WORD_W-1:0] emit_word_reg;
  reg [WORD_W-1:0] emit_word_next;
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
  reg defects_valid_reg;
  reg [DEFECT_COUNT_W-1:0] defects_count_reg;
  reg [DEFECT_COUNT_W-1:0] defects_count_next;

  reg [DISTANCES-1:0] distance_hot_reg;
  reg [MQ_SLOTS-1:0] slot_mask_reg;
  reg [BEAT_W-1:0] stab_last_reg;
  reg [BEAT_W-1:0] data_last_reg;

  reg [CELLS-1:0] event_reg;
  reg [CELLS-1:0] raw_reg;
  reg [CELLS-1:0] erasure_reg;
  wire [CELLS-1:0] event_next;
  wire [CELLS-1:0] raw_next;
  wire [CELLS-1:0] erasure_next;

  // Distance decode
  wire [DISTANCES-1:0] distance_hot_next;
  wire [MQ_SLOTS-1:0] slot_mask_next;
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
      assign distance_hot_next[gd] = (cfg_distance == DISTANCE);
      assign slot_mask_next[gd] = (cfg_distance >= DISTANCE);
      assign stab_last_terms[gd*BEAT_W+:BEAT_W] = distance_hot_next[gd] ? STAB_LAST[BEAT_W-1:0] : {BEAT_W{1'b0}};
      assign data_last_terms[gd*BEAT_W+:BEAT_W] = distance_hot_next[gd] ? DATA_LAST[BEAT_W-1:0] : {BEAT_W{1'b0}};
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
  wire stage_idle = (state_reg == S_IDLE) && !beat_valid_reg;
  wire header_open = stage_idle && hist_space && !ing_hold && !soft_reset_req && !(header_first && apb_write_active);

  // The reset term keeps TREADY low in reset before the first clock edge has
  // cleared the packet state.
  assign s_axis_tready = rst_n && (in_packet_reg || header_open);

  wire beat_fire = s_axis_tvalid && s_axis_tready;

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
  reg [CODE_W-1:0] header_code;

  always @* begin
    header_code = {CODE_W{1'b0}};
    if (!(kind_abort || kind_first || kind_bulk || kind_final)) header_code = MQ_ERR_BAD_KIND;
    else if (kind_abort) header_code = beat_last_reg ? {CODE_W{1'b0}} : MQ_ERR_LATE_TLAST;
    else if (kind_first) begin
      if (running_reg || (beat_round != {MQ_ROUND_W{1'b0}})) header_code = MQ_ERR_BAD_ROUND;
    end else if (!running_reg) header_code = MQ_ERR_NO_FIRST;
    else if (kind_bulk) begin
      if ((beat_round != next_round_reg) || (next_round_reg >= cfg_rounds)) header_code = MQ_ERR_BAD_ROUND;
    end else if ((beat_round != next_round_reg) || (next_round_reg != cfg_rounds)) header_code = MQ_ERR_BAD_ROUND;
  end

  wire header_good = !kind_abort && (header_code == {CODE_W{1'b0}});
  wire header_step = (state_reg == S_IDLE) && beat_valid_reg && beat_header_reg && !soft_reset_req;
  wire payload_step = (state_reg == S_PAYLOAD) && beat_valid_reg;
  wire [BEAT_W-1:0] payload_last = packet_final_reg ? data_last_reg : stab_last_reg;
  wire payload_end = (payload_index_reg == payload_last);

  // Row output
  wire row_advance = !row_valid_reg || row_ready;
  wire row_fire = row_valid_reg && row_ready;
  wire emit_row_end = (emit_row_reg == cfg_distance[MQ_ROW_W-1:0]);

  wire [MQ_SLOTS-1:0] event_word[0:WORDS-1];
  wire [MQ_SLOTS-1:0] erasure_word[0:WORDS-1];

  genvar gw;
  generate
    for (gw = 0; gw < WORDS; gw = gw + 1) begin : g_word
      assign event_word[gw]   = event_reg[gw*MQ_SLOTS+:MQ_SLOTS];
      assign erasure_word[gw] = erasure_reg[gw*MQ_SLOTS+:MQ_SLOTS];
    end
  endgenerate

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
    emit_more_next = emit_more_reg;
    emit_type_next = emit_type_reg;
    emit_row_next = emit_row_reg;
    emit_word_next = emit_word_reg;
    row_valid_next = row_valid_reg;
    row_type_next = row_type_reg;
    row_index_next = row_index_reg;
    row_events_next = row_events_reg;
    row_erasures_next = row_erasures_reg;
    row_last_next = row_last_reg;
    row_final_next = row_final_reg;

    case (state_reg)
      S_IDLE: begin
        if (beat_valid_reg && soft_reset_req) begin
          // A header taken as the soft reset arrived: drop the packet
          abort_pending_next = 1'b0;
          if (!beat_last_reg) state_next = S_DISCARD;
        end else if (header_step) begin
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
            packet_first_next  = kind_first;
            packet_final_next  = kind_final;
            payload_index_next = {BEAT_W{1'b0}};
            if (kind_first) begin
              running_next = 1'b1;
              next_round_next = {{(MQ_ROUND_W - 1) {1'b0}}, 1'b1};
            end else if (kind_bulk) begin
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
            emit_more_next = 1'b1;
            emit_type_next = packet_final_reg ? cfg_basis : MQ_TYPE_X;
            emit_row_next = {MQ_ROW_W{1'b0}};
            emit_word_next = (packet_final_reg && cfg_basis) ? MQ_ROWS[WORD_W-1:0] : {WORD_W{1'b0}};
            state_next = S_EMIT;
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
        end else if (row_advance) begin
          row_valid_next = emit_more_reg;
          if (emit_more_reg) begin
            row_type_next = emit_type_reg;
            row_index_next = emit_row_reg;
            row_events_next = event_word[emit_word_reg] & slot_mask_reg;
            row_erasures_next = erasure_word[emit_word_reg] & slot_mask_reg;
            row_last_next = emit_row_end;
            row_final_next = packet_final_reg;
            if (!emit_row_end) begin
              emit_row_next  = emit_row_reg + 1'b1;
              emit_word_next = emit_word_reg + 1'b1;
            end else if (!packet_final_reg && (emit_type_reg == MQ_TYPE_X)) begin
              emit_type_next = MQ_TYPE_Z;
              emit_row_next  = {MQ_ROW_W{1'b0}};
              emit_word_next = MQ_ROWS[WORD_W-1:0];
            end else begin
              emit_more_next = 1'b0;
            end
          end
          if (row_fire && row_last_reg && !emit_more_reg) begin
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

    if (soft_reset_req) running_next = 1'b0;
  end

  // Event cells
  wire stab_step = payload_step && !packet_final_reg;
  wire readout_step = payload_step && packet_final_reg;
  wire final_load = header_step && header_good && kind_final;
  wire [MQ_STAB_BEATS-1:0] beat_hot;

  genvar gb;
  generate
    for (gb = 0; gb < MQ_STAB_BEATS; gb = gb + 1) begin : g_beat_hot
      assign beat_hot[gb] = (payload_index_reg == gb);
    end
  endgenerate

  genvar gt;
  genvar gu;
  genvar gs;
  genvar gk;
  genvar gc;
  generate
    for (gt = 0; gt < 2; gt = gt + 1) begin : g_type
      wire basis_cell = (gt == 1) ? cfg_basis : !cfg_basis;
      for (gu = 0; gu < MQ_ROWS; gu = gu + 1) begin : g_row
        for (gs = 0; gs < MQ_SLOTS; gs = gs + 1) begin : g_slot
          localparam integer CELL = (gt * MQ_ROWS + gu) * MQ_SLOTS + gs;
          wire [DISTANCES-1:0] select;
          wire [DISTANCES-1:0] outcome;
          wire [DISTANCES-1:0] erased;
          wire [DISTANCES-1:0] corners;

          for (gk = 0; gk < DISTANCES; gk = gk + 1) begin : g_distance
            localparam integer ANCILLA = ancilla_index(2 * gk + 3, gt, gu, gs);
            if (ANCILLA >= 0) begin : g_present
              localparam integer BEAT = ANCILLA / 32;
              localparam integer LANE = 2 * (ANCILLA % 32);
              wire [3:0] corner_bits;
              assign select[gk]  = distance_hot_reg[gk] && beat_hot[BEAT];
              assign outcome[gk] = select[gk] && beat_data_reg[LANE];
              assign erased[gk]  = select[gk] && beat_data_reg[LANE+1];
              for (gc = 0; gc < 4; gc = gc + 1) begin : g_corner
                localparam integer QUBIT = corner_qubit(2 * gk + 3, gt, gu, gs, gc);
                if (QUBIT >= 0) begin : g_qubit
                  assign corner_bits[gc] = beat_hot[QUBIT/64] && beat_data_reg[QUBIT%64];
                end else begin : g_none
                  assign corner_bits[gc] = 1'b0;
                end
              end
              assign corners[gk] = distance_hot_reg[gk] && (^corner_bits);
            end else begin : g_absent
              assign select[gk]  = 1'b0;
              assign outcome[gk] = 1'b0;
              assign erased[gk]  = 1'b0;
              assign corners[gk] = 1'b0;
            end
          end

          wire stab_write = stab_step && (|select);
          wire measured = |outcome;
          wire flagged = |erased;
          wire parity = |corners;
          // The other type's first outcomes are random, so its layer 0 is empty
          wire stab_event = (packet_first_reg && !basis_cell) ? 1'b0 : (measured ^ (!packet_first_reg && raw_reg[CELL]));

          assign event_next[CELL] = stab_write ? stab_event :
                                    (final_load && basis_cell) ? raw_reg[CELL] :
                                    (readout_step && basis_cell) ? (event_reg[CELL] ^ parity) :
                                    event_reg[CELL];
          assign raw_next[CELL] = stab_write ? measured : raw_reg[CELL];
          assign erasure_next[CELL] = stab_write ? flagged : (final_load && basis_cell) ? 1'b0 : erasure_reg[CELL];
        end
      end
    end
  endgenerate

  // Raw parity on the cut
  wire [CUT_TERMS-1:0] cut_terms;

  genvar gp;
  genvar gx;
  generate
    for (gk = 0; gk < DISTANCES; gk = gk + 1) begin : g_cut_distance
      for (gx = 0; gx < 2; gx = gx + 1) begin : g_cut_basis
        for (gp = 0; gp < MQ_DATA_BEATS; gp = gp + 1) begin : g_cut_beat
          localparam [63:0] MASK = cut_mask(2 * gk + 3, gx, gp);
          wire basis_match = (gx == 1) ? cfg_basis : !cfg_basis;
          assign cut_terms[(gk*2+gx)*MQ_DATA_BEATS+gp] = distance_hot_reg[gk] && basis_match && beat_hot[gp] && (^(beat_data_reg & MASK));
        end
      end
    end
  endgenerate

  always @* begin
    raw_parity_next = raw_parity_reg;
    if (final_load) raw_parity_next = 1'b0;
    else if (readout_step) raw_parity_next = raw_parity_reg ^ (|cut_terms);
  end

  // Defect count
  integer c;

  always @* begin
    defects_count_next = {DEFECT_COUNT_W{1'b0}};
    for (c = 0; c < MQ_SLOTS; c = c + 1) begin
      defects_count_next = defects_count_next + {{(DEFECT_COUNT_W - 1) {1'b0}}, row_events_reg[c]};
    end
  end

  // State
  always @(posedge clk) begin
    if (!rst_n) begin
      in_packet_reg <= 1'b0;
      beat_valid_reg <= 1'b0;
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
      emit_type_reg <= MQ_TYPE_X;
      emit_row_reg <= {MQ_ROW_W{1'b0}};
      emit_word_reg <= {WORD_W{1'b0}};
      row_valid_reg <= 1'b0;
      row_last_reg <= 1'b0;
      row_final_reg <= 1'b0;
      defects_valid_reg <= 1'b0;
      distance_hot_reg <= {DISTANCES{1'b0}};
      slot_mask_reg <= {MQ_SLOTS{1'b0}};
      stab_last_reg <= {BEAT_W{1'b0}};
      data_last_reg <= {BEAT_W{1'b0}};
    end else begin
      in_packet_reg <= in_packet_next;
      beat_valid_reg <= beat_fire;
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
      emit_type_reg <= emit_type_next;
      emit_row_reg <= emit_row_next;
      emit_word_reg <= emit_word_next;
      row_valid_reg <= row_valid_next;
      row_last_reg <= row_last_next;
      row_final_reg <= row_final_next;
      defects_valid_reg <= row_fire;
      distance_hot_reg <= distance_hot_next;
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
      beat_data_reg   <= s_axis_tdata;
    end
    row_type_reg <= row_type_next;
    row_index_reg <= row_index_next;
    row_events_reg <= row_events_next;
    row_erasures_reg <= row_erasures_next;
    defects_count_reg <= defects_count_next;
    event_reg <= event_next;
    raw_reg <= raw_next;
    erasure_reg <= erasure_next;
  end

  // Outputs
  assign row_valid = row_valid_reg;
  assign row_type = row_type_reg;
  assign row_index = row_index_reg;
  assign row_events = row_events_reg;
  assign row_erasures = row_erasures_reg;
  assign row_last = row_last_reg;
  assign row_final = row_final_reg;
  assign ing_round_done = round_done_reg;
  assign ing_final_done = final_done_reg;
  assign ing_raw_parity = raw_parity_reg;
  assign ing_abort = abort_pulse_reg;
  assign ing_error_code = error_code_reg;
  assign ing_error_round = error_round_reg;
  assign ev_round = round_done_reg || final_done_reg;
  assign ev_defects = defects_valid_reg;
  assign ev_defects_count = defects_count_reg;

endmodule
