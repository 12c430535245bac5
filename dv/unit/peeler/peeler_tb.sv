// Peeler testbench top, driven from peeler_tb.cpp
module peeler_tb #(
    parameter int SL_DEPTH = 512,
    parameter int LSX = 0
) (
    input  logic        clk,
    input  logic        rst_n,
    output logic [15:0] sl_depth,
    output logic        lsx_build,
    input  logic        cfg_two_patches,
    input  logic        job_measured,
    input  logic [ 6:0] job_merge_layer,
    input  logic [ 6:0] job_split_layer,
    input  logic [ 5:0] cfg_distance,
    input  logic        job_type,
    input  logic [ 5:0] job_layers,
    input  logic        job_top_open,
    input  logic        job_first,
    input  logic        job_final,
    input  logic        peel_start,
    output logic        peel_done,
    output logic        peel_fallback,
    output logic        claim_marked,
    output logic        pass_marked,
    output logic        cluster_start,
    output logic        search_end,
    output logic [12:0] search_entries,
    output logic        pass_begin,
    output logic        pass_end,
    output logic        slow_cluster,
    output logic        walk_start,
    output logic        walk_running,
    output logic        walk_claim,
    output logic [12:0] walk_level,
    output logic        walk_done,
    input  logic [10:0] dl_count,
    input  logic        dl_overflow,
    output logic        dl_valid,
    output logic [ 9:0] dl_index,
    input  logic        dl_rvalid,
    input  logic [12:0] dl_addr,
    output logic        rc_valid,
    output logic [12:0] rc_addr,
    input  logic        rc_idle,
    output logic        nb_valid,
    output logic [12:0] nb_addr,
    input  logic        nb_rvalid,
    input  logic [ 6:0] nb_self,
    input  logic [39:0] nb_radius,
    input  logic [ 9:0] nb_erased,
    output logic        wrd_valid,
    output logic        wrd_type,
    output logic [ 4:0] wrd_row,
    output logic [ 3:0] wrd_slot,
    output logic [ 1:0] wrd_class,
    output logic [ 1:0] wrd_class_up,
    input  logic        wrd_rvalid,
    input  logic [39:0] wrd_weights,
    output logic [ 1:0] ra_valid,
    output logic [ 1:0] ra_write,
    output logic [25:0] ra_addr,
    output logic [31:0] ra_wdata,
    input  logic [ 1:0] ra_rvalid,
    input  logic [31:0] ra_rdata,
    output logic        sl_valid,
    output logic        sl_write,
    output logic [ 8:0] sl_index,
    output logic [25:0] sl_wdata,
    output logic        sl_rd_valid,
    output logic [ 8:0] sl_rd_index,
    input  logic        sl_rvalid,
    input  logic [25:0] sl_rdata,
    output logic        ce_valid,
    input  logic        ce_ready,
    output logic [ 5:0] ce_layer,
    output logic [ 4:0] ce_row,
    output logic [ 3:0] ce_slot,
    output logic [ 3:0] ce_dir,
    output logic        eval_valid,
    output logic [12:0] eval_addr,
    output logic [ 9:0] eval_erased
);

  // The ports are as wide as the wider build needs, and the lsx build
  // (D_MAX = 11) takes the low bits.
  localparam int DMax = LSX != 0 ? 11 : 17;
  localparam int AddrWidth = LSX != 0 ? 12 : 13;
  localparam int LayerWidth = LSX != 0 ? 5 : 6;
  localparam int SlotWidth = LSX != 0 ? 4 : 3;
  localparam int SlIndexWidth = $clog2(SL_DEPTH);

  logic [SlIndexWidth-1:0] sl_index_short;
  logic [SlIndexWidth-1:0] sl_rd_index_short;
  logic [AddrWidth-1:0] nb_addr_short;
  logic [AddrWidth-1:0] rc_addr_short;
  logic [2*AddrWidth-1:0] ra_addr_short;
  logic [2*AddrWidth-1:0] sl_wdata_short;
  logic [SlotWidth-1:0] wrd_slot_short;
  logic [SlotWidth-1:0] ce_slot_short;
  logic [LayerWidth-1:0] ce_layer_short;

  assign sl_depth  = 16'(SL_DEPTH);
  assign lsx_build = LSX != 0;

  always_comb begin
    sl_index = '0;
    sl_index[SlIndexWidth-1:0] = sl_index_short;
    sl_rd_index = '0;
    sl_rd_index[SlIndexWidth-1:0] = sl_rd_index_short;
    nb_addr = 13'(nb_addr_short);
    rc_addr = 13'(rc_addr_short);
    ra_addr = {13'(ra_addr_short[AddrWidth+:AddrWidth]), 13'(ra_addr_short[0+:AddrWidth])};
    sl_wdata = 26'(sl_wdata_short);
    wrd_slot = 4'(wrd_slot_short);
    ce_slot = 4'(ce_slot_short);
    ce_layer = 6'(ce_layer_short);
  end

  // Claims forwarded within the claim window and toggles forwarded within the
  // pass window, counted by the driver
  assign claim_marked = peeler.head_take && peeler.head_marked;
  assign pass_marked = peeler.pass.retire && peeler.pass.marked_reg[peeler.pass.head_reg];

  // Cluster timing: a new cluster's root claim, the end of its search with
  // its entry count, and its pass
  assign cluster_start = peeler.run_start && !peeler.later_run_reg;
  assign search_end = peeler.run_end;
  assign search_entries = 13'(peeler.tail_reg);
  assign pass_begin = peeler.pass_start;
  assign pass_end = peeler.pass.chunk_end;
  assign slow_cluster = peeler.slow_reg;
  assign walk_start = peeler.walk_start;
  assign walk_running = peeler.walk_running_reg;
  assign walk_claim = peeler.walk_claim;
  assign walk_level = 13'(peeler.walk.level_reg);
  assign walk_done = peeler.walk_done;

  // Far erased bits of the detector under evaluation, as the weights take them
  assign eval_valid = peeler.front.eval_valid;
  assign eval_addr = 13'(peeler.front.eval_addr);
  assign eval_erased = peeler.front.far_erased & peeler.front.edge_exists;

  mq_peeler #(
      .D_MAX   (DMax),
      .LSX     (LSX),
      .SL_DEPTH(SL_DEPTH)
  ) peeler (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_two_patches(cfg_two_patches),
      .job_measured   (job_measured),
      .job_merge_layer(job_merge_layer[LayerWidth:0]),
      .job_split_layer(job_split_layer[LayerWidth:0]),
      .cfg_distance   (cfg_distance),
      .job_type       (job_type),
      .job_layers     (job_layers[LayerWidth-1:0]),
      .job_top_open   (job_top_open),
      .job_bottom_open(1'b0),
      .job_first      (job_first),
      .job_final      (job_final),
      .peel_start     (peel_start),
      .peel_done      (peel_done),
      .peel_fallback  (peel_fallback),
      .dl_count       (dl_count),
      .dl_overflow    (dl_overflow),
      .dl_valid       (dl_valid),
      .dl_index       (dl_index),
      .dl_rvalid      (dl_rvalid),
      .dl_addr        (dl_addr[AddrWidth-1:0]),
      .rc_valid       (rc_valid),
      .rc_addr        (rc_addr_short),
      .rc_idle        (rc_idle),
      .nb_valid       (nb_valid),
      .nb_addr        (nb_addr_short),
      .nb_rvalid      (nb_rvalid),
      .nb_self        (nb_self),
      .nb_radius      (nb_radius),
      .nb_erased      (nb_erased),
      .weight_gap     (1'b0),
      .wrd_valid      (wrd_valid),
      .wrd_type       (wrd_type),
      .wrd_row        (wrd_row),
      .wrd_slot       (wrd_slot_short),
      .wrd_class      (wrd_class),
      .wrd_class_up   (wrd_class_up),
      .wrd_rvalid     (wrd_rvalid),
      .wrd_weights    (wrd_weights),
      .ra_valid       (ra_valid),
      .ra_write       (ra_write),
      .ra_addr        (ra_addr_short),
      .ra_wdata       (ra_wdata),
      .ra_rvalid      (ra_rvalid),
      .ra_rdata       (ra_rdata),
      .sl_valid       (sl_valid),
      .sl_write       (sl_write),
      .sl_index       (sl_index_short),
      .sl_wdata       (sl_wdata_short),
      .sl_rd_valid    (sl_rd_valid),
      .sl_rd_index    (sl_rd_index_short),
      .sl_rvalid      (sl_rvalid),
      .sl_rdata       (sl_rdata[2*AddrWidth-1:0]),
      .ce_valid       (ce_valid),
      .ce_ready       (ce_ready),
      .ce_layer       (ce_layer_short),
      .ce_row         (ce_row),
      .ce_slot        (ce_slot_short),
      .ce_dir         (ce_dir)
  );

  // Occupancy of the peeler's FIFOs in every cycle of a peel, printed at the
  // end: issue queue, start FIFO, evaluation FIFO, correction FIFO, candidates
  localparam int Fifos = 5;
  longint unsigned occupancy[Fifos][5];
  string fifo_names[Fifos] = '{"issue queue", "start FIFO", "evaluation FIFO", "correction FIFO", "candidate FIFO"};

  initial begin
    for (int fifo = 0; fifo < Fifos; fifo++) for (int count = 0; count < 5; count++) occupancy[fifo][count] = 0;
  end

  always_ff @(posedge clk) begin
    if (rst_n && peeler.running_reg) begin
      occupancy[0][peeler.queue_count] <= occupancy[0][peeler.queue_count] + 1;
      occupancy[1][3'(peeler.start_count)] <= occupancy[1][3'(peeler.start_count)] + 1;
      occupancy[2][peeler.claim.fifo_count] <= occupancy[2][peeler.claim.fifo_count] + 1;
      occupancy[3][peeler.pass.edge_count] <= occupancy[3][peeler.pass.edge_count] + 1;
      occupancy[4][peeler.scan.cand_count] <= occupancy[4][peeler.scan.cand_count] + 1;
    end
  end

  // The model that only reports the parameters never runs a peel.
  final begin
    for (int fifo = 0; fifo < Fifos; fifo++)
    if (occupancy[fifo][0] != 0)
      $display(
          "occupancy of the %s in peel cycles, 0 to 4 entries: %0d %0d %0d %0d %0d",
          fifo_names[fifo],
          occupancy[fifo][0],
          occupancy[fifo][1],
          occupancy[fifo][2],
          occupancy[fifo][3],
          occupancy[fifo][4]
      );
  end

endmodule
