// Entry stream of the growth engine. A part starts it on a range of the list
// RAM, read upwards or downwards, on the touched list or on a sweep of every
// detector of the window, and it queues the entries in a small FIFO. Reads are
// only issued while the FIFO has room for every read still in flight.
module mq_growth_stream (
    clk,
    rst_n,
    measured,
    last_slot,
    last_row,
    top_layer,
    peel_active,
    start,
    start_source,
    start_index,
    start_stop,
    list_rd_valid,
    list_rd_index,
    list_rd_out_valid,
    list_rd_data,
    touched_rd_valid,
    touched_rd_index,
    touched_rd_out_valid,
    touched_rd_data,
    m_valid,
    m_ready,
    m_addr,
    m_root,
    idle
);

  parameter D_MAX = 17;
  parameter LSX = 0;
  `include "mq_defs.vh"

  localparam LIST_INDEX_W = 9;
  localparam LIST_W = 2 * MQ_VADDR_W;
  localparam TOUCHED_INDEX_W = 10;
  localparam STREAM_DEPTH = 4;

  // stream sources, shared with mq_growth_frontier
  localparam SOURCE_W = 2;
  localparam [SOURCE_W-1:0] SOURCE_LIST_UP = 2'd0;
  localparam [SOURCE_W-1:0] SOURCE_LIST_DOWN = 2'd1;
  localparam [SOURCE_W-1:0] SOURCE_TOUCHED = 2'd2;
  localparam [SOURCE_W-1:0] SOURCE_SWEEP = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire measured;
  input wire [MQ_SLOT_W-1:0] last_slot;
  input wire [MQ_ROW_W-1:0] last_row;
  input wire [MQ_LAYER_W-1:0] top_layer;
  input wire peel_active;

  input wire start;
  input wire [SOURCE_W-1:0] start_source;
  input wire [LIST_INDEX_W:0] start_index;
  input wire [LIST_INDEX_W:0] start_stop;

  output reg list_rd_valid;
  output reg [LIST_INDEX_W-1:0] list_rd_index;
  input wire list_rd_out_valid;
  input wire [LIST_W-1:0] list_rd_data;
  output reg touched_rd_valid;
  output reg [TOUCHED_INDEX_W-1:0] touched_rd_index;
  input wire touched_rd_out_valid;
  input wire [MQ_VADDR_W-1:0] touched_rd_data;

  output wire m_valid;
  input wire m_ready;
  output wire [MQ_VADDR_W-1:0] m_addr;
  output wire [MQ_VADDR_W-1:0] m_root;
  output wire idle;

  // Stream of list, touched or sweep entries
  reg stream_active_reg;
  reg [SOURCE_W-1:0] stream_source_reg;
  reg [LIST_INDEX_W:0] stream_index_reg;
  reg [LIST_INDEX_W:0] stream_stop_reg;
  reg [1:0] stream_flight_reg;

  // sweep position
  reg [MQ_LAYER_W-1:0] sweep_layer_reg;
  reg [MQ_ROW_W-1:0] sweep_row_reg;
  reg [MQ_SLOT_W-1:0] sweep_slot_reg;
  reg [MQ_VADDR_W-1:0] sweep_row_base_reg;
  reg [MQ_VADDR_W-1:0] sweep_layer_base_reg;

  wire stream_fifo_valid;
  wire stream_fifo_ready;
  wire [LIST_W-1:0] stream_fifo_data;
  wire [2:0] stream_fifo_count;
  reg stream_push;
  reg [LIST_W-1:0] stream_push_data;

  wire stream_room = ({1'b0, stream_fifo_count} + {2'b00, stream_flight_reg[0]} + {2'b00, stream_flight_reg[1]}) < STREAM_DEPTH;
  wire stream_list_step = stream_active_reg && stream_room && ((stream_source_reg == SOURCE_LIST_UP) || (stream_source_reg == SOURCE_LIST_DOWN) ||
                                                               (stream_source_reg == SOURCE_TOUCHED));
  wire list_rd_out_valid_stream = list_rd_out_valid && !peel_active;
  wire stream_push_any = list_rd_out_valid_stream || touched_rd_out_valid;
  wire stream_sweep_step = stream_active_reg && stream_room && (stream_source_reg == SOURCE_SWEEP) && !stream_push_any;
  wire [MQ_VADDR_W-1:0] row_stride = ((LSX != 0) && measured) ? MQ_SLOTS[MQ_VADDR_W-1:0] :
      MQ_PATCH_SLOTS[MQ_VADDR_W-1:0];
  wire [MQ_VADDR_W-1:0] sweep_addr = sweep_row_base_reg + {{(MQ_VADDR_W - MQ_SLOT_W) {1'b0}}, sweep_slot_reg};
  wire [LIST_INDEX_W:0] stream_step_index = stream_index_reg +
      ((stream_source_reg == SOURCE_LIST_DOWN) ? {(LIST_INDEX_W + 1) {1'b1}} : {{LIST_INDEX_W{1'b0}}, 1'b1});
  wire sweep_last_slot = (sweep_slot_reg == last_slot);
  wire sweep_last_row = (sweep_row_reg == last_row);
  wire sweep_last_layer = (sweep_layer_reg == top_layer);

  always @(*) begin
    list_rd_valid = 1'b0;
    list_rd_index = stream_index_reg[LIST_INDEX_W-1:0];
    touched_rd_valid = 1'b0;
    touched_rd_index = stream_index_reg;
    if (stream_list_step) begin
      if (stream_source_reg == SOURCE_TOUCHED) touched_rd_valid = 1'b1;
      else list_rd_valid = 1'b1;
      if (stream_source_reg == SOURCE_LIST_DOWN)
        list_rd_index = stream_step_index[LIST_INDEX_W-1:0];
    end

    stream_push = 1'b0;
    stream_push_data = list_rd_data;
    if (list_rd_out_valid_stream) begin
      stream_push = 1'b1;
    end else if (touched_rd_out_valid) begin
      stream_push = 1'b1;
      stream_push_data = {touched_rd_data, touched_rd_data};
    end else if (stream_sweep_step) begin
      stream_push = 1'b1;
      stream_push_data = {sweep_addr, sweep_addr};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      stream_active_reg <= 1'b0;
      stream_source_reg <= SOURCE_LIST_UP;
      stream_index_reg <= {(LIST_INDEX_W + 1) {1'b0}};
      stream_stop_reg <= {(LIST_INDEX_W + 1) {1'b0}};
      stream_flight_reg <= 2'b00;
      sweep_layer_reg <= {MQ_LAYER_W{1'b0}};
      sweep_row_reg <= {MQ_ROW_W{1'b0}};
      sweep_slot_reg <= {MQ_SLOT_W{1'b0}};
      sweep_row_base_reg <= {MQ_VADDR_W{1'b0}};
      sweep_layer_base_reg <= {MQ_VADDR_W{1'b0}};
    end else begin
      stream_flight_reg <= {stream_flight_reg[0], stream_list_step};
      if (start) begin
        stream_source_reg <= start_source;
        stream_index_reg <= start_index;
        stream_stop_reg <= start_stop;
        stream_active_reg <= (start_source == SOURCE_SWEEP) || (start_index != start_stop);
        sweep_layer_reg <= {MQ_LAYER_W{1'b0}};
        sweep_row_reg <= {MQ_ROW_W{1'b0}};
        sweep_slot_reg <= {MQ_SLOT_W{1'b0}};
        sweep_row_base_reg <= {MQ_VADDR_W{1'b0}};
        sweep_layer_base_reg <= {MQ_VADDR_W{1'b0}};
      end else if (stream_list_step) begin
        stream_index_reg <= stream_step_index;
        if (stream_step_index == stream_stop_reg) stream_active_reg <= 1'b0;
      end else if (stream_sweep_step) begin
        if (!sweep_last_slot) begin
          sweep_slot_reg <= sweep_slot_reg + 1'b1;
        end else begin
          sweep_slot_reg <= {MQ_SLOT_W{1'b0}};
          if (!sweep_last_row) begin
            sweep_row_reg <= sweep_row_reg + 1'b1;
            sweep_row_base_reg <= sweep_row_base_reg + row_stride;
          end else begin
            sweep_row_reg <= {MQ_ROW_W{1'b0}};
            sweep_layer_reg <= sweep_layer_reg + 1'b1;
            sweep_layer_base_reg <= sweep_layer_base_reg + MQ_VPL[MQ_VADDR_W-1:0];
            sweep_row_base_reg <= sweep_layer_base_reg + MQ_VPL[MQ_VADDR_W-1:0];
            if (sweep_last_layer) stream_active_reg <= 1'b0;
          end
        end
      end
    end
  end

  mq_fifo #(
      .DEPTH(STREAM_DEPTH),
      .WIDTH(LIST_W)
  ) stream_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(stream_push),
      .s_ready(stream_fifo_ready),
      .s_data(stream_push_data),
      .m_valid(stream_fifo_valid),
      .m_ready(m_ready),
      .m_data(stream_fifo_data),
      .count(stream_fifo_count)
  );

  wire unused_stream_ready = stream_fifo_ready;
  assign idle = !stream_active_reg && (stream_flight_reg == 2'b00) && !stream_fifo_valid && !list_rd_out_valid_stream && !touched_rd_out_valid;
  assign m_valid = stream_fifo_valid;
  assign m_addr = stream_fifo_data[LIST_W-1:MQ_VADDR_W];
  assign m_root = stream_fifo_data[MQ_VADDR_W-1:0];

endmodule
