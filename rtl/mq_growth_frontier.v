// List bookkeeping of the growth engine. It keeps the bounds of the frontier,
// which grows up from index 0 of the list RAM, and of the dormant list, which
// sits at the top from dormant_low_reg to the end. Loaded defects, joins and
// status answers are written here, and each part of a pass starts the entry
// stream on its range, or on the touched list once the job has gone to scan
// mode.
module mq_growth_frontier (
    clk,
    rst_n,
    measured,
    last_slot,
    last_row,
    top_layer,
    state,
    state_next,
    pass_finish,
    mark_taken,
    load_start,
    peel_active,
    scan_mode,
    load_defect,
    load_touch,
    pending_addr,
    result_any,
    result_bank,
    result_addr,
    result_root,
    result_grow,
    result_take,
    result_drop,
    result_pop,
    join_take,
    jn_addr,
    join_touch_valid,
    join_touch_addr,
    sl_valid,
    sl_write,
    sl_index,
    sl_wdata,
    sl_rd_valid,
    sl_rd_index,
    sl_rvalid,
    sl_rdata,
    m_valid,
    m_ready,
    m_addr,
    m_root,
    stream_idle,
    settle_caught_up,
    overflow,
    frontier_room,
    touched_full,
    short_clear,
    dl_valid,
    dl_index,
    dl_rvalid,
    dl_addr,
    dl_count,
    dl_overflow
);

  parameter D_MAX = 17;
  parameter LSX = 0;
  `include "mq_defs.vh"

  localparam BANKS = 2;
  localparam LIST_DEPTH = 512;
  localparam LIST_INDEX_W = 9;
  localparam LIST_W = 2 * MQ_VADDR_W;
  localparam TOUCHED_INDEX_W = 10;
  localparam TOUCHED_LIMIT = 768;

  localparam [LIST_INDEX_W:0] LIST_END = LIST_DEPTH;

  // engine states of mq_growth_sequence
  localparam STATE_W = 5;
  localparam [STATE_W-1:0] S_LOAD = 5'd2;
  localparam [STATE_W-1:0] S_STATUS = 5'd3;
  localparam [STATE_W-1:0] S_GROW = 5'd4;
  localparam [STATE_W-1:0] S_DRAIN = 5'd5;
  localparam [STATE_W-1:0] S_REWAKE = 5'd6;
  localparam [STATE_W-1:0] S_SETTLE = 5'd7;
  localparam [STATE_W-1:0] S_FLUSH = 5'd9;
  localparam [STATE_W-1:0] S_SCAN_GROW = 5'd10;
  localparam [STATE_W-1:0] S_SCAN_REPORT = 5'd11;
  localparam [STATE_W-1:0] S_SCAN_SETTLE = 5'd13;
  localparam [STATE_W-1:0] S_CLEAR = 5'd14;

  // stream sources, shared with mq_growth_stream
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
  input wire [STATE_W-1:0] state;
  input wire [STATE_W-1:0] state_next;
  input wire pass_finish;
  input wire mark_taken;
  input wire load_start;
  input wire peel_active;
  input wire scan_mode;

  input wire load_defect;
  input wire load_touch;
  input wire [MQ_VADDR_W-1:0] pending_addr;

  input wire result_any;
  input wire result_bank;
  input wire [MQ_VADDR_W-1:0] result_addr;
  input wire [MQ_VADDR_W-1:0] result_root;
  input wire result_grow;
  input wire result_take;
  input wire result_drop;
  output reg [BANKS-1:0] result_pop;

  input wire join_take;
  input wire [MQ_VADDR_W-1:0] jn_addr;
  input wire join_touch_valid;
  input wire [MQ_VADDR_W-1:0] join_touch_addr;

  input wire sl_valid;
  input wire sl_write;
  input wire [LIST_INDEX_W-1:0] sl_index;
  input wire [LIST_W-1:0] sl_wdata;
  input wire sl_rd_valid;
  input wire [LIST_INDEX_W-1:0] sl_rd_index;
  output wire sl_rvalid;
  output wire [LIST_W-1:0] sl_rdata;

  output wire m_valid;
  input wire m_ready;
  output wire [MQ_VADDR_W-1:0] m_addr;
  output wire [MQ_VADDR_W-1:0] m_root;
  output wire stream_idle;
  output wire settle_caught_up;

  output wire overflow;
  output wire frontier_room;
  output wire touched_full;

  input wire short_clear;
  input wire dl_valid;
  input wire [TOUCHED_INDEX_W-1:0] dl_index;
  output wire dl_rvalid;
  output wire [MQ_VADDR_W-1:0] dl_addr;
  output wire [TOUCHED_INDEX_W:0] dl_count;
  output wire dl_overflow;

  // List bounds
  reg overflow_reg;
  reg [LIST_INDEX_W:0] frontier_end_reg;
  reg [LIST_INDEX_W:0] frontier_tail_reg;
  reg [LIST_INDEX_W:0] dormant_low_reg;
  reg [LIST_INDEX_W:0] grow_write_reg;
  reg [LIST_INDEX_W:0] dormant_write_reg;
  reg [LIST_INDEX_W:0] keep_write_reg;
  reg [LIST_INDEX_W:0] settle_next_reg;
  reg [LIST_INDEX_W:0] settle_stop_reg;
  reg touched_clear_reg;

  wire list_rd_valid;
  wire [LIST_INDEX_W-1:0] list_rd_index;
  wire list_rd_out_valid;
  wire [LIST_W-1:0] list_rd_data;
  reg list_wr_valid;
  reg [LIST_INDEX_W-1:0] list_wr_index;
  reg [LIST_W-1:0] list_wr_data;
  reg touched_valid;
  reg [MQ_VADDR_W-1:0] touched_addr;
  wire [TOUCHED_INDEX_W:0] touched_count;
  wire touched_overflow;
  wire touched_rd_valid;
  wire [TOUCHED_INDEX_W-1:0] touched_rd_index;
  wire touched_rd_out_valid;
  wire [MQ_VADDR_W-1:0] touched_rd_data;

  mq_growth_lists #(
      .D_MAX(D_MAX),
      .LSX  (LSX)
  ) lists (
      .clk(clk),
      .rst_n(rst_n),
      .peel_active(peel_active),
      .list_rd_valid(list_rd_valid),
      .list_rd_index(list_rd_index),
      .list_rd_out_valid(list_rd_out_valid),
      .list_rd_data(list_rd_data),
      .list_wr_valid(list_wr_valid),
      .list_wr_index(list_wr_index),
      .list_wr_data(list_wr_data),
      .sl_valid(sl_valid),
      .sl_write(sl_write),
      .sl_index(sl_index),
      .sl_wdata(sl_wdata),
      .sl_rd_valid(sl_rd_valid),
      .sl_rd_index(sl_rd_index),
      .sl_rvalid(sl_rvalid),
      .sl_rdata(sl_rdata),
      .touched_clear(touched_clear_reg),
      .touched_valid(touched_valid),
      .touched_addr(touched_addr),
      .touched_count(touched_count),
      .touched_overflow(touched_overflow),
      .touched_rd_valid(touched_rd_valid),
      .touched_rd_index(touched_rd_index),
      .touched_rd_out_valid(touched_rd_out_valid),
      .touched_rd_data(touched_rd_data),
      .dl_valid(dl_valid),
      .dl_index(dl_index),
      .dl_rvalid(dl_rvalid)
  );

  // Defect list, the touched entries as the load left them
  reg load_end_reg;
  reg [TOUCHED_INDEX_W:0] defect_count_reg;
  reg defect_overflow_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      load_end_reg <= 1'b0;
      defect_count_reg <= {(TOUCHED_INDEX_W + 1) {1'b0}};
      defect_overflow_reg <= 1'b0;
    end else begin
      load_end_reg <= (state == S_LOAD) && (state_next != S_LOAD);
      if (load_end_reg) begin
        defect_count_reg <= touched_count;
        defect_overflow_reg <= touched_overflow;
      end
    end
  end

  assign dl_addr = touched_rd_data;
  assign dl_count = load_end_reg ? touched_count : defect_count_reg;
  assign dl_overflow = load_end_reg ? touched_overflow : defect_overflow_reg;

  // Entry stream
  reg stream_start;
  reg [SOURCE_W-1:0] stream_start_source;
  reg [LIST_INDEX_W:0] stream_start_index;
  reg [LIST_INDEX_W:0] stream_start_stop;

  mq_growth_stream #(
      .D_MAX(D_MAX),
      .LSX  (LSX)
  ) stream (
      .clk(clk),
      .rst_n(rst_n),
      .measured(measured),
      .last_slot(last_slot),
      .last_row(last_row),
      .top_layer(top_layer),
      .peel_active(peel_active),
      .start(stream_start),
      .start_source(stream_start_source),
      .start_index(stream_start_index),
      .start_stop(stream_start_stop),
      .list_rd_valid(list_rd_valid),
      .list_rd_index(list_rd_index),
      .list_rd_out_valid(list_rd_out_valid),
      .list_rd_data(list_rd_data),
      .touched_rd_valid(touched_rd_valid),
      .touched_rd_index(touched_rd_index),
      .touched_rd_out_valid(touched_rd_out_valid),
      .touched_rd_data(touched_rd_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_addr(m_addr),
      .m_root(m_root),
      .idle(stream_idle)
  );

  // List writes
  wire result_use = result_any && ((state == S_STATUS) || (state == S_REWAKE));
  wire join_append = join_take && !scan_mode;
  wire dormant_room = (dormant_write_reg > frontier_end_reg);
  wire [LIST_INDEX_W:0] dormant_below = dormant_write_reg - 1'b1;
  wire [LIST_INDEX_W:0] keep_below = keep_write_reg - 1'b1;

  assign frontier_room = (frontier_tail_reg < dormant_low_reg);
  assign overflow = overflow_reg;

  always @(*) begin
    list_wr_valid = 1'b0;
    list_wr_index = frontier_tail_reg[LIST_INDEX_W-1:0];
    list_wr_data = {result_addr, result_root};
    touched_valid = 1'b0;
    touched_addr = pending_addr;
    result_pop = 2'b00;

    if (state == S_LOAD) begin
      touched_valid = load_touch;
      list_wr_valid = load_defect && frontier_room && !scan_mode;
      list_wr_data  = {pending_addr, pending_addr};
    end else if (result_use) begin
      result_pop[result_bank] = 1'b1;
      if (state == S_STATUS) begin
        if (result_grow) begin
          list_wr_valid = !overflow_reg;
          list_wr_index = grow_write_reg[LIST_INDEX_W-1:0];
        end else begin
          list_wr_valid = !overflow_reg && dormant_room;
          list_wr_index = dormant_below[LIST_INDEX_W-1:0];
        end
      end else begin
        if (result_grow) begin
          list_wr_valid = !overflow_reg && frontier_room;
          list_wr_index = frontier_tail_reg[LIST_INDEX_W-1:0];
        end else begin
          list_wr_valid = !overflow_reg;
          list_wr_index = keep_below[LIST_INDEX_W-1:0];
        end
      end
    end else if (join_take) begin
      list_wr_valid = join_append && frontier_room;
      list_wr_data  = {jn_addr, jn_addr};
    end
    if (join_touch_valid && (state != S_LOAD)) begin
      touched_valid = 1'b1;
      touched_addr  = join_touch_addr;
    end
    if (result_take || result_drop || (state == S_FLUSH)) begin
      result_pop[result_bank] = result_any;
    end
  end

  // touched list at its limit
  assign touched_full = touched_valid && (touched_count == TOUCHED_LIMIT) && !touched_overflow;

  // Stream range of each part
  wire entering = (state_next != state);
  wire [TOUCHED_INDEX_W:0] touched_end = touched_count;
  wire unused_touched_end = touched_end[TOUCHED_INDEX_W];

  task start_scan_stream;
    begin
      stream_start_source = touched_overflow ? SOURCE_SWEEP : SOURCE_TOUCHED;
      stream_start_index  = {(LIST_INDEX_W + 1) {1'b0}};
      stream_start_stop   = touched_end[LIST_INDEX_W:0];
    end
  endtask

  // After a peel only the defect list is left to clear
  task start_clear_stream;
    begin
      start_scan_stream;
      if (short_clear && !touched_overflow) stream_start_stop = defect_count_reg[LIST_INDEX_W:0];
    end
  endtask

  // While the union-find unit drains, the settle part already runs on the
  // joins whose marks were taken in the grow part. Marks taken in the drain
  // settle their own detectors. The stream needs three cycles to its first
  // entry, so a settle visit always reads the memory after the mark visit of
  // the same detector has written its flag.
  wire settle_follow = (state == S_DRAIN) && (state_next == S_DRAIN) && !scan_mode && stream_idle &&
                       (settle_next_reg != settle_stop_reg);

  assign settle_caught_up = (settle_next_reg == settle_stop_reg);

  always @(*) begin
    stream_start = 1'b0;
    stream_start_source = SOURCE_LIST_UP;
    stream_start_index = {(LIST_INDEX_W + 1) {1'b0}};
    stream_start_stop = frontier_end_reg;
    if (settle_follow) begin
      stream_start = 1'b1;
      stream_start_index = settle_next_reg;
      stream_start_stop = frontier_tail_reg;
    end
    if (entering) begin
      case (state_next)
        S_STATUS: begin
          stream_start = 1'b1;
          stream_start_stop = frontier_tail_reg;
        end
        S_GROW: begin
          stream_start = 1'b1;
          stream_start_stop = (state == S_STATUS) ? grow_write_reg : frontier_tail_reg;
        end
        S_REWAKE: begin
          stream_start = 1'b1;
          stream_start_source = SOURCE_LIST_DOWN;
          stream_start_index = LIST_END;
          stream_start_stop = dormant_low_reg;
        end
        S_SETTLE: begin
          stream_start = 1'b1;
          stream_start_index = settle_next_reg;
          stream_start_stop = frontier_tail_reg;
        end
        S_SCAN_GROW, S_SCAN_REPORT, S_SCAN_SETTLE: begin
          stream_start = 1'b1;
          start_scan_stream;
        end
        S_CLEAR: begin
          stream_start = 1'b1;
          start_clear_stream;
        end
        default: stream_start = 1'b0;
      endcase
    end
  end

  // Bounds
  always @(posedge clk) begin
    if (!rst_n) begin
      overflow_reg <= 1'b0;
      frontier_end_reg <= {(LIST_INDEX_W + 1) {1'b0}};
      frontier_tail_reg <= {(LIST_INDEX_W + 1) {1'b0}};
      dormant_low_reg <= LIST_END;
      grow_write_reg <= {(LIST_INDEX_W + 1) {1'b0}};
      dormant_write_reg <= LIST_END;
      keep_write_reg <= LIST_END;
      settle_next_reg <= {(LIST_INDEX_W + 1) {1'b0}};
      settle_stop_reg <= {(LIST_INDEX_W + 1) {1'b0}};
      touched_clear_reg <= 1'b0;
    end else begin
      if (settle_follow) settle_next_reg <= settle_stop_reg;
      // a join listed after an overflow has no entry, and its mark is not counted
      if ((state == S_GROW) && mark_taken && !overflow_reg) settle_stop_reg <= settle_stop_reg + 1'b1;

      // every join marked in the drain has settled itself
      if ((state == S_DRAIN) && entering) settle_next_reg <= frontier_tail_reg;

      touched_clear_reg <= 1'b0;

      if (pass_finish) frontier_end_reg <= frontier_tail_reg;

      // a job starts clean
      if (load_start) begin
        frontier_end_reg <= {(LIST_INDEX_W + 1) {1'b0}};
        frontier_tail_reg <= {(LIST_INDEX_W + 1) {1'b0}};
        dormant_low_reg <= LIST_END;
        overflow_reg <= 1'b0;
        touched_clear_reg <= 1'b1;
      end

      // loaded defects go on the frontier
      if ((state == S_LOAD) && load_defect && !scan_mode && frontier_room) begin
        frontier_tail_reg <= frontier_tail_reg + 1'b1;
        frontier_end_reg  <= frontier_tail_reg + 1'b1;
      end

      // status compaction
      if ((state == S_STATUS) && result_use && !overflow_reg) begin
        if (result_grow) begin
          grow_write_reg <= grow_write_reg + 1'b1;
        end else if (dormant_room) begin
          dormant_write_reg <= dormant_below;
        end else begin
          overflow_reg <= 1'b1;
        end
      end

      // woken entries go back on the frontier and the rest stay at the top
      if ((state == S_REWAKE) && result_use && !overflow_reg) begin
        if (result_grow) begin
          if (frontier_room) frontier_tail_reg <= frontier_tail_reg + 1'b1;
          else overflow_reg <= 1'b1;
        end else begin
          keep_write_reg <= keep_below;
        end
      end

      // joins append to the frontier
      if (join_append && (state != S_LOAD)) begin
        if (frontier_room) frontier_tail_reg <= frontier_tail_reg + 1'b1;
        else overflow_reg <= 1'b1;
      end

      if (entering) begin
        case (state_next)
          S_STATUS: begin
            grow_write_reg <= {(LIST_INDEX_W + 1) {1'b0}};
            dormant_write_reg <= dormant_low_reg;
          end
          S_GROW: begin
            if (state == S_STATUS) begin
              frontier_end_reg  <= grow_write_reg;
              frontier_tail_reg <= grow_write_reg;
              settle_next_reg   <= grow_write_reg;
              settle_stop_reg   <= grow_write_reg;
              dormant_low_reg   <= dormant_write_reg;
            end else begin
              frontier_end_reg <= frontier_tail_reg;
              settle_next_reg  <= frontier_tail_reg;
              settle_stop_reg  <= frontier_tail_reg;
            end
          end
          S_REWAKE: keep_write_reg <= LIST_END;
          S_SETTLE: begin
            if (state == S_REWAKE) dormant_low_reg <= keep_write_reg;
          end
          default:  ;
        endcase
      end
    end
  end

endmodule
