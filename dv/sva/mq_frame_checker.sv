// Bound checker for mq_frame
module mq_frame_checker #(
    parameter int D_MAX = 17,
    parameter int LSX = 0
) (
    clk,
    rst_n,
    cfg_distance,
    cfg_two_patches,
    cfg_merge_xx,
    fl_valid,
    fl_ready,
    fl_round,
    fl_qubit,
    rq_valid,
    rq_ready,
    fr_idle,
    flip_write,
    payload_read,
    m_axis_tdata,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tlast,
    frame_read,
    frame_group,
    frame_data,
    frame_clear,
    frame_hold,
    out_load,
    update_write,
    update_write_addr,
    fr_drop,
    stop_request,
    stop_window
);

  `include "mq_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [MQ_D_W-1:0] cfg_distance;
  input logic cfg_two_patches;
  input logic cfg_merge_xx;
  input logic fl_valid;
  input logic fl_ready;
  input logic [MQ_LAYER_W-1:0] fl_round;
  input logic [MQ_QADDR_W-1:0] fl_qubit;
  input logic rq_valid;
  input logic rq_ready;
  input logic fr_idle;
  input logic flip_write;
  input logic payload_read;
  input logic [63:0] m_axis_tdata;
  input logic m_axis_tvalid;
  input logic m_axis_tready;
  input logic m_axis_tlast;
  input logic frame_read;
  input logic [4:0] frame_group;
  input logic [31:0] frame_data;
  input logic frame_clear;
  input logic frame_hold;
  input logic out_load;
  input logic update_write;
  input logic [4:0] update_write_addr;
  input logic fr_drop;
  input logic stop_request;
  input logic [2:0] stop_window;

  localparam int FRAME_GROUPS = (MQ_QUBITS + 15) / 16;

  // A drop reaches the frame while its request still holds headers back
  a_drop_in_stop_window :
  assert property (@(posedge clk) disable iff (!rst_n) !fr_drop || stop_request || (stop_window != 3'd0) || fr_idle);

  logic started;
  logic stall_last;
  logic [63:0] data_last;
  logic last_last;
  logic in_record;
  logic [3:0] record_kind;
  logic [3:0] beats_left;
  logic [3:0] payload_beats;

  // payload beats of a FRAME record at the live distance, ceil((2d^2 + d) / 64)
  // with two patches
  wire two_patches = (LSX != 0) && cfg_two_patches;
  wire [15:0] frame_qubits = two_patches ? 16'(2 * int'(cfg_distance) * int'(cfg_distance) + int'(cfg_distance)) :
      16'(int'(cfg_distance) * int'(cfg_distance));

  always_comb begin
    payload_beats = 4'((int'(frame_qubits) + 63) / 64);
  end

  wire take = m_axis_tvalid && m_axis_tready;
  wire [3:0] kind = m_axis_tdata[3:0];
  wire header_patch_allowed = !m_axis_tdata[5] || (two_patches && kind == MQ_REC_LOGICAL);
  wire header_reserved_clear = (m_axis_tdata[7:6] == 2'd0) && header_patch_allowed && (m_axis_tdata[63:51] == 13'd0);
  wire header_kind_known = (kind >= MQ_REC_FRAME) && (kind <= MQ_REC_ERROR || (two_patches && kind == MQ_REC_MERGED));

  always_ff @(posedge clk) begin
    started    <= rst_n;
    stall_last <= m_axis_tvalid && !m_axis_tready;
    data_last  <= m_axis_tdata;
    last_last  <= m_axis_tlast;
    if (!rst_n) begin
      in_record   <= 1'b0;
      record_kind <= 4'd0;
      beats_left  <= 4'd0;
    end else if (take) begin
      if (!in_record) begin
        record_kind <= kind;
        beats_left  <= (kind == MQ_REC_FRAME) ? payload_beats : 4'd0;
        in_record   <= !m_axis_tlast;
      end else begin
        beats_left <= beats_left - 1'b1;
        in_record  <= !m_axis_tlast;
      end
    end
  end

  // AXI4-Stream master rules
  a_no_valid_in_reset :
  assert property (@(posedge clk) rst_n || !m_axis_tvalid);

  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n || !started) !stall_last || m_axis_tvalid);

  a_beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !started)
      !stall_last || (m_axis_tdata == data_last && m_axis_tlast == last_last));

  // Record framing
  a_header_kind :
  assert property (@(posedge clk) disable iff (!rst_n) !(take && !in_record) || header_kind_known);

  a_header_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) !(take && !in_record) || header_reserved_clear);

  a_frame_header_has_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(take && !in_record) || (m_axis_tlast == (kind != MQ_REC_FRAME)));

  a_merged_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(take && !in_record && kind == MQ_REC_MERGED) ||
      (m_axis_tdata[MQ_HDR_TYPE_BIT] == !cfg_merge_xx && m_axis_tdata[MQ_HDR_OUTCOME_BIT] ==
       (m_axis_tdata[MQ_HDR_RAW_BIT] ^ m_axis_tdata[MQ_HDR_CORR_BIT])));

  a_payload_length :
  assert property (@(posedge clk) disable iff (!rst_n) !(take && in_record) || (m_axis_tlast == (beats_left == 4'd1)));

  a_idle_means_sent :
  assert property (@(posedge clk) disable iff (!rst_n) !fr_idle || (!m_axis_tvalid && !in_record));

  // Flips land in the commit buffer only
  a_flip_in_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(fl_valid && fl_ready) || (fl_round < {cfg_distance[MQ_LAYER_W-2:0], 1'b0}));

  a_flip_qubit_exists :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(fl_valid && fl_ready) || (int'(fl_qubit) < int'(frame_qubits)));

  // A flip is written back in the cycle its word comes out of the commit buffer
  // and forwarded only from the flip before it, which needs the record engine
  // to stay off the buffer meanwhile.
  a_flip_write_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(flip_write && payload_read));

  // Pauli frame reader. The register block ORs frame_data into PRDATA, so it
  // must be zero except in the cycle after a read.
  logic read_last;
  logic clear_last;

  always_ff @(posedge clk) begin
    read_last  <= frame_read;
    clear_last <= frame_clear;
  end

  a_frame_group_exists :
  assert property (@(posedge clk) disable iff (!rst_n) !frame_read || (int'(frame_group) < FRAME_GROUPS));

  a_frame_write_exists :
  assert property (@(posedge clk) disable iff (!rst_n) !update_write || (int'(update_write_addr) < FRAME_GROUPS));

  a_frame_data_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !started) read_last || (frame_data == 32'd0));

  a_frame_read_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n || !started) !(read_last && clear_last) || (frame_data == 32'd0));

  // The beat being folded into the frame stays in the output register.
  a_frame_beat_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !(frame_hold && out_load));

  wire unused_ports = ^{rq_valid, rq_ready, record_kind};

endmodule
