// Growth engine. Load writes the window into the radius memory and seeds the
// union-find unit with the defects, and grow runs passes of status, grow, drain
// and settle parts with two lanes that visit one frontier detector per cycle
// between them. Clear restores every word the job touched. After a list
// overflow the job finishes on a slow path that scans the touched list or the
// whole window.
module mq_growth (
    clk,
    rst_n,
    cfg_distance,
    cfg_watchdog,
    job_type,
    job_layers,
    job_top_open,
    job_first,
    job_final,
    init_start,
    init_done,
    load_start,
    load_done,
    grow_start,
    grow_abandon,
    grow_done,
    grow_error,
    peel_start,
    peel_done,
    clear_start,
    clear_done,
    fallback,
    hrd_valid,
    hrd_type,
    hrd_layer,
    hrd_row,
    hrd_rvalid,
    hrd_events,
    hrd_erasures,
    wrd_valid,
    wrd_type,
    wrd_row,
    wrd_slot,
    wrd_class,
    wrd_class_up,
    wrd_rvalid,
    wrd_weights,
    ld_valid,
    ld_addr,
    sf_valid,
    sf_ready,
    sf_addr,
    sf_tag,
    sfr_valid,
    sfr_tag,
    sfr_root,
    sfr_grow,
    un_valid,
    un_ready,
    un_a,
    un_b,
    un_boundary,
    jn_valid,
    jn_ready,
    jn_addr,
    cd_valid,
    cd_delta,
    cd_wake,
    uf_idle,
    ra_valid,
    ra_write,
    ra_addr,
    ra_wdata,
    nb_valid,
    nb_addr,
    nb_rvalid,
    nb_self,
    nb_radius,
    nb_erased,
    sl_valid,
    sl_write,
    sl_index,
    sl_wdata,
    sl_rvalid,
    sl_rdata
);

  parameter D_MAX = 17;
  `include "mq_defs.vh"

  localparam LANES = 2;
  localparam BANKS = 2;
  localparam ENTRY_W = 7;
  localparam WORD_W = MQ_SLOTS * ENTRY_W;
  localparam ERASED_BIT = 4;
  localparam DEFECT_BIT = 5;
  localparam FLAG_BIT = 6;
  localparam TAG_W = 10;
  localparam LIST_DEPTH = 512;
  localparam LIST_INDEX_W = 9;
  localparam LIST_W = 2 * MQ_VADDR_W;
  localparam TOUCHED_INDEX_W = 10;
  localparam SEARCHES = 8;
  localparam SEARCH_W = 3;
  localparam RESULT_W = 2 * MQ_VADDR_W + 1;
  localparam STREAM_DEPTH = 4;
  localparam JOIN_DEPTH = 4;

  localparam [LIST_INDEX_W:0] LIST_END = LIST_DEPTH;

  // visit kinds, shared with mq_growth_lane
  localparam KIND_W = 3;
  localparam [KIND_W-1:0] KIND_GROW = 3'd0;
  localparam [KIND_W-1:0] KIND_MARK = 3'd1;
  localparam [KIND_W-1:0] KIND_SETTLE = 3'd2;
  localparam [KIND_W-1:0] KIND_SILENT = 3'd3;
  localparam [KIND_W-1:0] KIND_REPORT = 3'd4;
  localparam [KIND_W-1:0] KIND_CLEAR = 3'd5;

  // engine states
  localparam STATE_W = 5;
  localparam [STATE_W-1:0] S_IDLE = 5'd0;
  localparam [STATE_W-1:0] S_INIT = 5'd1;
  localparam [STATE_W-1:0] S_LOAD = 5'd2;
  localparam [STATE_W-1:0] S_STATUS = 5'd3;
  localparam [STATE_W-1:0] S_GROW = 5'd4;
  localparam [STATE_W-1:0] S_DRAIN = 5'd5;
  localparam [STATE_W-1:0] S_REWAKE = 5'd6;
  localparam [STATE_W-1:0] S_SETTLE = 5'd7;
  localparam [STATE_W-1:0] S_VERDICT = 5'd8;
  localparam [STATE_W-1:0] S_FLUSH = 5'd9;
  localparam [STATE_W-1:0] S_SCAN_GROW = 5'd10;
  localparam [STATE_W-1:0] S_SCAN_REPORT = 5'd11;
  localparam [STATE_W-1:0] S_SCAN_DRAIN = 5'd12;
  localparam [STATE_W-1:0] S_SCAN_SETTLE = 5'd13;
  localparam [STATE_W-1:0] S_CLEAR = 5'd14;
  localparam [STATE_W-1:0] S_PASS_END = 5'd15;

  // stream sources
  localparam SOURCE_W = 2;
  localparam [SOURCE_W-1:0] SOURCE_LIST_UP = 2'd0;
  localparam [SOURCE_W-1:0] SOURCE_LIST_DOWN = 2'd1;
  localparam [SOURCE_W-1:0] SOURCE_TOUCHED = 2'd2;
  localparam [SOURCE_W-1:0] SOURCE_SWEEP = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire [MQ_D_W-1:0] cfg_distance;
  input wire [MQ_CYCLE_W-1:0] cfg_watchdog;

  input wire job_type;
  input wire [MQ_LAYER_W-1:0] job_layers;
  input wire job_top_open;
  input wire job_first;
  input wire job_final;

  input wire init_start;
  output reg init_done;
  input wire load_start;
  output reg load_done;
  input wire grow_start;
  input wire grow_abandon;
  output reg grow_done;
  output reg grow_error;
  input wire peel_start;
  input wire peel_done;
  input wire clear_start;
  output reg clear_done;
  output reg fallback;

  output wire hrd_valid;
  output wire hrd_type;
  output wire [MQ_HLAYER_W-1:0] hrd_layer;
  output wire [MQ_ROW_W-1:0] hrd_row;
  input wire hrd_rvalid;
  input wire [MQ_SLOTS-1:0] hrd_events;
  input wire [MQ_SLOTS-1:0] hrd_erasures;

  output wire wrd_valid;
  output wire wrd_type;
  output wire [MQ_ROW_W-1:0] wrd_row;
  output wire [MQ_SLOT_W-1:0] wrd_slot;
  output wire [1:0] wrd_class;
  output wire [1:0] wrd_class_up;
  input wire wrd_rvalid;
  input wire [MQ_DIRS*MQ_WEIGHT_W-1:0] wrd_weights;

  output reg ld_valid;
  output reg [MQ_VADDR_W-1:0] ld_addr;

  output wire [BANKS-1:0] sf_valid;
  input wire [BANKS-1:0] sf_ready;
  output wire [BANKS*MQ_VADDR_W-1:0] sf_addr;
  output wire [BANKS*TAG_W-1:0] sf_tag;
  input wire [BANKS-1:0] sfr_valid;
  input wire [BANKS*TAG_W-1:0] sfr_tag;
  input wire [BANKS*MQ_VADDR_W-1:0] sfr_root;
  input wire [BANKS-1:0] sfr_grow;

  output wire [LANES-1:0] un_valid;
  input wire [LANES-1:0] un_ready;
  output wire [LANES*MQ_VADDR_W-1:0] un_a;
  output wire [LANES*MQ_VADDR_W-1:0] un_b;
  output wire [LANES-1:0] un_boundary;

  input wire jn_valid;
  output wire jn_ready;
  input wire [MQ_VADDR_W-1:0] jn_addr;

  input wire cd_valid;
  input wire [1:0] cd_delta;
  input wire cd_wake;
  input wire uf_idle;

  output reg ra_valid;
  output reg ra_write;
  output reg [MQ_VADDR_W-1:0] ra_addr;
  output reg [MQ_UF_W-1:0] ra_wdata;

  input wire nb_valid;
  input wire [MQ_VADDR_W-1:0] nb_addr;
  output wire nb_rvalid;
  output wire [ENTRY_W-1:0] nb_self;
  output reg [MQ_DIRS*MQ_RADIUS_W-1:0] nb_radius;
  output reg [MQ_DIRS-1:0] nb_erased;

  input wire sl_valid;
  input wire sl_write;
  input wire [LIST_INDEX_W-1:0] sl_index;
  input wire [LIST_W-1:0] sl_wdata;
  output wire sl_rvalid;
  output wire [LIST_W-1:0] sl_rdata;

  integer direction;
  integer slot;

  // Window address step to the far end. Slots shift by one between rows of
  // opposite parity.
  function [MQ_VADDR_W-1:0] far_offset;
    input odd;
    input [MQ_DIR_W-1:0] dir;
    reg [MQ_VADDR_W-1:0] north_west;
    reg [MQ_VADDR_W-1:0] north_east;
    reg [MQ_VADDR_W-1:0] south_west;
    reg [MQ_VADDR_W-1:0] south_east;
    reg [MQ_VADDR_W-1:0] layer;
    begin
      layer = MQ_VPL[MQ_VADDR_W-1:0];
      north_west = odd ? MQ_SLOTS[MQ_VADDR_W-1:0] + 1'b1 : MQ_SLOTS[MQ_VADDR_W-1:0];
      north_east = odd ? MQ_SLOTS[MQ_VADDR_W-1:0] : MQ_SLOTS[MQ_VADDR_W-1:0] - 1'b1;
      south_west = odd ? MQ_SLOTS[MQ_VADDR_W-1:0] - 1'b1 : MQ_SLOTS[MQ_VADDR_W-1:0];
      south_east = odd ? MQ_SLOTS[MQ_VADDR_W-1:0] : MQ_SLOTS[MQ_VADDR_W-1:0] + 1'b1;
      case (dir)
        MQ_DIR_NW: far_offset = -north_west;
        MQ_DIR_NE: far_offset = -north_east;
        MQ_DIR_SW: far_offset = south_west;
        MQ_DIR_SE: far_offset = south_east;
        MQ_DIR_DN: far_offset = -layer;
        MQ_DIR_UP: far_offset = layer;
        MQ_DIR_DNW: far_offset = -layer - north_west;
        MQ_DIR_DNE: far_offset = -layer - north_east;
        MQ_DIR_USW: far_offset = layer + south_west;
        default: far_offset = layer + south_east;
      endcase
    end
  endfunction

  // Live geometry of the job
  wire [ MQ_SLOT_W-1:0] last_slot_full = (cfg_distance[MQ_SLOT_W:1] - 1'b1);
  wire [ MQ_SLOT_W-1:0] last_slot = last_slot_full;
  wire [  MQ_ROW_W-1:0] last_row = cfg_distance[MQ_ROW_W-1:0];
  wire [MQ_LAYER_W-1:0] top_layer = job_layers - 1'b1;
  reg  [  MQ_SLOTS-1:0] live_slots;

  always @(*) begin
    for (slot = 0; slot < MQ_SLOTS; slot = slot + 1) begin
      live_slots[slot] = (slot[MQ_SLOT_W:0] <= {1'b0, last_slot});
    end
  end

  // Engine state
  reg [STATE_W-1:0] state_reg;
  reg peel_active_reg;
  reg scan_mode_reg;
  reg overflow_reg;
  reg wake_seen_reg;
  reg abandon_reg;
  reg [MQ_RADIUS_W-1:0] step_reg;

  // The frontier grows up from index 0, and the dormant list sits at the top
  // of the RAM from dormant_low_reg to the end.
  reg [LIST_INDEX_W:0] frontier_end_reg;
  reg [LIST_INDEX_W:0] frontier_tail_reg;
  reg [LIST_INDEX_W:0] dormant_low_reg;
  reg [LIST_INDEX_W:0] grow_write_reg;
  reg [LIST_INDEX_W:0] dormant_write_reg;
  reg [LIST_INDEX_W:0] keep_write_reg;

  // Sub-unit wiring
  wire tracker_verdict_valid;
  wire tracker_verdict_stop;
  wire tracker_verdict_error;
  wire [MQ_RADIUS_W-1:0] tracker_next_step;
  wire [LANES-1:0] lane_share_valid;
  wire [LANES*MQ_RADIUS_W-1:0] lane_share_value;
  wire [LANES-1:0] lane_can_issue;
  wire [LANES-1:0] lane_idle;
  wire [LANES-1:0] lane_wr_valid;
  wire [LANES*MQ_LAYER_W-1:0] lane_wr_layer_quotient;
  wire [LANES*2-1:0] lane_wr_layer_remainder;
  wire [LANES*MQ_ROW_W-1:0] lane_wr_row_quotient;
  wire [LANES*2-1:0] lane_wr_row_remainder;
  wire [LANES*WORD_W-1:0] lane_wr_data;

  reg list_rd_valid;
  reg [LIST_INDEX_W-1:0] list_rd_index;
  wire list_rd_out_valid;
  wire [LIST_W-1:0] list_rd_data;
  reg list_wr_valid;
  reg [LIST_INDEX_W-1:0] list_wr_index;
  reg [LIST_W-1:0] list_wr_data;
  reg touched_clear;
  reg touched_valid;
  reg [MQ_VADDR_W-1:0] touched_addr;
  wire [TOUCHED_INDEX_W:0] touched_count;
  wire touched_overflow;
  reg touched_rd_valid;
  reg [TOUCHED_INDEX_W-1:0] touched_rd_index;
  wire touched_rd_out_valid;
  wire [MQ_VADDR_W-1:0] touched_rd_data;

  reg mem_rd_valid;
  reg [MQ_LAYER_W-1:0] mem_rd_layer_quotient;
  reg [1:0] mem_rd_layer_remainder;
  reg [MQ_ROW_W-1:0] mem_rd_row_quotient;
  reg [1:0] mem_rd_row_remainder;
  reg mem_rd_row_odd;
  reg [MQ_SLOT_W-1:0] mem_rd_slot;
  reg [MQ_DIRS-1:0] mem_rd_exists;
  wire mem_out_valid;
  wire [ENTRY_W-1:0] mem_self;
  wire [MQ_DIRS*ENTRY_W-1:0] mem_near;
  wire [WORD_W-1:0] mem_row_word;
  reg mem_wr_valid;
  reg [MQ_LAYER_W-1:0] mem_wr_layer_quotient;
  reg [1:0] mem_wr_layer_remainder;
  reg [MQ_ROW_W-1:0] mem_wr_row_quotient;
  reg [1:0] mem_wr_row_remainder;
  reg [WORD_W-1:0] mem_wr_data;

  // Stream of list, touched or sweep entries
  reg stream_active_reg;
  reg [SOURCE_W-1:0] stream_source_reg;
  reg [LIST_INDEX_W:0] stream_index_reg;
  reg [LIST_INDEX_W:0] stream_stop_reg;
  reg [1:0] stream_flight_reg;
  reg stream_start;
  reg [SOURCE_W-1:0] stream_start_source;
  reg [LIST_INDEX_W:0] stream_start_index;
  reg [LIST_INDEX_W:0] stream_start_stop;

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
  reg stream_pop;
  reg stream_push;
  reg [LIST_W-1:0] stream_push_data;

  wire stream_room = ({1'b0, stream_fifo_count} + {2'b00, stream_flight_reg[0]} + {2'b00, stream_flight_reg[1]}) < STREAM_DEPTH;
  wire stream_list_step = stream_active_reg && stream_room && ((stream_source_reg == SOURCE_LIST_UP) || (stream_source_reg == SOURCE_LIST_DOWN) ||
                                                               (stream_source_reg == SOURCE_TOUCHED));
  wire list_rd_out_valid_stream = list_rd_out_valid && !peel_active_reg;
  wire stream_push_any = list_rd_out_valid_stream || touched_rd_out_valid;
  wire stream_sweep_step = stream_active_reg && stream_room && (stream_source_reg == SOURCE_SWEEP) && !stream_push_any;
  wire [MQ_VADDR_W-1:0] sweep_addr = sweep_row_base_reg + {{(MQ_VADDR_W - MQ_SLOT_W) {1'b0}}, sweep_slot_reg};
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
        list_rd_index = stream_index_reg[LIST_INDEX_W-1:0] - 1'b1;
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
      if (stream_start) begin
        stream_source_reg <= stream_start_source;
        stream_index_reg <= stream_start_index;
        stream_stop_reg <= stream_start_stop;
        stream_active_reg <= (stream_start_source == SOURCE_SWEEP) || (stream_start_index != stream_start_stop);
        sweep_layer_reg <= {MQ_LAYER_W{1'b0}};
        sweep_row_reg <= {MQ_ROW_W{1'b0}};
        sweep_slot_reg <= {MQ_SLOT_W{1'b0}};
        sweep_row_base_reg <= {MQ_VADDR_W{1'b0}};
        sweep_layer_base_reg <= {MQ_VADDR_W{1'b0}};
      end else if (stream_list_step) begin
        if (stream_source_reg == SOURCE_LIST_DOWN) begin
          stream_index_reg <= stream_index_reg - 1'b1;
          if (stream_index_reg - 1'b1 == stream_stop_reg) stream_active_reg <= 1'b0;
        end else begin
          stream_index_reg <= stream_index_reg + 1'b1;
          if (stream_index_reg + 1'b1 == stream_stop_reg) stream_active_reg <= 1'b0;
        end
      end else if (stream_sweep_step) begin
        if (!sweep_last_slot) begin
          sweep_slot_reg <= sweep_slot_reg + 1'b1;
        end else begin
          sweep_slot_reg <= {MQ_SLOT_W{1'b0}};
          if (!sweep_last_row) begin
            sweep_row_reg <= sweep_row_reg + 1'b1;
            sweep_row_base_reg <= sweep_row_base_reg + MQ_SLOTS[MQ_VADDR_W-1:0];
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
      .m_ready(stream_pop),
      .m_data(stream_fifo_data),
      .count(stream_fifo_count)
  );

  wire unused_stream_ready = stream_fifo_ready;
  wire stream_idle = !stream_active_reg && (stream_flight_reg == 2'b00) && !stream_fifo_valid && !list_rd_out_valid_stream && !touched_rd_out_valid;
  wire [MQ_VADDR_W-1:0] stream_addr = stream_fifo_data[LIST_W-1:MQ_VADDR_W];
  wire [MQ_VADDR_W-1:0] stream_root = stream_fifo_data[MQ_VADDR_W-1:0];

  // Status finds
  reg [SEARCHES-1:0] search_busy_reg;
  reg [MQ_VADDR_W-1:0] search_addr_reg[0:SEARCHES-1];
  reg [SEARCH_W-1:0] search_free;
  reg search_have_free;
  integer search;

  always @(*) begin
    search_free = {SEARCH_W{1'b0}};
    search_have_free = 1'b0;
    for (search = SEARCHES - 1; search >= 0; search = search - 1) begin
      if (!search_busy_reg[search]) begin
        search_free = search[SEARCH_W-1:0];
        search_have_free = 1'b1;
      end
    end
  end

  // A find that waits for sf_ready keeps its tag, even if a lower one frees.
  reg find_hold_reg;
  reg [SEARCH_W-1:0] find_tag_reg;
  wire find_part = (state_reg == S_STATUS) || (state_reg == S_REWAKE) || (state_reg == S_SCAN_GROW);
  wire find_offer = find_part && stream_fifo_valid && (search_have_free || find_hold_reg);
  wire find_bank = stream_root[0];
  wire find_take = find_offer && sf_ready[find_bank];
  wire [SEARCH_W-1:0] find_tag = find_hold_reg ? find_tag_reg : search_free;

  always @(posedge clk) begin
    if (!rst_n) begin
      find_hold_reg <= 1'b0;
    end else begin
      find_hold_reg <= find_offer && !find_take;
    end
  end

  always @(posedge clk) begin
    find_tag_reg <= find_tag;
  end

  assign sf_valid = {find_offer && find_bank, find_offer && !find_bank};
  assign sf_addr  = {stream_root, stream_root};
  assign sf_tag   = {{(TAG_W - SEARCH_W) {1'b0}}, find_tag, {(TAG_W - SEARCH_W) {1'b0}}, find_tag};

  // results, one queue per bank
  wire [BANKS-1:0] result_valid;
  wire [BANKS-1:0] result_ready;
  wire [BANKS*RESULT_W-1:0] result_data;
  reg [BANKS-1:0] result_pop;
  wire [BANKS-1:0] result_space;
  genvar bank_index;

  generate
    for (bank_index = 0; bank_index < BANKS; bank_index = bank_index + 1) begin : g_result
      wire [SEARCH_W:0] result_count;
      wire [SEARCH_W-1:0] tag = sfr_tag[bank_index*TAG_W+:SEARCH_W];
      wire unused_tag = |sfr_tag[bank_index*TAG_W+SEARCH_W+:TAG_W-SEARCH_W];
      mq_fifo #(
          .DEPTH(SEARCHES),
          .WIDTH(RESULT_W)
      ) result_fifo (
          .clk(clk),
          .rst_n(rst_n),
          .s_valid(sfr_valid[bank_index]),
          .s_ready(result_space[bank_index]),
          .s_data({
            search_addr_reg[tag], sfr_root[bank_index*MQ_VADDR_W+:MQ_VADDR_W], sfr_grow[bank_index]
          }),
          .m_valid(result_valid[bank_index]),
          .m_ready(result_pop[bank_index]),
          .m_data(result_data[bank_index*RESULT_W+:RESULT_W]),
          .count(result_count)
      );
      wire unused_count = |result_count;
    end
  endgenerate

  wire unused_result_space = |result_space;
  assign result_ready = result_pop;

  always @(posedge clk) begin
    if (!rst_n) begin
      search_busy_reg <= {SEARCHES{1'b0}};
    end else begin
      for (search = 0; search < SEARCHES; search = search + 1) begin
        if (find_take && (find_tag == search[SEARCH_W-1:0])) search_busy_reg[search] <= 1'b1;
        if (sfr_valid[0] && (sfr_tag[SEARCH_W-1:0] == search[SEARCH_W-1:0]))
          search_busy_reg[search] <= 1'b0;
        if (sfr_valid[1] && (sfr_tag[TAG_W+:SEARCH_W] == search[SEARCH_W-1:0]))
          search_busy_reg[search] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (find_take) search_addr_reg[find_tag] <= stream_addr;
  end

  wire result_bank = !result_valid[0];
  wire result_any = |result_valid;
  wire [RESULT_W-1:0] result_head = result_data[result_bank*RESULT_W+:RESULT_W];
  wire [MQ_VADDR_W-1:0] result_addr = result_head[RESULT_W-1-:MQ_VADDR_W];
  wire [MQ_VADDR_W-1:0] result_root = result_head[MQ_VADDR_W:1];
  wire result_grow = result_head[0];
  wire finds_idle = (search_busy_reg == {SEARCHES{1'b0}}) && !result_any;

  // Visit issue
  wire join_valid;
  wire join_space;
  wire [MQ_VADDR_W-1:0] join_data;
  reg join_pop;
  wire [2:0] join_count;

  reg source_valid;
  reg [KIND_W-1:0] source_kind;
  reg [MQ_VADDR_W-1:0] source_addr;

  reg p1_valid_reg;
  reg [KIND_W-1:0] p1_kind_reg;
  reg [MQ_VADDR_W-1:0] p1_addr_reg;
  reg [MQ_LAYER_W-1:0] p1_layer_reg;
  reg [MQ_LAYER_W-1:0] p1_layer_quotient_reg;
  reg [1:0] p1_layer_remainder_reg;
  reg [MQ_ROW_W-1:0] p1_row_reg;
  reg [MQ_ROW_W-1:0] p1_row_quotient_reg;
  reg [1:0] p1_row_remainder_reg;
  reg [MQ_SLOT_W-1:0] p1_slot_reg;

  reg p2_valid_reg;
  reg [KIND_W-1:0] p2_kind_reg;
  reg [MQ_VADDR_W-1:0] p2_addr_reg;
  reg [MQ_LAYER_W-1:0] p2_layer_quotient_reg;
  reg [1:0] p2_layer_remainder_reg;
  reg [MQ_ROW_W-1:0] p2_row_reg;
  reg [MQ_ROW_W-1:0] p2_row_quotient_reg;
  reg [1:0] p2_row_remainder_reg;
  reg [MQ_SLOT_W-1:0] p2_slot_reg;
  reg [MQ_DIRS-1:0] p2_exists_reg;
  reg [MQ_DIRS-1:0] p2_boundary_reg;
  reg [1:0] p2_class_reg;
  reg [1:0] p2_class_up_reg;

  wire [MQ_LAYER_W-1:0] locate_layer;
  wire [MQ_LAYER_W-1:0] locate_layer_quotient;
  wire [1:0] locate_layer_remainder;
  wire [MQ_ROW_W-1:0] locate_row;
  wire [MQ_ROW_W-1:0] locate_row_quotient;
  wire [1:0] locate_row_remainder;
  wire [MQ_SLOT_W-1:0] locate_slot;

  mq_growth_locate #(
      .D_MAX(D_MAX)
  ) issue_locate (
      .addr(source_addr),
      .layer(locate_layer),
      .layer_quotient(locate_layer_quotient),
      .layer_remainder(locate_layer_remainder),
      .row(locate_row),
      .row_quotient(locate_row_quotient),
      .row_remainder(locate_row_remainder),
      .slot(locate_slot)
  );

  // A visit takes its lane's union queue credit when it enters, so the issue
  // pipeline itself never stalls. Marks report nothing and need no credit,
  // which keeps joins flowing while both union queues are full.
  reg  lane_select_reg;
  reg  p1_lane_reg;
  reg  p2_lane_reg;
  wire lane_credit = lane_can_issue[lane_select_reg];
  reg  source_credit;
  wire source_admit = source_valid && (!source_credit || lane_credit);
  wire source_is_lane = (source_kind != KIND_CLEAR);
  wire lane_issue = p2_valid_reg;

  // Next visit, joins first
  reg  result_take;
  reg  result_drop;

  always @(*) begin
    source_valid = 1'b0;
    source_kind = KIND_GROW;
    source_addr = stream_addr;
    join_pop = 1'b0;
    stream_pop = 1'b0;
    result_take = 1'b0;
    result_drop = 1'b0;
    source_credit = 1'b1;
    if (join_valid) begin
      source_valid = 1'b1;
      source_credit = 1'b0;
      source_kind = KIND_MARK;
      source_addr = join_data;
      join_pop = 1'b1;
    end else if (state_reg == S_SCAN_GROW) begin
      if (result_any && result_grow) begin
        source_valid = 1'b1;
        source_kind  = KIND_SILENT;
        source_addr  = result_addr;
        result_take  = lane_credit;
      end else if (result_any) begin
        result_drop = 1'b1;
      end
    end else if (stream_fifo_valid) begin
      case (state_reg)
        S_GROW: begin
          source_valid = 1'b1;
          source_kind  = KIND_GROW;
        end
        S_SETTLE, S_SCAN_SETTLE: begin
          source_valid = 1'b1;
          source_kind  = KIND_SETTLE;
        end
        S_SCAN_REPORT: begin
          source_valid = 1'b1;
          source_kind  = KIND_REPORT;
        end
        S_CLEAR: begin
          source_valid  = 1'b1;
          source_credit = 1'b0;
          source_kind   = KIND_CLEAR;
        end
        default: source_valid = 1'b0;
      endcase
      stream_pop = source_valid && (!source_credit || lane_credit);
    end
    if (find_take) stream_pop = 1'b1;
    if ((state_reg == S_FLUSH) && stream_fifo_valid) stream_pop = 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      p1_valid_reg <= 1'b0;
      p2_valid_reg <= 1'b0;
      lane_select_reg <= 1'b0;
    end else begin
      p1_valid_reg <= source_admit;
      p2_valid_reg <= p1_valid_reg && (p1_kind_reg != KIND_CLEAR);
      if (source_admit && source_is_lane) lane_select_reg <= !lane_select_reg;
    end
  end

  always @(posedge clk) begin
    begin
      p1_lane_reg <= lane_select_reg;
      p1_kind_reg <= source_kind;
      p1_addr_reg <= source_addr;
      p1_layer_reg <= locate_layer;
      p1_layer_quotient_reg <= locate_layer_quotient;
      p1_layer_remainder_reg <= locate_layer_remainder;
      p1_row_reg <= locate_row;
      p1_row_quotient_reg <= locate_row_quotient;
      p1_row_remainder_reg <= locate_row_remainder;
      p1_slot_reg <= locate_slot;
    end
  end

  // Geometry and layer classes of the visit
  reg [MQ_NBR_W-1:0] neighbour;
  reg [MQ_DIRS-1:0] exists_next;
  reg [MQ_DIRS-1:0] boundary_next;
  reg [1:0] class_next;
  reg [1:0] class_up_next;

  always @(*) begin
    for (direction = 0; direction < MQ_DIRS; direction = direction + 1) begin
      neighbour = mq_neighbour(
        cfg_distance,
        job_layers,
        job_top_open,
        p1_layer_reg,
        p1_row_reg,
        p1_slot_reg,
        direction[MQ_DIR_W-1:0]
      );
      exists_next[direction] = neighbour[MQ_NBR_W-1];
      boundary_next[direction] = neighbour[MQ_NBR_W-2];
    end
    if (job_first && (p1_layer_reg == {MQ_LAYER_W{1'b0}})) class_next = MQ_CLASS_FIRST;
    else if (job_final && (p1_layer_reg == top_layer)) class_next = MQ_CLASS_FINAL;
    else class_next = MQ_CLASS_BULK;
    if (job_final && (p1_layer_reg + 1'b1 == top_layer)) class_up_next = MQ_CLASS_FINAL;
    else class_up_next = MQ_CLASS_BULK;
  end

  always @(posedge clk) begin
    begin
      p2_lane_reg <= p1_lane_reg;
      p2_kind_reg <= p1_kind_reg;
      p2_addr_reg <= p1_addr_reg;
      p2_layer_quotient_reg <= p1_layer_quotient_reg;
      p2_layer_remainder_reg <= p1_layer_remainder_reg;
      p2_row_reg <= p1_row_reg;
      p2_row_quotient_reg <= p1_row_quotient_reg;
      p2_row_remainder_reg <= p1_row_remainder_reg;
      p2_slot_reg <= p1_slot_reg;
      p2_exists_reg <= exists_next;
      p2_boundary_reg <= boundary_next;
      p2_class_reg <= class_next;
      p2_class_up_reg <= class_up_next;
    end
  end

  // The visit issued one cycle earlier writes its radius after this visit has
  // read the memory, so a grown far end there is added in by the lane.
  reg previous_grow_reg;
  reg [MQ_VADDR_W-1:0] previous_addr_reg;
  reg [MQ_DIRS-1:0] adjust_next;
  wire [MQ_VADDR_W-1:0] previous_offset = previous_addr_reg - p2_addr_reg;

  always @(*) begin
    for (direction = 0; direction < MQ_DIRS; direction = direction + 1) begin
      adjust_next[direction] = previous_grow_reg && p2_exists_reg[direction] && !p2_boundary_reg[direction] &&
                               (previous_offset == far_offset(p2_row_reg[0],
                                                              direction[MQ_DIR_W-1:0]));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      previous_grow_reg <= 1'b0;
    end else begin
      previous_grow_reg <= lane_issue && (p2_kind_reg == KIND_GROW);
    end
  end

  always @(posedge clk) begin
    previous_addr_reg <= p2_addr_reg;
  end

  // Memory and weight requests
  assign wrd_valid = lane_issue;
  assign wrd_type = job_type;
  assign wrd_row = p2_row_reg;
  assign wrd_slot = p2_slot_reg;
  assign wrd_class = p2_class_reg;
  assign wrd_class_up = p2_class_up_reg;

  // Delay to the lane, matching the three-cycle memory read
  localparam VISIT_W = 1 + KIND_W + MQ_VADDR_W + 1 + MQ_LAYER_W + 2 + MQ_ROW_W + 2 + MQ_SLOT_W + 3 * MQ_DIRS;
  reg [2:0] visit_valid_reg;
  reg [VISIT_W-1:0] visit_reg[0:2];
  reg [MQ_DIRS*MQ_WEIGHT_W-1:0] weights_reg;
  wire [VISIT_W-1:0] visit_next = {
    p2_lane_reg,
    p2_kind_reg,
    p2_addr_reg,
    p2_row_reg[0],
    p2_layer_quotient_reg,
    p2_layer_remainder_reg,
    p2_row_quotient_reg,
    p2_row_remainder_reg,
    p2_slot_reg,
    p2_exists_reg,
    p2_boundary_reg,
    adjust_next
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      visit_valid_reg <= 3'b000;
    end else begin
      visit_valid_reg <= {visit_valid_reg[1:0], lane_issue};
    end
  end

  always @(posedge clk) begin
    visit_reg[0] <= visit_next;
    visit_reg[1] <= visit_reg[0];
    visit_reg[2] <= visit_reg[1];
    weights_reg  <= wrd_weights;
  end

  wire unused_weight_valid = wrd_rvalid;
  wire [VISIT_W-1:0] visit = visit_reg[2];
  wire visit_lane = visit[VISIT_W-1];
  wire [KIND_W-1:0] visit_kind = visit[VISIT_W-2-:KIND_W];
  wire [MQ_VADDR_W-1:0] visit_addr = visit[VISIT_W-2-KIND_W-:MQ_VADDR_W];
  wire visit_odd = visit[VISIT_W-2-KIND_W-MQ_VADDR_W];
  localparam VISIT_LQ_MSB = VISIT_W - 3 - KIND_W - MQ_VADDR_W;
  wire [MQ_LAYER_W-1:0] visit_layer_quotient = visit[VISIT_LQ_MSB-:MQ_LAYER_W];
  wire [1:0] visit_layer_remainder = visit[VISIT_LQ_MSB-MQ_LAYER_W-:2];
  wire [MQ_ROW_W-1:0] visit_row_quotient = visit[VISIT_LQ_MSB-MQ_LAYER_W-2-:MQ_ROW_W];
  wire [1:0] visit_row_remainder = visit[VISIT_LQ_MSB-MQ_LAYER_W-2-MQ_ROW_W-:2];
  wire [MQ_SLOT_W-1:0] visit_slot = visit[3*MQ_DIRS+:MQ_SLOT_W];
  wire [MQ_DIRS-1:0] visit_exists = visit[2*MQ_DIRS+:MQ_DIRS];
  wire [MQ_DIRS-1:0] visit_boundary = visit[MQ_DIRS+:MQ_DIRS];
  wire [MQ_DIRS-1:0] visit_adjust = visit[0+:MQ_DIRS];

  // Lanes
  genvar lane_index;

  generate
    for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin : g_lane
      mq_growth_lane #(
          .D_MAX(D_MAX)
      ) lane (
          .clk(clk),
          .rst_n(rst_n),
          .issue(source_admit && source_credit && (lane_select_reg == lane_index)),
          .can_issue(lane_can_issue[lane_index]),
          .idle(lane_idle[lane_index]),
          .in_valid(visit_valid_reg[2] && (visit_lane == lane_index)),
          .in_kind(visit_kind),
          .in_addr(visit_addr),
          .in_row_odd(visit_odd),
          .in_layer_quotient(visit_layer_quotient),
          .in_layer_remainder(visit_layer_remainder),
          .in_row_quotient(visit_row_quotient),
          .in_row_remainder(visit_row_remainder),
          .in_slot(visit_slot),
          .in_step(step_reg),
          .in_exists(visit_exists),
          .in_boundary(visit_boundary),
          .in_adjust(visit_adjust),
          .in_self(mem_self),
          .in_near(mem_near),
          .in_row_word(mem_row_word),
          .in_weights(weights_reg),
          .snoop_valid(mem_wr_valid),
          .snoop_layer_quotient(mem_wr_layer_quotient),
          .snoop_layer_remainder(mem_wr_layer_remainder),
          .snoop_row_quotient(mem_wr_row_quotient),
          .snoop_row_remainder(mem_wr_row_remainder),
          .snoop_data(mem_wr_data),
          .wr_valid(lane_wr_valid[lane_index]),
          .wr_layer_quotient(lane_wr_layer_quotient[lane_index*MQ_LAYER_W+:MQ_LAYER_W]),
          .wr_layer_remainder(lane_wr_layer_remainder[lane_index*2+:2]),
          .wr_row_quotient(lane_wr_row_quotient[lane_index*MQ_ROW_W+:MQ_ROW_W]),
          .wr_row_remainder(lane_wr_row_remainder[lane_index*2+:2]),
          .wr_data(lane_wr_data[lane_index*WORD_W+:WORD_W]),
          .share_valid(lane_share_valid[lane_index]),
          .share_value(lane_share_value[lane_index*MQ_RADIUS_W+:MQ_RADIUS_W]),
          .un_valid(un_valid[lane_index]),
          .un_ready(un_ready[lane_index]),
          .un_a(un_a[lane_index*MQ_VADDR_W+:MQ_VADDR_W]),
          .un_b(un_b[lane_index*MQ_VADDR_W+:MQ_VADDR_W]),
          .un_boundary(un_boundary[lane_index])
      );
    end
  endgenerate

  wire lanes_idle = &lane_idle;
  wire issue_idle = !p1_valid_reg && !p2_valid_reg && (visit_valid_reg == 3'b000) && lanes_idle && !join_valid;

  // Joins
  wire join_take = jn_valid && join_space;
  assign jn_ready = join_space;

  mq_fifo #(
      .DEPTH(JOIN_DEPTH),
      .WIDTH(MQ_VADDR_W)
  ) join_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(jn_valid),
      .s_ready(join_space),
      .s_data(jn_addr),
      .m_valid(join_valid),
      .m_ready(join_pop),
      .m_data(join_data),
      .count(join_count)
  );

  wire unused_join_count = |join_count;

  // Load
  reg load_request_active_reg;
  reg [MQ_LAYER_W-1:0] request_layer_reg;
  reg [MQ_ROW_W-1:0] request_row_reg;
  reg [1:0] load_flight_reg;
  reg load_rows_active_reg;
  reg [MQ_LAYER_W-1:0] row_layer_reg;
  reg [MQ_LAYER_W-1:0] row_layer_quotient_reg;
  reg [1:0] row_layer_remainder_reg;
  reg [MQ_ROW_W-1:0] row_row_reg;
  reg [MQ_ROW_W-1:0] row_row_quotient_reg;
  reg [1:0] row_row_remainder_reg;
  reg [MQ_VADDR_W-1:0] row_base_reg;
  reg [MQ_VADDR_W-1:0] row_layer_base_reg;
  reg [MQ_SLOTS-1:0] row_pending_reg;
  reg [MQ_SLOTS-1:0] row_events_reg;
  reg row_busy_reg;

  wire row_fifo_valid;
  wire row_fifo_ready;
  wire [2*MQ_SLOTS-1:0] row_fifo_data;
  wire [2:0] row_fifo_count;
  wire row_fifo_pop;

  wire load_room = ({1'b0, row_fifo_count} + {2'b00, load_flight_reg[0]} + {2'b00, load_flight_reg[1]}) < STREAM_DEPTH;
  wire load_request = load_request_active_reg && load_room;

  assign hrd_valid = load_request;
  assign hrd_type  = job_type;
  assign hrd_layer = {{(MQ_HLAYER_W - MQ_LAYER_W) {1'b0}}, request_layer_reg};
  assign hrd_row   = request_row_reg;

  mq_fifo #(
      .DEPTH(STREAM_DEPTH),
      .WIDTH(2 * MQ_SLOTS)
  ) row_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(hrd_rvalid),
      .s_ready(row_fifo_ready),
      .s_data({hrd_events, hrd_erasures}),
      .m_valid(row_fifo_valid),
      .m_ready(row_fifo_pop),
      .m_data(row_fifo_data),
      .count(row_fifo_count)
  );

  wire unused_row_fifo_ready = row_fifo_ready;
  assign row_fifo_pop = row_fifo_valid && !row_busy_reg && load_rows_active_reg;

  wire [MQ_SLOTS-1:0] fifo_events = row_fifo_data[2*MQ_SLOTS-1:MQ_SLOTS] & live_slots;
  wire [MQ_SLOTS-1:0] fifo_erasures = row_fifo_data[MQ_SLOTS-1:0] & live_slots;
  reg  [  WORD_W-1:0] load_word;

  always @(*) begin
    load_word = {WORD_W{1'b0}};
    for (slot = 0; slot < MQ_SLOTS; slot = slot + 1) begin
      load_word[slot*ENTRY_W+ERASED_BIT] = fifo_erasures[slot];
      load_word[slot*ENTRY_W+DEFECT_BIT] = fifo_events[slot];
      load_word[slot*ENTRY_W+FLAG_BIT]   = fifo_events[slot];
    end
  end

  // one pending detector per cycle, lowest slot first
  wire [ MQ_SLOTS-1:0] pending_lowest = row_pending_reg & (~row_pending_reg + 1'b1);
  reg  [MQ_SLOT_W-1:0] pending_slot;

  always @(*) begin
    pending_slot = {MQ_SLOT_W{1'b0}};
    for (slot = 0; slot < MQ_SLOTS; slot = slot + 1) begin
      if (pending_lowest[slot]) pending_slot = pending_slot | slot[MQ_SLOT_W-1:0];
    end
  end

  wire pending_any = (row_pending_reg != {MQ_SLOTS{1'b0}});
  wire pending_defect = |(pending_lowest & row_events_reg);
  wire [MQ_VADDR_W-1:0] pending_addr = row_base_reg + {{(MQ_VADDR_W - MQ_SLOT_W) {1'b0}}, pending_slot};
  wire row_last = (row_row_reg == last_row) && (row_layer_reg == top_layer);

  always @(posedge clk) begin
    if (!rst_n) begin
      load_request_active_reg <= 1'b0;
      load_rows_active_reg <= 1'b0;
      load_flight_reg <= 2'b00;
      row_busy_reg <= 1'b0;
      row_pending_reg <= {MQ_SLOTS{1'b0}};
      row_events_reg <= {MQ_SLOTS{1'b0}};
      request_layer_reg <= {MQ_LAYER_W{1'b0}};
      request_row_reg <= {MQ_ROW_W{1'b0}};
      row_layer_reg <= {MQ_LAYER_W{1'b0}};
      row_layer_quotient_reg <= {MQ_LAYER_W{1'b0}};
      row_layer_remainder_reg <= 2'd0;
      row_row_reg <= {MQ_ROW_W{1'b0}};
      row_row_quotient_reg <= {MQ_ROW_W{1'b0}};
      row_row_remainder_reg <= 2'd0;
      row_base_reg <= {MQ_VADDR_W{1'b0}};
      row_layer_base_reg <= {MQ_VADDR_W{1'b0}};
    end else begin
      load_flight_reg <= {load_flight_reg[0], load_request};
      if (load_start) begin
        load_request_active_reg <= 1'b1;
        load_rows_active_reg <= 1'b1;
        request_layer_reg <= {MQ_LAYER_W{1'b0}};
        request_row_reg <= {MQ_ROW_W{1'b0}};
        row_layer_reg <= {MQ_LAYER_W{1'b0}};
        row_layer_quotient_reg <= {MQ_LAYER_W{1'b0}};
        row_layer_remainder_reg <= 2'd0;
        row_row_reg <= {MQ_ROW_W{1'b0}};
        row_row_quotient_reg <= {MQ_ROW_W{1'b0}};
        row_row_remainder_reg <= 2'd0;
        row_base_reg <= {MQ_VADDR_W{1'b0}};
        row_layer_base_reg <= {MQ_VADDR_W{1'b0}};
      end else begin
        if (load_request) begin
          if (request_row_reg != last_row) begin
            request_row_reg <= request_row_reg + 1'b1;
          end else begin
            request_row_reg   <= {MQ_ROW_W{1'b0}};
            request_layer_reg <= request_layer_reg + 1'b1;
            if (request_layer_reg == top_layer) load_request_active_reg <= 1'b0;
          end
        end

        if (row_fifo_pop) begin
          row_busy_reg <= 1'b1;
          row_pending_reg <= fifo_events | fifo_erasures;
          row_events_reg <= fifo_events;
        end else if (row_busy_reg) begin
          row_pending_reg <= row_pending_reg & ~pending_lowest;
          if (!pending_any || (row_pending_reg == pending_lowest)) begin
            row_busy_reg <= 1'b0;
            // next row, with mod-3 counters for the bank split
            if (row_last) load_rows_active_reg <= 1'b0;
            if (row_row_reg != last_row) begin
              row_row_reg  <= row_row_reg + 1'b1;
              row_base_reg <= row_base_reg + MQ_SLOTS[MQ_VADDR_W-1:0];
              if (row_row_remainder_reg == 2'd2) begin
                row_row_remainder_reg <= 2'd0;
                row_row_quotient_reg  <= row_row_quotient_reg + 1'b1;
              end else begin
                row_row_remainder_reg <= row_row_remainder_reg + 1'b1;
              end
            end else begin
              row_row_reg <= {MQ_ROW_W{1'b0}};
              row_row_quotient_reg <= {MQ_ROW_W{1'b0}};
              row_row_remainder_reg <= 2'd0;
              row_layer_reg <= row_layer_reg + 1'b1;
              row_layer_base_reg <= row_layer_base_reg + MQ_VPL[MQ_VADDR_W-1:0];
              row_base_reg <= row_layer_base_reg + MQ_VPL[MQ_VADDR_W-1:0];
              if (row_layer_remainder_reg == 2'd2) begin
                row_layer_remainder_reg <= 2'd0;
                row_layer_quotient_reg  <= row_layer_quotient_reg + 1'b1;
              end else begin
                row_layer_remainder_reg <= row_layer_remainder_reg + 1'b1;
              end
            end
          end
        end
      end
    end
  end

  wire load_finished = (state_reg == S_LOAD) && !load_rows_active_reg && !row_busy_reg;
  wire load_defect = row_busy_reg && pending_any && pending_defect;
  wire load_touch = row_busy_reg && pending_any;

  // Init sweep over every row word
  reg [MQ_LAYER_W-1:0] init_layer_quotient_reg;
  reg [1:0] init_layer_remainder_reg;
  reg [MQ_LAYER_W-1:0] init_layer_reg;
  reg [MQ_ROW_W-1:0] init_row_quotient_reg;
  reg [1:0] init_row_remainder_reg;
  reg [MQ_ROW_W-1:0] init_row_reg;
  localparam INIT_LAST_ROW_I = MQ_ROWS - 1;
  localparam INIT_LAST_LAYER_I = MQ_LAYERS - 1;
  localparam [MQ_ROW_W-1:0] INIT_LAST_ROW = INIT_LAST_ROW_I[MQ_ROW_W-1:0];
  localparam [MQ_LAYER_W-1:0] INIT_LAST_LAYER = INIT_LAST_LAYER_I[MQ_LAYER_W-1:0];
  wire init_last_row = (init_row_reg == INIT_LAST_ROW);
  wire init_last = init_last_row && (init_layer_reg == INIT_LAST_LAYER);

  always @(posedge clk) begin
    if (!rst_n || init_start) begin
      init_layer_reg <= {MQ_LAYER_W{1'b0}};
      init_layer_quotient_reg <= {MQ_LAYER_W{1'b0}};
      init_layer_remainder_reg <= 2'd0;
      init_row_reg <= {MQ_ROW_W{1'b0}};
      init_row_quotient_reg <= {MQ_ROW_W{1'b0}};
      init_row_remainder_reg <= 2'd0;
    end else if (state_reg == S_INIT) begin
      if (!init_last_row) begin
        init_row_reg <= init_row_reg + 1'b1;
        if (init_row_remainder_reg == 2'd2) begin
          init_row_remainder_reg <= 2'd0;
          init_row_quotient_reg  <= init_row_quotient_reg + 1'b1;
        end else begin
          init_row_remainder_reg <= init_row_remainder_reg + 1'b1;
        end
      end else begin
        init_row_reg <= {MQ_ROW_W{1'b0}};
        init_row_quotient_reg <= {MQ_ROW_W{1'b0}};
        init_row_remainder_reg <= 2'd0;
        init_layer_reg <= init_layer_reg + 1'b1;
        if (init_layer_remainder_reg == 2'd2) begin
          init_layer_remainder_reg <= 2'd0;
          init_layer_quotient_reg  <= init_layer_quotient_reg + 1'b1;
        end else begin
          init_layer_remainder_reg <= init_layer_remainder_reg + 1'b1;
        end
      end
    end
  end

  // Radius memory ports
  wire clear_write = p1_valid_reg && (p1_kind_reg == KIND_CLEAR);

  always @(*) begin
    mem_wr_valid = 1'b0;
    mem_wr_layer_quotient = lane_wr_valid[1] ? lane_wr_layer_quotient[MQ_LAYER_W+:MQ_LAYER_W] : lane_wr_layer_quotient[0+:MQ_LAYER_W];
    mem_wr_layer_remainder = lane_wr_valid[1] ? lane_wr_layer_remainder[2+:2] : lane_wr_layer_remainder[0+:2];
    mem_wr_row_quotient = lane_wr_valid[1] ? lane_wr_row_quotient[MQ_ROW_W+:MQ_ROW_W] : lane_wr_row_quotient[0+:MQ_ROW_W];
    mem_wr_row_remainder = lane_wr_valid[1] ? lane_wr_row_remainder[2+:2] : lane_wr_row_remainder[0+:2];
    mem_wr_data = lane_wr_valid[1] ? lane_wr_data[WORD_W+:WORD_W] : lane_wr_data[0+:WORD_W];
    case (state_reg)
      S_INIT: begin
        mem_wr_valid = 1'b1;
        mem_wr_layer_quotient = init_layer_quotient_reg;
        mem_wr_layer_remainder = init_layer_remainder_reg;
        mem_wr_row_quotient = init_row_quotient_reg;
        mem_wr_row_remainder = init_row_remainder_reg;
        mem_wr_data = {WORD_W{1'b0}};
      end
      S_LOAD: begin
        mem_wr_valid = row_fifo_pop;
        mem_wr_layer_quotient = row_layer_quotient_reg;
        mem_wr_layer_remainder = row_layer_remainder_reg;
        mem_wr_row_quotient = row_row_quotient_reg;
        mem_wr_row_remainder = row_row_remainder_reg;
        mem_wr_data = load_word;
      end
      S_CLEAR: begin
        mem_wr_valid = clear_write;
        mem_wr_layer_quotient = p1_layer_quotient_reg;
        mem_wr_layer_remainder = p1_layer_remainder_reg;
        mem_wr_row_quotient = p1_row_quotient_reg;
        mem_wr_row_remainder = p1_row_remainder_reg;
        mem_wr_data = {WORD_W{1'b0}};
      end
      default: mem_wr_valid = |lane_wr_valid;
    endcase
  end

  // The peeler's read is decoded in its request cycle to meet the three-cycle
  // latency, and its existence mask is applied at the output instead.
  wire [MQ_LAYER_W-1:0] peel_layer;
  wire [MQ_LAYER_W-1:0] peel_layer_quotient;
  wire [1:0] peel_layer_remainder;
  wire [MQ_ROW_W-1:0] peel_row;
  wire [MQ_ROW_W-1:0] peel_row_quotient;
  wire [1:0] peel_row_remainder;
  wire [MQ_SLOT_W-1:0] peel_slot;

  mq_growth_locate #(
      .D_MAX(D_MAX)
  ) peel_locate (
      .addr(nb_addr),
      .layer(peel_layer),
      .layer_quotient(peel_layer_quotient),
      .layer_remainder(peel_layer_remainder),
      .row(peel_row),
      .row_quotient(peel_row_quotient),
      .row_remainder(peel_row_remainder),
      .slot(peel_slot)
  );

  always @(*) begin
    if (peel_active_reg) begin
      mem_rd_valid = nb_valid;
      mem_rd_layer_quotient = peel_layer_quotient;
      mem_rd_layer_remainder = peel_layer_remainder;
      mem_rd_row_quotient = peel_row_quotient;
      mem_rd_row_remainder = peel_row_remainder;
      mem_rd_row_odd = peel_row[0];
      mem_rd_slot = peel_slot;
      mem_rd_exists = {MQ_DIRS{1'b1}};
    end else begin
      mem_rd_valid = lane_issue;
      mem_rd_layer_quotient = p2_layer_quotient_reg;
      mem_rd_layer_remainder = p2_layer_remainder_reg;
      mem_rd_row_quotient = p2_row_quotient_reg;
      mem_rd_row_remainder = p2_row_remainder_reg;
      mem_rd_row_odd = p2_row_reg[0];
      mem_rd_slot = p2_slot_reg;
      mem_rd_exists = p2_exists_reg & ~p2_boundary_reg;
    end
  end

  mq_radius_mem #(
      .D_MAX(D_MAX)
  ) radius_mem (
      .clk(clk),
      .rst_n(rst_n),
      .rd_valid(mem_rd_valid),
      .rd_layer_quotient(mem_rd_layer_quotient),
      .rd_layer_remainder(mem_rd_layer_remainder),
      .rd_row_quotient(mem_rd_row_quotient),
      .rd_row_remainder(mem_rd_row_remainder),
      .rd_row_odd(mem_rd_row_odd),
      .rd_slot(mem_rd_slot),
      .rd_exists(mem_rd_exists),
      .rd_out_valid(mem_out_valid),
      .rd_self(mem_self),
      .rd_near(mem_near),
      .rd_row_word(mem_row_word),
      .wr_valid(mem_wr_valid),
      .wr_layer_quotient(mem_wr_layer_quotient),
      .wr_layer_remainder(mem_wr_layer_remainder),
      .wr_row_quotient(mem_wr_row_quotient),
      .wr_row_remainder(mem_wr_row_remainder),
      .wr_data(mem_wr_data)
  );

  // peeler output mask
  reg [MQ_LAYER_W-1:0] peel_layer_reg;
  reg [MQ_ROW_W-1:0] peel_row_reg;
  reg [MQ_SLOT_W-1:0] peel_slot_reg;
  reg [MQ_DIRS-1:0] peel_mask_reg[0:1];
  reg [MQ_NBR_W-1:0] peel_neighbour;
  reg [MQ_DIRS-1:0] peel_mask_next;

  always @(*) begin
    for (direction = 0; direction < MQ_DIRS; direction = direction + 1) begin
      peel_neighbour = mq_neighbour(
        cfg_distance,
        job_layers,
        job_top_open,
        peel_layer_reg,
        peel_row_reg,
        peel_slot_reg,
        direction[MQ_DIR_W-1:0]
      );
      peel_mask_next[direction] = peel_neighbour[MQ_NBR_W-1] && !peel_neighbour[MQ_NBR_W-2];
    end
  end

  always @(posedge clk) begin
    peel_layer_reg <= peel_layer;
    peel_row_reg <= peel_row;
    peel_slot_reg <= peel_slot;
    peel_mask_reg[0] <= peel_mask_next;
    peel_mask_reg[1] <= peel_mask_reg[0];
  end

  assign nb_rvalid = mem_out_valid && peel_active_reg;
  assign nb_self   = mem_self;

  always @(*) begin
    for (direction = 0; direction < MQ_DIRS; direction = direction + 1) begin
      nb_radius[direction*MQ_RADIUS_W+:MQ_RADIUS_W] = peel_mask_reg[1][direction] ? mem_near[direction*ENTRY_W+:MQ_RADIUS_W] : {MQ_RADIUS_W{1'b0}};
      nb_erased[direction] = peel_mask_reg[1][direction] && mem_near[direction*ENTRY_W+ERASED_BIT];
    end
  end

  // Lists
  mq_growth_lists #(
      .D_MAX(D_MAX)
  ) lists (
      .clk(clk),
      .rst_n(rst_n),
      .peel_active(peel_active_reg),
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
      .sl_rvalid(sl_rvalid),
      .sl_rdata(sl_rdata),
      .touched_clear(touched_clear),
      .touched_valid(touched_valid),
      .touched_addr(touched_addr),
      .touched_count(touched_count),
      .touched_overflow(touched_overflow),
      .touched_rd_valid(touched_rd_valid),
      .touched_rd_index(touched_rd_index),
      .touched_rd_out_valid(touched_rd_out_valid),
      .touched_rd_data(touched_rd_data)
  );

  // List writes
  wire result_use = result_any && ((state_reg == S_STATUS) || (state_reg == S_REWAKE));
  wire join_append = join_take && !scan_mode_reg;
  wire frontier_room = (frontier_tail_reg < dormant_low_reg);
  wire dormant_room = (dormant_write_reg > frontier_end_reg);

  always @(*) begin
    list_wr_valid = 1'b0;
    list_wr_index = frontier_tail_reg[LIST_INDEX_W-1:0];
    list_wr_data = {result_addr, result_root};
    touched_valid = 1'b0;
    touched_addr = pending_addr;
    result_pop = 2'b00;

    if (state_reg == S_LOAD) begin
      touched_valid = load_touch;
      list_wr_valid = load_defect && frontier_room && !scan_mode_reg;
      list_wr_data  = {pending_addr, pending_addr};
    end else if (result_use) begin
      result_pop[result_bank] = 1'b1;
      if (state_reg == S_STATUS) begin
        if (result_grow) begin
          list_wr_valid = !overflow_reg;
          list_wr_index = grow_write_reg[LIST_INDEX_W-1:0];
        end else begin
          list_wr_valid = !overflow_reg && dormant_room;
          list_wr_index = dormant_write_reg[LIST_INDEX_W-1:0] - 1'b1;
        end
      end else begin
        if (result_grow) begin
          list_wr_valid = !overflow_reg && frontier_room;
          list_wr_index = frontier_tail_reg[LIST_INDEX_W-1:0];
        end else begin
          list_wr_valid = !overflow_reg;
          list_wr_index = keep_write_reg[LIST_INDEX_W-1:0] - 1'b1;
        end
      end
    end else if (join_take) begin
      list_wr_valid = join_append && frontier_room;
      list_wr_data  = {jn_addr, jn_addr};
    end
    if (join_take && (state_reg != S_LOAD)) begin
      touched_valid = 1'b1;
      touched_addr  = jn_addr;
    end
    if (result_take || result_drop || (state_reg == S_FLUSH)) begin
      result_pop[result_bank] = result_any;
    end
  end

  wire unused_result_ready = |result_ready;

  // Loads into the union-find unit
  always @(posedge clk) begin
    if (!rst_n) begin
      ld_valid <= 1'b0;
    end else begin
      ld_valid <= (state_reg == S_LOAD) && load_defect;
    end
  end

  always @(posedge clk) begin
    ld_addr <= pending_addr;
  end

  // Clear writes zero to the union-find word of each touched detector
  always @(posedge clk) begin
    if (!rst_n) begin
      ra_valid <= 1'b0;
    end else begin
      ra_valid <= clear_write;
    end
  end

  always @(posedge clk) begin
    ra_write <= 1'b1;
    ra_addr  <= p1_addr_reg;
    ra_wdata <= {MQ_UF_W{1'b0}};
  end

  // Tracker
  reg job_begin;
  reg job_finish;
  reg pass_begin;
  reg pass_finish;
  wire [MQ_VADDR_W:0] growing_count;
  wire watchdog_expired;

  mq_cluster_tracker #(
      .D_MAX(D_MAX)
  ) tracker (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_watchdog(cfg_watchdog),
      .job_start(job_begin),
      .job_end(job_finish),
      .defect_load(ld_valid),
      .cd_valid(cd_valid),
      .cd_delta(cd_delta),
      .share_valid(lane_share_valid),
      .share_value(lane_share_value),
      .pass_start(pass_begin),
      .pass_end(pass_finish),
      .uf_idle(uf_idle),
      .next_step(tracker_next_step),
      .growing_count(growing_count),
      .verdict_valid(tracker_verdict_valid),
      .verdict_stop(tracker_verdict_stop),
      .verdict_error(tracker_verdict_error),
      .watchdog_expired(watchdog_expired)
  );

  wire unused_tracker = |growing_count || watchdog_expired;

  // Phase and part sequencing
  wire drained = issue_idle && stream_idle && finds_idle && uf_idle && !jn_valid && !cd_valid;
  wire [TOUCHED_INDEX_W:0] touched_end = touched_count;
  wire unused_touched_end = touched_end[TOUCHED_INDEX_W];
  reg drain_seen_reg;

  always @(*) begin
    job_begin  = load_start;
    job_finish = clear_start;
  end

  task start_scan_stream;
    begin
      stream_start_source = touched_overflow ? SOURCE_SWEEP : SOURCE_TOUCHED;
      stream_start_index  = {(LIST_INDEX_W + 1) {1'b0}};
      stream_start_stop   = touched_end[LIST_INDEX_W:0];
    end
  endtask

  reg [STATE_W-1:0] state_next;
  reg [STATE_W-1:0] flush_target_reg;

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      S_IDLE: begin
        if (init_start) state_next = S_INIT;
        else if (load_start) state_next = S_LOAD;
        else if (grow_start) state_next = scan_mode_reg ? S_SCAN_GROW : S_STATUS;
        else if (clear_start) state_next = S_CLEAR;
      end
      S_INIT: if (init_last) state_next = S_IDLE;
      S_LOAD: if (load_finished) state_next = S_IDLE;
      S_STATUS: begin
        if (overflow_reg) state_next = S_FLUSH;
        else if (stream_idle && finds_idle) state_next = S_GROW;
      end
      S_GROW: if (stream_idle && issue_idle) state_next = S_DRAIN;
      S_DRAIN:
      if (drained && drain_seen_reg)
        state_next = (overflow_reg || scan_mode_reg) ? S_SCAN_SETTLE : (wake_seen_reg ? S_REWAKE : S_SETTLE);
      S_REWAKE: begin
        if (overflow_reg) state_next = S_FLUSH;
        else if (stream_idle && finds_idle) state_next = S_SETTLE;
      end
      S_SETTLE: if (stream_idle && issue_idle) state_next = S_PASS_END;
      S_FLUSH: if (stream_idle && finds_idle && issue_idle) state_next = flush_target_reg;
      S_SCAN_GROW: if (stream_idle && finds_idle && issue_idle) state_next = S_SCAN_REPORT;
      S_SCAN_REPORT: if (stream_idle && issue_idle) state_next = S_SCAN_DRAIN;
      S_SCAN_DRAIN: if (drained && drain_seen_reg) state_next = S_SCAN_SETTLE;
      S_SCAN_SETTLE: if (stream_idle && issue_idle) state_next = S_PASS_END;
      S_PASS_END: state_next = S_VERDICT;
      S_VERDICT: begin
        if (tracker_verdict_valid) begin
          if (tracker_verdict_stop || abandon_reg) state_next = S_IDLE;
          else state_next = scan_mode_reg ? S_SCAN_GROW : S_STATUS;
        end
      end
      S_CLEAR: if (stream_idle && !p1_valid_reg && !p2_valid_reg) state_next = S_IDLE;
      default: state_next = S_IDLE;
    endcase
  end

  // Part entry actions
  reg entering;
  always @(*) begin
    entering = (state_next != state_reg);
    stream_start = 1'b0;
    stream_start_source = SOURCE_LIST_UP;
    stream_start_index = {(LIST_INDEX_W + 1) {1'b0}};
    stream_start_stop = frontier_end_reg;
    pass_begin = 1'b0;
    pass_finish = (state_reg == S_PASS_END);
    if (entering) begin
      case (state_next)
        S_STATUS: begin
          stream_start = 1'b1;
          pass_begin   = 1'b1;
        end
        S_GROW: begin
          stream_start = 1'b1;
          stream_start_stop = grow_write_reg;
        end
        S_REWAKE: begin
          stream_start = 1'b1;
          stream_start_source = SOURCE_LIST_DOWN;
          stream_start_index = LIST_END;
          stream_start_stop = dormant_low_reg;
        end
        S_SETTLE: begin
          stream_start = 1'b1;
          stream_start_index = frontier_end_reg;
          stream_start_stop = frontier_tail_reg;
        end
        S_SCAN_GROW: begin
          stream_start = 1'b1;
          pass_begin   = 1'b1;
          start_scan_stream;
        end
        S_SCAN_REPORT, S_SCAN_SETTLE: begin
          stream_start = 1'b1;
          start_scan_stream;
        end
        S_CLEAR: begin
          stream_start = 1'b1;
          start_scan_stream;
        end
        default: stream_start = 1'b0;
      endcase
      if ((state_next == S_SCAN_SETTLE) && (state_reg == S_FLUSH)) pass_begin = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= S_IDLE;
      peel_active_reg <= 1'b0;
      scan_mode_reg <= 1'b0;
      overflow_reg <= 1'b0;
      wake_seen_reg <= 1'b0;
      abandon_reg <= 1'b0;
      step_reg <= {MQ_RADIUS_W{1'b0}};
      frontier_end_reg <= {(LIST_INDEX_W + 1) {1'b0}};
      frontier_tail_reg <= {(LIST_INDEX_W + 1) {1'b0}};
      dormant_low_reg <= LIST_END;
      grow_write_reg <= {(LIST_INDEX_W + 1) {1'b0}};
      dormant_write_reg <= LIST_END;
      keep_write_reg <= LIST_END;
      flush_target_reg <= S_SCAN_GROW;
      drain_seen_reg <= 1'b0;
      init_done <= 1'b0;
      load_done <= 1'b0;
      grow_done <= 1'b0;
      grow_error <= 1'b0;
      clear_done <= 1'b0;
      fallback <= 1'b0;
      touched_clear <= 1'b0;
    end else begin
      state_reg <= state_next;
      init_done <= (state_reg == S_INIT) && init_last;
      load_done <= load_finished;
      clear_done <= (state_reg == S_CLEAR) && (state_next == S_IDLE);
      grow_done <= 1'b0;
      grow_error <= 1'b0;
      fallback <= 1'b0;
      touched_clear <= 1'b0;
      drain_seen_reg <= drained;

      if (peel_start) peel_active_reg <= 1'b1;
      if (peel_done) peel_active_reg <= 1'b0;
      if (grow_abandon) abandon_reg <= 1'b1;
      if (cd_valid && cd_wake) wake_seen_reg <= 1'b1;

      // a job starts clean
      if (load_start) begin
        frontier_end_reg <= {(LIST_INDEX_W + 1) {1'b0}};
        frontier_tail_reg <= {(LIST_INDEX_W + 1) {1'b0}};
        dormant_low_reg <= LIST_END;
        scan_mode_reg <= 1'b0;
        overflow_reg <= 1'b0;
        abandon_reg <= grow_abandon;
        step_reg <= {MQ_RADIUS_W{1'b0}};
        touched_clear <= 1'b1;
      end

      // loaded defects go on the frontier
      if ((state_reg == S_LOAD) && load_defect && !scan_mode_reg) begin
        if (frontier_room) begin
          frontier_tail_reg <= frontier_tail_reg + 1'b1;
          frontier_end_reg  <= frontier_tail_reg + 1'b1;
        end else begin
          scan_mode_reg <= 1'b1;
          fallback <= 1'b1;
        end
      end

      // status compaction
      if ((state_reg == S_STATUS) && result_use && !overflow_reg) begin
        if (result_grow) begin
          grow_write_reg <= grow_write_reg + 1'b1;
        end else if (dormant_room) begin
          dormant_write_reg <= dormant_write_reg - 1'b1;
        end else begin
          overflow_reg <= 1'b1;
        end
      end

      // woken entries go back on the frontier and the rest stay at the top
      if ((state_reg == S_REWAKE) && result_use && !overflow_reg) begin
        if (result_grow) begin
          if (frontier_room) frontier_tail_reg <= frontier_tail_reg + 1'b1;
          else overflow_reg <= 1'b1;
        end else begin
          keep_write_reg <= keep_write_reg - 1'b1;
        end
      end

      // joins append to the frontier
      if (join_append && (state_reg != S_LOAD)) begin
        if (frontier_room) frontier_tail_reg <= frontier_tail_reg + 1'b1;
        else overflow_reg <= 1'b1;
      end

      if (touched_valid && (touched_count == 768) && !touched_overflow) fallback <= 1'b1;

      if (entering) begin
        case (state_next)
          S_STATUS: begin
            grow_write_reg <= {(LIST_INDEX_W + 1) {1'b0}};
            dormant_write_reg <= dormant_low_reg;
            wake_seen_reg <= 1'b0;
            drain_seen_reg <= 1'b0;
          end
          S_GROW: begin
            frontier_end_reg  <= grow_write_reg;
            frontier_tail_reg <= grow_write_reg;
            dormant_low_reg   <= dormant_write_reg;
          end
          S_DRAIN, S_SCAN_DRAIN: drain_seen_reg <= 1'b0;
          S_REWAKE: keep_write_reg <= LIST_END;
          S_SETTLE: begin
            if (state_reg == S_REWAKE) dormant_low_reg <= keep_write_reg;
          end
          S_PASS_END: frontier_end_reg <= frontier_tail_reg;
          S_SCAN_GROW: wake_seen_reg <= 1'b0;
          S_FLUSH: begin
            flush_target_reg <= (state_reg == S_STATUS) ? S_SCAN_GROW : S_SCAN_SETTLE;
            scan_mode_reg <= 1'b1;
            fallback <= !scan_mode_reg;
          end
          S_SCAN_SETTLE: begin
            if (!scan_mode_reg) fallback <= 1'b1;
            scan_mode_reg <= 1'b1;
          end
          default: ;
        endcase
      end

      if ((state_reg == S_VERDICT) && tracker_verdict_valid) begin
        step_reg <= tracker_next_step;
        if (tracker_verdict_stop || abandon_reg) begin
          grow_done   <= 1'b1;
          grow_error  <= tracker_verdict_error;
          abandon_reg <= 1'b0;
        end
      end
    end
  end

endmodule
