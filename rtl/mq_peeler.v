// Peeler. Start points come from the load's defect list, or from a radius scan
// after a touched-list overflow, and a defect whose vertex word is not yet
// claimed becomes the root of a cluster. The search pipeline builds the
// cluster's breadth-first tree in the search list, and the pass pipeline reads
// the list back in reverse and emits the correction while the next cluster is
// searched. A cluster larger than the list is searched again for every chunk
// of the list size, from its last chunk down, which keeps the search order.
// A cluster whose frontier does not fit the list is peeled by the tree walk.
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
    weight_gap,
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
    sl_rd_valid,
    sl_rd_index,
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

  localparam BANKS = 2;
  localparam SELF_W = 7;
  localparam SELF_DEFECT_BIT = 5;

  // Search list entries {defect, parent direction, layer, row, slot}, and
  // indices of a cluster's entries in search order
  localparam SL_INDEX_W = $clog2(SL_DEPTH);
  localparam SL_W = 2 * MQ_VADDR_W;
  localparam INDEX_W = MQ_VADDR_W;
  localparam ENTRY_W = 1 + MQ_DIR_W + MQ_LAYER_W + MQ_ROW_W + MQ_SLOT_W;
  localparam [INDEX_W-1:0] DEPTH = SL_DEPTH[INDEX_W-1:0];

  // The circular list of the slow path keeps this many entries free for the
  // detectors between issue and their defect-bit rewrite.
  localparam FRONTIER_MARGIN = 8;
  localparam [INDEX_W-1:0] FRONTIER_LIMIT = DEPTH - FRONTIER_MARGIN[INDEX_W-1:0];

  // The first run of a cluster hands over to the tree walk at a lower limit,
  // so that a later run, which repeats its order with other stalls, has
  // this much room before it would wait on the frontier limit.
  localparam WALK_SLACK = 16;
  localparam [INDEX_W-1:0] WALK_LIMIT = FRONTIER_LIMIT - WALK_SLACK[INDEX_W-1:0];

  // vertex words of the peel
  localparam TOGGLE_BIT = 13;
  localparam EPOCH_BIT = 12;

  // issue queue and start points
  localparam QUEUE_DEPTH = 4;
  localparam QUEUE_W = MQ_LAYER_W + MQ_ROW_W + MQ_SLOT_W + MQ_DIR_W;
  localparam START_DEPTH = 2;
  localparam CLAIM_HISTORY = 5;
  localparam STAGES_START = 5;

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

  input wire weight_gap;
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
  output wire sl_rd_valid;
  output wire [SL_INDEX_W-1:0] sl_rd_index;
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
  wire unused_ports = ^{nb_rvalid, wrd_rvalid, ra_rvalid, sl_rvalid};

  // Peel phase
  reg running_reg;
  reg fallback_reg;
  reg done_reg;

  // Search of the current cluster
  reg search_reg;
  reg root_sent_reg;
  reg slow_reg;
  reg epoch_reg;
  reg later_run_reg;
  reg restart_reg;
  reg handoff_reg;
  reg walk_pending_reg;
  reg walk_running_reg;
  reg [SL_INDEX_W-1:0] base_reg;
  reg [SL_INDEX_W-1:0] next_base_reg;
  reg [INDEX_W-1:0] tail_reg;
  reg [INDEX_W-1:0] fill_reg;
  reg [INDEX_W-1:0] issued_reg;
  reg [INDEX_W-1:0] stop_reg;
  reg [INDEX_W-1:0] chunk_low;
  reg [INDEX_W-1:0] chunk_high;
  reg [MQ_VADDR_W-1:0] root_addr_reg;
  reg [MQ_LAYER_W-1:0] root_layer_reg;
  reg [MQ_ROW_W-1:0] root_row_reg;
  reg [MQ_SLOT_W-1:0] root_slot_reg;
  reg odd_reg;
  reg bound_found_reg;
  reg [INDEX_W-1:0] bound_index_reg;
  reg [MQ_LAYER_W-1:0] bound_layer_reg;
  reg [MQ_ROW_W-1:0] bound_row_reg;
  reg [MQ_SLOT_W-1:0] bound_slot_reg;
  reg [MQ_DIR_W-1:0] bound_dir_reg;

  // Pass of the cluster before
  wire pass_busy;
  wire pass_ce_idle;
  reg [SL_INDEX_W-1:0] pass_base_reg;

  // Candidates
  wire scan_issue;
  wire [MQ_VADDR_W-1:0] scan_addr;
  wire scan_idle;
  wire cand_valid;
  wire cand_pop;
  wire [MQ_VADDR_W-1:0] cand_addr;
  wire unused_nb_back_engine;
  wire front_issue;

  mq_peeler_scan #(
      .D_MAX(D_MAX),
      .LSX(LSX),
      .TOUCH_INDEX_W(TOUCH_INDEX_W)
  ) scan (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_two_patches(cfg_two_patches),
      .job_measured(job_measured),
      .top_layer(top_layer),
      .start(!running_reg && peel_start),
      .list_overflow(dl_overflow),
      .list_count(dl_count),
      .engine_nb(front_issue),
      .scan_hold(1'b0),
      .scan_issue(scan_issue),
      .scan_addr(scan_addr),
      .scan_idle(scan_idle),
      .nb_rvalid(nb_rvalid),
      .nb_defect(nb_self[SELF_DEFECT_BIT]),
      .nb_back_engine(unused_nb_back_engine),
      .dl_valid(dl_valid),
      .dl_index(dl_index),
      .dl_rvalid(dl_rvalid),
      .dl_addr(dl_addr),
      .cand_valid(cand_valid),
      .cand_ready(cand_pop),
      .cand_addr(cand_addr)
  );

  // Search front outputs
  wire [MQ_VADDR_W-1:0] issue_addr;
  wire [2:0] front_flight;
  wire [2:0] eval_room;
  wire eval_valid;
  wire eval_start;
  wire [MQ_VADDR_W-1:0] eval_addr;
  wire [MQ_LAYER_W-1:0] eval_layer;
  wire [MQ_ROW_W-1:0] eval_row;
  wire [MQ_SLOT_W-1:0] eval_slot;
  wire [MQ_DIR_W-1:0] eval_parent_dir;
  reg [INDEX_W-1:0] eval_index;
  wire [MQ_DIRS-1:0] eval_children;
  wire eval_defect;
  wire [MQ_DIR_W-1:0] eval_bound_dir;

  // Start points. A candidate's address is converted to coordinates, and the
  // candidate is then evaluated by the front in a cycle the search leaves
  // free, with a read of its vertex word. A defect waits in the start FIFO
  // with its grown edges, so a new cluster starts without a read of its own.
  // Claims made after the vertex-word read mark the candidate as claimed.
  reg [1:0] convert_reg;
  reg [MQ_VADDR_W-1:0] convert_addr_reg[0:1];
  reg staged_reg;
  reg [MQ_VADDR_W-1:0] staged_addr_reg;
  reg [MQ_LAYER_W-1:0] staged_layer_reg;
  reg [MQ_ROW_W-1:0] staged_row_reg;
  reg [MQ_SLOT_W-1:0] staged_slot_reg;
  wire conv_valid;
  wire [MQ_LAYER_W-1:0] conv_layer;
  wire [MQ_ROW_W-1:0] conv_row;
  wire [MQ_SLOT_W-1:0] conv_slot;

  assign cand_pop = cand_valid && (convert_reg == 2'b00) && !staged_reg;

  mq_peeler_convert #(
      .D_MAX(D_MAX),
      .LSX  (LSX)
  ) convert (
      .clk(clk),
      .rst_n(rst_n),
      .job_measured(job_measured),
      .in_valid(cand_pop),
      .in_addr(cand_addr),
      .out_valid(conv_valid),
      .out_layer(conv_layer),
      .out_row(conv_row),
      .out_slot(conv_slot)
  );

  wire start_issue;

  always @(posedge clk) begin
    if (!rst_n) begin
      convert_reg <= 2'b00;
      staged_reg  <= 1'b0;
    end else begin
      convert_reg <= {convert_reg[0], cand_pop};
      if (conv_valid) staged_reg <= 1'b1;
      else if (start_issue) staged_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    convert_addr_reg[0] <= cand_addr;
    convert_addr_reg[1] <= convert_addr_reg[0];
    if (conv_valid) begin
      staged_addr_reg  <= convert_addr_reg[1];
      staged_layer_reg <= conv_layer;
      staged_row_reg   <= conv_row;
      staged_slot_reg  <= conv_slot;
    end
  end

  // Claims of the last cycles, for a start point whose read was in flight
  wire claim_now;
  wire [MQ_VADDR_W-1:0] claim_now_addr;
  reg [CLAIM_HISTORY-1:0] history_valid_reg;
  reg [MQ_VADDR_W-1:0] history_addr_reg[0:CLAIM_HISTORY-1];
  integer past;

  always @(posedge clk) begin
    if (!rst_n) history_valid_reg <= {CLAIM_HISTORY{1'b0}};
    else history_valid_reg <= {history_valid_reg[CLAIM_HISTORY-2:0], claim_now};
  end

  always @(posedge clk) begin
    history_addr_reg[0] <= claim_now_addr;
    for (past = 1; past < CLAIM_HISTORY; past = past + 1) history_addr_reg[past] <= history_addr_reg[past-1];
  end

  // Vertex word of a start point, two cycles after its issue, kept as a
  // claimed flag until the evaluation
  reg [STAGES_START:1] start_flight_reg;
  reg [1:0] start_bank_reg;
  reg start_claimed_reg[3:STAGES_START];
  wire [MQ_UF_W-1:0] start_word = ra_rdata[start_bank_reg[1]*MQ_UF_W+:MQ_UF_W];

  always @(posedge clk) begin
    if (!rst_n) start_flight_reg <= {STAGES_START{1'b0}};
    else start_flight_reg <= {start_flight_reg[STAGES_START-1:1], start_issue};
  end

  always @(posedge clk) begin
    start_bank_reg <= {start_bank_reg[0], staged_addr_reg[0]};
    start_claimed_reg[3] <= (start_word == {MQ_UF_W{1'b0}}) || (start_word[MQ_UF_W-1-:2] == 2'b11);
    start_claimed_reg[4] <= start_claimed_reg[3];
    start_claimed_reg[5] <= start_claimed_reg[4];
  end

  reg start_seen;

  always @(*) begin
    start_seen = start_claimed_reg[STAGES_START] || (claim_now && (claim_now_addr == eval_addr));
    for (past = 0; past < CLAIM_HISTORY; past = past + 1) begin
      if (history_valid_reg[past] && (history_addr_reg[past] == eval_addr)) start_seen = 1'b1;
    end
  end

  // Start FIFO
  reg [START_DEPTH-1:0] start_valid_reg;
  reg [START_DEPTH-1:0] start_claimed_mark_reg;
  reg [MQ_VADDR_W-1:0] start_addr_reg[0:START_DEPTH-1];
  reg [MQ_LAYER_W-1:0] start_layer_reg[0:START_DEPTH-1];
  reg [MQ_ROW_W-1:0] start_row_reg[0:START_DEPTH-1];
  reg [MQ_SLOT_W-1:0] start_slot_reg[0:START_DEPTH-1];
  reg [MQ_DIRS-1:0] start_children_reg[0:START_DEPTH-1];
  reg [MQ_DIR_W-1:0] start_bound_reg[0:START_DEPTH-1];
  reg start_head_reg;
  reg start_tail_reg;
  wire start_push = eval_valid && eval_start && eval_defect;
  wire start_pop;
  wire root_claim;
  wire [1:0] start_count = {1'b0, start_valid_reg[0]} + {1'b0, start_valid_reg[1]};
  wire [2:0] starts_in_front = {2'b00, start_flight_reg[1]} + {2'b00, start_flight_reg[2]} +
      {2'b00, start_flight_reg[3]} + {2'b00, start_flight_reg[4]} + {2'b00, start_flight_reg[5]};
  wire start_head_valid = start_valid_reg[start_head_reg];
  wire start_head_claimed = start_claimed_mark_reg[start_head_reg];
  wire [MQ_VADDR_W-1:0] start_head_addr = start_addr_reg[start_head_reg];
  integer place;

  always @(posedge clk) begin
    if (!rst_n) begin
      start_valid_reg <= {START_DEPTH{1'b0}};
      start_head_reg  <= 1'b0;
      start_tail_reg  <= 1'b0;
    end else begin
      if (start_push) begin
        start_valid_reg[start_tail_reg] <= 1'b1;
        start_tail_reg <= !start_tail_reg;
      end
      if (start_pop) begin
        start_valid_reg[start_head_reg] <= 1'b0;
        start_head_reg <= !start_head_reg;
      end
    end
  end

  always @(posedge clk) begin
    for (place = 0; place < START_DEPTH; place = place + 1) begin
      if (claim_now && start_valid_reg[place] && (start_addr_reg[place] == claim_now_addr))
        start_claimed_mark_reg[place] <= 1'b1;
    end
    if (start_push) begin
      start_claimed_mark_reg[start_tail_reg] <= start_seen;
      start_addr_reg[start_tail_reg] <= eval_addr;
      start_layer_reg[start_tail_reg] <= eval_layer;
      start_row_reg[start_tail_reg] <= eval_row;
      start_slot_reg[start_tail_reg] <= eval_slot;
      start_children_reg[start_tail_reg] <= eval_children;
      start_bound_reg[start_tail_reg] <= eval_bound_dir;
    end
  end

  // Issue queue
  wire queue_in_valid;
  wire [QUEUE_W-1:0] queue_in;
  wire queue_out_valid;
  wire [QUEUE_W-1:0] queue_out;
  wire [2:0] queue_count;
  wire unused_queue_ready;
  reg [1:0] refill_reg;
  wire [1:0] refills = {1'b0, refill_reg[0]} + {1'b0, refill_reg[1]};

  mq_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(QUEUE_W)
  ) queue (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(queue_in_valid),
      .s_ready(unused_queue_ready),
      .s_data(queue_in),
      .m_valid(queue_out_valid),
      .m_ready(front_issue),
      .m_data(queue_out),
      .count(queue_count)
  );

  wire [MQ_LAYER_W-1:0] issue_layer;
  wire [  MQ_ROW_W-1:0] issue_row;
  wire [ MQ_SLOT_W-1:0] issue_slot;
  wire [  MQ_DIR_W-1:0] issue_parent_dir;
  assign {issue_layer, issue_row, issue_slot, issue_parent_dir} = queue_out;

  // Search front

  // A waiting register read of the weight table takes the slot
  wire search_issue = queue_out_valid && !weight_gap && (front_flight < eval_room);
  wire start_read_valid = staged_reg && !queue_out_valid && !walk_running_reg && !weight_gap && (front_flight < eval_room) &&
      (({1'b0, start_count} + starts_in_front) < START_DEPTH);
  wire start_read_grant;
  assign start_issue = start_read_valid && start_read_grant;
  wire walk_issue;
  wire [MQ_LAYER_W-1:0] walk_issue_layer;
  wire [MQ_ROW_W-1:0] walk_issue_row;
  wire [MQ_SLOT_W-1:0] walk_issue_slot;
  wire [MQ_DIR_W-1:0] walk_issue_parent_dir;
  assign front_issue = search_issue || start_issue || walk_issue;

  // Detectors of the walk in the front
  reg [STAGES_START:1] walk_flight_reg;
  wire eval_walk = walk_flight_reg[STAGES_START];

  always @(posedge clk) begin
    if (!rst_n) walk_flight_reg <= {STAGES_START{1'b0}};
    else walk_flight_reg <= {walk_flight_reg[STAGES_START-1:1], walk_issue};
  end

  mq_peeler_front #(
      .D_MAX(D_MAX),
      .LSX  (LSX)
  ) front (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_distance(cfg_distance),
      .job_type(job_type),
      .job_layers(job_layers),
      .job_top_open(job_top_open),
      .job_bottom_open(job_bottom_open),
      .job_first(job_first),
      .job_final(job_final),
      .job_measured(job_measured),
      .job_merge_layer(job_merge_layer),
      .job_split_layer(job_split_layer),
      .issue_valid(front_issue),
      .issue_start(start_issue),
      .issue_layer(search_issue ? issue_layer : walk_issue ? walk_issue_layer : staged_layer_reg),
      .issue_row(search_issue ? issue_row : walk_issue ? walk_issue_row : staged_row_reg),
      .issue_slot(search_issue ? issue_slot : walk_issue ? walk_issue_slot : staged_slot_reg),
      .issue_parent_dir(search_issue ? issue_parent_dir : walk_issue ? walk_issue_parent_dir : MQ_DIR_NONE),
      .issue_addr(issue_addr),
      .nb_self(nb_self),
      .nb_radius(nb_radius),
      .nb_erased(nb_erased),
      .wrd_valid(wrd_valid),
      .wrd_type(wrd_type),
      .wrd_row(wrd_row),
      .wrd_slot(wrd_slot),
      .wrd_class(wrd_class),
      .wrd_class_up(wrd_class_up),
      .wrd_weights(wrd_weights),
      .in_flight(front_flight),
      .eval_valid(eval_valid),
      .eval_start(eval_start),
      .eval_addr(eval_addr),
      .eval_layer(eval_layer),
      .eval_row(eval_row),
      .eval_slot(eval_slot),
      .eval_parent_dir(eval_parent_dir),
      .eval_children(eval_children),
      .eval_defect(eval_defect),
      .eval_bound_dir(eval_bound_dir)
  );

  // Stream and claims
  wire root_valid;
  wire root_ready;
  wire [MQ_VADDR_W-1:0] root_addr;
  wire [MQ_LAYER_W-1:0] root_layer;
  wire [MQ_ROW_W-1:0] root_row;
  wire [MQ_SLOT_W-1:0] root_slot;
  wire stream_valid;
  wire [MQ_VADDR_W-1:0] stream_addr;
  wire stream_grant;
  wire head_valid;
  wire head_root;
  wire [MQ_VADDR_W-1:0] head_addr;
  wire [MQ_LAYER_W-1:0] head_layer;
  wire [MQ_ROW_W-1:0] head_row;
  wire [MQ_SLOT_W-1:0] head_slot;
  wire [MQ_DIR_W-1:0] head_parent_dir;
  wire [MQ_UF_W-1:0] head_word;
  wire head_marked;
  wire head_take;
  wire head_claim;
  wire claim_idle;
  wire walk_busy;
  wire [MQ_VADDR_W-1:0] walk_near_addr;
  wire [MQ_DIR_W-1:0] walk_near_dir;
  wire walk_far_exists;
  wire walk_far_boundary;
  wire [MQ_VADDR_W-1:0] walk_far_addr;
  wire [MQ_LAYER_W-1:0] walk_far_layer;
  wire [MQ_ROW_W-1:0] walk_far_row;
  wire [MQ_SLOT_W-1:0] walk_far_slot;

  mq_peeler_claim #(
      .D_MAX(D_MAX),
      .LSX  (LSX)
  ) claim (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_distance(cfg_distance),
      .job_layers(job_layers),
      .job_top_open(job_top_open),
      .job_bottom_open(job_bottom_open),
      .job_measured(job_measured),
      .job_merge_layer(job_merge_layer),
      .job_split_layer(job_split_layer),
      .eval_valid(root_claim || (eval_valid && !eval_start && !eval_walk)),
      .eval_addr(root_claim ? start_head_addr : eval_addr),
      .eval_layer(root_claim ? start_layer_reg[start_head_reg] : eval_layer),
      .eval_row(root_claim ? start_row_reg[start_head_reg] : eval_row),
      .eval_slot(root_claim ? start_slot_reg[start_head_reg] : eval_slot),
      .eval_children(root_claim ? start_children_reg[start_head_reg] : eval_children),
      .eval_room(eval_room),
      .root_valid(root_valid),
      .root_ready(root_ready),
      .root_addr(root_addr),
      .root_layer(root_layer),
      .root_row(root_row),
      .root_slot(root_slot),
      .read_valid(stream_valid),
      .read_addr(stream_addr),
      .read_grant(stream_grant),
      .ra_rdata(ra_rdata),
      .head_valid(head_valid),
      .head_root(head_root),
      .head_addr(head_addr),
      .head_layer(head_layer),
      .head_row(head_row),
      .head_slot(head_slot),
      .head_parent_dir(head_parent_dir),
      .head_word(head_word),
      .head_marked(head_marked),
      .head_take(head_take),
      .head_claim(head_claim),
      .idle(claim_idle),
      .walk_active(walk_busy),
      .walk_addr(walk_near_addr),
      .walk_layer(walk_issue_layer),
      .walk_row(walk_issue_row),
      .walk_slot(walk_issue_slot),
      .walk_dir(walk_near_dir),
      .walk_far_exists(walk_far_exists),
      .walk_far_boundary(walk_far_boundary),
      .walk_far_addr(walk_far_addr),
      .walk_far_layer(walk_far_layer),
      .walk_far_row(walk_far_row),
      .walk_far_slot(walk_far_slot)
  );

  reg rewrite_reg;
  reg [SL_INDEX_W-1:0] rewrite_slot_reg;
  reg [ENTRY_W-1:0] rewrite_entry_reg;

  // A new cluster starts from the head of the start FIFO once no search
  // runs, with a claim write and an append of its own. A later run of a slow
  // cluster reads its root through the stream, once the pass of the run
  // before is over.
  wire start_idle = running_reg && !search_reg && !handoff_reg && !restart_reg;
  wire root_space = !(pass_busy && (next_base_reg == pass_base_reg));
  wire root_write = start_idle && start_head_valid && !start_head_claimed && root_space && !rewrite_reg;
  assign start_pop  = root_claim || (start_head_valid && start_head_claimed);
  assign root_valid = restart_reg && !root_sent_reg && !pass_busy;
  assign root_addr  = root_addr_reg;
  assign root_layer = root_layer_reg;
  assign root_row   = root_row_reg;
  assign root_slot  = root_slot_reg;
  wire unused_root_ready = root_ready;

  // Claim decision. In the first run of a cluster every claimed word is 0 or
  // carries 2'b11, and in a later run only words of that run's epoch count.
  wire word_tagged = head_word[MQ_UF_W-1-:2] == 2'b11;
  wire claimed_first = (head_word == {MQ_UF_W{1'b0}}) || word_tagged;
  wire claimed_later = word_tagged && (head_word[EPOCH_BIT] == epoch_reg);
  wire claimed = head_marked || (later_run_reg ? claimed_later : claimed_first);
  wire starting = head_root;
  wire [INDEX_W-1:0] append_index = starting ? {INDEX_W{1'b0}} : tail_reg;
  wire [SL_INDEX_W-1:0] append_slot = (starting ? next_base_reg : base_reg) + append_index[SL_INDEX_W-1:0];
  wire [SL_INDEX_W-1:0] pass_low_slot = pass_base_reg;
  wire [INDEX_W-1:0] frontier = append_index - (starting ? {INDEX_W{1'b0}} : issued_reg);
  wire suppress = (later_run_reg && !starting && (tail_reg == stop_reg)) || walk_pending_reg;
  wire [INDEX_W-1:0] run_limit = later_run_reg ? FRONTIER_LIMIT : WALK_LIMIT;
  wire space = !(pass_busy && (append_slot == pass_low_slot)) && (frontier < run_limit);


  wire claim_wanted = head_valid && !claimed && !suppress;
  wire claim_ready = space && !rewrite_reg;
  wire claim_write;
  wire claim_grant;
  wire [MQ_UF_W-1:0] claim_word = later_run_reg ?
      {2'b11, word_tagged && head_word[TOGGLE_BIT], epoch_reg, {(MQ_UF_W - 4) {1'b0}}} : {MQ_UF_W{1'b0}};
  assign claim_write = claim_wanted && claim_ready;
  assign head_claim  = claim_write && claim_grant;
  assign root_claim  = root_write && claim_grant;
  wire [MQ_VADDR_W-1:0] claim_write_addr = root_write ? start_head_addr : head_addr;
  wire [MQ_UF_W-1:0] claim_write_word = root_write ? {MQ_UF_W{1'b0}} : claim_word;
  wire walk_claim;
  wire [MQ_VADDR_W-1:0] walk_claim_addr;
  assign claim_now = head_claim || root_claim || walk_claim;
  assign claim_now_addr = walk_claim ? walk_claim_addr : claim_write_addr;
  assign head_take = head_valid && (claimed || suppress || head_claim);

  // Straight into the issue queue while nothing waits in the list
  wire direct = (starting || (fill_reg == tail_reg)) && (refills == 2'd0) && (queue_count < QUEUE_DEPTH);
  wire refill_back;
  wire [ENTRY_W-1:0] refill_entry = sl_rdata[ENTRY_W-1:0];
  wire [MQ_DIR_W-1:0] refill_parent_dir = refill_entry[ENTRY_W-2-:MQ_DIR_W];
  wire [MQ_LAYER_W+MQ_ROW_W+MQ_SLOT_W-1:0] refill_place = refill_entry[MQ_LAYER_W+MQ_ROW_W+MQ_SLOT_W-1:0];
  wire unused_refill = refill_entry[ENTRY_W-1];
  assign queue_in_valid = (head_claim && direct) || refill_back;
  assign queue_in = refill_back ? {refill_place, refill_parent_dir} : {head_layer, head_row, head_slot, head_parent_dir};

  // Search list ports. The pass reads ahead of the refill, and the defect-bit
  // rewrite writes ahead of the append.
  wire pass_list_valid;
  wire [SL_INDEX_W-1:0] pass_list_index;
  wire refill_read = search_reg && (fill_reg != tail_reg) && !pass_list_valid &&
      (({1'b0, queue_count} + {2'b00, refills}) < QUEUE_DEPTH) && !(head_claim && direct);
  wire [SL_INDEX_W-1:0] refill_slot = base_reg + fill_reg[SL_INDEX_W-1:0];
  assign refill_back = refill_reg[1];

  assign sl_rd_valid = pass_list_valid || refill_read;
  assign sl_rd_index = pass_list_valid ? pass_list_index : refill_slot;
  wire [ENTRY_W-1:0] root_entry = {
    1'b1, MQ_DIR_NONE, start_layer_reg[start_head_reg], start_row_reg[start_head_reg], start_slot_reg[start_head_reg]
  };
  assign sl_valid = rewrite_reg || head_claim || root_claim;
  assign sl_write = 1'b1;
  assign sl_index = rewrite_reg ? rewrite_slot_reg : root_claim ? next_base_reg : append_slot;
  assign sl_wdata = {
    {(SL_W - ENTRY_W) {1'b0}},
    rewrite_reg ? rewrite_entry_reg : root_claim ? root_entry : {1'b0, head_parent_dir, head_layer, head_row, head_slot}
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      refill_reg  <= 2'b00;
      rewrite_reg <= 1'b0;
    end else begin
      refill_reg  <= {refill_reg[0], refill_read};
      rewrite_reg <= eval_valid && !eval_start && !eval_walk && eval_defect;
    end
  end

  always @(posedge clk) begin
    rewrite_slot_reg  <= base_reg + eval_index[SL_INDEX_W-1:0];
    rewrite_entry_reg <= {1'b1, eval_parent_dir, eval_layer, eval_row, eval_slot};
  end

  // Search run state
  wire restart_start = head_take && head_root && !claimed;
  wire run_start = root_claim || restart_start;
  wire run_idle = search_reg && !root_sent_reg && !queue_out_valid && (fill_reg == tail_reg) && (refills == 2'd0) &&
      (front_flight == starts_in_front) && claim_idle && !rewrite_reg;
  wire run_end = run_idle && !handoff_reg && !walk_pending_reg;
  wire pass_start = handoff_reg && !pass_busy;

  // The first run hands over to the walk when a claim meets the walk limit,
  // and the walk starts once the run has drained and the pass before it has
  // ended.
  wire walk_trigger = claim_wanted && !later_run_reg && !starting && !(frontier < WALK_LIMIT);
  wire walk_start = walk_pending_reg && run_idle && !walk_running_reg && !pass_busy && pass_ce_idle;
  wire walk_done;
  wire [INDEX_W-1:0] slow_low = (stop_reg > DEPTH) ? stop_reg - DEPTH : {INDEX_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      running_reg <= 1'b0;
      done_reg <= 1'b0;
      fallback_reg <= 1'b0;
      search_reg <= 1'b0;
      root_sent_reg <= 1'b0;
      restart_reg <= 1'b0;
      handoff_reg <= 1'b0;
      slow_reg <= 1'b0;
      later_run_reg <= 1'b0;
      walk_pending_reg <= 1'b0;
      walk_running_reg <= 1'b0;
    end else begin
      done_reg <= 1'b0;
      if (!running_reg && peel_start) begin
        running_reg  <= 1'b1;
        fallback_reg <= 1'b0;
      end

      if (root_ready) root_sent_reg <= 1'b1;
      if (head_take && head_root) root_sent_reg <= 1'b0;

      // a root that is not claimed starts the cluster or its next run
      if (run_start) begin
        search_reg  <= 1'b1;
        restart_reg <= 1'b0;
        if (!later_run_reg) slow_reg <= 1'b0;
      end

      if (head_claim && !slow_reg && !later_run_reg && (tail_reg == DEPTH) && !starting) begin
        slow_reg <= 1'b1;
        fallback_reg <= 1'b1;
      end

      if (walk_trigger) begin
        walk_pending_reg <= 1'b1;
        fallback_reg <= 1'b1;
      end
      if (walk_start) walk_running_reg <= 1'b1;
      if (walk_done) begin
        walk_pending_reg <= 1'b0;
        walk_running_reg <= 1'b0;
        search_reg <= 1'b0;
        slow_reg <= 1'b0;
      end

      if (run_end) handoff_reg <= 1'b1;
      if (pass_start) begin
        handoff_reg <= 1'b0;
        search_reg  <= 1'b0;
        if (chunk_low != {INDEX_W{1'b0}}) begin
          restart_reg   <= 1'b1;
          later_run_reg <= 1'b1;
        end else begin
          later_run_reg <= 1'b0;
        end
      end

      if (running_reg && !search_reg && !root_sent_reg && !handoff_reg && !restart_reg && !cand_valid && scan_idle &&
          (convert_reg == 2'b00) && !staged_reg && (starts_in_front == 3'd0) && (start_count == 2'd0) && !pass_busy &&
          pass_ce_idle && rc_idle) begin
        running_reg <= 1'b0;
        done_reg <= 1'b1;
      end
    end
  end

  // Chunk of the run that just ended
  always @(*) begin
    if (!slow_reg) begin
      chunk_low  = {INDEX_W{1'b0}};
      chunk_high = tail_reg;
    end else if (!later_run_reg) begin
      chunk_low  = tail_reg - DEPTH;
      chunk_high = tail_reg;
    end else begin
      chunk_low  = slow_low;
      chunk_high = stop_reg;
    end
  end

  always @(posedge clk) begin
    if (!running_reg && peel_start) next_base_reg <= {SL_INDEX_W{1'b0}};

    // A new cluster takes its root's evaluation from the start FIFO, so the
    // root counts as issued. A later run issues its root again.
    if (root_claim) begin
      tail_reg <= {{(INDEX_W - 1) {1'b0}}, 1'b1};
      fill_reg <= {{(INDEX_W - 1) {1'b0}}, 1'b1};
      issued_reg <= {{(INDEX_W - 1) {1'b0}}, 1'b1};
      base_reg <= next_base_reg;
      root_addr_reg <= start_head_addr;
      root_layer_reg <= start_layer_reg[start_head_reg];
      root_row_reg <= start_row_reg[start_head_reg];
      root_slot_reg <= start_slot_reg[start_head_reg];
      epoch_reg <= 1'b0;
    end else if (restart_start) begin
      tail_reg   <= {{(INDEX_W - 1) {1'b0}}, 1'b1};
      fill_reg   <= {{(INDEX_W - 1) {1'b0}}, direct};
      issued_reg <= {INDEX_W{1'b0}};
    end else begin
      if (head_claim) tail_reg <= tail_reg + 1'b1;
      if ((head_claim && direct) || refill_read) fill_reg <= fill_reg + 1'b1;
      if (search_issue) issued_reg <= issued_reg + 1'b1;
    end

    // The first run finds the cluster's parity and boundary detector, and
    // the root is its first detector.
    if (root_claim) begin
      odd_reg <= 1'b1;
      bound_found_reg <= start_bound_reg[start_head_reg] != MQ_DIR_NONE;
      bound_index_reg <= {INDEX_W{1'b0}};
      bound_layer_reg <= start_layer_reg[start_head_reg];
      bound_row_reg <= start_row_reg[start_head_reg];
      bound_slot_reg <= start_slot_reg[start_head_reg];
      bound_dir_reg <= start_bound_reg[start_head_reg];
    end else if (eval_valid && !eval_start && !eval_walk && !later_run_reg) begin
      if (eval_defect) odd_reg <= !odd_reg;
      if (!bound_found_reg && (eval_bound_dir != MQ_DIR_NONE)) begin
        bound_found_reg <= 1'b1;
        bound_index_reg <= eval_index;
        bound_layer_reg <= eval_layer;
        bound_row_reg   <= eval_row;
        bound_slot_reg  <= eval_slot;
        bound_dir_reg   <= eval_bound_dir;
      end
    end

    if (pass_start) begin
      pass_base_reg <= base_reg + chunk_low[SL_INDEX_W-1:0];
      stop_reg <= chunk_low;
      if (chunk_low == {INDEX_W{1'b0}}) next_base_reg <= base_reg + chunk_high[SL_INDEX_W-1:0];
      else epoch_reg <= !epoch_reg;
    end
  end

  // Entry number of the evaluated search detector. The search issues and
  // evaluates its entries in list order, and a run starts only when no search
  // detector is in the front, so a count of evaluations gives the number.
  always @(posedge clk) begin
    if (root_claim) eval_index <= {{(INDEX_W - 1) {1'b0}}, 1'b1};
    else if (restart_start) eval_index <= {INDEX_W{1'b0}};
    else if (eval_valid && !eval_start && !eval_walk) eval_index <= eval_index + 1'b1;
  end

  // Pass
  wire pass_read_valid;
  wire [MQ_VADDR_W-1:0] pass_read_addr;
  wire pass_read_grant;
  wire pass_write_valid;
  wire [MQ_VADDR_W-1:0] pass_write_addr;
  wire [MQ_UF_W-1:0] pass_write_data;
  wire pass_rc_valid;
  wire [MQ_VADDR_W-1:0] pass_rc_addr;
  wire pass_ce_valid;
  wire [MQ_LAYER_W-1:0] pass_ce_layer;
  wire [MQ_ROW_W-1:0] pass_ce_row;
  wire [MQ_SLOT_W-1:0] pass_ce_slot;
  wire [MQ_DIR_W-1:0] pass_ce_dir;
  // read by the bound checker only
  wire root_retire;
  wire root_parity;
  wire walk_root_retire;
  wire walk_root_parity;
  wire walk_odd;
  wire walk_bound_found;
  wire walk_level_start;
  wire unused_root = ^{root_retire, root_parity, walk_root_retire, walk_root_parity, walk_odd, walk_bound_found,
      walk_level_start};

  mq_peeler_pass #(
      .D_MAX   (D_MAX),
      .LSX     (LSX),
      .SL_DEPTH(SL_DEPTH),
      .INDEX_W (INDEX_W)
  ) pass (
      .clk(clk),
      .rst_n(rst_n),
      .job_measured(job_measured),
      .start(pass_start),
      .start_base(base_reg),
      .start_low(chunk_low),
      .start_high(chunk_high),
      .start_bound_index(bound_index_reg),
      .start_odd(odd_reg),
      .start_bound_layer(bound_layer_reg),
      .start_bound_row(bound_row_reg),
      .start_bound_slot(bound_slot_reg),
      .start_bound_dir(bound_dir_reg),
      .start_epoch(epoch_reg),
      .busy(pass_busy),
      .list_valid(pass_list_valid),
      .list_index(pass_list_index),
      .list_rvalid(sl_rvalid),
      .list_rdata(sl_rdata),
      .read_valid(pass_read_valid),
      .read_addr(pass_read_addr),
      .read_grant(pass_read_grant),
      .ra_rdata(ra_rdata),
      .write_valid(pass_write_valid),
      .write_addr(pass_write_addr),
      .write_data(pass_write_data),
      .rc_valid(pass_rc_valid),
      .rc_addr(pass_rc_addr),
      .root_retire(root_retire),
      .root_parity(root_parity),
      .ce_valid(pass_ce_valid),
      .ce_ready(ce_ready),
      .ce_layer(pass_ce_layer),
      .ce_row(pass_ce_row),
      .ce_slot(pass_ce_slot),
      .ce_dir(pass_ce_dir),
      .ce_idle(pass_ce_idle)
  );

  // Tree walk of a cluster whose frontier does not fit the list. It has the
  // vertex words, the front, rc_* and ce_* to itself, because it starts only
  // after the first run has drained and the pass before it has ended.
  wire walk_word_valid;
  wire walk_word_write;
  wire [MQ_VADDR_W-1:0] walk_word_addr;
  wire [MQ_UF_W-1:0] walk_word_wdata;
  wire walk_rc_valid;
  wire [MQ_VADDR_W-1:0] walk_rc_addr;
  wire walk_ce_valid;
  wire [MQ_LAYER_W-1:0] walk_ce_layer;
  wire [MQ_ROW_W-1:0] walk_ce_row;
  wire [MQ_SLOT_W-1:0] walk_ce_slot;
  wire [MQ_DIR_W-1:0] walk_ce_dir;

  mq_peeler_walk #(
      .D_MAX(D_MAX),
      .LSX  (LSX)
  ) walk (
      .clk(clk),
      .rst_n(rst_n),
      .start(walk_start),
      .root_addr(root_addr_reg),
      .root_layer(root_layer_reg),
      .root_row(root_row_reg),
      .root_slot(root_slot_reg),
      .busy(walk_busy),
      .done(walk_done),
      .level_start(walk_level_start),
      .issue_hold(weight_gap),
      .issue_valid(walk_issue),
      .issue_layer(walk_issue_layer),
      .issue_row(walk_issue_row),
      .issue_slot(walk_issue_slot),
      .issue_parent_dir(walk_issue_parent_dir),
      .near_addr(walk_near_addr),
      .near_dir(walk_near_dir),
      .far_exists(walk_far_exists),
      .far_boundary(walk_far_boundary),
      .far_addr(walk_far_addr),
      .far_layer(walk_far_layer),
      .far_row(walk_far_row),
      .far_slot(walk_far_slot),
      .eval_valid(eval_valid && eval_walk),
      .eval_children(eval_children),
      .eval_defect(eval_defect),
      .eval_bound_dir(eval_bound_dir),
      .word_valid(walk_word_valid),
      .word_write(walk_word_write),
      .word_addr(walk_word_addr),
      .word_wdata(walk_word_wdata),
      .ra_rdata(ra_rdata),
      .claim(walk_claim),
      .claim_addr(walk_claim_addr),
      .rc_valid(walk_rc_valid),
      .rc_addr(walk_rc_addr),
      .root_retire(walk_root_retire),
      .root_parity(walk_root_parity),
      .cluster_odd(walk_odd),
      .bound_found(walk_bound_found),
      .ce_valid(walk_ce_valid),
      .ce_ready(ce_ready),
      .ce_layer(walk_ce_layer),
      .ce_row(walk_ce_row),
      .ce_slot(walk_ce_slot),
      .ce_dir(walk_ce_dir)
  );

  assign rc_valid = pass_rc_valid || walk_rc_valid;
  // The walk's clears come only while it runs and the pass is idle then, so
  // the running flag picks the address. The walk's clear pulse waits on
  // ce_ready and would put the commit filter in front of the clear locate.
  assign rc_addr = walk_running_reg ? walk_rc_addr : pass_rc_addr;
  assign ce_valid = pass_ce_valid || walk_ce_valid;
  assign {ce_layer, ce_row, ce_slot, ce_dir} = walk_ce_valid ? {walk_ce_layer, walk_ce_row, walk_ce_slot, walk_ce_dir} :
      {pass_ce_layer, pass_ce_row, pass_ce_slot, pass_ce_dir};

  // Union-find banks: pass write, claim write, pass read, stream read, start
  // read. The walk runs while all of them are idle, so it takes no grant.
  wire [BANKS-1:0] walk_bank = {BANKS{walk_word_valid}} & {walk_word_addr[0], !walk_word_addr[0]};
  wire [BANKS-1:0] pass_write_bank = {BANKS{pass_write_valid}} & {pass_write_addr[0], !pass_write_addr[0]};
  wire [BANKS-1:0] claim_bank = {BANKS{claim_write || root_write}} & {claim_write_addr[0], !claim_write_addr[0]};
  assign claim_grant = (claim_bank & pass_write_bank) == {BANKS{1'b0}};
  wire [BANKS-1:0] claim_used = claim_grant ? claim_bank : {BANKS{1'b0}};
  wire [BANKS-1:0] pass_read_bank = {BANKS{pass_read_valid}} & {pass_read_addr[0], !pass_read_addr[0]};
  assign pass_read_grant = (pass_read_bank & (pass_write_bank | claim_used)) == {BANKS{1'b0}};
  wire [BANKS-1:0] pass_read_used = pass_read_grant ? pass_read_bank : {BANKS{1'b0}};
  wire [BANKS-1:0] stream_bank = {BANKS{stream_valid}} & {stream_addr[0], !stream_addr[0]};
  assign stream_grant = (stream_bank & (pass_write_bank | claim_used | pass_read_used)) == {BANKS{1'b0}};
  wire [BANKS-1:0] stream_used = stream_grant ? stream_bank : {BANKS{1'b0}};
  wire [BANKS-1:0] start_bank = {BANKS{start_read_valid}} & {staged_addr_reg[0], !staged_addr_reg[0]};
  assign start_read_grant = (start_bank & (pass_write_bank | claim_used | pass_read_used | stream_used)) ==
      {BANKS{1'b0}};
  wire [BANKS-1:0] start_used = start_read_grant ? start_bank : {BANKS{1'b0}};

  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      assign ra_valid[bank] = walk_bank[bank] || pass_write_bank[bank] || claim_used[bank] || pass_read_used[bank] ||
          stream_used[bank] || start_used[bank];
      assign ra_write[bank] = walk_bank[bank] ? walk_word_write : pass_write_bank[bank] || claim_used[bank];
      assign ra_addr[bank*MQ_VADDR_W+:MQ_VADDR_W] = walk_bank[bank] ? walk_word_addr :
          pass_write_bank[bank] ? pass_write_addr : claim_used[bank] ? claim_write_addr :
          pass_read_used[bank] ? pass_read_addr : stream_used[bank] ? stream_addr : staged_addr_reg;
      assign ra_wdata[bank*MQ_UF_W+:MQ_UF_W] = walk_bank[bank] ? walk_word_wdata :
          pass_write_bank[bank] ? pass_write_data : claim_write_word;
    end
  endgenerate

  // Neighbourhood requests are registered, because the growth engine turns
  // the address into bank addresses in the cycle of the request.
  reg nb_valid_reg;
  reg [MQ_VADDR_W-1:0] nb_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) nb_valid_reg <= 1'b0;
    else nb_valid_reg <= front_issue || scan_issue;
  end

  always @(posedge clk) nb_addr_reg <= front_issue ? issue_addr : scan_addr;

  assign nb_valid = nb_valid_reg;
  assign nb_addr  = nb_addr_reg;

  assign peel_done = done_reg;
  assign peel_fallback = done_reg && fallback_reg;

endmodule
