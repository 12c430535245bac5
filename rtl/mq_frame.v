// Commit buffer, Pauli frame and record master. Flips of the running job are
// merged into the commit buffer by read-modify-write, and record requests from
// the window manager are turned into records on m_axis. A FRAME run reads its
// rounds out of the buffer and writes them back to zero. Each FRAME payload
// beat is folded into the Pauli frame once it has been sent, and the register
// block reads the frame 16 qubits at a time. In the lsx build's two-patch mode each patch
// has its own logical accumulator, and a MERGED record carries the merged
// parity.
module mq_frame #(
    parameter D_MAX = 17,
    parameter LSX   = 0
) (
    clk,
    rst_n,
    cfg_two_patches,
    cfg_merge_xx,
    rq_patch,
    rq_corr,
    cfg_distance,
    fr_start,
    fl_valid,
    fl_ready,
    fl_type,
    fl_round,
    fl_qubit,
    fl_cut,
    rq_valid,
    rq_ready,
    rq_kind,
    rq_type,
    rq_round,
    rq_count,
    rq_code,
    rq_raw_parity,
    rq_seq,
    fr_drop,
    stop_request,
    fr_idle,
    m_axis_tdata,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tlast,
    ev_logical_sent,
    ev_error_sent,
    soft_reset_req,
    frame_read,
    frame_group,
    frame_data
);

  `include "mq_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire cfg_two_patches;
  input wire cfg_merge_xx;
  input wire rq_patch;
  input wire rq_corr;
  input wire [MQ_D_W-1:0] cfg_distance;
  input wire fr_start;
  input wire fl_valid;
  output wire fl_ready;
  input wire fl_type;
  input wire [MQ_LAYER_W-1:0] fl_round;
  input wire [MQ_QADDR_W-1:0] fl_qubit;
  input wire [1:0] fl_cut;
  input wire rq_valid;
  output wire rq_ready;
  input wire [3:0] rq_kind;
  input wire rq_type;
  input wire [MQ_ROUND_W-1:0] rq_round;
  input wire [MQ_LAYER_W-1:0] rq_count;
  input wire [7:0] rq_code;
  input wire rq_raw_parity;
  input wire [MQ_SEQ_W-1:0] rq_seq;
  input wire fr_drop;
  input wire stop_request;
  output wire fr_idle;
  output wire [63:0] m_axis_tdata;
  output wire m_axis_tvalid;
  input wire m_axis_tready;
  output wire m_axis_tlast;
  output wire ev_logical_sent;
  output wire ev_error_sent;
  input wire soft_reset_req;
  input wire frame_read;
  input wire [4:0] frame_group;
  output wire [31:0] frame_data;

  // commit buffer geometry, rounds at a fixed stride of MQ_DATA_BEATS words
  localparam BUFFER_DEPTH = MQ_LAYERS * MQ_DATA_BEATS;
  localparam BUFFER_ADDR_W = $clog2(BUFFER_DEPTH);
  localparam WORD_W = (MQ_DATA_BEATS > 1) ? $clog2(MQ_DATA_BEATS) : 1;
  localparam [BUFFER_ADDR_W-1:0] BUFFER_LAST = BUFFER_DEPTH[BUFFER_ADDR_W-1:0] - 1'b1;
  localparam [BUFFER_ADDR_W-1:0] ROUND_STRIDE = MQ_DATA_BEATS[BUFFER_ADDR_W-1:0];
  localparam [2:0] WORD_LIMIT = MQ_DATA_BEATS[2:0] - 1'b1;
  localparam QUBIT_WORD_W = MQ_QADDR_W - 6;
  localparam HDR_PATCH_BIT = 5;

  // beat flags beside the data
  localparam BEAT_LAST_BIT = 0;
  localparam BEAT_LOGICAL_BIT = 1;
  localparam BEAT_ERROR_BIT = 2;

  // record engine states
  localparam [2:0] STATE_SWEEP = 3'd0;
  localparam [2:0] STATE_IDLE = 3'd1;
  localparam [2:0] STATE_START = 3'd2;
  localparam [2:0] STATE_HEADER = 3'd3;
  localparam [2:0] STATE_PAYLOAD = 3'd4;
  localparam [2:0] STATE_DROP = 3'd5;

  // Words per FRAME record at the live distance
  reg  [2:0] last_word_full;
  wire       two_patches;

  always @(*) begin
    if (two_patches) begin
      case (cfg_distance)
        6'd3, 6'd5: last_word_full = 3'd0;
        6'd7: last_word_full = 3'd1;
        6'd9: last_word_full = 3'd2;
        default: last_word_full = 3'd3;
      endcase
    end else begin
      case (cfg_distance)
        6'd3, 6'd5, 6'd7: last_word_full = 3'd0;
        6'd9, 6'd11: last_word_full = 3'd1;
        6'd13: last_word_full = 3'd2;
        6'd15: last_word_full = 3'd3;
        default: last_word_full = 3'd4;
      endcase
    end
  end

  wire [       2:0] last_word_clipped = (last_word_full > WORD_LIMIT) ? WORD_LIMIT : last_word_full;
  wire [WORD_W-1:0] last_word = last_word_clipped[WORD_W-1:0];

  reg  [WORD_W-1:0] last_word_reg;

  always @(posedge clk) begin
    if (!rst_n) last_word_reg <= {WORD_W{1'b0}};
    else last_word_reg <= last_word;
  end

  // State
  reg  [              2:0] state_reg;
  reg                      drop_pending_reg;
  reg  [BUFFER_ADDR_W-1:0] sweep_addr_reg;
  reg  [              3:0] kind_reg;
  reg                      type_reg;
  reg  [   MQ_ROUND_W-1:0] round_reg;
  reg  [   MQ_LAYER_W-1:0] records_left_reg;
  reg  [BUFFER_ADDR_W-1:0] round_base_reg;
  reg  [       WORD_W-1:0] word_reg;
  reg  [              7:0] code_reg;
  reg                      raw_parity_reg;
  reg                      patch_reg;
  reg                      corr_reg;
  reg  [     MQ_SEQ_W-1:0] seq_reg;
  reg                      logical_reg;

  // flip pipeline
  reg                      flip1_valid_reg;
  reg  [BUFFER_ADDR_W-1:0] flip1_addr_reg;
  reg  [              5:0] flip1_bit_reg;
  reg  [              1:0] flip1_cut_reg;
  reg                      flip2_valid_reg;
  reg  [              1:0] flip2_cut_reg;

  // beat pipeline
  reg                      beat1_valid_reg;
  reg                      beat1_from_ram_reg;
  reg                      beat1_outcome_reg;
  reg                      beat1_correction_reg;

  // output register
  reg                      out_valid_reg;
  reg  [             63:0] out_data_reg;
  reg                      out_last_reg;
  reg                      out_logical_reg;
  reg                      out_error_reg;

  wire [             63:0] ram_rd_data;

  wire                     flips_empty = !flip1_valid_reg && !flip2_valid_reg;
  wire                     flip_take = fl_valid && fl_ready;
  wire                     request_take = rq_valid && rq_ready;
  // A beat is issued only when the beat stage will be free, because the
  // commit buffer output and the record fields hold the stage's beat.
  wire                     out_load;
  wire                     stage_free = !beat1_valid_reg || out_load;
  wire                     is_frame = (kind_reg == MQ_REC_FRAME);
  wire                     dropping = drop_pending_reg || fr_drop;
  wire                     header_waiting = beat1_valid_reg && !beat1_from_ram_reg;
  wire                     header_discard = header_waiting && dropping;
  wire                     header_issue = (state_reg == STATE_HEADER) && stage_free && !dropping;
  wire                     payload_issue = (state_reg == STATE_PAYLOAD) && stage_free;
  wire                     payload_last = (word_reg == last_word_reg);
  wire                     record_end = (header_issue && !is_frame) || (payload_issue && payload_last);
  wire                     more_records = is_frame && (records_left_reg != 1);

  // A flip waits while the word of the flip before it is written back, and
  // both wait while a beat sits in the stage.
  assign fl_ready = (state_reg == STATE_IDLE) && !drop_pending_reg && !beat1_valid_reg && !flip1_valid_reg;
  assign rq_ready = (state_reg == STATE_IDLE) && !drop_pending_reg && !beat1_valid_reg;

  // Flip read-modify-write
  wire [BUFFER_ADDR_W-1:0] flip_round_base = fl_round * ROUND_STRIDE;
  wire [BUFFER_ADDR_W-1:0] flip_word;

  // one payload word per round below 65 data qubits
  generate
    if (QUBIT_WORD_W > 0) begin : g_flip_word
      assign flip_word = {{(BUFFER_ADDR_W - QUBIT_WORD_W) {1'b0}}, fl_qubit[MQ_QADDR_W-1:6]};
    end else begin : g_flip_word_one
      assign flip_word = {BUFFER_ADDR_W{1'b0}};
    end
  endgenerate

  wire [BUFFER_ADDR_W-1:0] flip_addr = flip_round_base + flip_word;

  always @(posedge clk) begin
    if (!rst_n) begin
      flip1_valid_reg <= 1'b0;
      flip2_valid_reg <= 1'b0;
    end else begin
      flip1_valid_reg <= flip_take;
      flip2_valid_reg <= flip1_valid_reg;
    end
  end

  always @(posedge clk) begin
    flip1_addr_reg <= flip_addr;
    flip1_bit_reg  <= fl_qubit[5:0];
    flip1_cut_reg  <= fl_cut;
    flip2_cut_reg  <= flip1_cut_reg;
  end

  wire [63:0] flip_mask = 64'd1 << flip1_bit_reg;
  wire [63:0] flip_new_word = ram_rd_data ^ flip_mask;

  // Commit buffer ports
  reg ram_wr_en;
  reg [BUFFER_ADDR_W-1:0] ram_wr_addr;
  reg [63:0] ram_wr_data;
  reg ram_rd_en;
  reg [BUFFER_ADDR_W-1:0] ram_rd_addr;
  wire [BUFFER_ADDR_W-1:0] payload_addr = round_base_reg + {{(BUFFER_ADDR_W - WORD_W) {1'b0}}, word_reg};

  always @(*) begin
    ram_wr_en   = 1'b0;
    ram_wr_addr = flip1_addr_reg;
    ram_wr_data = flip_new_word;
    ram_rd_en   = flip_take;
    ram_rd_addr = flip_addr;
    if (flip1_valid_reg) begin
      ram_wr_en = 1'b1;
    end else if (state_reg == STATE_SWEEP) begin
      ram_wr_en   = 1'b1;
      ram_wr_addr = sweep_addr_reg;
      ram_wr_data = 64'd0;
    end else if (payload_issue) begin
      // read the word out and clear it in the same cycle
      ram_wr_en   = 1'b1;
      ram_wr_addr = payload_addr;
      ram_wr_data = 64'd0;
      ram_rd_en   = 1'b1;
      ram_rd_addr = payload_addr;
    end
  end

  mq_ram_1r1w #(
      .DEPTH(BUFFER_DEPTH),
      .WIDTH(64)
  ) commit_buffer (
      .clk    (clk),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data)
  );

  // Logical accumulators and Pauli frame
  always @(posedge clk) begin
    if (!rst_n) logical_reg <= 1'b0;
    else if (fr_start || fr_drop) logical_reg <= 1'b0;
    else if (flip2_valid_reg && flip2_cut_reg[0]) logical_reg <= !logical_reg;
  end

  // Record engine
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg        <= STATE_SWEEP;
      drop_pending_reg <= 1'b0;
      sweep_addr_reg   <= {BUFFER_ADDR_W{1'b0}};
      kind_reg         <= 4'd0;
      records_left_reg <= {MQ_LAYER_W{1'b0}};
      word_reg         <= {WORD_W{1'b0}};
    end else begin
      if (fr_drop) drop_pending_reg <= 1'b1;

      case (state_reg)
        STATE_SWEEP: begin
          sweep_addr_reg <= sweep_addr_reg + 1'b1;
          if (sweep_addr_reg == BUFFER_LAST) begin
            sweep_addr_reg <= {BUFFER_ADDR_W{1'b0}};
            state_reg      <= STATE_IDLE;
          end
        end

        STATE_IDLE: begin
          if (drop_pending_reg) state_reg <= STATE_DROP;
          else if (request_take) state_reg <= STATE_START;
        end

        // a request that has not sent its header yet is dropped whole
        STATE_START: begin
          if (dropping) state_reg <= STATE_DROP;
          else if (flips_empty) state_reg <= STATE_HEADER;
        end

        STATE_HEADER: begin
          if (dropping) begin
            state_reg <= STATE_DROP;
          end else if (header_issue) begin
            word_reg  <= {WORD_W{1'b0}};
            state_reg <= is_frame ? STATE_PAYLOAD : STATE_IDLE;
          end
        end

        // a FRAME record whose header never left the beat stage
        STATE_PAYLOAD: begin
          if (header_discard) begin
            state_reg <= STATE_DROP;
          end else if (payload_issue) begin
            word_reg <= word_reg + 1'b1;
            if (payload_last) begin
              records_left_reg <= records_left_reg - 1'b1;
              if (dropping) state_reg <= STATE_DROP;
              else if (more_records) state_reg <= STATE_HEADER;
              else state_reg <= STATE_IDLE;
            end
          end
        end

        STATE_DROP: begin
          if (flips_empty) begin
            drop_pending_reg <= fr_drop;
            state_reg        <= STATE_SWEEP;
          end
        end

        default: state_reg <= STATE_SWEEP;
      endcase

      if (request_take) begin
        kind_reg         <= rq_kind;
        records_left_reg <= rq_count;
      end
    end
  end

  // request fields and the next round of a FRAME run
  always @(posedge clk) begin
    if (request_take) begin
      type_reg       <= rq_type;
      round_reg      <= rq_round;
      round_base_reg <= {BUFFER_ADDR_W{1'b0}};
      code_reg       <= rq_code;
      raw_parity_reg <= rq_raw_parity;
      patch_reg      <= rq_patch;
      corr_reg       <= rq_corr;
      seq_reg        <= rq_seq;
    end else if (payload_issue && payload_last) begin
      round_reg      <= round_reg + 1'b1;
      round_base_reg <= round_base_reg + ROUND_STRIDE;
    end
  end

  // Two-patch terms
  wire logical_patch;
  wire merged_kind;
  wire merged_type;

  generate
    if (LSX != 0) begin : g_two_patches
      reg logical_b_reg;

      always @(posedge clk) begin
        if (!rst_n) logical_b_reg <= 1'b0;
        else if (fr_start || fr_drop) logical_b_reg <= 1'b0;
        else if (flip2_valid_reg && flip2_cut_reg[1]) logical_b_reg <= !logical_b_reg;
      end

      assign two_patches   = cfg_two_patches;
      assign logical_patch = patch_reg ? logical_b_reg : logical_reg;
      assign merged_kind   = (kind_reg == MQ_REC_MERGED);
      assign merged_type   = cfg_merge_xx ? MQ_TYPE_X : MQ_TYPE_Z;
    end else begin : g_one_patch
      assign two_patches   = 1'b0;
      assign logical_patch = logical_reg;
      assign merged_kind   = 1'b0;
      assign merged_type   = MQ_TYPE_X;

      wire unused_two_patches = ^{cfg_two_patches, cfg_merge_xx, patch_reg, corr_reg, flip2_cut_reg[1]};
    end
  endgenerate

  // Header beat
  reg [63:0] header;

  always @(*) begin
    header = 64'd0;
    header[MQ_HDR_KIND_LSB+:4] = kind_reg;
    header[MQ_HDR_ROUND_LSB+:MQ_ROUND_W] = round_reg;
    header[MQ_HDR_SEQ_LSB+:MQ_SEQ_W] = seq_reg;
    case (kind_reg)
      MQ_REC_FRAME: header[MQ_HDR_TYPE_BIT] = type_reg;
      MQ_REC_LOGICAL: begin
        header[MQ_HDR_TYPE_BIT]    = type_reg;
        header[HDR_PATCH_BIT]      = (LSX != 0) && patch_reg;
        header[MQ_HDR_OUTCOME_BIT] = raw_parity_reg ^ logical_patch;
        header[MQ_HDR_RAW_BIT]     = raw_parity_reg;
        header[MQ_HDR_CORR_BIT]    = logical_patch;
      end
      MQ_REC_ERROR: header[MQ_HDR_CODE_LSB+:8] = code_reg;
      default: begin
        if (merged_kind) begin
          header[MQ_HDR_TYPE_BIT]    = merged_type;
          header[MQ_HDR_OUTCOME_BIT] = raw_parity_reg ^ corr_reg;
          header[MQ_HDR_RAW_BIT]     = raw_parity_reg;
          header[MQ_HDR_CORR_BIT]    = corr_reg;
        end
      end
    endcase
  end

  // The header is built again in the beat stage, because no request, flip or
  // round step can reach its fields while it waits there. Only the logical
  // accumulator can be cleared meanwhile, so its two bits are kept.
  reg [BEAT_ERROR_BIT:BEAT_LAST_BIT] beat1_flags_reg;
  reg [63:0] late_header;

  always @(*) begin
    late_header = header;
    late_header[MQ_HDR_OUTCOME_BIT] = beat1_outcome_reg;
    late_header[MQ_HDR_CORR_BIT] = beat1_correction_reg;
  end

  // Beat stage. A payload beat waits in the commit buffer output, which
  // moves only with a read.
  wire beat_issue = header_issue || payload_issue;

  always @(posedge clk) begin
    if (!rst_n) beat1_valid_reg <= 1'b0;
    else if (beat_issue) beat1_valid_reg <= 1'b1;
    else if (out_load || header_discard) beat1_valid_reg <= 1'b0;
  end

  // Stop window. An aborting packet or a soft reset reaches us as fr_drop up
  // to three cycles after its last beat or its CTRL write, so a header waits
  // in the beat stage from any packet end or soft reset write until the drop
  // would have arrived. A record that has not presented its header by the
  // request is then never started.
  localparam STOP_SPAN = 3;
  reg [STOP_SPAN-1:0] stop_window_reg;

  always @(posedge clk) begin
    if (!rst_n) stop_window_reg <= {STOP_SPAN{1'b0}};
    else stop_window_reg <= {stop_window_reg[STOP_SPAN-2:0], stop_request};
  end

  wire header_held = header_waiting && (stop_request || (stop_window_reg != {STOP_SPAN{1'b0}}) || dropping);

  always @(posedge clk) begin
    if (beat_issue) begin
      beat1_from_ram_reg                <= payload_issue;
      beat1_flags_reg[BEAT_LAST_BIT]    <= record_end;
      beat1_flags_reg[BEAT_LOGICAL_BIT] <= header_issue && (kind_reg == MQ_REC_LOGICAL);
      beat1_flags_reg[BEAT_ERROR_BIT]   <= header_issue && (kind_reg == MQ_REC_ERROR);
      beat1_outcome_reg                 <= header[MQ_HDR_OUTCOME_BIT];
      beat1_correction_reg              <= header[MQ_HDR_CORR_BIT];
    end
  end

  // Output register. A beat whose flips still go into the Pauli frame stays
  // in the register after its handshake, so the next beat waits behind it.
  wire frame_hold;
  wire out_take = out_valid_reg && m_axis_tready;

  assign out_load = beat1_valid_reg && (!out_valid_reg || m_axis_tready) && !frame_hold && !header_held;

  always @(posedge clk) begin
    if (!rst_n) out_valid_reg <= 1'b0;
    else if (out_load) out_valid_reg <= 1'b1;
    else if (out_take) out_valid_reg <= 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_last_reg    <= 1'b0;
      out_logical_reg <= 1'b0;
      out_error_reg   <= 1'b0;
    end else if (out_load) begin
      out_last_reg    <= beat1_flags_reg[BEAT_LAST_BIT];
      out_logical_reg <= beat1_flags_reg[BEAT_LOGICAL_BIT];
      out_error_reg   <= beat1_flags_reg[BEAT_ERROR_BIT];
    end
  end

  // no reset, the data is used only with out_valid_reg
  always @(posedge clk) begin
    if (out_load) out_data_reg <= beat1_from_ram_reg ? ram_rd_data : late_header;
  end

  assign m_axis_tvalid = out_valid_reg && rst_n;
  assign m_axis_tdata = out_data_reg;
  assign m_axis_tlast = out_last_reg;
  assign ev_logical_sent = out_take && out_logical_reg;
  assign ev_error_sent = out_take && out_error_reg;

  // Sent record tracking
  reg out_header_next_reg;
  reg out_frame_reg;
  reg out_type_reg;
  reg [WORD_W-1:0] out_word_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_header_next_reg <= 1'b1;
      out_frame_reg       <= 1'b0;
      out_type_reg        <= MQ_TYPE_X;
      out_word_reg        <= {WORD_W{1'b0}};
    end else if (out_take) begin
      out_header_next_reg <= out_last_reg;
      if (out_header_next_reg) begin
        out_frame_reg <= (out_data_reg[MQ_HDR_KIND_LSB+:4] == MQ_REC_FRAME);
        out_type_reg  <= out_data_reg[MQ_HDR_TYPE_BIT];
        out_word_reg  <= {WORD_W{1'b0}};
      end else begin
        out_word_reg <= out_word_reg + 1'b1;
      end
    end
  end

  // Pauli frame. Word g of the frame RAM holds the X-graph flips of qubits
  // 16g to 16g + 15 in its low half and the Z-graph flips in its high half,
  // so a register read is one RAM word. A sent payload beat is folded in
  // by read-modify-write of the words whose quarter of the beat has a flip.
  // A word whose valid bit is clear reads as zero, which clears the frame
  // in one cycle.
  localparam FRAME_GROUPS = (MQ_QUBITS + 15) / 16;
  localparam FRAME_ADDR_W = WORD_W + 2;
  localparam [FRAME_ADDR_W:0] GROUP_COUNT = FRAME_GROUPS[FRAME_ADDR_W:0];

  wire payload_take = out_take && !out_header_next_reg && out_frame_reg;
  wire frame_clear = fr_start || soft_reset_req;

  reg [FRAME_GROUPS-1:0] frame_valid_reg;
  reg [3:0] update_left_reg;
  reg [WORD_W-1:0] update_word_reg;
  reg update_write_reg;
  reg [1:0] update_part_reg;
  wire [31:0] frame_rd_data;

  // quarters of the beat in the output register with a flip
  reg [15:0] beat_quarter[0:3];
  reg [3:0] beat_flipped;
  integer part;

  always @(*) begin
    for (part = 0; part < 4; part = part + 1) begin
      beat_quarter[part] = out_data_reg[16*part+:16];
      beat_flipped[part] = (|beat_quarter[part]) && ({1'b0, out_word_reg, part[1:0]} < GROUP_COUNT);
    end
  end

  assign frame_hold = update_write_reg || (update_left_reg != 4'd0) || (payload_take && (beat_flipped != 4'd0));

  // Register reads take the RAM read port first, and the update waits a cycle.
  reg [1:0] update_pick;

  always @(*) begin
    casez (update_left_reg)
      4'b???1: update_pick = 2'd0;
      4'b??10: update_pick = 2'd1;
      4'b?100: update_pick = 2'd2;
      default: update_pick = 2'd3;
    endcase
  end

  wire update_read = (update_left_reg != 4'd0) && !frame_read;
  wire [FRAME_ADDR_W-1:0] update_read_addr = {update_word_reg, update_pick};
  wire [FRAME_ADDR_W-1:0] update_write_addr = {update_word_reg, update_part_reg};

  always @(posedge clk) begin
    if (!rst_n || frame_clear) begin
      update_left_reg  <= 4'd0;
      update_write_reg <= 1'b0;
    end else begin
      update_write_reg <= update_read;
      if (payload_take) update_left_reg <= beat_flipped;
      else if (update_read) update_left_reg[update_pick] <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (payload_take) update_word_reg <= out_word_reg;
    if (update_read) update_part_reg <= update_pick;
  end

  always @(posedge clk) begin
    if (!rst_n || frame_clear) frame_valid_reg <= {FRAME_GROUPS{1'b0}};
    else if (update_write_reg) frame_valid_reg[update_write_addr] <= 1'b1;
  end

  wire [31:0] update_old_word = frame_rd_data & {32{frame_valid_reg[update_write_addr]}};
  wire [15:0] update_quarter = beat_quarter[update_part_reg];
  wire [31:0] update_new_word = update_old_word ^
      ((out_type_reg == MQ_TYPE_X) ? {16'd0, update_quarter} : {update_quarter, 16'd0});

  mq_ram_1r1w #(
      .DEPTH(FRAME_GROUPS),
      .WIDTH(32)
  ) frame_ram (
      .clk    (clk),
      .wr_en  (update_write_reg),
      .wr_addr(update_write_addr),
      .wr_data(update_new_word),
      .rd_en  (frame_read || update_read),
      .rd_addr(frame_read ? frame_group[FRAME_ADDR_W-1:0] : update_read_addr),
      .rd_data(frame_rd_data)
  );

  // A read sees every beat taken before its access phase. The RAM word
  // lacks the quarters of the beat being taken now and of the beat being
  // folded in that are not written yet, so we add them from the output
  // register.
  wire [WORD_W-1:0] pending_word = payload_take ? out_word_reg : update_word_reg;
  wire [1:0] read_part = frame_group[1:0];
  wire [3:0] pending_parts = payload_take ? 4'b1111 : (update_left_reg | ({3'd0, update_write_reg} << update_part_reg));
  wire read_pending = (frame_group[FRAME_ADDR_W-1:2] == pending_word) && pending_parts[read_part];

  reg read_valid_reg;
  reg read_type_reg;
  reg [15:0] read_quarter_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_reg   <= 1'b0;
      read_type_reg    <= MQ_TYPE_X;
      read_quarter_reg <= 16'd0;
    end else begin
      read_valid_reg   <= frame_read && !frame_clear && frame_valid_reg[frame_group[FRAME_ADDR_W-1:0]];
      read_type_reg    <= out_type_reg;
      read_quarter_reg <= (frame_read && !frame_clear && read_pending) ? beat_quarter[read_part] : 16'd0;
    end
  end

  assign frame_data = (frame_rd_data & {32{read_valid_reg}}) ^
      ((read_type_reg == MQ_TYPE_X) ? {16'd0, read_quarter_reg} : {read_quarter_reg, 16'd0});

  assign fr_idle = (state_reg == STATE_IDLE) && !drop_pending_reg && flips_empty && !beat1_valid_reg && !out_valid_reg;

  wire unused_signals = ^{fl_type, last_word_clipped, frame_group};

endmodule
