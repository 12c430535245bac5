// Bound checker for mq_peeler
module mq_peeler_checker #(
    parameter int D_MAX = 17,
    parameter int LSX = 0,
    parameter int SL_DEPTH = 512,
    parameter int TOUCH_INDEX_W = 10
) (
    clk,
    rst_n,
    cfg_two_patches,
    job_measured,
    job_merge_layer,
    job_split_layer,
    cfg_distance,
    job_layers,
    job_top_open,
    job_bottom_open,
    peel_start,
    peel_done,
    peel_fallback,
    dl_count,
    dl_overflow,
    dl_valid,
    dl_index,
    dl_rvalid,
    rc_valid,
    rc_addr,
    rc_idle,
    nb_valid,
    nb_addr,
    nb_rvalid,
    wrd_valid,
    wrd_row,
    wrd_slot,
    wrd_class,
    wrd_class_up,
    wrd_rvalid,
    ra_valid,
    ra_write,
    ra_addr,
    ra_wdata,
    ra_rvalid,
    sl_valid,
    sl_write,
    sl_index,
    sl_rd_valid,
    sl_rd_index,
    sl_rvalid,
    run_start,
    claim_made,
    claim_addr,
    pass_start,
    pass_odd,
    pass_bound_found,
    root_retire,
    root_parity,
    search_end,
    search_first_run,
    search_entries,
    frontier_wait,
    walk_trigger,
    start_overflow,
    walk_start,
    walk_done,
    walk_running,
    walk_clear,
    walk_level_start,
    walk_root_retire,
    walk_odd,
    walk_bound_found,
    others_idle,
    ce_valid,
    ce_ready,
    ce_layer,
    ce_row,
    ce_slot,
    ce_dir
);

  `include "mq_defs.vh"

  localparam int SL_INDEX_W = $clog2(SL_DEPTH);
  localparam int BANKS = 2;

  input logic clk;
  input logic rst_n;
  input logic cfg_two_patches;
  input logic job_measured;
  input logic [MQ_MLAYER_W-1:0] job_merge_layer;
  input logic [MQ_MLAYER_W-1:0] job_split_layer;
  input logic [MQ_D_W-1:0] cfg_distance;
  input logic [MQ_LAYER_W-1:0] job_layers;
  input logic job_top_open;
  input logic job_bottom_open;
  input logic peel_start;
  input logic peel_done;
  input logic peel_fallback;
  input logic [TOUCH_INDEX_W:0] dl_count;
  input logic dl_overflow;
  input logic dl_valid;
  input logic [TOUCH_INDEX_W-1:0] dl_index;
  input logic dl_rvalid;
  input logic rc_valid;
  input logic [MQ_VADDR_W-1:0] rc_addr;
  input logic rc_idle;
  input logic nb_valid;
  input logic [MQ_VADDR_W-1:0] nb_addr;
  input logic nb_rvalid;
  input logic wrd_valid;
  input logic [MQ_ROW_W-1:0] wrd_row;
  input logic [MQ_SLOT_W-1:0] wrd_slot;
  input logic [1:0] wrd_class;
  input logic [1:0] wrd_class_up;
  input logic wrd_rvalid;
  input logic [BANKS-1:0] ra_valid;
  input logic [BANKS-1:0] ra_write;
  input logic [BANKS*MQ_VADDR_W-1:0] ra_addr;
  input logic [BANKS*MQ_UF_W-1:0] ra_wdata;
  input logic [BANKS-1:0] ra_rvalid;
  input logic sl_valid;
  input logic sl_write;
  input logic [SL_INDEX_W-1:0] sl_index;
  input logic sl_rd_valid;
  input logic [SL_INDEX_W-1:0] sl_rd_index;
  input logic sl_rvalid;
  input logic run_start;
  input logic claim_made;
  input logic [MQ_VADDR_W-1:0] claim_addr;
  input logic pass_start;
  input logic pass_odd;
  input logic pass_bound_found;
  input logic root_retire;
  input logic root_parity;
  input logic search_end;
  input logic search_first_run;
  input logic [MQ_VADDR_W-1:0] search_entries;
  input logic frontier_wait;
  input logic walk_trigger;
  input logic start_overflow;
  input logic walk_start;
  input logic walk_done;
  input logic walk_running;
  input logic walk_clear;
  input logic walk_level_start;
  input logic walk_root_retire;
  input logic walk_odd;
  input logic walk_bound_found;
  input logic others_idle;
  input logic ce_valid;
  input logic ce_ready;
  input logic [MQ_LAYER_W-1:0] ce_layer;
  input logic [MQ_ROW_W-1:0] ce_row;
  input logic [MQ_SLOT_W-1:0] ce_slot;
  input logic [MQ_DIR_W-1:0] ce_dir;

  // Peel phase
  logic active;
  logic [2:0] since_reset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      since_reset <= '0;
    end else begin
      if (peel_start) active <= 1'b1;
      if (peel_done) active <= 1'b0;
      if (since_reset != 3'd7) since_reset <= since_reset + 1'b1;
    end
  end

  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) peel_start |-> !active);

  a_done_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n) peel_done |-> active);

  a_ports_quiet_outside_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      !active |-> !(nb_valid || wrd_valid || (|ra_valid) || sl_valid || sl_rd_valid || ce_valid || dl_valid ||
                    rc_valid));

  a_done_with_nothing_pending :
  assert property (@(posedge clk) disable iff (!rst_n) peel_done |-> !ce_valid);

  a_fallback_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) peel_fallback |-> peel_done);

  // Addresses
  a_nb_addr_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) nb_valid |-> int'(nb_addr) < MQ_VERTS);

  // the clear phase must not race a radius clear still on its way
  a_done_after_clears :
  assert property (@(posedge clk) disable iff (!rst_n) peel_done |-> rc_idle && !rc_valid);

  // The running flag picks the clear address
  a_clear_source :
  assert property (@(posedge clk) disable iff (!rst_n) walk_running ? (rc_valid == walk_clear) : !walk_clear);

  a_rc_addr_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) rc_valid |-> int'(rc_addr) < MQ_VERTS);

  a_dl_index_listed :
  assert property (@(posedge clk) disable iff (!rst_n) dl_valid |-> !dl_overflow && int'(dl_index) < int'(dl_count));

  a_dl_answered :
  assert property (@(posedge clk) disable iff (!rst_n || since_reset < 3'd3) $past(dl_valid, 2) |-> dl_rvalid);

  a_sl_index_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) sl_valid |-> int'(sl_index) < SL_DEPTH);

  a_sl_rd_index_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) sl_rd_valid |-> int'(sl_rd_index) < SL_DEPTH);

  a_sl_write_only :
  assert property (@(posedge clk) disable iff (!rst_n) sl_valid |-> sl_write);

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic [MQ_VADDR_W-1:0] addr;
    logic [MQ_UF_W-1:0] wdata;

    assign addr  = ra_addr[bank*MQ_VADDR_W+:MQ_VADDR_W];
    assign wdata = ra_wdata[bank*MQ_UF_W+:MQ_UF_W];

    a_ra_addr_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) ra_valid[bank] |-> int'(addr) < MQ_VERTS);

    a_ra_bank :
    assert property (@(posedge clk) disable iff (!rst_n) ra_valid[bank] |-> addr[0] == 1'(bank));

    // Peel words are 0 or carry 2'b11, which no union-find word does.
    a_ra_peel_word :
    assert property (@(posedge clk) disable iff (!rst_n)
        ra_valid[bank] && ra_write[bank] |-> wdata[15:14] == 2'b11 || wdata == '0);

    a_ra_answered :
    assert property (@(posedge clk) disable iff (!rst_n || since_reset < 3'd3)
        $past(ra_valid[bank] && !ra_write[bank], 2) |-> ra_rvalid[bank]);
  end

  // Last row and slot of the job's graph, wider for both roles of two-patch mode
  int last_row;
  int last_slot;
  logic two_patch_job;

  always_comb begin
    two_patch_job = LSX != 0 && cfg_two_patches;
    last_row = int'(cfg_distance);
    last_slot = (int'(cfg_distance) - 3) / 2;
    if (two_patch_job && job_measured) last_slot = int'(cfg_distance) - 1;
    if (two_patch_job && !job_measured) last_row = 2 * int'(cfg_distance) + 1;
  end

  a_measured_only_with_two_patches :
  assert property (@(posedge clk) disable iff (!rst_n) peel_start && job_measured |-> two_patch_job);

  // Reads name detectors of the job's graph at D_MAX
  int layer_verts;

  always_comb begin
    layer_verts = MQ_PATCH_ROWS * MQ_PATCH_SLOTS;
    if (two_patch_job) layer_verts = job_measured ? MQ_PATCH_ROWS * MQ_SLOTS : MQ_ROWS * MQ_PATCH_SLOTS;
  end

  a_nb_addr_in_graph :
  assert property (@(posedge clk) disable iff (!rst_n)
      nb_valid |-> int'(nb_addr) % MQ_VPL < layer_verts && int'(nb_addr) / MQ_VPL < int'(job_layers));

  a_wrd_request_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      wrd_valid |-> int'(wrd_row) <= last_row && int'(wrd_slot) <= last_slot &&
      wrd_class != 2'd3 && wrd_class_up != 2'd3);

  // Every read is answered after its fixed latency. The answer valids are
  // shared with the growth engine, so only this direction is checked.
  a_nb_answered :
  assert property (@(posedge clk) disable iff (!rst_n || since_reset < 3'd4) $past(nb_valid, 3) |-> nb_rvalid);

  a_wrd_answered :
  assert property (@(posedge clk) disable iff (!rst_n || since_reset < 3'd3) $past(wrd_valid, 2) |-> wrd_rvalid);

  a_sl_answered :
  assert property (@(posedge clk) disable iff (!rst_n || since_reset < 3'd3)
      $past(sl_rd_valid, 2) |-> sl_rvalid);

  // Claims, retires and vertex words of one peel. A detector is claimed at
  // most once in each search run, retired at most once, and at peel_done
  // every claimed detector has been retired and every vertex word that the
  // peel wrote is zero again.
  logic [MQ_VERTS-1:0] claimed_in_run;
  logic [MQ_VERTS-1:0] claimed_in_peel;
  logic [MQ_VERTS-1:0] retired;
  logic [MQ_VERTS-1:0] word_set;

  always_ff @(posedge clk) begin
    if (!rst_n || peel_start) begin
      claimed_in_run <= '0;
      claimed_in_peel <= '0;
      retired <= '0;
      word_set <= '0;
    end else begin
      if (run_start) claimed_in_run <= '0;
      if (claim_made) begin
        claimed_in_run[claim_addr] <= 1'b1;
        claimed_in_peel[claim_addr] <= 1'b1;
      end
      if (rc_valid) retired[rc_addr] <= 1'b1;
      for (int bank = 0; bank < BANKS; bank++) begin
        if (ra_valid[bank] && ra_write[bank])
          word_set[ra_addr[bank*MQ_VADDR_W+:MQ_VADDR_W]] <= ra_wdata[bank*MQ_UF_W+:MQ_UF_W] != '0;
      end
    end
  end

  a_claim_once_per_run :
  assert property (@(posedge clk) disable iff (!rst_n) claim_made && !run_start |-> !claimed_in_run[claim_addr]);

  a_retire_once :
  assert property (@(posedge clk) disable iff (!rst_n) rc_valid |-> !retired[rc_addr]);

  a_retire_claimed :
  assert property (@(posedge clk) disable iff (!rst_n) rc_valid |-> claimed_in_peel[rc_addr]);

  a_done_all_retired :
  assert property (@(posedge clk) disable iff (!rst_n) peel_done |-> claimed_in_peel == retired);

  a_done_words_clear :
  assert property (@(posedge clk) disable iff (!rst_n) peel_done |-> word_set == '0);

  a_root_even :
  assert property (@(posedge clk) disable iff (!rst_n) root_retire |-> !root_parity);

  a_odd_has_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) pass_start && pass_odd |-> pass_bound_found);

  // The first run of a cluster hands over to the tree walk at the walk
  // limit, and a later run, which could not, never waits on the frontier
  // limit.
  a_later_run_below_limit :
  assert property (@(posedge clk) disable iff (!rst_n) !frontier_wait);

  // A start point issues only while the start FIFO has room for it.
  a_start_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) !start_overflow);

  logic walk_pending;

  always_ff @(posedge clk) begin
    if (!rst_n || peel_start) walk_pending <= 1'b0;
    else if (walk_trigger) walk_pending <= 1'b1;
    else if (walk_start) walk_pending <= 1'b0;
  end

  a_walk_takes_over :
  assert property (@(posedge clk) disable iff (!rst_n) peel_done |-> !walk_pending && !walk_running);

  a_walk_runs_alone :
  assert property (@(posedge clk) disable iff (!rst_n) walk_running |-> others_idle);

  // When the walk ends, every detector it claimed has been retired once and
  // every vertex word of the peel is zero again, because nothing else ran.
  a_walk_done_retired :
  assert property (@(posedge clk) disable iff (!rst_n) walk_done |-> (claimed_in_run & ~retired) == '0);

  a_walk_done_words_clear :
  assert property (@(posedge clk) disable iff (!rst_n) walk_done |-> word_set == '0);

  a_walk_odd_has_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) walk_root_retire && walk_odd |-> walk_bound_found);

  // Every level of the walk visits each detector claimed so far at most
  // once, with a bounded number of cycles per visit, so the walk ends.
  localparam int WalkVisitCycles = 64;
  int unsigned walk_claims;
  int unsigned walk_level_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n || walk_start) begin
      walk_claims <= 1;
      walk_level_cycles <= 0;
    end else if (walk_running) begin
      if (claim_made) walk_claims <= walk_claims + 1;
      walk_level_cycles <= walk_level_start ? 0 : walk_level_cycles + 1;
    end
  end

  a_walk_level_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_running |-> walk_level_cycles <= WalkVisitCycles * (walk_claims + 1));

  // Cluster sizes, printed at the end of the run
  int unsigned clusters;
  int unsigned clusters_slow;
  int unsigned cluster_largest;
  longint unsigned cluster_total;

  initial begin
    clusters = 0;
    clusters_slow = 0;
    cluster_largest = 0;
    cluster_total = 0;
  end

  always @(posedge clk) begin
    if (rst_n && search_end && search_first_run) begin
      clusters <= clusters + 1;
      cluster_total <= cluster_total + longint'(search_entries);
      if (int'(search_entries) > SL_DEPTH) clusters_slow <= clusters_slow + 1;
      if (int'(search_entries) > cluster_largest) cluster_largest <= int'(search_entries);
    end
  end

  final begin
    if (clusters != 0)
      $display("INFO peeler: %0d clusters of %0d entries on average, at most %0d, %0d of them over the %0d-entry search list",
               clusters, cluster_total / longint'(clusters), cluster_largest, clusters_slow, SL_DEPTH);
  end

  // Correction edges, on the graph of the job's role and layer modes
  logic [MQ_NBR_MODES_W-1:0] ce_edge;
  logic [MQ_MODES_W-1:0] ce_modes;

  always_comb begin
    ce_modes = mq_layer_modes(ce_layer, job_merge_layer, job_split_layer);
    ce_edge = mq_neighbour_modes(cfg_distance, job_layers, job_top_open, job_bottom_open, job_measured && two_patch_job,
                                 ce_modes, ce_layer, ce_row, ce_slot, ce_dir);
  end

  a_ce_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ce_valid && !ce_ready |=> ce_valid && $stable({ce_layer, ce_row, ce_slot, ce_dir}));

  a_ce_edge_exists :
  assert property (@(posedge clk) disable iff (!rst_n) ce_valid |-> ce_edge[MQ_NBR_MODES_W-1]);

  a_ce_detector_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      ce_valid |-> ce_layer < job_layers && int'(ce_row) <= last_row && int'(ce_slot) <= last_slot);

  // Peel lengths from peel_start to peel_done, printed at the end of the run
  int unsigned peel_length;
  int unsigned peel_count;
  int unsigned peel_longest;
  longint unsigned peel_total;

  initial begin
    peel_count = 0;
    peel_longest = 0;
    peel_total = 0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) peel_length <= 0;
    else if (peel_start) peel_length <= 1;
    else if (active) peel_length <= peel_length + 1;
  end

  always @(posedge clk) begin
    if (rst_n && active && peel_done) begin
      peel_count <= peel_count + 1;
      peel_total <= peel_total + longint'(peel_length);
      if (peel_length > peel_longest) peel_longest <= peel_length;
    end
  end

  final begin
    if (peel_count != 0)
      $display("INFO peeler: %0d peels, %0d cycles from peel_start to peel_done on average, at most %0d", peel_count,
               peel_total / longint'(peel_count), peel_longest);
  end

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({peel_done, nb_valid, wrd_valid, ra_valid, sl_valid, ce_valid, dl_valid, rc_valid}));

endmodule
