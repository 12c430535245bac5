// Peeler. Start points come from the load's defect list, and a listed detector
// starts a breadth-first search over the grown edges only while its radius
// word still holds the defect bit. The search keeps the frontier in the search
// list and the tree in the vertex words, and counts the cluster's defects. A
// post-order walk then emits every edge whose subtree holds an odd number of
// defects, with the boundary detector of an odd cluster counted as one more
// defect, and clears each detector's vertex and radius words as it leaves it.
// If the frontier outgrows the search list, we finish the search level by
// level with walks down the tree links, which keeps the search order.
module mq_peeler (
    clk,
    rst_n,
    cfg_two_patches,
    job_measured,
    job_merge_layer,
    job_split_layer,
    cfg_distance,
    job_type,
    job_layers,
    job_top_open,
    job_bottom_open,
    job_first,
    job_final,
    peel_start,
    peel_done,
    peel_fallback,
    dl_count,
    dl_overflow,
    dl_valid,
    dl_index,
    dl_rvalid,
    dl_addr,
    rc_valid,
    rc_addr,
    rc_idle,
    nb_valid,
    nb_addr,
    nb_rvalid,
    nb_self,
    nb_radius,
    nb_erased,
    wrd_valid,
    wrd_type,
    wrd_row,
    wrd_slot,
    wrd_class,
    wrd_class_up,
    wrd_rvalid,
    wrd_weights,
    ra_valid,
    ra_write,
    ra_addr,
    ra_wdata,
    ra_rvalid,
    ra_rdata,
    sl_valid,
    sl_write,
    sl_index,
    sl_wdata,
    sl_rvalid,
    sl_rdata,
    ce_valid,
    ce_ready,
    ce_layer,
    ce_row,
    ce_slot,
    ce_dir
);

  parameter D_MAX = 17;
  parameter LSX = 0;
  parameter SL_DEPTH = 512;
  parameter TOUCH_INDEX_W = 10;
  `include "mq_defs.vh"

  // union-find banks by address bit 0
  localparam BANKS = 2;

  // neighbourhood entry
  localparam SELF_W = 7;
  localparam SELF_DEFECT_BIT = 5;

  // Vertex word while peeling: {2'b11, parent direction, child mask}. The mask
  // bit of the parent direction is spare. It flags a searched detector during
  // the search and holds the running parity on entry during the peel walk.
  localparam [1:0] WORD_MARK = 2'b11;
  localparam WORD_MARK_LSB = 14;
  localparam WORD_DIR_LSB = 10;

  // Search list, used as a circular queue of two entries per word. Every push
  // rewrites the whole word, so we stop two entries short of full to keep the
  // other half of the word free of live entries.
  localparam SL_INDEX_W = $clog2(SL_DEPTH);
  localparam SL_W = 2 * MQ_VADDR_W;
  localparam ENTRY_W = SL_W / 2;
  localparam QUEUE_W = SL_INDEX_W + 1;
  localparam [QUEUE_W:0] QUEUE_LIMIT = 2 * SL_DEPTH - 2;

  // read tags
  localparam [1:0] TAG_SELF = 2'd0;
  localparam [1:0] TAG_PROBE = 2'd1;

  // outstanding reads of the current detector
  localparam PEND_NB = 0;
  localparam PEND_RA = 1;
  localparam PEND_WRD = 2;
  localparam PEND_CONV = 3;
  localparam PEND_NT = 4;

  // states, shared with mq_peeler_node and mq_peeler_walk
  localparam STATE_W = 5;
  localparam [STATE_W-1:0] ST_IDLE = 5'd0;
  localparam [STATE_W-1:0] ST_SEEK = 5'd1;
  localparam [STATE_W-1:0] ST_SEEK_WAIT = 5'd2;
  localparam [STATE_W-1:0] ST_POP = 5'd3;
  localparam [STATE_W-1:0] ST_POP_WAIT = 5'd4;
  localparam [STATE_W-1:0] ST_NODE_ISSUE = 5'd5;
  localparam [STATE_W-1:0] ST_NODE_WAIT = 5'd6;
  localparam [STATE_W-1:0] ST_EVAL = 5'd7;
  localparam [STATE_W-1:0] ST_PROBE = 5'd8;
  localparam [STATE_W-1:0] ST_CLOSE = 5'd10;
  localparam [STATE_W-1:0] ST_ENTER = 5'd11;
  localparam [STATE_W-1:0] ST_ENTER_WAIT = 5'd12;
  localparam [STATE_W-1:0] ST_NEXT = 5'd13;
  localparam [STATE_W-1:0] ST_LEAVE = 5'd14;
  localparam [STATE_W-1:0] ST_UP_WAIT = 5'd16;
  localparam [STATE_W-1:0] ST_BOUND = 5'd19;
  localparam [STATE_W-1:0] ST_EMIT = 5'd20;
  localparam [STATE_W-1:0] ST_DONE = 5'd21;

  input wire clk;
  input wire rst_n;
  input wire cfg_two_patches;
  input wire job_measured;
  input wire [MQ_MLAYER_W-1:0] job_merge_layer;
  input wire [MQ_MLAYER_W-1:0] job_split_layer;
  input wire [MQ_D_W-1:0] cfg_distance;
  input wire job_type;
  input wire [MQ_LAYER_W-1:0] job_layers;
  input wire job_top_open;
  input wire job_bottom_open;
  input wire job_first;
  input wire job_final;
  input wire peel_start;
  output wire peel_done;
  output wire peel_fallback;

  input wire [TOUCH_INDEX_W:0] dl_count;
  input wire dl_overflow;
  output wire dl_valid;
  output wire [TOUCH_INDEX_W-1:0] dl_index;
  input wire dl_rvalid;
  input wire [MQ_VADDR_W-1:0] dl_addr;

  output wire rc_valid;
  output wire [MQ_VADDR_W-1:0] rc_addr;
  input wire rc_idle;

  output wire nb_valid;
  output wire [MQ_VADDR_W-1:0] nb_addr;
  input wire nb_rvalid;
  input wire [SELF_W-1:0] nb_self;
  input wire [MQ_DIRS*MQ_RADIUS_W-1:0] nb_radius;
  input wire [MQ_DIRS-1:0] nb_erased;

  output wire wrd_valid;
  output wire wrd_type;
  output wire [MQ_ROW_W-1:0] wrd_row;
  output wire [MQ_SLOT_W-1:0] wrd_slot;
  output wire [1:0] wrd_class;
  output wire [1:0] wrd_class_up;
  input wire wrd_rvalid;
  input wire [MQ_DIRS*MQ_WEIGHT_W-1:0] wrd_weights;

  output wire [BANKS-1:0] ra_valid;
  output wire [BANKS-1:0] ra_write;
  output wire [BANKS*MQ_VADDR_W-1:0] ra_addr;
  output wire [BANKS*MQ_UF_W-1:0] ra_wdata;
  input wire [BANKS-1:0] ra_rvalid;
  input wire [BANKS*MQ_UF_W-1:0] ra_rdata;

  output wire sl_valid;
  output wire sl_write;
  output wire [SL_INDEX_W-1:0] sl_index;
  output wire [SL_W-1:0] sl_wdata;
  input wire sl_rvalid;
  input wire [SL_W-1:0] sl_rdata;

  output wire ce_valid;
  input wire ce_ready;
  output wire [MQ_LAYER_W-1:0] ce_layer;
  output wire [MQ_ROW_W-1:0] ce_row;
  output wire [MQ_SLOT_W-1:0] ce_slot;
  output wire [MQ_DIR_W-1:0] ce_dir;

  genvar bank;

  wire [MQ_LAYER_W-1:0] top_layer = job_layers - 1'b1;

  function [1:0] layer_class;
    input [MQ_LAYER_W-1:0] f_layer;
    begin
      if ((f_layer == 0) && job_first) layer_class = MQ_CLASS_FIRST;
      else if ((f_layer == top_layer) && job_final) layer_class = MQ_CLASS_FINAL;
      else layer_class = MQ_CLASS_BULK;
    end
  endfunction


  reg [STATE_W-1:0] state_reg;
  reg [STATE_W-1:0] emit_return_reg;

  // Read tags, one stage per cycle of latency
  reg [1:0] ra_tag_valid_reg;
  reg [1:0] ra_tag_bank_reg;
  reg [1:0] ra_tag_kind_reg[0:1];
  reg [MQ_DIR_W-1:0] ra_tag_dir_reg[0:1];
  reg [MQ_VADDR_W-1:0] ra_tag_addr_reg[0:1];
  reg [1:0] wrd_tag_reg;
  reg [1:0] sl_tag_reg;

  wire nb_back_engine;
  wire ra_answer_bank = ra_tag_bank_reg[1];
  wire [MQ_UF_W-1:0] ra_answer = ra_rdata[ra_answer_bank*MQ_UF_W+:MQ_UF_W];
  wire ra_back = ra_tag_valid_reg[1] && ra_rvalid[ra_answer_bank];
  wire ra_back_self = ra_back && (ra_tag_kind_reg[1] == TAG_SELF);
  wire ra_back_probe = ra_back && (ra_tag_kind_reg[1] == TAG_PROBE);
  wire wrd_back = wrd_tag_reg[1] && wrd_rvalid;
  wire sl_back = sl_tag_reg[1] && sl_rvalid;
  wire ra_back_mark = ra_answer[WORD_MARK_LSB+:2] == WORD_MARK;

  // Engine requests
  reg node_prefetched_reg;
  reg prefetch_back_reg;
  wire prefetch_issue;
  wire cand_valid;
  wire walk_down;
  wire claim_now;
  wire [MQ_DIR_W-1:0] claim_dir;
  wire claim_next;
  wire probe_issue;
  reg [2:0] clear_debt_reg;
  wire seek_next;
  wire engine_nb = ((state_reg == ST_NODE_ISSUE) && !node_prefetched_reg) || prefetch_issue || claim_next ||
      (state_reg == ST_ENTER) || walk_down || ((state_reg == ST_SEEK) && cand_valid) || seek_next;

  // Start points
  wire scan_issue;
  wire [MQ_VADDR_W-1:0] scan_addr;
  wire scan_idle;
  wire cand_pop;
  wire [MQ_VADDR_W-1:0] cand_addr;

  mq_peeler_scan #(
      .D_MAX(D_MAX),
      .LSX  (LSX),
      .TOUCH_INDEX_W(TOUCH_INDEX_W)
  ) scan (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_two_patches(cfg_two_patches),
      .job_measured(job_measured),
      .top_layer(top_layer),
      .start((state_reg == ST_IDLE) && peel_start),
      .list_overflow(dl_overflow),
      .list_count(dl_count),
      .engine_nb(engine_nb),
      .scan_hold(clear_debt_reg != 0),
      .scan_issue(scan_issue),
      .scan_addr(scan_addr),
      .scan_idle(scan_idle),
      .nb_rvalid(nb_rvalid),
      .nb_defect(nb_self[SELF_DEFECT_BIT]),
      .nb_back_engine(nb_back_engine),
      .dl_valid(dl_valid),
      .dl_index(dl_index),
      .dl_rvalid(dl_rvalid),
      .dl_addr(dl_addr),
      .cand_valid(cand_valid),
      .cand_ready(cand_pop),
      .cand_addr(cand_addr)
  );

  // Geometry of the current detector
  reg nt_start;
  wire nt_ahead;
  wire walk_down_ahead;
  wire up_cached;
  wire nt_swap;
  reg [MQ_LAYER_W-1:0] nt_layer_next;
  reg [MQ_ROW_W-1:0] nt_row_next;
  reg [MQ_SLOT_W-1:0] nt_slot_next;
  reg [MQ_VADDR_W-1:0] x_addr_reg;
  reg [MQ_VADDR_W-1:0] next_addr_reg;
  wire [MQ_VADDR_W-1:0] prefetch_addr;
  wire conv_start = ((state_reg == ST_NODE_ISSUE) && !node_prefetched_reg) || prefetch_issue;
  wire conv_done;
  wire [MQ_LAYER_W-1:0] conv_layer;
  wire [MQ_ROW_W-1:0] conv_row;
  wire [MQ_SLOT_W-1:0] conv_slot;
  wire nt_done;
  wire [MQ_LAYER_W-1:0] nt_layer;
  wire [MQ_ROW_W-1:0] nt_row;
  wire [MQ_SLOT_W-1:0] nt_slot;
  wire [MQ_DIRS-1:0] nt_exists;
  wire [MQ_DIRS-1:0] nt_boundary;
  wire [MQ_DIRS-1:0] nt_erased_used;
  wire [MQ_VADDR_W-1:0] nt_addr;
  wire [MQ_DIR_W-1:0] step_dir;
  wire [MQ_LAYER_W-1:0] step_layer;
  wire [MQ_ROW_W-1:0] step_row;
  wire [MQ_SLOT_W-1:0] step_slot;

  mq_peeler_locate #(
      .D_MAX(D_MAX),
      .LSX  (LSX)
  ) locate (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_distance(cfg_distance),
      .job_layers(job_layers),
      .job_top_open(job_top_open),
      .job_bottom_open(job_bottom_open),
      .job_measured(job_measured),
      .job_merge_layer(job_merge_layer),
      .job_split_layer(job_split_layer),
      .conv_start(conv_start),
      .conv_addr(prefetch_issue ? prefetch_addr : x_addr_reg),
      .conv_load(claim_next),
      .conv_load_layer(step_layer),
      .conv_load_row(step_row),
      .conv_load_slot(step_slot),
      .conv_done(conv_done),
      .conv_layer(conv_layer),
      .conv_row(conv_row),
      .conv_slot(conv_slot),
      .nt_start(nt_start),
      .nt_ahead(nt_ahead),
      .nt_swap(nt_swap),
      .nt_layer_next(nt_layer_next),
      .nt_row_next(nt_row_next),
      .nt_slot_next(nt_slot_next),
      .nt_done(nt_done),
      .nt_layer(nt_layer),
      .nt_row(nt_row),
      .nt_slot(nt_slot),
      .nt_exists(nt_exists),
      .nt_boundary(nt_boundary),
      .nt_erased_used(nt_erased_used),
      .nt_addr(nt_addr),
      .step_dir(step_dir),
      .step_layer(step_layer),
      .step_row(step_row),
      .step_slot(step_slot)
  );

  // Detector being searched
  reg [4:0] pending_reg;
  wire [4:0] pending_left;
  reg nt_loaded_reg;
  reg prefetch_ready_reg;
  reg prefetch_half_reg;
  reg ahead_started_reg;
  wire [MQ_DIR_W-1:0] x_dir;
  wire x_defect;
  wire probe_any;
  wire [MQ_DIR_W-1:0] probe_dir;
  wire [MQ_VADDR_W-1:0] probe_addr;

  wire [MQ_DIRS-1:0] child_mask;
  wire bound_any;
  wire [MQ_DIR_W-1:0] bound_first_dir;
  wire [MQ_DIR_W-1:0] ra_dir = ra_answer[WORD_DIR_LSB+:MQ_DIR_W];

  mq_peeler_node #(
      .D_MAX(D_MAX),
      .LSX  (LSX)
  ) node (
      .clk(clk),
      .job_measured(job_measured),
      .state(state_reg),
      .probe_issue(probe_issue),
      .nb_back_engine(nb_back_engine),
      .nb_self(nb_self),
      .nb_radius(nb_radius),
      .nb_erased(nb_erased),
      .wrd_back(wrd_back),
      .wrd_weights(wrd_weights),
      .ra_back_self(ra_back_self),
      .ra_back_probe(ra_back_probe),
      .ra_back_mark(ra_back_mark),
      .ra_dir(ra_dir),
      .ra_tag_dir(ra_tag_dir_reg[1]),
      .nt_exists(nt_exists),
      .nt_boundary(nt_boundary),
      .nt_erased_used(nt_erased_used),
      .nt_odd(nt_row[0]),
      .nt_addr(nt_addr),
      .x_dir(x_dir),
      .x_defect(x_defect),
      .probe_any(probe_any),
      .probe_dir(probe_dir),
      .probe_addr(probe_addr),
      .claim_now(claim_now),
      .claim_dir(claim_dir),
      .child_mask(child_mask),
      .bound_any(bound_any),
      .bound_dir(bound_first_dir)
  );

  // Tree registers
  reg [MQ_VADDR_W-1:0] root_addr_reg;
  reg [MQ_LAYER_W-1:0] root_layer_reg;
  reg [MQ_ROW_W-1:0] root_row_reg;
  reg [MQ_SLOT_W-1:0] root_slot_reg;
  reg root_located_reg;
  reg bound_found_reg;
  reg cluster_odd_reg;
  reg [MQ_VADDR_W-1:0] bound_addr_reg;
  reg [MQ_LAYER_W-1:0] bound_layer_reg;
  reg [MQ_ROW_W-1:0] bound_row_reg;
  reg [MQ_SLOT_W-1:0] bound_slot_reg;
  reg [MQ_DIR_W-1:0] bound_dir_reg;
  reg tree_overflow_reg;
  reg fallback_reg;
  reg walk_search_reg;

  // Queue
  reg [QUEUE_W-1:0] head_reg;
  reg [QUEUE_W-1:0] tail_reg;
  reg [QUEUE_W:0] count_reg;
  reg [ENTRY_W-1:0] pending_entry_reg;

  // The next queued detector is read while the current one is issued, and its
  // own reads start once the current one has taken its answers in ST_EVAL.
  wire prefetch_read = (state_reg == ST_NODE_ISSUE) && !walk_search_reg && (count_reg != 0);
  // An entry arriving in ST_EVAL or ST_PROBE starts its reads in the same cycle.
  wire prefetch_back = sl_back && (state_reg != ST_POP_WAIT);
  assign prefetch_issue = (prefetch_back_reg || prefetch_back) && ((state_reg == ST_EVAL) || (state_reg == ST_PROBE));

  // The prefetched detector's neighbour table is filled into the spare set
  // while the current detector probes, and the two sets swap when it is issued.
  wire search_ahead = prefetch_ready_reg && !ahead_started_reg && !pending_left[PEND_CONV] && !pending_reg[PEND_NT] &&
      !walk_search_reg && ((state_reg == ST_EVAL) || (state_reg == ST_PROBE) || (state_reg == ST_CLOSE));
  wire node_ahead = (state_reg == ST_NODE_ISSUE) && node_prefetched_reg && ahead_started_reg;
  assign nt_swap = node_ahead || walk_down_ahead || up_cached;

  // Once one detector misses the queue, every later one must miss it too, or
  // it would be searched ahead of the first.
  wire queue_open = !walk_search_reg && !tree_overflow_reg && (count_reg < QUEUE_LIMIT);

  // A child claimed while the queue is empty and nothing is prefetched is the
  // next detector searched. It bypasses the queue, and its reads start at once
  // with the coordinates the neighbour table already has.
  reg next_known_reg;
  assign claim_next = claim_now && queue_open && (count_reg == 0) && !next_known_reg;
  wire [ENTRY_W-1:0] claim_entry = ra_tag_addr_reg[1];

  // The close write goes out with the last probe answer, unless that answer
  // claims a child in the same bank, which needs the bank for its own write.
  wire probe_done = (state_reg == ST_PROBE) && !probe_any && !ra_tag_valid_reg[0] &&
      (prefetch_ready_reg || !next_known_reg);
  wire close_now = (state_reg == ST_CLOSE) || (probe_done && !(claim_now && (claim_entry[0] == x_addr_reg[0])));
  wire next_ready = prefetch_ready_reg || claim_next;

  // A claim writes its child's word in the cycle the probe answer arrives, so a
  // probe read for the same bank waits a cycle.
  assign probe_issue = (state_reg == ST_PROBE) && probe_any && !(claim_now && (probe_addr[0] == claim_entry[0]));

  wire head_odd = (state_reg == ST_POP_WAIT) ? head_reg[0] : prefetch_half_reg;
  // Entries are zero-extended window addresses.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ENTRY_W-1:0] head_entry = head_odd ? sl_rdata[SL_W-1-:ENTRY_W] : sl_rdata[ENTRY_W-1:0];
  /* verilator lint_on UNUSEDSIGNAL */
  assign prefetch_addr = prefetch_back_reg ? next_addr_reg : head_entry[MQ_VADDR_W-1:0];

  // Tree walk
  wire answers_in;
  wire enter_ready;
  wire [MQ_VADDR_W-1:0] cur_addr;
  wire [MQ_DIR_W-1:0] cur_dir;
  wire [MQ_DIR_W-1:0] move_dir;
  wire [MQ_DIRS-1:0] cur_children;
  wire [MQ_VADDR_W-1:0] up_addr;
  wire [MQ_VADDR_W-1:0] down_addr;
  wire cur_is_root;
  wire parent_cached;
  wire parent_done;
  wire dive;
  wire cur_searched;
  wire children_any;
  wire at_level;
  wire level_seen;
  wire parity;
  wire emit_now;

  wire bound_flip = cluster_odd_reg && bound_found_reg;

  // Walk moves, which read the next detector's words at once
  wire walk_up = (state_reg == ST_LEAVE) && !cur_is_root;
  assign walk_down = ((state_reg == ST_NEXT) && children_any && !(walk_search_reg && at_level)) || dive;

  // The peel walk fills a child's neighbour table into the spare set and swaps,
  // which keeps the parent's table. A child left straight after its entry swaps
  // back and takes the parent's word from the walk, so it reads nothing.
  assign walk_down_ahead = walk_down && !walk_search_reg;
  assign up_cached = walk_up && parent_cached;
  assign nt_ahead = search_ahead || walk_down_ahead;

  // Far-end coordinates of a claimed child or of the walk's next detector
  assign step_dir = (state_reg == ST_PROBE) ? claim_dir : move_dir;

  // A cached parent with no child left is left in the next cycle.
  wire [STATE_W-1:0] up_state = !parent_cached ? ST_UP_WAIT : parent_done ? ST_LEAVE : ST_NEXT;

  // Leaving a detector retires it. Its clear shares the cycle with the parent
  // read when the two sit in different banks, and otherwise waits one cycle,
  // in which the walk only waits for its reads.
  wire retire = (state_reg == ST_LEAVE) && !walk_search_reg;
  wire clear_now = retire && (cur_is_root || parent_cached || (up_addr[0] != cur_addr[0]));
  reg clear_held_reg;
  reg [MQ_VADDR_W-1:0] clear_held_addr_reg;
  wire clear_valid = clear_now || clear_held_reg;
  wire [MQ_VADDR_W-1:0] clear_addr = clear_held_reg ? clear_held_addr_reg : cur_addr;

  // The running parity on entry is kept in the child-mask bit of the parent
  // direction, which is never a child. When the walk goes down in the same
  // cycle, the write moves to the other bank's port.
  wire parity_write = (state_reg == ST_ENTER_WAIT) && enter_ready && !walk_search_reg && !cur_is_root &&
      (cur_children != 0);
  wire [MQ_UF_W-1:0] parity_word = {WORD_MARK, cur_dir, cur_children | (mq_dir_bit(cur_dir) & {MQ_DIRS{parity}})};
  wire parity_second = parity_write && dive;

  // Second raw request, a clear, a claim or a parity write
  wire second_valid = clear_valid || claim_now || parity_second;
  wire [MQ_VADDR_W-1:0] second_addr = claim_now ? claim_entry[MQ_VADDR_W-1:0] : parity_second ? cur_addr : clear_addr;
  wire [MQ_UF_W-1:0] second_wdata = claim_now ? {WORD_MARK, mq_reverse_dir(claim_dir), {MQ_DIRS{1'b0}}} :
      parity_second ? parity_word : {MQ_UF_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) clear_held_reg <= 1'b0;
    else clear_held_reg <= retire && !clear_now;
  end

  always @(posedge clk) begin
    if (retire) clear_held_addr_reg <= cur_addr;
  end

  // The growth engine writes a queued radius clear in a cycle without a
  // neighbourhood read, so the scan waits until every clear has had one.
  always @(posedge clk) begin
    if (!rst_n) clear_debt_reg <= 3'd0;
    else clear_debt_reg <= clear_debt_reg + {2'b00, clear_valid} - {2'b00, !nb_valid && (clear_debt_reg != 0)};
  end

  mq_peeler_walk #(
      .D_MAX(D_MAX),
      .LSX  (LSX)
  ) walk (
      .clk(clk),
      .rst_n(rst_n),
      .job_measured(job_measured),
      .state(state_reg),
      .walk_start((state_reg == ST_POP) && (count_reg == 0)),
      .walk_search(walk_search_reg),
      .enter_ready(enter_ready),
      .root_addr(root_addr_reg),
      .bound_addr(bound_addr_reg),
      .bound_layer(bound_layer_reg),
      .bound_row(bound_row_reg),
      .bound_slot(bound_slot_reg),
      .bound_dir(bound_dir_reg),
      .bound_flip(bound_flip),
      .ra_back_self(ra_back_self),
      .ra_dir(ra_dir),
      .ra_mask(ra_answer[MQ_DIRS-1:0]),
      .nb_back_engine(nb_back_engine),
      .nb_defect(nb_self[SELF_DEFECT_BIT]),
      .nt_layer(nt_layer),
      .nt_row(nt_row),
      .nt_slot(nt_slot),
      .nt_addr(nt_addr),
      .cur_addr(cur_addr),
      .cur_dir(cur_dir),
      .move_dir(move_dir),
      .up_addr(up_addr),
      .down_addr(down_addr),
      .cur_children(cur_children),
      .cur_is_root(cur_is_root),
      .parent_cached(parent_cached),
      .parent_done(parent_done),
      .dive(dive),
      .cur_searched(cur_searched),
      .children_any(children_any),
      .at_level(at_level),
      .level_seen(level_seen),
      .parity(parity),
      .emit_now(emit_now),
      .ce_valid(ce_valid),
      .ce_ready(ce_ready),
      .ce_layer(ce_layer),
      .ce_row(ce_row),
      .ce_slot(ce_slot),
      .ce_dir(ce_dir)
  );

  // Port requests of the engine
  reg ra_valid_next;
  reg ra_write_next;
  reg [1:0] ra_kind_next;
  reg [MQ_DIR_W-1:0] ra_tag_dir_next;
  reg [MQ_VADDR_W-1:0] ra_addr_next;
  reg [MQ_UF_W-1:0] ra_wdata_next;
  reg sl_valid_next;
  reg sl_write_next;
  reg [SL_INDEX_W-1:0] sl_index_next;
  reg [SL_W-1:0] sl_wdata_next;
  reg [MQ_VADDR_W-1:0] nb_addr_next;

  always @(*) begin
    ra_valid_next = 1'b0;
    ra_write_next = 1'b0;
    ra_kind_next = TAG_SELF;
    ra_tag_dir_next = probe_dir;
    ra_addr_next = cur_addr;
    ra_wdata_next = {MQ_UF_W{1'b0}};
    sl_valid_next = 1'b0;
    sl_write_next = 1'b0;
    sl_index_next = head_reg[QUEUE_W-1:1];
    sl_wdata_next = {SL_W{1'b0}};
    nb_addr_next = scan_addr;
    case (state_reg)
      ST_SEEK: begin
        if (cand_valid) nb_addr_next = cand_addr;
      end
      ST_SEEK_WAIT: begin
        if (seek_next) nb_addr_next = cand_addr;
        if (nb_back_engine && nb_self[SELF_DEFECT_BIT]) begin
          ra_valid_next = 1'b1;
          ra_write_next = 1'b1;
          ra_addr_next = x_addr_reg;
          ra_wdata_next = {WORD_MARK, MQ_DIR_NONE, {MQ_DIRS{1'b0}}};
        end
      end
      ST_POP: begin
        sl_valid_next = count_reg != 0;
      end
      ST_NODE_ISSUE: begin
        sl_valid_next = prefetch_read;
        ra_valid_next = 1'b1;
        ra_addr_next = x_addr_reg;
        if (!node_prefetched_reg) nb_addr_next = x_addr_reg;
      end
      ST_PROBE: begin
        ra_valid_next = probe_issue;
        ra_kind_next = TAG_PROBE;
        ra_addr_next = probe_addr;
        if (close_now) begin
          ra_valid_next = 1'b1;
          ra_write_next = 1'b1;
          ra_addr_next = x_addr_reg;
          ra_wdata_next = {WORD_MARK, x_dir, child_mask | mq_dir_bit(x_dir)};
        end
        if (claim_now) begin
          sl_valid_next = queue_open && !claim_next;
          sl_write_next = 1'b1;
          sl_index_next = tail_reg[QUEUE_W-1:1];
          sl_wdata_next = tail_reg[0] ? {claim_entry, pending_entry_reg} : {{ENTRY_W{1'b0}}, claim_entry};
        end
      end
      ST_CLOSE: begin
        ra_valid_next = 1'b1;
        ra_write_next = 1'b1;
        ra_addr_next = x_addr_reg;
        ra_wdata_next = {WORD_MARK, x_dir, child_mask | mq_dir_bit(x_dir)};
      end
      ST_ENTER: begin
        ra_valid_next = 1'b1;
        nb_addr_next = cur_addr;
      end
      ST_ENTER_WAIT: begin
        if (dive) begin
          ra_valid_next = 1'b1;
          ra_addr_next = down_addr;
          nb_addr_next = down_addr;
        end else if (parity_write) begin
          ra_valid_next = 1'b1;
          ra_write_next = 1'b1;
          ra_wdata_next = parity_word;
        end
      end
      ST_NEXT: begin
        ra_valid_next = walk_down;
        ra_addr_next = down_addr;
        if (walk_down) nb_addr_next = down_addr;
      end
      ST_LEAVE: begin
        ra_valid_next = walk_up && !parent_cached;
        ra_addr_next = up_addr;
      end
      default: ;
    endcase
    if (prefetch_issue) nb_addr_next = prefetch_addr;
    if (claim_next) nb_addr_next = claim_entry[MQ_VADDR_W-1:0];
  end

  // Outstanding reads of the current detector
  reg [4:0] pending_set;
  wire [4:0] pending_clear = {nt_done, conv_done, wrd_back, ra_back_self, nb_back_engine};

  // Answers are registered as they arrive, so a wait can end in the cycle of
  // its last answer. ST_ENTER_WAIT acts in that cycle itself, so there only the
  // neighbourhood answer may still be arriving, and its defect bit is taken
  // straight from the port.
  assign pending_left = pending_reg & ~pending_clear;
  assign answers_in = pending_left == 5'd0;
  assign enter_ready = ((pending_reg & ~(5'd1 << PEND_NB)) == 5'd0) && !pending_left[PEND_NB];

  always @(*) begin
    pending_set = 5'd0;
    if (search_ahead) pending_set[PEND_NT] = 1'b1;
    if (prefetch_issue || claim_next) begin
      pending_set[PEND_NB] = 1'b1;
      pending_set[PEND_CONV] = 1'b1;
      pending_set[PEND_WRD] = 1'b1;
    end
    case (state_reg)
      ST_NODE_ISSUE: begin
        pending_set[PEND_NT] = !node_ahead;
        if (!node_prefetched_reg) begin
          pending_set[PEND_NB] = 1'b1;
          pending_set[PEND_CONV] = 1'b1;
          pending_set[PEND_WRD] = 1'b1;
        end
      end
      default: ;
    endcase
    if ((state_reg == ST_ENTER) || walk_down) begin
      pending_set[PEND_NB] = 1'b1;
      pending_set[PEND_RA] = 1'b1;
      pending_set[PEND_NT] = 1'b1;
    end
    if (walk_up && !parent_cached) begin
      pending_set[PEND_RA] = 1'b1;
      pending_set[PEND_NT] = 1'b1;
    end
  end

  // Main sequence
  always @(*) begin
    nt_start = 1'b0;
    nt_layer_next = step_layer;
    nt_row_next = step_row;
    nt_slot_next = step_slot;
    // A prefetched detector whose coordinates are ready starts its neighbour
    // table together with its vertex word read.
    if ((((state_reg == ST_NODE_ISSUE) && node_prefetched_reg && !ahead_started_reg) ||
         ((state_reg == ST_NODE_WAIT) && !nt_loaded_reg)) && !pending_left[PEND_CONV]) begin
      nt_start = 1'b1;
      nt_layer_next = conv_layer;
      nt_row_next = conv_row;
      nt_slot_next = conv_slot;
    end else if (search_ahead) begin
      nt_layer_next = conv_layer;
      nt_row_next = conv_row;
      nt_slot_next = conv_slot;
    end else if (state_reg == ST_ENTER) begin
      // every walk enters at the root
      nt_start = 1'b1;
      nt_layer_next = root_layer_reg;
      nt_row_next = root_row_reg;
      nt_slot_next = root_slot_reg;
    end else if (walk_down) begin
      nt_start = walk_search_reg;
    end else if (walk_up) begin
      nt_start = !parent_cached;
    end
  end

  // A candidate that starts no search hands over to the next one at once.
  assign seek_next = (state_reg == ST_SEEK_WAIT) && nb_back_engine && !nb_self[SELF_DEFECT_BIT] && cand_valid;
  assign cand_pop = ((state_reg == ST_SEEK) && cand_valid) || seek_next;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      emit_return_reg <= ST_IDLE;
      pending_reg <= 5'd0;
      fallback_reg <= 1'b0;
      walk_search_reg <= 1'b0;
      tree_overflow_reg <= 1'b0;
      node_prefetched_reg <= 1'b0;
      prefetch_back_reg <= 1'b0;
      prefetch_ready_reg <= 1'b0;
      nt_loaded_reg <= 1'b0;
      ahead_started_reg <= 1'b0;
      count_reg <= {(QUEUE_W + 1) {1'b0}};
    end else begin
      pending_reg <= (pending_reg & ~pending_clear) | pending_set;
      if (prefetch_back) prefetch_back_reg <= 1'b1;
      if (prefetch_issue) prefetch_back_reg <= 1'b0;
      if (prefetch_issue || claim_next) prefetch_ready_reg <= 1'b1;
      if (state_reg == ST_NODE_ISSUE) nt_loaded_reg <= nt_start || node_ahead;
      if (search_ahead) ahead_started_reg <= 1'b1;
      if (state_reg == ST_NODE_ISSUE) ahead_started_reg <= 1'b0;
      if (nt_start && (state_reg == ST_NODE_WAIT)) nt_loaded_reg <= 1'b1;

      case (state_reg)
        ST_IDLE: begin
          if (peel_start) begin
            state_reg <= ST_SEEK;
            fallback_reg <= 1'b0;
          end
        end

        // The clear phase writes whole radius rows. A queued radius clear that
        // read its row before such a write would put the old word back, so we
        // hold peel_done until the last clear has landed.
        ST_SEEK: begin
          if (cand_valid) state_reg <= ST_SEEK_WAIT;
          else if (scan_idle && rc_idle) state_reg <= ST_DONE;
        end

        ST_SEEK_WAIT: begin
          tree_overflow_reg <= 1'b0;
          if (nb_back_engine) begin
            if (nb_self[SELF_DEFECT_BIT]) begin
              count_reg <= {(QUEUE_W + 1) {1'b0}};
              node_prefetched_reg <= 1'b0;
              state_reg <= ST_NODE_ISSUE;
            end else if (!seek_next) begin
              state_reg <= ST_SEEK;
            end
          end
        end

        ST_POP: begin
          if (count_reg != 0) begin
            state_reg <= ST_POP_WAIT;
          end else begin
            walk_search_reg <= tree_overflow_reg;
            state_reg <= ST_ENTER;
          end
        end

        ST_POP_WAIT: begin
          if (sl_back) begin
            count_reg <= count_reg - 1'b1;
            node_prefetched_reg <= 1'b0;
            state_reg <= ST_NODE_ISSUE;
          end
        end

        // The detector's own word is not waited for, because only the probes
        // and ST_CLOSE need its parent direction.
        ST_NODE_ISSUE: begin
          if (prefetch_read) count_reg <= count_reg - 1'b1;
          if (node_ahead && answers_in) state_reg <= ST_EVAL;
          else state_reg <= ST_NODE_WAIT;
        end

        ST_NODE_WAIT: begin
          if (answers_in) state_reg <= ST_EVAL;
        end

        ST_EVAL: begin
          state_reg <= ST_PROBE;
        end

        ST_PROBE: begin
          if (claim_now) begin
            if (queue_open) begin
              if (!claim_next) count_reg <= count_reg + 1'b1;
            end else if (!walk_search_reg) begin
              tree_overflow_reg <= 1'b1;
              fallback_reg <= 1'b1;
            end
          end
          // The last probe answer may claim in this cycle. A prefetch must be
          // issued before the close decides where to go.
          if (probe_done && !close_now) state_reg <= ST_CLOSE;
        end

        ST_CLOSE: ;

        ST_ENTER: state_reg <= ST_ENTER_WAIT;

        ST_ENTER_WAIT: begin
          if (dive) begin
            state_reg <= ST_ENTER_WAIT;
          end else if (enter_ready) begin
            if (!walk_search_reg && (cur_children == 0)) state_reg <= ST_LEAVE;
            else if (!walk_search_reg || !at_level) state_reg <= ST_NEXT;
            else if (cur_searched) state_reg <= ST_LEAVE;
            else begin
              node_prefetched_reg <= 1'b0;
              state_reg <= ST_NODE_ISSUE;
            end
          end
        end

        ST_NEXT: begin
          if (walk_down) state_reg <= ST_ENTER_WAIT;
          else state_reg <= ST_LEAVE;
        end

        ST_LEAVE: begin
          if (cur_is_root && walk_search_reg) begin
            if (!level_seen) walk_search_reg <= 1'b0;
            state_reg <= ST_ENTER;
          end else if (cur_is_root) begin
            if (bound_flip) state_reg <= ST_BOUND;
            else state_reg <= ST_SEEK;
          end else if (emit_now) begin
            emit_return_reg <= up_state;
            state_reg <= ST_EMIT;
          end else begin
            state_reg <= up_state;
          end
        end

        ST_UP_WAIT: begin
          if (answers_in) state_reg <= ST_NEXT;
        end

        ST_BOUND: begin
          emit_return_reg <= ST_SEEK;
          state_reg <= ST_EMIT;
        end

        ST_EMIT: begin
          if (ce_valid && ce_ready) state_reg <= emit_return_reg;
        end

        default: state_reg <= ST_IDLE;
      endcase

      if (close_now) begin
        node_prefetched_reg <= next_ready;
        prefetch_ready_reg <= 1'b0;
        if (walk_search_reg) state_reg <= ST_LEAVE;
        else if (next_ready) state_reg <= ST_NODE_ISSUE;
        else state_reg <= ST_POP;
      end
    end
  end

  // Search registers
  always @(posedge clk) begin
    if (cand_pop) begin
      root_addr_reg <= cand_addr;
      x_addr_reg <= cand_addr;
    end

    // the root is searched first and never queued
    if (state_reg == ST_SEEK_WAIT) begin
      head_reg <= {QUEUE_W{1'b0}};
      tail_reg <= {QUEUE_W{1'b0}};
      root_located_reg <= 1'b0;
      bound_found_reg <= 1'b0;
      cluster_odd_reg <= 1'b0;
    end

    if ((state_reg == ST_EVAL) && x_defect) cluster_odd_reg <= !cluster_odd_reg;

    if ((state_reg == ST_POP_WAIT) && sl_back) begin
      x_addr_reg <= head_entry[MQ_VADDR_W-1:0];
      head_reg <= head_reg + 1'b1;
    end

    if (prefetch_read) begin
      head_reg <= head_reg + 1'b1;
      prefetch_half_reg <= head_reg[0];
    end
    if (sl_back && (state_reg != ST_POP_WAIT)) next_addr_reg <= head_entry[MQ_VADDR_W-1:0];
    if (claim_next) next_addr_reg <= claim_entry[MQ_VADDR_W-1:0];
    if (state_reg == ST_NODE_ISSUE) next_known_reg <= prefetch_read;
    if (claim_next) next_known_reg <= 1'b1;
    if (close_now && next_ready) x_addr_reg <= claim_next ? claim_entry[MQ_VADDR_W-1:0] : next_addr_reg;

    if (claim_now && queue_open && !claim_next) begin
      tail_reg <= tail_reg + 1'b1;
      pending_entry_reg <= claim_entry;
    end

    // the root is the first detector searched
    if (close_now && !root_located_reg) begin
      root_located_reg <= 1'b1;
      root_layer_reg <= nt_layer;
      root_row_reg <= nt_row;
      root_slot_reg <= nt_slot;
    end

    if (close_now) begin
      if (!bound_found_reg && bound_any) begin
        bound_found_reg <= 1'b1;
        bound_addr_reg <= x_addr_reg;
        bound_layer_reg <= nt_layer;
        bound_row_reg <= nt_row;
        bound_slot_reg <= nt_slot;
        bound_dir_reg <= bound_first_dir;
      end
    end

    // a level walk searches the detectors at its level that are not yet searched
    if ((state_reg == ST_ENTER_WAIT) && enter_ready && walk_search_reg && at_level && !cur_searched)
      x_addr_reg <= cur_addr;
  end

  // Tag pipelines
  always @(posedge clk) begin
    if (!rst_n) begin
      ra_tag_valid_reg <= 2'b00;
      wrd_tag_reg <= 2'b00;
      sl_tag_reg <= 2'b00;
    end else begin
      ra_tag_valid_reg <= {ra_tag_valid_reg[0], ra_valid_next && !ra_write_next};
      wrd_tag_reg <= {wrd_tag_reg[0], conv_done};
      sl_tag_reg <= {sl_tag_reg[0], sl_valid_next && !sl_write_next};
    end
  end

  always @(posedge clk) begin
    ra_tag_bank_reg <= {ra_tag_bank_reg[0], ra_addr_next[0]};
    ra_tag_kind_reg[0] <= ra_kind_next;
    ra_tag_kind_reg[1] <= ra_tag_kind_reg[0];
    ra_tag_dir_reg[0] <= ra_tag_dir_next;
    ra_tag_dir_reg[1] <= ra_tag_dir_reg[0];
    ra_tag_addr_reg[0] <= ra_addr_next;
    ra_tag_addr_reg[1] <= ra_tag_addr_reg[0];
  end

  assign peel_done = state_reg == ST_DONE;
  assign peel_fallback = (state_reg == ST_DONE) && fallback_reg;

  assign nb_valid = engine_nb || scan_issue;
  assign nb_addr = nb_addr_next;

  assign wrd_valid = conv_done;
  assign wrd_type = job_type;
  assign wrd_row = conv_row;
  assign wrd_slot = conv_slot;
  assign wrd_class = layer_class(conv_layer);
  // The layer above is never layer 0, and a detector never lies above the top.
  assign wrd_class_up = ((conv_layer == top_layer - 1'b1) && job_final) ? MQ_CLASS_FINAL : MQ_CLASS_BULK;

  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      localparam [0:0] BANK = bank;
      wire own = ra_valid_next && (ra_addr_next[0] == BANK);
      wire second = second_valid && (second_addr[0] == BANK) && !own;
      assign ra_valid[bank] = own || second;
      assign ra_write[bank] = own ? ra_write_next : 1'b1;
      assign ra_addr[bank*MQ_VADDR_W+:MQ_VADDR_W] = own ? ra_addr_next : second_addr;
      assign ra_wdata[bank*MQ_UF_W+:MQ_UF_W] = own ? ra_wdata_next : second_wdata;
    end
  endgenerate

  assign rc_valid = clear_valid;
  assign rc_addr = clear_addr;

  assign sl_valid = sl_valid_next;
  assign sl_write = sl_write_next;
  assign sl_index = sl_index_next;
  assign sl_wdata = sl_wdata_next;

endmodule
