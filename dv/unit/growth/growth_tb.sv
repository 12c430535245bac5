// Growth engine and union-find testbench top, driven from growth_tb.cpp. The
// mem build runs at D_MAX = 17 and the lsx build at D_MAX = 11 with LSX = 1.
`ifdef MQ_LSX
`define MQ_TB_D_MAX 11
`define MQ_TB_LSX 1
`else
`define MQ_TB_D_MAX 17
`define MQ_TB_LSX 0
`endif

module growth_tb #(
    parameter integer D_MAX = `MQ_TB_D_MAX,
    parameter integer LSX = `MQ_TB_LSX,
    parameter integer RECHECK_DEPTH = 8,
    localparam integer SLOTS = (LSX != 0) ? D_MAX : (D_MAX - 1) / 2,
    localparam integer ROWS = (LSX != 0) ? 2 * D_MAX + 2 : D_MAX + 1,
    localparam integer VPL = (LSX != 0) ? D_MAX * (D_MAX + 1) : ROWS * SLOTS,
    localparam integer VADDR_W = $clog2(2 * D_MAX * VPL),
    localparam integer SLOT_W = $clog2(SLOTS),
    localparam integer ROW_W = $clog2(ROWS),
    localparam integer LAYER_W = $clog2(2 * D_MAX + 1),
    localparam integer HLAYER_W = $clog2(3 * D_MAX + 2)
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic [ 5:0] cfg_distance,
    input  logic [23:0] cfg_watchdog,
    input  logic        cfg_two_patches,
    input  logic        job_measured,
    input  logic [LAYER_W:0] job_merge_layer,
    input  logic [LAYER_W:0] job_split_layer,
    input  logic        job_type,
    input  logic [LAYER_W-1:0] job_layers,
    input  logic        job_top_open,
    input  logic        job_first,
    input  logic        job_final,
    input  logic        init_start,
    output logic        init_done,
    output logic        uf_init_done,
    input  logic        load_start,
    output logic        load_done,
    input  logic        grow_start,
    input  logic        grow_abandon,
    output logic        grow_done,
    output logic        grow_error,
    input  logic        peel_start,
    input  logic        peel_done,
    input  logic        clear_start,
    output logic        clear_done,
    output logic        fallback,
    output logic        hrd_valid,
    output logic        hrd_type,
    output logic [HLAYER_W-1:0] hrd_layer,
    input  logic        hrd_rvalid,
    input  logic [VPL-1:0] hrd_events,
    input  logic [VPL-1:0] hrd_erasures,
    output logic        wrd_valid,
    output logic        wrd_type,
    output logic [ROW_W-1:0] wrd_row,
    output logic [SLOT_W-1:0] wrd_slot,
    output logic [ 1:0] wrd_class,
    output logic [ 1:0] wrd_class_up,
    input  logic        wrd_rvalid,
    input  logic [39:0] wrd_weights,
    output logic        uf_idle,
    input  logic        nb_valid,
    input  logic [VADDR_W-1:0] nb_addr,
    output logic        nb_rvalid,
    output logic [ 6:0] nb_self,
    output logic [39:0] nb_radius,
    output logic [ 9:0] nb_erased,
    input  logic        sl_valid,
    input  logic        sl_write,
    input  logic [ 8:0] sl_index,
    input  logic [2*VADDR_W-1:0] sl_wdata,
    input  logic        sl_rd_valid,
    input  logic [ 8:0] sl_rd_index,
    output logic        sl_rvalid,
    output logic [2*VADDR_W-1:0] sl_rdata,
    output logic        ra_rvalid,
    output logic [15:0] ra_rdata,
    input  logic        dl_valid,
    input  logic [ 9:0] dl_index,
    output logic        dl_rvalid,
    output logic [VADDR_W-1:0] dl_addr,
    output logic [10:0] dl_count,
    output logic        dl_overflow,
    input  logic        rc_valid,
    input  logic [VADDR_W-1:0] rc_addr,
    output logic        rc_idle,
    output logic        union_pair,
    output logic        recheck_full,
    output logic        pass_end,
    output logic        radius_wr_valid,
    output logic [LAYER_W-1:0] radius_wr_layer_quotient,
    output logic [ 1:0] radius_wr_layer_remainder,
    output logic [ROW_W-1:0] radius_wr_row_quotient,
    output logic [ 1:0] radius_wr_row_remainder,
    output logic [SLOTS-1:0] radius_wr_mask,
    output logic [7*SLOTS-1:0] radius_wr_data
);

  // growth to union-find
  logic        ld_valid;
  logic [VADDR_W-1:0] ld_addr;
  logic [ 1:0] sf_valid;
  logic [ 1:0] sf_ready;
  logic [2*VADDR_W-1:0] sf_addr;
  logic [19:0] sf_tag;
  logic [ 1:0] sfr_valid;
  logic [19:0] sfr_tag;
  logic [2*VADDR_W-1:0] sfr_root;
  logic [ 1:0] sfr_grow;
  logic [ 1:0] un_valid;
  logic [ 1:0] un_ready;
  logic [2*VADDR_W-1:0] un_a;
  logic [2*VADDR_W-1:0] un_b;
  logic [ 1:0] un_boundary;
  logic        jn_valid;
  logic        jn_ready;
  logic [VADDR_W-1:0] jn_addr;
  logic        cd_valid;
  logic [ 1:0] cd_delta;
  logic        cd_wake;
  logic        ra_valid;
  logic        ra_write;
  logic [VADDR_W-1:0] ra_addr;
  logic [15:0] ra_wdata;

  // coverage of both lanes offering a union in one cycle
  assign union_pair = &un_valid;

  // coverage of a lane holding a recheck at its full queue
  assign recheck_full =
      (growth.issue.g_lane[0].lane.emit_have && growth.issue.g_lane[0].lane.emit_recheck &&
       !growth.issue.g_lane[0].lane.recheck_space) ||
      (growth.issue.g_lane[1].lane.emit_have && growth.issue.g_lane[1].lane.emit_recheck &&
       !growth.issue.g_lane[1].lane.recheck_space);

  // end of each pass and the radius write port, for the radii after every pass
  assign pass_end = growth.pass_finish;
  assign radius_wr_valid = growth.mem_wr_valid;
  assign radius_wr_layer_quotient = growth.mem_wr_layer_quotient;
  assign radius_wr_layer_remainder = growth.mem_wr_layer_remainder;
  assign radius_wr_row_quotient = growth.mem_wr_row_quotient;
  assign radius_wr_row_remainder = growth.mem_wr_row_remainder;
  assign radius_wr_mask = growth.mem_wr_mask;
  assign radius_wr_data = growth.mem_wr_data;

  mq_growth #(
      .D_MAX(D_MAX),
      .LSX(LSX),
      .RECHECK_DEPTH(RECHECK_DEPTH),
      .PEEL_RETIRES(0)
  ) growth (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_two_patches(cfg_two_patches),
      .job_measured(job_measured),
      .job_merge_layer(job_merge_layer),
      .job_split_layer(job_split_layer),
      .cfg_distance(cfg_distance),
      .cfg_watchdog(cfg_watchdog),
      .job_type    (job_type),
      .job_layers  (job_layers),
      .job_top_open(job_top_open),
      .job_bottom_open(1'b0),
      .job_first   (job_first),
      .job_final   (job_final),
      .init_start  (init_start),
      .init_done   (init_done),
      .load_start  (load_start),
      .load_done   (load_done),
      .grow_start  (grow_start),
      .grow_abandon(grow_abandon),
      .grow_done   (grow_done),
      .grow_error  (grow_error),
      .peel_start  (peel_start),
      .peel_done   (peel_done),
      .clear_start (clear_start),
      .clear_done  (clear_done),
      .fallback    (fallback),
      .hrd_valid   (hrd_valid),
      .hrd_type    (hrd_type),
      .hrd_layer   (hrd_layer),
      .hrd_rvalid  (hrd_rvalid),
      .hrd_events  (hrd_events),
      .hrd_erasures(hrd_erasures),
      .weight_gap  (1'b0),
      .wrd_valid   (wrd_valid),
      .wrd_type    (wrd_type),
      .wrd_row     (wrd_row),
      .wrd_slot    (wrd_slot),
      .wrd_class   (wrd_class),
      .wrd_class_up(wrd_class_up),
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
      .ra_valid    (ra_valid),
      .ra_write    (ra_write),
      .ra_addr     (ra_addr),
      .ra_wdata    (ra_wdata),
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

  // Raw requests go to the port of their bank
  logic [1:0] uf_ra_rvalid;
  logic [31:0] uf_ra_rdata;

  assign ra_rvalid = |uf_ra_rvalid;
  assign ra_rdata  = uf_ra_rvalid[1] ? uf_ra_rdata[31:16] : uf_ra_rdata[15:0];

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
      .ra_valid     ({ra_valid && ra_addr[0], ra_valid && !ra_addr[0]}),
      .ra_write     ({2{ra_write}}),
      .ra_addr      ({2{ra_addr}}),
      .ra_wdata     ({2{ra_wdata}}),
      .ra_rvalid    (uf_ra_rvalid),
      .ra_rdata     (uf_ra_rdata),
      .uf_init_start(init_start),
      .uf_init_done (uf_init_done)
  );

endmodule
