// Decoder top. The units are wired as in the block diagram of the design
// notes. The growth engine and the peeler use the weight table read port and
// the union-find raw access port in different phases, so we merge their
// requests here with a simple OR of the valids.
module mq_decoder #(
    parameter D_MAX = 17,
    parameter LSX   = 0
) (
    clk,
    rst_n,
    s_axis_tdata,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tlast,
    m_axis_tdata,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tlast,
    s_apb_psel,
    s_apb_penable,
    s_apb_pwrite,
    s_apb_paddr,
    s_apb_pwdata,
    s_apb_pstrb,
    s_apb_pprot,
    s_apb_prdata,
    s_apb_pready,
    s_apb_pslverr,
    irq
);

  `include "mq_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [63:0] s_axis_tdata;
  input wire s_axis_tvalid;
  output wire s_axis_tready;
  input wire s_axis_tlast;
  output wire [63:0] m_axis_tdata;
  output wire m_axis_tvalid;
  input wire m_axis_tready;
  output wire m_axis_tlast;
  input wire s_apb_psel;
  input wire s_apb_penable;
  input wire s_apb_pwrite;
  input wire [11:0] s_apb_paddr;
  input wire [31:0] s_apb_pwdata;
  input wire [3:0] s_apb_pstrb;
  input wire [2:0] s_apb_pprot;
  output wire [31:0] s_apb_prdata;
  output wire s_apb_pready;
  output wire s_apb_pslverr;
  output wire irq;

  // unit interface widths
  localparam LANES = 2;
  localparam BANKS = 2;
  localparam TAG_W = 10;
  localparam WT_ADDR_W = 15;
  localparam DEFECT_COUNT_W = $clog2(MQ_SLOTS + 1);
  localparam SL_INDEX_W = 9;
  localparam SL_DATA_W = 2 * MQ_VADDR_W;
  localparam NB_SELF_W = 7;
  localparam TOUCH_INDEX_W = 10;

  // Configuration
  wire [MQ_D_W-1:0] cfg_distance;
  wire [MQ_ROUND_W-1:0] cfg_rounds;
  wire cfg_basis;
  wire [MQ_D_W-1:0] cfg_backlog_limit;
  wire [MQ_CYCLE_W-1:0] cfg_watchdog;
  wire cfg_merge_xx;
  wire cfg_two_patches;
  wire soft_reset_req;
  wire soft_reset_write;
  wire soft_reset_done;
  wire apb_write_active;

  // ingress to history and window manager
  wire row_valid;
  wire row_ready;
  wire row_type;
  wire [MQ_ROW_W-1:0] row_index;
  wire [MQ_SLOTS-1:0] row_events;
  wire [MQ_SLOTS-1:0] row_erasures;
  wire row_last;
  wire row_final;
  wire hist_space;
  wire ing_first;
  wire ing_packet_end;
  wire record_stop = ing_packet_end || soft_reset_write;
  wire ing_round_done;
  wire ing_final_done;
  wire [1:0] ing_raw_parity;
  wire ing_abort;
  wire [7:0] ing_error_code;
  wire [MQ_ROUND_W-1:0] ing_error_round;
  wire ing_hold;
  wire ev_round;
  wire ev_defects;
  wire [DEFECT_COUNT_W-1:0] ev_defects_count;

  // two-patch mode: ingress headers, merge layers and the MERGED record
  localparam [MQ_MLAYER_W-1:0] LAYER_NOT_SEEN = MQ_LAYERS + 1;
  wire hd_valid;
  wire [3:0] hd_kind;
  wire [MQ_ROUND_W-1:0] hd_round;
  wire hd_bad_merge;
  wire hd_accept;
  wire ing_seam_valid;
  wire ing_seam_parity;
  wire mc_merged;
  wire [MQ_ROUND_W:0] line_x;
  wire [MQ_ROUND_W:0] line_z;
  wire [MQ_MLAYER_W-1:0] merge_layer_x;
  wire [MQ_MLAYER_W-1:0] merge_layer_z;
  wire [MQ_MLAYER_W-1:0] split_layer_x;
  wire [MQ_MLAYER_W-1:0] split_layer_z;
  wire job_measured;
  wire [MQ_MLAYER_W-1:0] job_merge_layer;
  wire [MQ_MLAYER_W-1:0] job_split_layer;
  wire mc_merged_due;
  wire mc_merged_taken;
  wire [MQ_ROUND_W-1:0] mc_merge_round;
  wire mc_raw;
  wire mc_corr;
  wire cf_corr;
  wire rq_patch;
  wire rq_corr;

  // history
  wire hrd_valid;
  wire hrd_type;
  wire [MQ_HLAYER_W-1:0] grow_hrd_layer;
  wire hrd_rvalid;
  wire [MQ_VPL-1:0] hrd_events;
  wire [MQ_VPL-1:0] hrd_erasures;
  wire htg_valid;
  wire htg_ready;
  wire htg_type;
  wire [MQ_LAYER_W-1:0] htg_layer;
  wire [MQ_ROW_W-1:0] htg_row;
  wire [MQ_SLOT_W-1:0] htg_slot;
  wire hcm_valid;
  wire hcm_type;
  wire [MQ_LAYER_W-1:0] hcm_layers;
  wire hist_flush;
  wire [MQ_HLAYER_W-1:0] hist_layers_x;
  wire [MQ_HLAYER_W-1:0] hist_layers_z;
  wire hist_full;

  // weight table
  wire wrd_valid;
  wire wrd_type;
  wire [MQ_ROW_W-1:0] wrd_row;
  wire [MQ_SLOT_W-1:0] wrd_slot;
  wire [1:0] wrd_class;
  wire [1:0] wrd_class_up;
  wire wrd_rvalid;
  wire [MQ_DIRS*MQ_WEIGHT_W-1:0] wrd_weights;
  wire grow_wrd_valid;
  wire grow_wrd_type;
  wire [MQ_ROW_W-1:0] grow_wrd_row;
  wire [MQ_SLOT_W-1:0] grow_wrd_slot;
  wire [1:0] grow_wrd_class;
  wire [1:0] grow_wrd_class_up;
  wire peel_wrd_valid;
  wire peel_wrd_type;
  wire [MQ_ROW_W-1:0] peel_wrd_row;
  wire [MQ_SLOT_W-1:0] peel_wrd_slot;
  wire [1:0] peel_wrd_class;
  wire [1:0] peel_wrd_class_up;
  wire wt_req_valid;
  wire wt_req_ready;
  wire wt_req_write;
  wire [WT_ADDR_W-1:0] wt_req_addr;
  wire [MQ_WEIGHT_W-1:0] wt_req_data;
  wire wt_rsp_valid;
  wire [MQ_WEIGHT_W-1:0] wt_rsp_data;
  wire wt_init_busy;
  wire wt_gap;

  // job control
  wire job_type;
  wire [MQ_LAYER_W-1:0] job_layers;
  wire job_top_open;
  wire job_bottom_open;
  wire job_first;
  wire job_final;
  wire [MQ_LAYER_W-1:0] job_commit_layers;
  wire load_start;
  wire load_done;
  wire grow_start;
  wire grow_done;
  wire grow_abandon;
  wire grow_error;
  wire peel_start;
  wire peel_done;
  wire clear_start;
  wire clear_done;
  wire init_start;
  wire init_done;
  wire uf_init_start;
  wire uf_init_done;

  // union-find
  wire ld_valid;
  wire [MQ_VADDR_W-1:0] ld_addr;

  // defect list and radius clear
  wire dl_valid;
  wire [TOUCH_INDEX_W-1:0] dl_index;
  wire dl_rvalid;
  wire [MQ_VADDR_W-1:0] dl_addr;
  wire [TOUCH_INDEX_W:0] dl_count;
  wire dl_overflow;
  wire rc_valid;
  wire [MQ_VADDR_W-1:0] rc_addr;
  wire rc_idle;

  wire [BANKS-1:0] sf_valid;
  wire [BANKS-1:0] sf_ready;
  wire [BANKS*MQ_VADDR_W-1:0] sf_addr;
  wire [BANKS*TAG_W-1:0] sf_tag;
  wire [BANKS-1:0] sfr_valid;
  wire [BANKS*TAG_W-1:0] sfr_tag;
  wire [BANKS*MQ_VADDR_W-1:0] sfr_root;
  wire [BANKS-1:0] sfr_grow;
  wire [LANES-1:0] un_valid;
  wire [LANES-1:0] un_ready;
  wire [LANES*MQ_VADDR_W-1:0] un_a;
  wire [LANES*MQ_VADDR_W-1:0] un_b;
  wire [LANES-1:0] un_boundary;
  wire jn_valid;
  wire jn_ready;
  wire [MQ_VADDR_W-1:0] jn_addr;
  wire cd_valid;
  wire [1:0] cd_delta;
  wire cd_wake;
  wire uf_idle;
  wire [BANKS-1:0] uf_ra_valid;
  wire [BANKS-1:0] uf_ra_write;
  wire [BANKS*MQ_VADDR_W-1:0] uf_ra_addr;
  wire [BANKS*MQ_UF_W-1:0] uf_ra_wdata;
  wire [BANKS-1:0] uf_ra_rvalid;
  wire [BANKS*MQ_UF_W-1:0] uf_ra_rdata;
  wire grow_ra_valid;
  wire grow_ra_write;
  wire [MQ_VADDR_W-1:0] grow_ra_addr;
  wire [MQ_UF_W-1:0] grow_ra_wdata;
  wire [BANKS-1:0] peel_ra_valid;
  wire [BANKS-1:0] peel_ra_write;
  wire [BANKS*MQ_VADDR_W-1:0] peel_ra_addr;
  wire [BANKS*MQ_UF_W-1:0] peel_ra_wdata;

  // peeler
  wire nb_valid;
  wire [MQ_VADDR_W-1:0] nb_addr;
  wire nb_rvalid;
  wire [NB_SELF_W-1:0] nb_self;
  wire [MQ_DIRS*MQ_RADIUS_W-1:0] nb_radius;
  wire [MQ_DIRS-1:0] nb_erased;
  wire sl_valid;
  wire sl_write;
  wire [SL_INDEX_W-1:0] sl_index;
  wire [SL_DATA_W-1:0] sl_wdata;
  wire sl_rd_valid;
  wire [SL_INDEX_W-1:0] sl_rd_index;
  wire sl_rvalid;
  wire [SL_DATA_W-1:0] sl_rdata;
  wire ce_valid;
  wire ce_ready;
  wire [MQ_LAYER_W-1:0] ce_layer;
  wire [MQ_ROW_W-1:0] ce_row;
  wire [MQ_SLOT_W-1:0] ce_slot;
  wire [MQ_DIR_W-1:0] ce_dir;

  // frame
  wire fl_valid;
  wire fl_ready;
  wire fl_type;
  wire [MQ_LAYER_W-1:0] fl_round;
  wire [MQ_QADDR_W-1:0] fl_qubit;
  wire [1:0] fl_cut;
  wire rq_valid;
  wire rq_ready;
  wire [3:0] rq_kind;
  wire rq_type;
  wire [MQ_ROUND_W-1:0] rq_round;
  wire [MQ_LAYER_W-1:0] rq_count;
  wire [7:0] rq_code;
  wire rq_raw_parity;
  wire [MQ_SEQ_W-1:0] rq_seq;
  wire fr_start;
  wire fr_drop;
  wire frame_read;
  wire [4:0] frame_group;
  wire [31:0] frame_data;
  wire fr_idle;

  // status and counter events
  wire st_busy;
  wire st_backlog_high;
  wire st_aborting;
  wire st_init_busy;
  wire ev_backlog;
  wire ev_window;
  wire ev_window_cycles;
  wire [31:0] ev_window_cycles_value;
  wire ev_error;
  wire ev_fallback;
  wire grow_fallback;
  wire peel_fallback;
  wire ev_abort;
  wire ev_logical_sent;
  wire ev_error_sent;

  // Shared read ports, used by one phase at a time
  assign ev_fallback  = grow_fallback || peel_fallback;
  assign wrd_valid    = grow_wrd_valid || peel_wrd_valid;
  assign wrd_type     = peel_wrd_valid ? peel_wrd_type : grow_wrd_type;
  assign wrd_row      = peel_wrd_valid ? peel_wrd_row : grow_wrd_row;
  assign wrd_slot     = peel_wrd_valid ? peel_wrd_slot : grow_wrd_slot;
  assign wrd_class    = peel_wrd_valid ? peel_wrd_class : grow_wrd_class;
  assign wrd_class_up = peel_wrd_valid ? peel_wrd_class_up : grow_wrd_class_up;

  // The peeler drives both raw ports, and the growth engine's clear goes to
  // the port of its address bank.
  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_raw
      localparam [0:0] BANK = bank;
      wire peel = peel_ra_valid[bank];
      assign uf_ra_valid[bank] = peel || (grow_ra_valid && (grow_ra_addr[0] == BANK));
      assign uf_ra_write[bank] = peel ? peel_ra_write[bank] : grow_ra_write;
      assign uf_ra_addr[bank*MQ_VADDR_W+:MQ_VADDR_W] = peel ? peel_ra_addr[bank*MQ_VADDR_W+:MQ_VADDR_W] : grow_ra_addr;
      assign uf_ra_wdata[bank*MQ_UF_W+:MQ_UF_W] = peel ? peel_ra_wdata[bank*MQ_UF_W+:MQ_UF_W] : grow_ra_wdata;
    end
  endgenerate

  // Units
  mq_csr #(
      .D_MAX(D_MAX),
      .LSX  (LSX)
  ) csr (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .s_apb_psel            (s_apb_psel),
      .s_apb_penable         (s_apb_penable),
      .s_apb_pwrite          (s_apb_pwrite),
      .s_apb_paddr           (s_apb_paddr),
      .s_apb_pwdata          (s_apb_pwdata),
      .s_apb_pstrb           (s_apb_pstrb),
      .s_apb_pprot           (s_apb_pprot),
      .s_apb_prdata          (s_apb_prdata),
      .s_apb_pready          (s_apb_pready),
      .s_apb_pslverr         (s_apb_pslverr),
      .cfg_distance          (cfg_distance),
      .cfg_rounds            (cfg_rounds),
      .cfg_basis             (cfg_basis),
      .cfg_backlog_limit     (cfg_backlog_limit),
      .cfg_watchdog          (cfg_watchdog),
      .cfg_merge_xx          (cfg_merge_xx),
      .cfg_two_patches       (cfg_two_patches),
      .soft_reset_req        (soft_reset_req),
      .soft_reset_write      (soft_reset_write),
      .soft_reset_done       (soft_reset_done),
      .apb_write_active      (apb_write_active),
      .wt_req_valid          (wt_req_valid),
      .wt_req_ready          (wt_req_ready),
      .wt_req_write          (wt_req_write),
      .wt_req_addr           (wt_req_addr),
      .wt_req_data           (wt_req_data),
      .wt_rsp_valid          (wt_rsp_valid),
      .wt_rsp_data           (wt_rsp_data),
      .wt_init_busy          (wt_init_busy),
      .st_busy               (st_busy),
      .st_hist_full          (hist_full),
      .st_backlog_high       (st_backlog_high),
      .st_init_busy          (st_init_busy),
      .st_aborting           (st_aborting),
      .ev_round              (ev_round),
      .ev_defects            (ev_defects),
      .ev_defects_count      (ev_defects_count),
      .ev_window             (ev_window),
      .ev_window_cycles      (ev_window_cycles),
      .ev_window_cycles_value(ev_window_cycles_value),
      .ev_error              (ev_error),
      .ev_fallback           (ev_fallback),
      .ev_abort              (ev_abort),
      .ev_backlog            (ev_backlog),
      .ev_logical_sent       (ev_logical_sent),
      .ev_error_sent         (ev_error_sent),
      .frame_read            (frame_read),
      .frame_group           (frame_group),
      .frame_data            (frame_data),
      .irq                   (irq)
  );

  mq_ingress #(
      .D_MAX(D_MAX),
      .LSX  (LSX)
  ) ingress (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_two_patches       (cfg_two_patches),
      .cfg_merge_xx          (cfg_merge_xx),
      .hd_valid              (hd_valid),
      .hd_kind               (hd_kind),
      .hd_round              (hd_round),
      .hd_bad_merge          (hd_bad_merge),
      .hd_accept             (hd_accept),
      .ing_seam_valid        (ing_seam_valid),
      .ing_seam_parity       (ing_seam_parity),
      .mc_merged             (mc_merged),
      .cfg_distance    (cfg_distance),
      .cfg_rounds      (cfg_rounds),
      .cfg_basis       (cfg_basis),
      .apb_write_active(apb_write_active),
      .soft_reset_req  (soft_reset_req),
      .s_axis_tdata    (s_axis_tdata),
      .s_axis_tvalid   (s_axis_tvalid),
      .s_axis_tready   (s_axis_tready),
      .s_axis_tlast    (s_axis_tlast),
      .row_valid       (row_valid),
      .row_ready       (row_ready),
      .row_type        (row_type),
      .row_index       (row_index),
      .row_events      (row_events),
      .row_erasures    (row_erasures),
      .row_last        (row_last),
      .row_final       (row_final),
      .hist_space      (hist_space),
      .ing_first       (ing_first),
      .ing_packet_end  (ing_packet_end),
      .ing_round_done  (ing_round_done),
      .ing_final_done  (ing_final_done),
      .ing_raw_parity  (ing_raw_parity),
      .ing_abort       (ing_abort),
      .ing_error_code  (ing_error_code),
      .ing_error_round (ing_error_round),
      .ing_hold        (ing_hold),
      .ev_round        (ev_round),
      .ev_defects      (ev_defects),
      .ev_defects_count(ev_defects_count)
  );

  mq_history #(
      .D_MAX(D_MAX),
      .LSX  (LSX)
  ) history (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_two_patches       (cfg_two_patches),
      .cfg_merge_xx          (cfg_merge_xx),
      .cfg_distance (cfg_distance),
      .row_valid    (row_valid),
      .row_ready    (row_ready),
      .row_type     (row_type),
      .row_index    (row_index),
      .row_events   (row_events),
      .row_erasures (row_erasures),
      .row_last     (row_last),
      .row_final    (row_final),
      .hist_space   (hist_space),
      .hrd_valid    (hrd_valid),
      .hrd_type     (hrd_type),
      .hrd_layer    (grow_hrd_layer[MQ_LAYER_W-1:0]),
      .hrd_rvalid   (hrd_rvalid),
      .hrd_events   (hrd_events),
      .hrd_erasures (hrd_erasures),
      .htg_valid    (htg_valid),
      .htg_ready    (htg_ready),
      .htg_type     (htg_type),
      .htg_layer    (htg_layer),
      .htg_row      (htg_row),
      .htg_slot     (htg_slot),
      .hcm_valid    (hcm_valid),
      .hcm_type     (hcm_type),
      .hcm_layers   (hcm_layers),
      .hist_flush   (hist_flush),
      .hist_layers_x(hist_layers_x),
      .hist_layers_z(hist_layers_z),
      .hist_full    (hist_full)
  );

  mq_weight_table #(
      .D_MAX(D_MAX),
      .LSX  (LSX)
  ) weight_table (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_two_patches       (cfg_two_patches),
      .cfg_merge_xx          (cfg_merge_xx),
      .cfg_distance(cfg_distance),
      .wrd_valid   (wrd_valid),
      .wrd_type    (wrd_type),
      .wrd_row     (wrd_row),
      .wrd_slot    (wrd_slot),
      .wrd_class   (wrd_class),
      .wrd_class_up(wrd_class_up),
      .wrd_rvalid  (wrd_rvalid),
      .wrd_weights (wrd_weights),
      .wt_req_valid(wt_req_valid),
      .wt_req_ready(wt_req_ready),
      .wt_req_write(wt_req_write),
      .wt_req_addr (wt_req_addr),
      .wt_req_data (wt_req_data),
      .wt_rsp_valid(wt_rsp_valid),
      .wt_rsp_data (wt_rsp_data),
      .wt_init_busy(wt_init_busy),
      .wt_gap      (wt_gap)
  );

  mq_growth #(
      .D_MAX(D_MAX),
      .LSX  (LSX)
  ) growth (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_two_patches       (cfg_two_patches),
      .job_measured          (job_measured),
      .job_merge_layer       (job_merge_layer),
      .job_split_layer       (job_split_layer),
      .cfg_distance(cfg_distance),
      .cfg_watchdog(cfg_watchdog),
      .job_type    (job_type),
      .job_layers  (job_layers),
      .job_top_open(job_top_open),
      .job_bottom_open(job_bottom_open),
      .job_first   (job_first),
      .job_final   (job_final),
      .load_start  (load_start),
      .load_done   (load_done),
      .grow_start  (grow_start),
      .grow_done   (grow_done),
      .grow_abandon(grow_abandon),
      .grow_error  (grow_error),
      .peel_start  (peel_start),
      .peel_done   (peel_done),
      .clear_start (clear_start),
      .clear_done  (clear_done),
      .fallback    (grow_fallback),
      .init_start  (init_start),
      .init_done   (init_done),
      .hrd_valid   (hrd_valid),
      .hrd_type    (hrd_type),
      .hrd_layer   (grow_hrd_layer),
      .hrd_rvalid  (hrd_rvalid),
      .hrd_events  (hrd_events),
      .hrd_erasures(hrd_erasures),
      .weight_gap  (wt_gap),
      .wrd_valid   (grow_wrd_valid),
      .wrd_type    (grow_wrd_type),
      .wrd_row     (grow_wrd_row),
      .wrd_slot    (grow_wrd_slot),
      .wrd_class   (grow_wrd_class),
      .wrd_class_up(grow_wrd_class_up),
      .wrd_rvalid  (wrd_rvalid),
      .wrd_weights (wrd_weights),
      .ld_valid    (ld_valid),
      .ld_addr     (ld_addr),
      .sf_valid    (sf_valid),
      .sf_ready    (sf_ready),
      .sf_addr     (sf_addr),
      .sf_tag      (sf_tag),
      .sfr_valid   (sfr_valid),
      .sfr_tag     (sfr_tag),
      .sfr_root    (sfr_root),
      .sfr_grow    (sfr_grow),
      .un_valid    (un_valid),
      .un_ready    (un_ready),
      .un_a        (un_a),
      .un_b        (un_b),
      .un_boundary (un_boundary),
      .jn_valid    (jn_valid),
      .jn_ready    (jn_ready),
      .jn_addr     (jn_addr),
      .cd_valid    (cd_valid),
      .cd_delta    (cd_delta),
      .cd_wake     (cd_wake),
      .uf_idle     (uf_idle),
      .ra_valid    (grow_ra_valid),
      .ra_write    (grow_ra_write),
      .ra_addr     (grow_ra_addr),
      .ra_wdata    (grow_ra_wdata),
      .nb_valid    (nb_valid),
      .nb_addr     (nb_addr),
      .nb_rvalid   (nb_rvalid),
      .nb_self     (nb_self),
      .nb_radius   (nb_radius),
      .nb_erased   (nb_erased),
      .sl_valid    (sl_valid),
      .sl_write    (sl_write),
      .sl_index    (sl_index),
      .sl_wdata    (sl_wdata),
      .sl_rd_valid (sl_rd_valid),
      .sl_rd_index (sl_rd_index),
      .sl_rvalid   (sl_rvalid),
      .sl_rdata    (sl_rdata),
      .dl_valid    (dl_valid),
      .dl_index    (dl_index),
      .dl_rvalid   (dl_rvalid),
      .dl_addr     (dl_addr),
      .dl_count    (dl_count),
      .dl_overflow (dl_overflow),
      .rc_valid    (rc_valid),
      .rc_addr     (rc_addr),
      .rc_idle     (rc_idle)
  );

  mq_union_find #(
      .D_MAX(D_MAX),
      .LSX  (LSX)
  ) union_find (
      .clk          (clk),
      .rst_n        (rst_n),
      .ld_valid     (ld_valid),
      .ld_addr      (ld_addr),
      .sf_valid     (sf_valid),
      .sf_ready     (sf_ready),
      .sf_addr      (sf_addr),
      .sf_tag       (sf_tag),
      .sfr_valid    (sfr_valid),
      .sfr_tag      (sfr_tag),
      .sfr_root     (sfr_root),
      .sfr_grow     (sfr_grow),
      .un_valid     (un_valid),
      .un_ready     (un_ready),
      .un_a         (un_a),
      .un_b         (un_b),
      .un_boundary  (un_boundary),
      .jn_valid     (jn_valid),
      .jn_ready     (jn_ready),
      .jn_addr      (jn_addr),
      .cd_valid     (cd_valid),
      .cd_delta     (cd_delta),
      .cd_wake      (cd_wake),
      .uf_idle      (uf_idle),
      .ra_valid     (uf_ra_valid),
      .ra_write     (uf_ra_write),
      .ra_addr      (uf_ra_addr),
      .ra_wdata     (uf_ra_wdata),
      .ra_rvalid    (uf_ra_rvalid),
      .ra_rdata     (uf_ra_rdata),
      .uf_init_start(uf_init_start),
      .uf_init_done (uf_init_done)
  );

  mq_peeler #(
      .D_MAX(D_MAX),
      .LSX  (LSX)
  ) peeler (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_two_patches       (cfg_two_patches),
      .job_measured          (job_measured),
      .job_merge_layer       (job_merge_layer),
      .job_split_layer       (job_split_layer),
      .cfg_distance (cfg_distance),
      .job_type     (job_type),
      .job_layers   (job_layers),
      .job_top_open (job_top_open),
      .job_bottom_open(job_bottom_open),
      .job_first    (job_first),
      .job_final    (job_final),
      .peel_start   (peel_start),
      .peel_done    (peel_done),
      .peel_fallback(peel_fallback),
      .nb_valid     (nb_valid),
      .nb_addr      (nb_addr),
      .nb_rvalid    (nb_rvalid),
      .nb_self      (nb_self),
      .nb_radius    (nb_radius),
      .nb_erased    (nb_erased),
      .sl_valid     (sl_valid),
      .sl_write     (sl_write),
      .sl_index     (sl_index),
      .sl_wdata     (sl_wdata),
      .sl_rd_valid  (sl_rd_valid),
      .sl_rd_index  (sl_rd_index),
      .sl_rvalid    (sl_rvalid),
      .sl_rdata     (sl_rdata),
      .dl_count     (dl_count),
      .dl_overflow  (dl_overflow),
      .dl_valid     (dl_valid),
      .dl_index     (dl_index),
      .dl_rvalid    (dl_rvalid),
      .dl_addr      (dl_addr),
      .rc_valid     (rc_valid),
      .rc_addr      (rc_addr),
      .rc_idle      (rc_idle),
      .ra_valid     (peel_ra_valid),
      .ra_write     (peel_ra_write),
      .ra_addr      (peel_ra_addr),
      .ra_wdata     (peel_ra_wdata),
      .ra_rvalid    (uf_ra_rvalid),
      .ra_rdata     (uf_ra_rdata),
      .weight_gap   (wt_gap),
      .wrd_valid    (peel_wrd_valid),
      .wrd_type     (peel_wrd_type),
      .wrd_row      (peel_wrd_row),
      .wrd_slot     (peel_wrd_slot),
      .wrd_class    (peel_wrd_class),
      .wrd_class_up (peel_wrd_class_up),
      .wrd_rvalid   (wrd_rvalid),
      .wrd_weights  (wrd_weights),
      .ce_valid     (ce_valid),
      .ce_ready     (ce_ready),
      .ce_layer     (ce_layer),
      .ce_row       (ce_row),
      .ce_slot      (ce_slot),
      .ce_dir       (ce_dir)
  );

  mq_window_manager #(
      .D_MAX(D_MAX),
      .LSX  (LSX)
  ) window_manager (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cfg_two_patches       (cfg_two_patches),
      .cfg_merge_xx          (cfg_merge_xx),
      .merge_layer_x         (merge_layer_x),
      .merge_layer_z         (merge_layer_z),
      .split_layer_x         (split_layer_x),
      .split_layer_z         (split_layer_z),
      .mc_merged_due         (mc_merged_due),
      .mc_merge_round        (mc_merge_round),
      .mc_raw                (mc_raw),
      .mc_corr               (mc_corr),
      .line_x                (line_x),
      .line_z                (line_z),
      .job_measured          (job_measured),
      .job_merge_layer       (job_merge_layer),
      .job_split_layer       (job_split_layer),
      .mc_merged_taken       (mc_merged_taken),
      .cf_corr               (cf_corr),
      .rq_patch              (rq_patch),
      .rq_corr               (rq_corr),
      .cfg_distance          (cfg_distance),
      .cfg_rounds            (cfg_rounds),
      .cfg_basis             (cfg_basis),
      .cfg_backlog_limit     (cfg_backlog_limit),
      .cfg_watchdog          (cfg_watchdog),
      .soft_reset_req        (soft_reset_req),
      .soft_reset_done       (soft_reset_done),
      .wt_init_busy          (wt_init_busy),
      .ing_first             (ing_first),
      .ing_round_done        (ing_round_done),
      .ing_final_done        (ing_final_done),
      .ing_raw_parity        (ing_raw_parity),
      .ing_abort             (ing_abort),
      .ing_error_code        (ing_error_code),
      .ing_error_round       (ing_error_round),
      .ing_hold              (ing_hold),
      .hcm_valid             (hcm_valid),
      .hcm_type              (hcm_type),
      .hcm_layers            (hcm_layers),
      .hist_flush            (hist_flush),
      .job_type              (job_type),
      .job_layers            (job_layers),
      .job_top_open          (job_top_open),
      .job_bottom_open       (job_bottom_open),
      .job_first             (job_first),
      .job_final             (job_final),
      .job_commit_layers     (job_commit_layers),
      .load_start            (load_start),
      .load_done             (load_done),
      .grow_start            (grow_start),
      .grow_done             (grow_done),
      .grow_abandon          (grow_abandon),
      .grow_error            (grow_error),
      .peel_start            (peel_start),
      .peel_done             (peel_done),
      .clear_start           (clear_start),
      .clear_done            (clear_done),
      .init_start            (init_start),
      .init_done             (init_done),
      .uf_init_start         (uf_init_start),
      .uf_init_done          (uf_init_done),
      .ce_valid              (ce_valid),
      .ce_ready              (ce_ready),
      .ce_layer              (ce_layer),
      .ce_row                (ce_row),
      .ce_slot               (ce_slot),
      .ce_dir                (ce_dir),
      .fl_valid              (fl_valid),
      .fl_ready              (fl_ready),
      .fl_type               (fl_type),
      .fl_round              (fl_round),
      .fl_qubit              (fl_qubit),
      .fl_cut                (fl_cut),
      .htg_valid             (htg_valid),
      .htg_ready             (htg_ready),
      .htg_type              (htg_type),
      .htg_layer             (htg_layer),
      .htg_row               (htg_row),
      .htg_slot              (htg_slot),
      .rq_valid              (rq_valid),
      .rq_ready              (rq_ready),
      .rq_kind               (rq_kind),
      .rq_type               (rq_type),
      .rq_round              (rq_round),
      .rq_count              (rq_count),
      .rq_code               (rq_code),
      .rq_raw_parity         (rq_raw_parity),
      .rq_seq                (rq_seq),
      .fr_start              (fr_start),
      .fr_drop               (fr_drop),
      .fr_idle               (fr_idle),
      .st_busy               (st_busy),
      .st_backlog_high       (st_backlog_high),
      .st_aborting           (st_aborting),
      .st_init_busy          (st_init_busy),
      .ev_backlog            (ev_backlog),
      .ev_window             (ev_window),
      .ev_window_cycles      (ev_window_cycles),
      .ev_window_cycles_value(ev_window_cycles_value),
      .ev_error              (ev_error),
      .ev_abort              (ev_abort)
  );

  mq_frame #(
      .D_MAX(D_MAX),
      .LSX  (LSX)
  ) frame (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_two_patches       (cfg_two_patches),
      .cfg_merge_xx          (cfg_merge_xx),
      .rq_patch              (rq_patch),
      .rq_corr               (rq_corr),
      .cfg_distance   (cfg_distance),
      .fr_start       (fr_start),
      .fl_valid       (fl_valid),
      .fl_ready       (fl_ready),
      .fl_type        (fl_type),
      .fl_round       (fl_round),
      .fl_qubit       (fl_qubit),
      .fl_cut         (fl_cut),
      .rq_valid       (rq_valid),
      .rq_ready       (rq_ready),
      .rq_kind        (rq_kind),
      .rq_type        (rq_type),
      .rq_round       (rq_round),
      .rq_count       (rq_count),
      .rq_code        (rq_code),
      .rq_raw_parity  (rq_raw_parity),
      .rq_seq         (rq_seq),
      .fr_drop        (fr_drop),
      .stop_request   (record_stop),
      .fr_idle        (fr_idle),
      .m_axis_tdata   (m_axis_tdata),
      .m_axis_tvalid  (m_axis_tvalid),
      .m_axis_tready  (m_axis_tready),
      .m_axis_tlast   (m_axis_tlast),
      .ev_logical_sent(ev_logical_sent),
      .ev_error_sent  (ev_error_sent),
      .soft_reset_req (soft_reset_req),
      .frame_read     (frame_read),
      .frame_group    (frame_group),
      .frame_data     (frame_data)
  );

  // Two-patch merge control, lsx build only. The mem build holds every
  // merge signal inactive: no round is seen and no header is flagged.
  generate
    if (LSX != 0) begin : g_merge
      mq_merge_ctrl #(
          .D_MAX(D_MAX),
          .LSX  (LSX)
      ) merge_ctrl (
          .clk              (clk),
          .rst_n            (rst_n),
          .cfg_two_patches  (cfg_two_patches),
          .cfg_merge_xx     (cfg_merge_xx),
          .cfg_rounds       (cfg_rounds),
          .hd_valid         (hd_valid),
          .hd_kind          (hd_kind),
          .hd_round         (hd_round),
          .hd_bad_merge     (hd_bad_merge),
          .hd_accept        (hd_accept),
          .ing_first        (ing_first),
          .ing_seam_valid   (ing_seam_valid),
          .ing_seam_parity  (ing_seam_parity),
          .mc_merged        (mc_merged),
          .line_x           (line_x),
          .line_z           (line_z),
          .merge_layer_x    (merge_layer_x),
          .merge_layer_z    (merge_layer_z),
          .split_layer_x    (split_layer_x),
          .split_layer_z    (split_layer_z),
          .cf_corr          (cf_corr),
          .job_measured     (job_measured),
          .job_merge_layer  (job_merge_layer),
          .job_commit_layers(job_commit_layers),
          .mc_merged_due    (mc_merged_due),
          .mc_merged_taken  (mc_merged_taken),
          .mc_merge_round   (mc_merge_round),
          .mc_raw           (mc_raw),
          .mc_corr          (mc_corr),
          .mc_clear         (ing_abort || soft_reset_done)
      );
    end else begin : g_no_merge
      assign hd_bad_merge   = 1'b0;
      assign mc_merged      = 1'b0;
      assign merge_layer_x  = LAYER_NOT_SEEN;
      assign merge_layer_z  = LAYER_NOT_SEEN;
      assign split_layer_x  = LAYER_NOT_SEEN;
      assign split_layer_z  = LAYER_NOT_SEEN;
      assign mc_merged_due  = 1'b0;
      assign mc_merge_round = {MQ_ROUND_W{1'b0}};
      assign mc_raw         = 1'b0;
      assign mc_corr        = 1'b0;
      wire unused_merge = ^{hd_valid, hd_kind, hd_round, hd_accept, ing_seam_valid, ing_seam_parity, line_x, line_z,
                            mc_merged_taken, cf_corr, job_commit_layers};
    end
  endgenerate

  // The history occupancy has no reader yet.
  wire unused_history = ^{hist_layers_x, hist_layers_z};
  wire unused_widths = ^{grow_hrd_layer};


endmodule
