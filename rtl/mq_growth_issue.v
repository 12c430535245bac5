// Visit issue of the growth engine. Each cycle it takes one detector, a join
// first, then a recheck, then a status answer or a streamed entry, and looks
// up its geometry and layer classes in two stages. The radius memory and weight
// table reads go out from the second stage, and the visit reaches its lane
// three cycles later with the data. Clear visits stop after the first stage
// and write zero there. In the status and rewake parts the streamed entries go
// through as probes, and only the active ones are passed on to the finds.
module mq_growth_issue (
    clk,
    rst_n,
    cfg_distance,
    job_type,
    job_layers,
    job_top_open,
    job_bottom_open,
    job_first,
    job_final,
    job_measured,
    job_merge_layer,
    job_split_layer,
    step,
    part_grow,
    part_settle,
    part_report,
    part_clear,
    part_scan_grow,
    part_flush,
    part_probe,
    peel_active,
    weight_gap,
    nb_addr,
    peel_layer_quotient,
    peel_layer_remainder,
    peel_row_quotient,
    peel_row_remainder,
    peel_row_odd,
    peel_slot,
    peel_exists,
    peel_boundary,
    peel_far_erased,
    stream_valid,
    stream_addr,
    stream_root,
    stream_pop,
    probe_valid,
    probe_addr,
    probe_root,
    find_take,
    result_any,
    result_grow,
    result_addr,
    result_take,
    result_drop,
    jn_valid,
    jn_ready,
    jn_addr,
    join_touch_valid,
    join_touch_addr,
    wrd_valid,
    wrd_type,
    wrd_row,
    wrd_slot,
    wrd_class,
    wrd_class_up,
    wrd_rvalid,
    wrd_weights,
    rd_valid,
    rd_layer_quotient,
    rd_layer_remainder,
    rd_row_quotient,
    rd_row_remainder,
    rd_row_odd,
    rd_slot,
    rd_exists,
    mem_self,
    mem_near,
    lane_wr_valid,
    lane_wr_layer_quotient,
    lane_wr_layer_remainder,
    lane_wr_row_quotient,
    lane_wr_row_remainder,
    lane_wr_mask,
    lane_wr_data,
    clear_valid,
    clear_layer_quotient,
    clear_layer_remainder,
    clear_row_quotient,
    clear_row_remainder,
    ra_valid,
    ra_write,
    ra_addr,
    ra_wdata,
    share_valid,
    share_value,
    un_valid,
    un_ready,
    un_a,
    un_b,
    un_boundary,
    busy,
    idle,
    mark_taken,
    probes_idle,
    retire
);

  parameter D_MAX = 17;
  parameter LSX = 0;
  parameter RECHECK_DEPTH = 8;
  `include "mq_defs.vh"

  localparam LANES = 2;
  localparam ENTRY_W = 7;
  localparam WORD_W = MQ_SLOTS * ENTRY_W;
  localparam JOIN_DEPTH = 4;
  localparam ERASED_BIT = 4;

  // visit kinds, shared with mq_growth_visit
  localparam KIND_W = 3;
  localparam [KIND_W-1:0] KIND_GROW = 3'd0;
  localparam [KIND_W-1:0] KIND_MARK = 3'd1;
  localparam [KIND_W-1:0] KIND_SETTLE = 3'd2;
  localparam [KIND_W-1:0] KIND_SILENT = 3'd3;
  localparam [KIND_W-1:0] KIND_REPORT = 3'd4;
  localparam [KIND_W-1:0] KIND_CLEAR = 3'd5;
  localparam [KIND_W-1:0] KIND_RECHECK = 3'd6;
  localparam [KIND_W-1:0] KIND_PROBE = 3'd7;
  localparam FLAG_BIT = 6;

  input wire clk;
  input wire rst_n;
  input wire [MQ_D_W-1:0] cfg_distance;
  input wire job_type;
  input wire [MQ_LAYER_W-1:0] job_layers;
  input wire job_top_open;
  input wire job_bottom_open;
  input wire job_first;
  input wire job_final;
  input wire job_measured;
  input wire [MQ_MLAYER_W-1:0] job_merge_layer;
  input wire [MQ_MLAYER_W-1:0] job_split_layer;
  input wire [MQ_RADIUS_W-1:0] step;

  input wire part_grow;
  input wire part_settle;
  input wire part_report;
  input wire part_clear;
  input wire part_scan_grow;
  input wire part_flush;
  input wire part_probe;

  input wire peel_active;
  input wire weight_gap;
  input wire [MQ_VADDR_W-1:0] nb_addr;
  output wire [MQ_LAYER_W-1:0] peel_layer_quotient;
  output wire [1:0] peel_layer_remainder;
  output wire [MQ_ROW_W-1:0] peel_row_quotient;
  output wire [1:0] peel_row_remainder;
  output wire peel_row_odd;
  output wire [MQ_SLOT_W-1:0] peel_slot;
  output wire [MQ_DIRS-1:0] peel_exists;
  output wire [MQ_DIRS-1:0] peel_boundary;
  output wire [MQ_DIRS-1:0] peel_far_erased;

  input wire stream_valid;
  input wire [MQ_VADDR_W-1:0] stream_addr;
  input wire [MQ_VADDR_W-1:0] stream_root;
  output reg stream_pop;
  output wire probe_valid;
  output wire [MQ_VADDR_W-1:0] probe_addr;
  output wire [MQ_VADDR_W-1:0] probe_root;
  input wire find_take;
  input wire result_any;
  input wire result_grow;
  input wire [MQ_VADDR_W-1:0] result_addr;
  output reg result_take;
  output reg result_drop;

  input wire jn_valid;
  output wire jn_ready;
  input wire [MQ_VADDR_W-1:0] jn_addr;
  output reg join_touch_valid;
  output reg [MQ_VADDR_W-1:0] join_touch_addr;

  output wire wrd_valid;
  output wire wrd_type;
  output wire [MQ_ROW_W-1:0] wrd_row;
  output wire [MQ_SLOT_W-1:0] wrd_slot;
  output wire [1:0] wrd_class;
  output wire [1:0] wrd_class_up;
  input wire wrd_rvalid;
  input wire [MQ_DIRS*MQ_WEIGHT_W-1:0] wrd_weights;

  output wire rd_valid;
  output wire [MQ_LAYER_W-1:0] rd_layer_quotient;
  output wire [1:0] rd_layer_remainder;
  output wire [MQ_ROW_W-1:0] rd_row_quotient;
  output wire [1:0] rd_row_remainder;
  output wire rd_row_odd;
  output wire [MQ_SLOT_W-1:0] rd_slot;
  output wire [MQ_DIRS-1:0] rd_exists;
  input wire [ENTRY_W-1:0] mem_self;
  input wire [MQ_DIRS*ENTRY_W-1:0] mem_near;

  output wire lane_wr_valid;
  output wire [MQ_LAYER_W-1:0] lane_wr_layer_quotient;
  output wire [1:0] lane_wr_layer_remainder;
  output wire [MQ_ROW_W-1:0] lane_wr_row_quotient;
  output wire [1:0] lane_wr_row_remainder;
  output wire [MQ_SLOTS-1:0] lane_wr_mask;
  output wire [WORD_W-1:0] lane_wr_data;

  output wire clear_valid;
  output wire [MQ_LAYER_W-1:0] clear_layer_quotient;
  output wire [1:0] clear_layer_remainder;
  output wire [MQ_ROW_W-1:0] clear_row_quotient;
  output wire [1:0] clear_row_remainder;

  output reg ra_valid;
  output reg ra_write;
  output reg [MQ_VADDR_W-1:0] ra_addr;
  output reg [MQ_UF_W-1:0] ra_wdata;

  output wire [LANES-1:0] share_valid;
  output wire [LANES*MQ_RADIUS_W-1:0] share_value;

  output wire [LANES-1:0] un_valid;
  input wire [LANES-1:0] un_ready;
  output wire [LANES*MQ_VADDR_W-1:0] un_a;
  output wire [LANES*MQ_VADDR_W-1:0] un_b;
  output wire [LANES-1:0] un_boundary;

  output wire busy;
  output wire idle;
  output wire mark_taken;
  output wire probes_idle;
  output wire retire;

  integer direction;
  integer recheck_lane;

  // Pipeline registers
  wire [LANES-1:0] lane_can_issue;
  wire [LANES-1:0] lane_idle;
  wire join_valid;
  wire [MQ_VADDR_W-1:0] join_data;
  reg join_pop;

  reg source_valid;
  reg [KIND_W-1:0] source_kind;
  reg [MQ_VADDR_W-1:0] source_addr;
  reg [LANES-1:0] recheck_pop;
  wire [LANES-1:0] recheck_valid;
  wire [LANES*MQ_VADDR_W-1:0] recheck_addr;
  reg probe_pop;
  wire probe_credit;

  reg p1_valid_reg;
  reg p1_settle_reg;
  reg [KIND_W-1:0] p1_kind_reg;
  reg [MQ_VADDR_W-1:0] p1_addr_reg;
  reg [MQ_VADDR_W-1:0] p1_root_reg;
  reg [MQ_LAYER_W-1:0] p1_layer_reg;
  reg [MQ_LAYER_W-1:0] p1_layer_quotient_reg;
  reg [1:0] p1_layer_remainder_reg;
  reg [MQ_ROW_W-1:0] p1_row_reg;
  reg [MQ_ROW_W-1:0] p1_row_quotient_reg;
  reg [1:0] p1_row_remainder_reg;
  reg [MQ_SLOT_W-1:0] p1_slot_reg;

  reg p2_valid_reg;
  reg p2_settle_reg;
  reg [KIND_W-1:0] p2_kind_reg;
  reg [MQ_VADDR_W-1:0] p2_addr_reg;
  reg [MQ_VADDR_W-1:0] p2_root_reg;
  reg [MQ_LAYER_W-1:0] p2_layer_quotient_reg;
  reg [1:0] p2_layer_remainder_reg;
  reg [MQ_ROW_W-1:0] p2_row_reg;
  reg [MQ_ROW_W-1:0] p2_row_quotient_reg;
  reg [1:0] p2_row_remainder_reg;
  reg [MQ_SLOT_W-1:0] p2_slot_reg;
  reg [MQ_DIRS-1:0] p2_exists_reg;
  reg [MQ_DIRS-1:0] p2_boundary_reg;
  reg [MQ_DIRS-1:0] p2_far_erased_reg;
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
      .D_MAX(D_MAX),
      .LSX  (LSX)
  ) issue_locate (
      .measured(job_measured),
      .addr(source_addr),
      .layer(locate_layer),
      .layer_quotient(locate_layer_quotient),
      .layer_remainder(locate_layer_remainder),
      .row(locate_row),
      .row_quotient(locate_row_quotient),
      .row_remainder(locate_row_remainder),
      .slot(locate_slot)
  );

  // The peeler's neighbourhood reads have a locate of their own, because a
  // shared one puts a path from the visit sources into the radius memory's
  // read address. They borrow the geometry of the first stage one cycle
  // later, and nothing is issued during the peel.
  wire [MQ_LAYER_W-1:0] peel_layer;
  wire [MQ_ROW_W-1:0] peel_row;

  mq_growth_locate #(
      .D_MAX(D_MAX),
      .LSX  (LSX)
  ) peel_locate (
      .measured(job_measured),
      .addr(nb_addr),
      .layer(peel_layer),
      .layer_quotient(peel_layer_quotient),
      .layer_remainder(peel_layer_remainder),
      .row(peel_row),
      .row_quotient(peel_row_quotient),
      .row_remainder(peel_row_remainder),
      .slot(peel_slot)
  );

  // A visit takes its lane's union queue credit when it enters, so the issue
  // pipeline itself never stalls. The lanes alternate, and a visit goes to the
  // other lane when its own has no credit. Marks and rechecks report nothing
  // and need no credit, which keeps joins flowing while both queues are full.
  reg lane_select_reg;
  reg p1_lane_reg;
  reg p2_lane_reg;
  wire lane_target = (lane_can_issue[lane_select_reg] || !lane_can_issue[!lane_select_reg]) ? lane_select_reg : !lane_select_reg;
  wire lane_credit = lane_can_issue[lane_target];
  reg source_credit;
  wire source_admit = source_valid && (!source_credit || lane_credit);
  wire source_is_lane = (source_kind != KIND_CLEAR) && (source_kind != KIND_PROBE);
  wire lane_issue = p2_valid_reg;

  // A recheck right behind a grow visit of the same detector would read its
  // entry before that visit's write lands and write the old radius back, so it
  // waits one cycle.
  reg [LANES-1:0] recheck_go;

  always @(*) begin
    for (recheck_lane = 0; recheck_lane < LANES; recheck_lane = recheck_lane + 1) begin
      recheck_go[recheck_lane] = recheck_valid[recheck_lane] &&
          !(p1_valid_reg && (p1_kind_reg == KIND_GROW) &&
            (recheck_addr[recheck_lane*MQ_VADDR_W+:MQ_VADDR_W] == p1_addr_reg));
    end
  end

  // Next visit, joins first and rechecks second
  always @(*) begin
    source_valid = 1'b0;
    source_kind = KIND_GROW;
    source_addr = stream_addr;
    join_pop = 1'b0;
    recheck_pop = {LANES{1'b0}};
    stream_pop = 1'b0;
    probe_pop = 1'b0;
    result_take = 1'b0;
    result_drop = 1'b0;
    source_credit = 1'b1;
    if (weight_gap) begin
      // a bubble for a register read of the weight table
    end else if (join_valid) begin
      source_valid = 1'b1;
      source_credit = 1'b0;
      source_kind = KIND_MARK;
      source_addr = join_data;
      join_pop = 1'b1;
    end else if (recheck_go[0]) begin
      source_valid = 1'b1;
      source_credit = 1'b0;
      source_kind = KIND_RECHECK;
      source_addr = recheck_addr[0+:MQ_VADDR_W];
      recheck_pop[0] = 1'b1;
    end else if (recheck_go[1]) begin
      source_valid = 1'b1;
      source_credit = 1'b0;
      source_kind = KIND_RECHECK;
      source_addr = recheck_addr[MQ_VADDR_W+:MQ_VADDR_W];
      recheck_pop[1] = 1'b1;
    end else if (part_probe) begin
      source_valid = stream_valid && probe_credit;
      source_credit = 1'b0;
      source_kind = KIND_PROBE;
      stream_pop = source_valid;
    end else if (part_scan_grow) begin
      if (result_any && result_grow) begin
        source_valid = 1'b1;
        source_kind  = KIND_SILENT;
        source_addr  = result_addr;
        result_take  = lane_credit;
      end else if (result_any) begin
        result_drop = 1'b1;
      end
    end else if (stream_valid) begin
      if (part_grow) begin
        source_valid = 1'b1;
        source_kind  = KIND_GROW;
      end else if (part_settle) begin
        source_valid = 1'b1;
        source_kind  = KIND_SETTLE;
      end else if (part_report) begin
        source_valid = 1'b1;
        source_kind  = KIND_REPORT;
      end else if (part_clear) begin
        source_valid  = 1'b1;
        source_credit = 1'b0;
        source_kind   = KIND_CLEAR;
      end
      stream_pop = source_valid && (!source_credit || lane_credit);
    end
    if (find_take) begin
      if (part_scan_grow) stream_pop = 1'b1;
      else probe_pop = 1'b1;
    end
    if (part_flush && stream_valid) stream_pop = 1'b1;
    if (part_flush && probe_valid) probe_pop = 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      p1_valid_reg <= 1'b0;
      p2_valid_reg <= 1'b0;
      lane_select_reg <= 1'b0;
    end else begin
      p1_valid_reg <= source_admit;
      p2_valid_reg <= p1_valid_reg && (p1_kind_reg != KIND_CLEAR);
      if (source_admit && source_is_lane) lane_select_reg <= !lane_target;
    end
  end

  always @(posedge clk) begin
    begin
      p1_settle_reg <= part_settle && (source_kind == KIND_MARK);
      p1_lane_reg <= lane_target;
      p1_kind_reg <= source_kind;
      p1_addr_reg <= source_addr;
      p1_root_reg <= stream_root;
      p1_layer_reg <= peel_active ? peel_layer : locate_layer;
      p1_layer_quotient_reg <= locate_layer_quotient;
      p1_layer_remainder_reg <= locate_layer_remainder;
      p1_row_reg <= peel_active ? peel_row : locate_row;
      p1_row_quotient_reg <= locate_row_quotient;
      p1_row_remainder_reg <= locate_row_remainder;
      p1_slot_reg <= peel_active ? peel_slot : locate_slot;
    end
  end

  // Geometry and layer classes of the visit
  wire [MQ_DIRS-1:0] exists_next;
  wire [MQ_DIRS-1:0] boundary_next;
  wire [MQ_DIRS-1:0] far_erased_next;
  wire [1:0] class_next;
  wire [1:0] class_up_next;

  mq_growth_geometry #(
      .D_MAX(D_MAX),
      .LSX  (LSX)
  ) geometry (
      .cfg_distance(cfg_distance),
      .job_layers(job_layers),
      .job_top_open(job_top_open),
      .job_bottom_open(job_bottom_open),
      .job_first(job_first),
      .job_final(job_final),
      .job_measured(job_measured),
      .job_merge_layer(job_merge_layer),
      .job_split_layer(job_split_layer),
      .layer(p1_layer_reg),
      .row(p1_row_reg),
      .slot(p1_slot_reg),
      .exists(exists_next),
      .boundary(boundary_next),
      .far_erased(far_erased_next),
      .weight_class(class_next),
      .weight_class_up(class_up_next)
  );

  assign peel_row_odd = peel_row[0];
  assign peel_exists = exists_next;
  assign peel_boundary = boundary_next;
  assign peel_far_erased = far_erased_next;

  always @(posedge clk) begin
    begin
      p2_settle_reg <= p1_settle_reg;
      p2_lane_reg <= p1_lane_reg;
      p2_kind_reg <= p1_kind_reg;
      p2_addr_reg <= p1_addr_reg;
      p2_root_reg <= p1_root_reg;
      p2_layer_quotient_reg <= p1_layer_quotient_reg;
      p2_layer_remainder_reg <= p1_layer_remainder_reg;
      p2_row_reg <= p1_row_reg;
      p2_row_quotient_reg <= p1_row_quotient_reg;
      p2_row_remainder_reg <= p1_row_remainder_reg;
      p2_slot_reg <= p1_slot_reg;
      p2_exists_reg <= exists_next;
      p2_boundary_reg <= boundary_next;
      p2_far_erased_reg <= far_erased_next;
      p2_class_reg <= class_next;
      p2_class_up_reg <= class_up_next;
    end
  end

  // The visit issued one cycle earlier writes its radius after this visit has
  // read the memory, so the visit pipeline adds in a grown far end there. A
  // mark that settles in the drain is passed on the same way, with its flag
  // set and no step, because two neighbours marked back to back would
  // otherwise each see the other free and offer the whole weight as a share.
  reg previous_grow_reg;
  reg previous_mark_reg;
  reg [MQ_VADDR_W-1:0] previous_addr_reg;
  reg [MQ_DIRS-1:0] adjust_next;

  function automatic [MQ_VADDR_W-1:0] far_offset;
    input f_measured;
    input odd;
    input [MQ_DIR_W-1:0] dir;
    begin
      far_offset = mq_far_offset_stride(f_measured, odd, dir);
    end
  endfunction

  wire measured = (LSX != 0) && job_measured;
  wire [MQ_VADDR_W-1:0] previous_offset = previous_addr_reg - p2_addr_reg;

  always @(*) begin
    for (direction = 0; direction < MQ_DIRS; direction = direction + 1) begin
      adjust_next[direction] = (previous_grow_reg || previous_mark_reg) && p2_exists_reg[direction] &&
                               !p2_boundary_reg[direction] &&
                               (previous_offset == far_offset(measured, p2_row_reg[0],
                                                              direction[MQ_DIR_W-1:0]));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      previous_grow_reg <= 1'b0;
      previous_mark_reg <= 1'b0;
    end else begin
      previous_grow_reg <= lane_issue && (p2_kind_reg == KIND_GROW);
      previous_mark_reg <= lane_issue && (p2_kind_reg == KIND_MARK) && p2_settle_reg;
    end
  end

  always @(posedge clk) begin
    previous_addr_reg <= p2_addr_reg;
  end

  // Memory and weight requests
  assign wrd_valid = lane_issue && (p2_kind_reg != KIND_PROBE);
  assign wrd_type = job_type;
  assign wrd_row = p2_row_reg;
  assign wrd_slot = p2_slot_reg;
  assign wrd_class = p2_class_reg;
  assign wrd_class_up = p2_class_up_reg;

  assign rd_valid = lane_issue;
  assign rd_layer_quotient = p2_layer_quotient_reg;
  assign rd_layer_remainder = p2_layer_remainder_reg;
  assign rd_row_quotient = p2_row_quotient_reg;
  assign rd_row_remainder = p2_row_remainder_reg;
  assign rd_row_odd = p2_row_reg[0];
  assign rd_slot = p2_slot_reg;
  // The bottom-boundary edges of an open bottom still read their layer-0 far
  // word, because its erased bit sets their weight. That detector stays free
  // for the whole job, so only the erased bit of the word is used. The
  // merge-boundary edges read the eventless seam detector in the same way.
  assign rd_exists = (LSX != 0) ? p2_exists_reg & (~p2_boundary_reg | p2_far_erased_reg) :
      p2_exists_reg & (~p2_boundary_reg | MQ_DIRS_BELOW);

  // Delay to the lane, matching the three-cycle memory read
  localparam VISIT_W = 1 + KIND_W + MQ_VADDR_W + 1 + MQ_LAYER_W + 2 + MQ_ROW_W + 2 + MQ_SLOT_W + 4 * MQ_DIRS;
  reg [2:0] visit_valid_reg;
  reg [2:0] visit_settle_reg;
  reg [2:0] visit_flag_only_reg;
  reg [VISIT_W-1:0] visit_reg[0:2];
  reg [MQ_DIRS*MQ_WEIGHT_W-1:0] weights_reg;
  reg [MQ_VADDR_W-1:0] visit_root_reg[0:2];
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
    p2_far_erased_reg,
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
    visit_settle_reg <= {visit_settle_reg[1:0], p2_settle_reg};
    visit_flag_only_reg <= {visit_flag_only_reg[1:0], previous_mark_reg};
    visit_reg[0] <= visit_next;
    visit_reg[1] <= visit_reg[0];
    visit_reg[2] <= visit_reg[1];
    visit_root_reg[0] <= p2_root_reg;
    visit_root_reg[1] <= visit_root_reg[0];
    visit_root_reg[2] <= visit_root_reg[1];
    weights_reg <= wrd_weights;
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
  wire [MQ_SLOT_W-1:0] visit_slot = visit[4*MQ_DIRS+:MQ_SLOT_W];
  wire [MQ_DIRS-1:0] visit_far_erased = visit[3*MQ_DIRS+:MQ_DIRS];
  wire [MQ_DIRS-1:0] visit_exists = visit[2*MQ_DIRS+:MQ_DIRS];
  wire [MQ_DIRS-1:0] visit_boundary = visit[MQ_DIRS+:MQ_DIRS];
  wire [MQ_DIRS-1:0] visit_adjust = visit[0+:MQ_DIRS];

  // Visit pipeline, shared by the lanes because one visit arrives per cycle
  wire visit_share_valid;
  wire [MQ_RADIUS_W-1:0] visit_share_value;
  wire visit_idle;
  wire edge_valid;
  wire edge_lane;
  wire edge_counted;
  wire [MQ_VADDR_W-1:0] edge_addr;
  wire edge_row_odd;
  wire [MQ_DIRS-1:0] edge_code_high;
  wire [MQ_DIRS-1:0] edge_code_low;

  mq_growth_visit #(
      .D_MAX(D_MAX),
      .LSX  (LSX)
  ) visit_pipe (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(visit_valid_reg[2] && (visit_kind != KIND_PROBE)),
      .in_lane(visit_lane),
      .in_kind(visit_kind),
      .in_settle(visit_settle_reg[2]),
      .in_addr(visit_addr),
      .in_row_odd(visit_odd),
      .in_layer_quotient(visit_layer_quotient),
      .in_layer_remainder(visit_layer_remainder),
      .in_row_quotient(visit_row_quotient),
      .in_row_remainder(visit_row_remainder),
      .in_slot(visit_slot),
      .in_step(step),
      .in_exists(visit_exists),
      .in_boundary(visit_boundary),
      .in_far_erased(visit_far_erased),
      .in_adjust(visit_adjust),
      .in_adjust_flag_only(visit_flag_only_reg[2]),
      .in_self(mem_self),
      .in_near(mem_near),
      .in_weights(weights_reg),
      .wr_valid(lane_wr_valid),
      .wr_layer_quotient(lane_wr_layer_quotient),
      .wr_layer_remainder(lane_wr_layer_remainder),
      .wr_row_quotient(lane_wr_row_quotient),
      .wr_row_remainder(lane_wr_row_remainder),
      .wr_mask(lane_wr_mask),
      .wr_data(lane_wr_data),
      .share_valid(visit_share_valid),
      .share_value(visit_share_value),
      .edge_valid(edge_valid),
      .edge_lane(edge_lane),
      .edge_counted(edge_counted),
      .edge_addr(edge_addr),
      .edge_row_odd(edge_row_odd),
      .edge_code_high(edge_code_high),
      .edge_code_low(edge_code_low),
      .idle(visit_idle),
      .retired(retire)
  );

  // Every share now comes from the one pipeline, so the second port of the
  // tracker stays idle.
  assign share_valid = {{(LANES - 1) {1'b0}}, visit_share_valid};
  assign share_value = {LANES{visit_share_value}};

  // Union queues and emitters
  genvar lane_index;

  generate
    for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin : g_lane
      mq_growth_lane #(
          .D_MAX(D_MAX),
          .LSX(LSX),
          .RECHECK_DEPTH(RECHECK_DEPTH)
      ) lane (
          .clk(clk),
          .rst_n(rst_n),
          .issue(source_admit && source_credit && (lane_target == lane_index)),
          .can_issue(lane_can_issue[lane_index]),
          .idle(lane_idle[lane_index]),
          .measured(job_measured),
          .edge_valid(edge_valid && (edge_lane == lane_index)),
          .edge_counted(edge_counted),
          .edge_addr(edge_addr),
          .edge_row_odd(edge_row_odd),
          .edge_code_high(edge_code_high),
          .edge_code_low(edge_code_low),
          .un_valid(un_valid[lane_index]),
          .un_ready(un_ready[lane_index]),
          .un_a(un_a[lane_index*MQ_VADDR_W+:MQ_VADDR_W]),
          .un_b(un_b[lane_index*MQ_VADDR_W+:MQ_VADDR_W]),
          .un_boundary(un_boundary[lane_index]),
          .recheck_valid(recheck_valid[lane_index]),
          .recheck_ready(recheck_pop[lane_index]),
          .recheck_addr(recheck_addr[lane_index*MQ_VADDR_W+:MQ_VADDR_W])
      );
    end
  endgenerate

  // Touched list entries of joins. We list a joined detector at its mark
  // visit, where its entry is read, and skip it when it is erased. The load has
  // listed every erased detector already, and a second entry would grow it
  // twice in each scan pass.
  always @(posedge clk) begin
    if (!rst_n) begin
      join_touch_valid <= 1'b0;
    end else begin
      join_touch_valid <= visit_valid_reg[2] && (visit_kind == KIND_MARK) && !mem_self[ERASED_BIT];
    end
  end

  always @(posedge clk) begin
    join_touch_addr <= visit_addr;
  end

  // Probe answers
  mq_growth_probe #(
      .D_MAX(D_MAX),
      .LSX  (LSX)
  ) probe (
      .clk(clk),
      .rst_n(rst_n),
      .enter(source_admit && (source_kind == KIND_PROBE)),
      .leave(visit_valid_reg[2] && (visit_kind == KIND_PROBE)),
      .active(mem_self[FLAG_BIT]),
      .leave_addr(visit_addr),
      .leave_root(visit_root_reg[2]),
      .credit(probe_credit),
      .idle(probes_idle),
      .probe_valid(probe_valid),
      .probe_ready(probe_pop),
      .probe_addr(probe_addr),
      .probe_root(probe_root)
  );

  wire lanes_idle = (&lane_idle) && visit_idle;
  assign idle = !p1_valid_reg && !p2_valid_reg && (visit_valid_reg == 3'b000) && lanes_idle && !join_valid &&
                !join_touch_valid && !probe_valid;
  assign busy = p1_valid_reg || p2_valid_reg;
  assign mark_taken = source_admit && (source_kind == KIND_MARK);

  // Joins
  wire join_space;
  wire [2:0] join_count;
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

  // Clear writes of each touched detector
  assign clear_valid = p1_valid_reg && (p1_kind_reg == KIND_CLEAR);
  assign clear_layer_quotient = p1_layer_quotient_reg;
  assign clear_layer_remainder = p1_layer_remainder_reg;
  assign clear_row_quotient = p1_row_quotient_reg;
  assign clear_row_remainder = p1_row_remainder_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ra_valid <= 1'b0;
    end else begin
      ra_valid <= clear_valid;
    end
  end

  always @(posedge clk) begin
    ra_write <= 1'b1;
    ra_addr  <= p1_addr_reg;
    ra_wdata <= {MQ_UF_W{1'b0}};
  end

endmodule
