// Growth engine. Load writes the window into the radius memory and seeds the
// union-find unit with the defects, and grow runs passes of status, grow, drain
// and settle parts with two lanes that visit one frontier detector per cycle
// between them. Clear restores every word the job touched. After a list
// overflow the job finishes on a slow path that scans the touched list or the
// whole window.
module mq_growth (
    clk,
    rst_n,
    cfg_two_patches,
    job_measured,
    job_merge_layer,
    job_split_layer,
    cfg_distance,
    cfg_watchdog,
    job_type,
    job_layers,
    job_top_open,
    job_bottom_open,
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
    weight_gap,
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
    sl_rd_valid,
    sl_rd_index,
    sl_rvalid,
    sl_rdata,
    dl_valid,
    dl_index,
    dl_rvalid,
    dl_addr,
    dl_count,
    dl_overflow,
    rc_valid,
    rc_addr,
    rc_idle
);

  parameter D_MAX = 17;
  parameter LSX = 0;
  parameter RECHECK_DEPTH = 2;
  // 0 only in the growth testbench, which has no peeler to retire clusters
  parameter PEEL_RETIRES = 1;
  `include "mq_defs.vh"

  localparam LANES = 2;
  localparam BANKS = 2;
  localparam ENTRY_W = 7;
  localparam WORD_W = MQ_SLOTS * ENTRY_W;
  localparam TAG_W = 10;
  localparam LIST_INDEX_W = 9;
  localparam LIST_W = 2 * MQ_VADDR_W;
  localparam TOUCH_INDEX_W = 10;

  // engine states of mq_growth_sequence, also used by mq_growth_frontier
  localparam STATE_W = 5;
  localparam [STATE_W-1:0] S_INIT = 5'd1;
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

  input wire clk;
  input wire rst_n;
  input wire cfg_two_patches;
  input wire job_measured;
  input wire [MQ_MLAYER_W-1:0] job_merge_layer;
  input wire [MQ_MLAYER_W-1:0] job_split_layer;
  input wire [MQ_D_W-1:0] cfg_distance;
  input wire [MQ_CYCLE_W-1:0] cfg_watchdog;

  input wire job_type;
  input wire [MQ_LAYER_W-1:0] job_layers;
  input wire job_top_open;
  input wire job_bottom_open;
  input wire job_first;
  input wire job_final;

  input wire init_start;
  output wire init_done;
  input wire load_start;
  output wire load_done;
  input wire grow_start;
  input wire grow_abandon;
  output wire grow_done;
  output wire grow_error;
  input wire peel_start;
  input wire peel_done;
  input wire clear_start;
  output wire clear_done;
  output wire fallback;

  output wire hrd_valid;
  output wire hrd_type;
  output wire [MQ_HLAYER_W-1:0] hrd_layer;
  input wire hrd_rvalid;
  input wire [MQ_VPL-1:0] hrd_events;
  input wire [MQ_VPL-1:0] hrd_erasures;

  output wire wrd_valid;
  output wire wrd_type;
  output wire [MQ_ROW_W-1:0] wrd_row;
  output wire [MQ_SLOT_W-1:0] wrd_slot;
  output wire [1:0] wrd_class;
  output wire [1:0] wrd_class_up;
  input wire wrd_rvalid;
  input wire [MQ_DIRS*MQ_WEIGHT_W-1:0] wrd_weights;

  output wire ld_valid;
  output wire [MQ_VADDR_W-1:0] ld_addr;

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

  output wire ra_valid;
  output wire ra_write;
  output wire [MQ_VADDR_W-1:0] ra_addr;
  output wire [MQ_UF_W-1:0] ra_wdata;

  input wire weight_gap;
  input wire nb_valid;
  input wire [MQ_VADDR_W-1:0] nb_addr;
  output wire nb_rvalid;
  output wire [ENTRY_W-1:0] nb_self;
  output wire [MQ_DIRS*MQ_RADIUS_W-1:0] nb_radius;
  output wire [MQ_DIRS-1:0] nb_erased;

  input wire sl_valid;
  input wire sl_write;
  input wire [LIST_INDEX_W-1:0] sl_index;
  input wire [LIST_W-1:0] sl_wdata;
  input wire sl_rd_valid;
  input wire [LIST_INDEX_W-1:0] sl_rd_index;
  output wire sl_rvalid;
  output wire [LIST_W-1:0] sl_rdata;

  input wire dl_valid;
  input wire [TOUCH_INDEX_W-1:0] dl_index;
  output wire dl_rvalid;
  output wire [MQ_VADDR_W-1:0] dl_addr;
  output wire [TOUCH_INDEX_W:0] dl_count;
  output wire dl_overflow;

  input wire rc_valid;
  input wire [MQ_VADDR_W-1:0] rc_addr;
  output wire rc_idle;

  // Live geometry of the job. In two-patch mode M has d + 1 rows of d slots
  // and O has 2d + 2 rows of (d - 1) / 2 slots.
  wire measured = (LSX != 0) && job_measured;
  wire other = (LSX != 0) && cfg_two_patches && !job_measured;
  wire [MQ_SLOT_W-1:0] last_slot = measured ? cfg_distance[MQ_SLOT_W-1:0] - 1'b1 : cfg_distance[MQ_SLOT_W:1] - 1'b1;
  wire [MQ_ROW_W-1:0] last_row = other ? {cfg_distance[MQ_ROW_W-2:0], 1'b1} : cfg_distance[MQ_ROW_W-1:0];
  wire [MQ_LAYER_W-1:0] top_layer = job_layers - 1'b1;

  // Engine state
  wire [STATE_W-1:0] state;
  wire [STATE_W-1:0] state_next;
  wire pass_begin;
  wire pass_finish;
  wire scan_mode;
  wire peel_active;
  wire peeled;
  wire [MQ_RADIUS_W-1:0] step;

  // Sub-unit wiring
  wire stream_valid;
  wire stream_pop;
  wire [MQ_VADDR_W-1:0] stream_addr;
  wire [MQ_VADDR_W-1:0] stream_root;
  wire stream_idle;
  wire settle_caught_up;
  wire overflow;
  wire frontier_room;
  wire touched_full;

  wire find_take;
  wire [BANKS-1:0] result_pop;
  wire result_any;
  wire result_bank;
  wire [MQ_VADDR_W-1:0] result_addr;
  wire [MQ_VADDR_W-1:0] result_root;
  wire result_grow;
  wire result_take;
  wire result_drop;
  wire finds_idle;

  wire visit_rd_valid;
  wire [MQ_LAYER_W-1:0] visit_rd_layer_quotient;
  wire [1:0] visit_rd_layer_remainder;
  wire [MQ_ROW_W-1:0] visit_rd_row_quotient;
  wire [1:0] visit_rd_row_remainder;
  wire visit_rd_row_odd;
  wire [MQ_SLOT_W-1:0] visit_rd_slot;
  wire [MQ_DIRS-1:0] visit_rd_exists;
  wire [ENTRY_W-1:0] mem_self;
  wire [MQ_DIRS*ENTRY_W-1:0] mem_near;
  wire mem_wr_valid;
  wire [MQ_LAYER_W-1:0] mem_wr_layer_quotient;
  wire [1:0] mem_wr_layer_remainder;
  wire [MQ_ROW_W-1:0] mem_wr_row_quotient;
  wire [1:0] mem_wr_row_remainder;
  wire [MQ_SLOTS-1:0] mem_wr_mask;
  wire [WORD_W-1:0] mem_wr_data;
  wire [MQ_LAYER_W-1:0] peel_layer_quotient;
  wire [1:0] peel_layer_remainder;
  wire [MQ_ROW_W-1:0] peel_row_quotient;
  wire [1:0] peel_row_remainder;
  wire peel_row_odd;
  wire [MQ_SLOT_W-1:0] peel_slot;
  wire [MQ_DIRS-1:0] peel_exists;
  wire [MQ_DIRS-1:0] peel_boundary;
  wire [MQ_DIRS-1:0] peel_far_erased;
  wire lane_wr_valid;
  wire [MQ_LAYER_W-1:0] lane_wr_layer_quotient;
  wire [1:0] lane_wr_layer_remainder;
  wire [MQ_ROW_W-1:0] lane_wr_row_quotient;
  wire [1:0] lane_wr_row_remainder;
  wire [MQ_SLOTS-1:0] lane_wr_mask;
  wire [WORD_W-1:0] lane_wr_data;
  wire clear_valid;
  wire [MQ_LAYER_W-1:0] clear_layer_quotient;
  wire [1:0] clear_layer_remainder;
  wire [MQ_ROW_W-1:0] clear_row_quotient;
  wire [1:0] clear_row_remainder;
  wire [LANES-1:0] lane_share_valid;
  wire [LANES*MQ_RADIUS_W-1:0] lane_share_value;
  wire issue_busy;
  wire issue_idle;
  wire issue_retire;
  wire mark_taken;
  wire join_touch_valid;
  wire [MQ_VADDR_W-1:0] join_touch_addr;

  wire init_last;
  wire load_finished;
  wire load_defect;
  wire load_touch;
  wire [MQ_VADDR_W-1:0] pending_addr;
  wire fill_valid;
  wire [MQ_LAYER_W-1:0] fill_layer_quotient;
  wire [1:0] fill_layer_remainder;
  wire [MQ_ROW_W-1:0] fill_row_quotient;
  wire [1:0] fill_row_remainder;
  wire [MQ_SLOTS-1:0] fill_mask;
  wire [WORD_W-1:0] fill_data;

  wire tracker_verdict_valid;
  wire tracker_verdict_stop;
  wire tracker_verdict_error;
  wire [MQ_RADIUS_W-1:0] tracker_next_step;

  wire join_take = jn_valid && jn_ready;

  // Status and rewake finds take the probed entries, scan finds the raw stream
  wire find_from_stream = (state == S_SCAN_GROW);
  wire probe_valid;
  wire [MQ_VADDR_W-1:0] probe_addr;
  wire [MQ_VADDR_W-1:0] probe_root;
  wire probes_idle;
  wire rc_full;

  // Lists and entry stream
  mq_growth_frontier #(
      .D_MAX(D_MAX),
      .LSX  (LSX)
  ) frontier (
      .clk(clk),
      .rst_n(rst_n),
      .measured(job_measured),
      .last_slot(last_slot),
      .last_row(last_row),
      .top_layer(top_layer),
      .state(state),
      .state_next(state_next),
      .pass_finish(pass_finish),
      .mark_taken(mark_taken),
      .load_start(load_start),
      .peel_active(peel_active),
      .scan_mode(scan_mode),
      .load_defect(load_defect),
      .load_touch(load_touch),
      .pending_addr(pending_addr),
      .result_any(result_any),
      .result_bank(result_bank),
      .result_addr(result_addr),
      .result_root(result_root),
      .result_grow(result_grow),
      .result_take(result_take),
      .result_drop(result_drop),
      .result_pop(result_pop),
      .join_take(join_take),
      .jn_addr(jn_addr),
      .join_touch_valid(join_touch_valid),
      .join_touch_addr(join_touch_addr),
      .sl_valid(sl_valid),
      .sl_write(sl_write),
      .sl_index(sl_index),
      .sl_wdata(sl_wdata),
      .sl_rd_valid(sl_rd_valid),
      .sl_rd_index(sl_rd_index),
      .sl_rvalid(sl_rvalid),
      .sl_rdata(sl_rdata),
      .m_valid(stream_valid),
      .m_ready(stream_pop),
      .m_addr(stream_addr),
      .m_root(stream_root),
      .stream_idle(stream_idle),
      .settle_caught_up(settle_caught_up),
      .overflow(overflow),
      .frontier_room(frontier_room),
      .touched_full(touched_full),
      .short_clear(peeled),
      .dl_valid(dl_valid),
      .dl_index(dl_index),
      .dl_rvalid(dl_rvalid),
      .dl_addr(dl_addr),
      .dl_count(dl_count),
      .dl_overflow(dl_overflow)
  );

  // Status finds
  mq_growth_status #(
      .D_MAX(D_MAX),
      .LSX  (LSX)
  ) status (
      .clk(clk),
      .rst_n(rst_n),
      .find_enable((state == S_STATUS) || (state == S_REWAKE) || (state == S_SCAN_GROW)),
      .stream_valid(find_from_stream ? stream_valid : probe_valid),
      .stream_addr(find_from_stream ? stream_addr : probe_addr),
      .stream_root(find_from_stream ? stream_root : probe_root),
      .find_take(find_take),
      .sf_valid(sf_valid),
      .sf_ready(sf_ready),
      .sf_addr(sf_addr),
      .sf_tag(sf_tag),
      .sfr_valid(sfr_valid),
      .sfr_tag(sfr_tag),
      .sfr_root(sfr_root),
      .sfr_grow(sfr_grow),
      .result_pop(result_pop),
      .result_any(result_any),
      .result_bank(result_bank),
      .result_addr(result_addr),
      .result_root(result_root),
      .result_grow(result_grow),
      .idle(finds_idle)
  );

  // Visit issue and lanes
  mq_growth_issue #(
      .D_MAX(D_MAX),
      .LSX(LSX),
      .RECHECK_DEPTH(RECHECK_DEPTH)
  ) issue (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_distance(cfg_distance),
      .job_type(job_type),
      .job_measured(job_measured),
      .job_merge_layer(job_merge_layer),
      .job_split_layer(job_split_layer),
      .job_layers(job_layers),
      .job_top_open(job_top_open),
      .job_bottom_open(job_bottom_open),
      .job_first(job_first),
      .job_final(job_final),
      .step(step),
      .part_grow(state == S_GROW),
      .part_settle((state == S_SETTLE) || (state == S_SCAN_SETTLE) || ((state == S_DRAIN) && !scan_mode)),
      .part_report(state == S_SCAN_REPORT),
      .part_clear(state == S_CLEAR),
      .part_scan_grow(state == S_SCAN_GROW),
      .part_flush(state == S_FLUSH),
      .part_probe((state == S_STATUS) || (state == S_REWAKE)),
      .peel_active(peel_active),
      .weight_gap(weight_gap),
      .nb_addr(nb_addr),
      .peel_layer_quotient(peel_layer_quotient),
      .peel_layer_remainder(peel_layer_remainder),
      .peel_row_quotient(peel_row_quotient),
      .peel_row_remainder(peel_row_remainder),
      .peel_row_odd(peel_row_odd),
      .peel_slot(peel_slot),
      .peel_exists(peel_exists),
      .peel_boundary(peel_boundary),
      .peel_far_erased(peel_far_erased),
      .stream_valid(stream_valid),
      .stream_addr(stream_addr),
      .stream_root(stream_root),
      .stream_pop(stream_pop),
      .probe_valid(probe_valid),
      .probe_addr(probe_addr),
      .probe_root(probe_root),
      .find_take(find_take),
      .result_any(result_any),
      .result_grow(result_grow),
      .result_addr(result_addr),
      .result_take(result_take),
      .result_drop(result_drop),
      .jn_valid(jn_valid),
      .jn_ready(jn_ready),
      .jn_addr(jn_addr),
      .join_touch_valid(join_touch_valid),
      .join_touch_addr(join_touch_addr),
      .wrd_valid(wrd_valid),
      .wrd_type(wrd_type),
      .wrd_row(wrd_row),
      .wrd_slot(wrd_slot),
      .wrd_class(wrd_class),
      .wrd_class_up(wrd_class_up),
      .wrd_rvalid(wrd_rvalid),
      .wrd_weights(wrd_weights),
      .rd_valid(visit_rd_valid),
      .rd_layer_quotient(visit_rd_layer_quotient),
      .rd_layer_remainder(visit_rd_layer_remainder),
      .rd_row_quotient(visit_rd_row_quotient),
      .rd_row_remainder(visit_rd_row_remainder),
      .rd_row_odd(visit_rd_row_odd),
      .rd_slot(visit_rd_slot),
      .rd_exists(visit_rd_exists),
      .mem_self(mem_self),
      .mem_near(mem_near),
      .lane_wr_valid(lane_wr_valid),
      .lane_wr_layer_quotient(lane_wr_layer_quotient),
      .lane_wr_layer_remainder(lane_wr_layer_remainder),
      .lane_wr_row_quotient(lane_wr_row_quotient),
      .lane_wr_row_remainder(lane_wr_row_remainder),
      .lane_wr_mask(lane_wr_mask),
      .lane_wr_data(lane_wr_data),
      .clear_valid(clear_valid),
      .clear_layer_quotient(clear_layer_quotient),
      .clear_layer_remainder(clear_layer_remainder),
      .clear_row_quotient(clear_row_quotient),
      .clear_row_remainder(clear_row_remainder),
      .ra_valid(ra_valid),
      .ra_write(ra_write),
      .ra_addr(ra_addr),
      .ra_wdata(ra_wdata),
      .share_valid(lane_share_valid),
      .share_value(lane_share_value),
      .un_valid(un_valid),
      .un_ready(un_ready),
      .un_a(un_a),
      .un_b(un_b),
      .un_boundary(un_boundary),
      .busy(issue_busy),
      .idle(issue_idle),
      .mark_taken(mark_taken),
      .probes_idle(probes_idle),
      .retire(issue_retire)
  );

  // Init and load
  mq_growth_load #(
      .D_MAX(D_MAX),
      .LSX  (LSX)
  ) load (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_two_patches(cfg_two_patches),
      .job_measured(job_measured),
      .last_slot(last_slot),
      .last_row(last_row),
      .top_layer(top_layer),
      .job_type(job_type),
      .init_start(init_start),
      .init_active(state == S_INIT),
      .init_last(init_last),
      .load_start(load_start),
      .load_active(state == S_LOAD),
      .load_finished(load_finished),
      .load_defect(load_defect),
      .load_touch(load_touch),
      .pending_addr(pending_addr),
      .hrd_valid(hrd_valid),
      .hrd_type(hrd_type),
      .hrd_layer(hrd_layer),
      .hrd_rvalid(hrd_rvalid),
      .hrd_events(hrd_events),
      .hrd_erasures(hrd_erasures),
      .ld_valid(ld_valid),
      .ld_addr(ld_addr),
      .fill_valid(fill_valid),
      .fill_layer_quotient(fill_layer_quotient),
      .fill_layer_remainder(fill_layer_remainder),
      .fill_row_quotient(fill_row_quotient),
      .fill_row_remainder(fill_row_remainder),
      .fill_mask(fill_mask),
      .fill_data(fill_data)
  );

  // Radius memory
  mq_growth_radius #(
      .D_MAX(D_MAX),
      .LSX  (LSX)
  ) radius (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_two_patches(cfg_two_patches),
      .job_measured(job_measured),
      .peel_active(peel_active),
      .peel_layer_quotient(peel_layer_quotient),
      .peel_layer_remainder(peel_layer_remainder),
      .peel_row_quotient(peel_row_quotient),
      .peel_row_remainder(peel_row_remainder),
      .peel_row_odd(peel_row_odd),
      .peel_slot(peel_slot),
      .peel_exists(peel_exists),
      .peel_boundary(peel_boundary),
      .peel_far_erased(peel_far_erased),
      .fill_select((state == S_INIT) || (state == S_LOAD)),
      .fill_valid(fill_valid),
      .fill_layer_quotient(fill_layer_quotient),
      .fill_layer_remainder(fill_layer_remainder),
      .fill_row_quotient(fill_row_quotient),
      .fill_row_remainder(fill_row_remainder),
      .fill_mask(fill_mask),
      .fill_data(fill_data),
      .clear_select(state == S_CLEAR),
      .clear_valid(clear_valid),
      .clear_layer_quotient(clear_layer_quotient),
      .clear_layer_remainder(clear_layer_remainder),
      .clear_row_quotient(clear_row_quotient),
      .clear_row_remainder(clear_row_remainder),
      .lane_wr_valid(lane_wr_valid),
      .lane_wr_layer_quotient(lane_wr_layer_quotient),
      .lane_wr_layer_remainder(lane_wr_layer_remainder),
      .lane_wr_row_quotient(lane_wr_row_quotient),
      .lane_wr_row_remainder(lane_wr_row_remainder),
      .lane_wr_mask(lane_wr_mask),
      .lane_wr_data(lane_wr_data),
      .visit_rd_valid(visit_rd_valid),
      .visit_rd_layer_quotient(visit_rd_layer_quotient),
      .visit_rd_layer_remainder(visit_rd_layer_remainder),
      .visit_rd_row_quotient(visit_rd_row_quotient),
      .visit_rd_row_remainder(visit_rd_row_remainder),
      .visit_rd_row_odd(visit_rd_row_odd),
      .visit_rd_slot(visit_rd_slot),
      .visit_rd_exists(visit_rd_exists),
      .mem_self(mem_self),
      .mem_near(mem_near),
      .mem_wr_valid(mem_wr_valid),
      .mem_wr_layer_quotient(mem_wr_layer_quotient),
      .mem_wr_layer_remainder(mem_wr_layer_remainder),
      .mem_wr_row_quotient(mem_wr_row_quotient),
      .mem_wr_row_remainder(mem_wr_row_remainder),
      .mem_wr_mask(mem_wr_mask),
      .mem_wr_data(mem_wr_data),
      .nb_valid(nb_valid),
      .nb_rvalid(nb_rvalid),
      .nb_self(nb_self),
      .nb_radius(nb_radius),
      .nb_erased(nb_erased),
      .rc_valid(rc_valid),
      .rc_addr(rc_addr),
      .rc_idle(rc_idle),
      .rc_full(rc_full)
  );

  // Tracker
  wire [MQ_VADDR_W:0] growing_count;
  wire watchdog_expired;

  mq_cluster_tracker #(
      .D_MAX(D_MAX),
      .LSX  (LSX)
  ) tracker (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_watchdog(cfg_watchdog),
      .job_start(load_start),
      .job_end(clear_start),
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
  wire unused_clear_queue = rc_full;
  // the write port is only watched by the bound checkers
  wire unused_radius_write = |{
    mem_wr_valid,
    mem_wr_layer_quotient,
    mem_wr_layer_remainder,
    mem_wr_row_quotient,
    mem_wr_row_remainder,
    mem_wr_mask,
    mem_wr_data
  };

  // Parts of a pass
  wire drained = issue_idle && stream_idle && finds_idle && uf_idle && !jn_valid && !cd_valid;
  wire find_waiting = |(sf_valid & ~sf_ready);

  mq_growth_sequence #(
      .D_MAX(D_MAX),
      .LSX(LSX),
      .PEEL_RETIRES(PEEL_RETIRES)
  ) sequencer (
      .clk(clk),
      .rst_n(rst_n),
      .init_start(init_start),
      .init_done(init_done),
      .load_start(load_start),
      .load_done(load_done),
      .grow_start(grow_start),
      .grow_abandon(grow_abandon),
      .grow_done(grow_done),
      .grow_error(grow_error),
      .peel_start(peel_start),
      .peel_done(peel_done),
      .clear_start(clear_start),
      .clear_done(clear_done),
      .fallback(fallback),
      .init_last(init_last),
      .load_finished(load_finished),
      .load_defect(load_defect),
      .frontier_room(frontier_room),
      .touched_full(touched_full),
      .overflow(overflow),
      .drained(drained),
      .stream_idle(stream_idle),
      .settle_caught_up(settle_caught_up),
      .probes_idle(probes_idle),
      .finds_idle(finds_idle),
      .find_waiting(find_waiting),
      .issue_idle(issue_idle),
      .issue_busy(issue_busy),
      .issue_retire(issue_retire),
      .cd_valid(cd_valid),
      .cd_stop(cd_delta[1]),
      .cd_wake(cd_wake),
      .rc_idle(rc_idle),
      .verdict_valid(tracker_verdict_valid),
      .verdict_stop(tracker_verdict_stop),
      .verdict_error(tracker_verdict_error),
      .next_step(tracker_next_step),
      .state(state),
      .state_next(state_next),
      .pass_begin(pass_begin),
      .pass_finish(pass_finish),
      .scan_mode(scan_mode),
      .peel_active(peel_active),
      .peeled(peeled),
      .step(step)
  );

endmodule
