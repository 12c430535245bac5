// Peeler. A scan reads the window's detectors in address order ahead of the
// search and queues the defects. From every defect that no earlier search has
// reached we run a breadth-first search over the grown edges, keeping only the
// frontier in the search list and the tree (parent direction and child mask)
// in the vertex words. A post-order walk of that tree then emits every edge
// whose subtree holds an odd number of defects, which equals peeling in
// reverse search order, and an odd root adds the path to its boundary edge.
// If the frontier outgrows the search list, we finish the search level by
// level with walks down the tree links, which keeps the search order.
module mq_peeler (
    clk,
    rst_n,
    cfg_distance,
    job_type,
    job_layers,
    job_top_open,
    job_first,
    job_final,
    peel_start,
    peel_done,
    peel_fallback,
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
  parameter SL_DEPTH = 512;
  `include "mq_defs.vh"

  // neighbourhood entry
  localparam SELF_W = 7;
  localparam SELF_ERASED_BIT = 4;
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

  // Address to coordinates by reciprocal multiplication. The multipliers are
  // rounded up with enough fraction bits to be exact for every address.
  localparam REM_W = $clog2(MQ_VPL);
  localparam LAYER_SHIFT = MQ_VADDR_W + REM_W;
  localparam LAYER_MUL = ((1 << LAYER_SHIFT) + MQ_VPL - 1) / MQ_VPL;
  localparam LAYER_MUL_W = $clog2(LAYER_MUL + 1);
  localparam LAYER_PROD_W = MQ_VADDR_W + LAYER_MUL_W;
  localparam ROW_SHIFT = REM_W + ((MQ_SLOTS > 1) ? $clog2(MQ_SLOTS) : 1);
  localparam ROW_MUL = ((1 << ROW_SHIFT) + MQ_SLOTS - 1) / MQ_SLOTS;
  localparam ROW_MUL_W = $clog2(ROW_MUL + 1);
  localparam ROW_PROD_W = REM_W + ROW_MUL_W;
  localparam [LAYER_MUL_W-1:0] LAYER_MUL_C = LAYER_MUL[LAYER_MUL_W-1:0];
  localparam [ROW_MUL_W-1:0] ROW_MUL_C = ROW_MUL[ROW_MUL_W-1:0];
  localparam [MQ_VADDR_W-1:0] VPL_C = MQ_VPL[MQ_VADDR_W-1:0];
  localparam [REM_W-1:0] SLOTS_C = MQ_SLOTS[REM_W-1:0];

  // defect candidates from the scan
  localparam CAND_DEPTH = 4;
  localparam CAND_COUNT_W = 3;
  localparam CAND_W = MQ_VADDR_W + MQ_LAYER_W + MQ_ROW_W + MQ_SLOT_W;

  // read tags
  localparam [1:0] TAG_SELF = 2'd0;
  localparam [1:0] TAG_PROBE = 2'd1;

  // outstanding reads of the current detector
  localparam PEND_NB = 0;
  localparam PEND_RA = 1;
  localparam PEND_WRD = 2;
  localparam PEND_CONV = 3;
  localparam PEND_NT = 4;

  // states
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
  localparam [STATE_W-1:0] ST_CLAIM = 5'd9;
  localparam [STATE_W-1:0] ST_CLOSE = 5'd10;
  localparam [STATE_W-1:0] ST_ENTER = 5'd11;
  localparam [STATE_W-1:0] ST_ENTER_WAIT = 5'd12;
  localparam [STATE_W-1:0] ST_NEXT = 5'd13;
  localparam [STATE_W-1:0] ST_LEAVE = 5'd14;
  localparam [STATE_W-1:0] ST_UP = 5'd15;
  localparam [STATE_W-1:0] ST_UP_WAIT = 5'd16;
  localparam [STATE_W-1:0] ST_PATH = 5'd17;
  localparam [STATE_W-1:0] ST_PATH_WAIT = 5'd18;
  localparam [STATE_W-1:0] ST_BOUND = 5'd19;
  localparam [STATE_W-1:0] ST_EMIT = 5'd20;
  localparam [STATE_W-1:0] ST_DONE = 5'd21;

  input wire clk;
  input wire rst_n;
  input wire [MQ_D_W-1:0] cfg_distance;
  input wire job_type;
  input wire [MQ_LAYER_W-1:0] job_layers;
  input wire job_top_open;
  input wire job_first;
  input wire job_final;
  input wire peel_start;
  output wire peel_done;
  output wire peel_fallback;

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

  output wire ra_valid;
  output wire ra_write;
  output wire [MQ_VADDR_W-1:0] ra_addr;
  output wire [MQ_UF_W-1:0] ra_wdata;
  input wire ra_rvalid;
  input wire [MQ_UF_W-1:0] ra_rdata;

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

  integer dir;
  genvar direction;

  // direction back to the detector we came from
  function [MQ_DIR_W-1:0] reverse_dir;
    input [MQ_DIR_W-1:0] f_dir;
    begin
      case (f_dir)
        MQ_DIR_NW: reverse_dir = MQ_DIR_SE;
        MQ_DIR_NE: reverse_dir = MQ_DIR_SW;
        MQ_DIR_SW: reverse_dir = MQ_DIR_NE;
        MQ_DIR_SE: reverse_dir = MQ_DIR_NW;
        MQ_DIR_DN: reverse_dir = MQ_DIR_UP;
        MQ_DIR_UP: reverse_dir = MQ_DIR_DN;
        MQ_DIR_DNW: reverse_dir = MQ_DIR_USE;
        MQ_DIR_DNE: reverse_dir = MQ_DIR_USW;
        MQ_DIR_USW: reverse_dir = MQ_DIR_DNE;
        MQ_DIR_USE: reverse_dir = MQ_DIR_DNW;
        default: reverse_dir = MQ_DIR_NONE;
      endcase
    end
  endfunction

  // lowest set direction of a mask, MQ_DIR_NONE when empty
  function [MQ_DIR_W-1:0] first_dir;
    input [MQ_DIRS-1:0] f_mask;
    integer f_index;
    begin
      first_dir = MQ_DIR_NONE;
      for (f_index = MQ_DIRS - 1; f_index >= 0; f_index = f_index - 1) begin
        if (f_mask[f_index]) first_dir = f_index[MQ_DIR_W-1:0];
      end
    end
  endfunction

  // directions at or above f_dir
  function [MQ_DIRS-1:0] dirs_from;
    input [MQ_DIR_W:0] f_dir;
    integer f_index;
    begin
      dirs_from = {MQ_DIRS{1'b0}};
      for (f_index = 0; f_index < MQ_DIRS; f_index = f_index + 1) begin
        dirs_from[f_index] = f_index[MQ_DIR_W:0] >= f_dir;
      end
    end
  endfunction

  function [MQ_DIRS-1:0] dir_bit;
    input [MQ_DIR_W-1:0] f_dir;
    integer f_index;
    begin
      dir_bit = {MQ_DIRS{1'b0}};
      for (f_index = 0; f_index < MQ_DIRS; f_index = f_index + 1) begin
        dir_bit[f_index] = f_index[MQ_DIR_W-1:0] == f_dir;
      end
    end
  endfunction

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
  reg [2:0] nb_tag_valid_reg;
  reg [2:0] nb_tag_scan_reg;
  reg [CAND_W-1:0] nb_tag_cand_reg[0:2];
  reg [1:0] ra_tag_valid_reg;
  reg [1:0] ra_tag_kind_reg[0:1];
  reg [MQ_DIR_W-1:0] ra_tag_dir_reg[0:1];
  reg [1:0] wrd_tag_reg;
  reg [1:0] sl_tag_reg;

  wire nb_back = nb_tag_valid_reg[2] && nb_rvalid;
  wire nb_back_scan = nb_back && nb_tag_scan_reg[2];
  wire nb_back_engine = nb_back && !nb_tag_scan_reg[2];
  wire ra_back = ra_tag_valid_reg[1] && ra_rvalid;
  wire ra_back_self = ra_back && (ra_tag_kind_reg[1] == TAG_SELF);
  wire ra_back_probe = ra_back && (ra_tag_kind_reg[1] == TAG_PROBE);
  wire wrd_back = wrd_tag_reg[1] && wrd_rvalid;
  wire sl_back = sl_tag_reg[1] && sl_rvalid;
  wire ra_back_mark = ra_rdata[WORD_MARK_LSB+:2] == WORD_MARK;

  // Engine requests
  reg node_prefetched_reg;
  reg prefetch_issue_reg;
  wire engine_nb = ((state_reg == ST_NODE_ISSUE) && !node_prefetched_reg) || prefetch_issue_reg ||
      (state_reg == ST_ENTER);

  // Scan position
  reg scan_active_reg;
  reg [MQ_LAYER_W-1:0] scan_layer_reg;
  reg [MQ_ROW_W-1:0] scan_row_reg;
  reg [MQ_SLOT_W-1:0] scan_slot_reg;
  reg [MQ_VADDR_W-1:0] scan_addr_reg;
  reg [MQ_VADDR_W-1:0] scan_row_base_reg;
  wire [MQ_SLOT_W-1:0] last_slot = cfg_distance[MQ_SLOT_W:1] - 1'b1;
  wire [MQ_ROW_W-1:0] last_row = cfg_distance[MQ_ROW_W-1:0];
  wire [MQ_VADDR_W-1:0] scan_next_layer_addr = mq_vaddr(scan_layer_reg + 1'b1, {MQ_ROW_W{1'b0}}, {MQ_SLOT_W{1'b0}});

  // Defect candidates
  wire cand_in_ready;
  wire cand_valid;
  wire cand_pop;
  wire [CAND_W-1:0] cand_data;
  wire [CAND_COUNT_W-1:0] cand_count;
  wire [CAND_COUNT_W-1:0] scan_in_flight = {2'b00, nb_tag_valid_reg[0] && nb_tag_scan_reg[0]} +
      {2'b00, nb_tag_valid_reg[1] && nb_tag_scan_reg[1]} + {2'b00, nb_tag_valid_reg[2] && nb_tag_scan_reg[2]};
  wire scan_room = (cand_count + scan_in_flight) < CAND_DEPTH;
  wire scan_issue = scan_active_reg && !engine_nb && scan_room && cand_in_ready;
  wire scan_idle = !scan_active_reg && (scan_in_flight == 0);

  mq_fifo #(
      .DEPTH(CAND_DEPTH),
      .WIDTH(CAND_W)
  ) cand_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(nb_back_scan && nb_self[SELF_DEFECT_BIT]),
      .s_ready(cand_in_ready),
      .s_data (nb_tag_cand_reg[2]),
      .m_valid(cand_valid),
      .m_ready(cand_pop),
      .m_data (cand_data),
      .count  (cand_count)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      scan_active_reg <= 1'b0;
    end else if ((state_reg == ST_IDLE) && peel_start) begin
      scan_active_reg <= 1'b1;
    end else if (scan_issue && (scan_slot_reg == last_slot) && (scan_row_reg == last_row) &&
                 (scan_layer_reg == top_layer)) begin
      scan_active_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if ((state_reg == ST_IDLE) && peel_start) begin
      scan_layer_reg <= {MQ_LAYER_W{1'b0}};
      scan_row_reg <= {MQ_ROW_W{1'b0}};
      scan_slot_reg <= {MQ_SLOT_W{1'b0}};
      scan_addr_reg <= {MQ_VADDR_W{1'b0}};
      scan_row_base_reg <= {MQ_VADDR_W{1'b0}};
    end else if (scan_issue) begin
      if (scan_slot_reg != last_slot) begin
        scan_slot_reg <= scan_slot_reg + 1'b1;
        scan_addr_reg <= scan_addr_reg + 1'b1;
      end else if (scan_row_reg != last_row) begin
        scan_slot_reg <= {MQ_SLOT_W{1'b0}};
        scan_row_reg <= scan_row_reg + 1'b1;
        scan_addr_reg <= scan_row_base_reg + MQ_SLOTS[MQ_VADDR_W-1:0];
        scan_row_base_reg <= scan_row_base_reg + MQ_SLOTS[MQ_VADDR_W-1:0];
      end else begin
        scan_slot_reg <= {MQ_SLOT_W{1'b0}};
        scan_row_reg <= {MQ_ROW_W{1'b0}};
        scan_layer_reg <= scan_layer_reg + 1'b1;
        scan_addr_reg <= scan_next_layer_addr;
        scan_row_base_reg <= scan_next_layer_addr;
      end
    end
  end

  // Address to coordinates
  reg [2:0] conv_valid_reg;
  reg [MQ_VADDR_W-1:0] conv_addr_reg;
  reg [MQ_LAYER_W-1:0] conv_layer_reg[0:1];
  reg [REM_W-1:0] conv_rem_reg;
  reg [MQ_ROW_W-1:0] conv_row_reg;
  reg [MQ_SLOT_W-1:0] conv_slot_reg;
  reg [MQ_VADDR_W-1:0] x_addr_reg;
  reg [MQ_VADDR_W-1:0] next_addr_reg;
  wire conv_start = ((state_reg == ST_NODE_ISSUE) && !node_prefetched_reg) || prefetch_issue_reg;
  wire [MQ_VADDR_W-1:0] conv_in_addr = prefetch_issue_reg ? next_addr_reg : x_addr_reg;
  // Only the integer part of each reciprocal product and the low bits of each
  // remainder are used.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [LAYER_PROD_W-1:0] conv_layer_prod_reg;
  wire [LAYER_PROD_W-1:0] layer_prod = {{LAYER_MUL_W{1'b0}}, conv_in_addr} * {{MQ_VADDR_W{1'b0}}, LAYER_MUL_C};
  wire [MQ_LAYER_W-1:0] layer_quotient = conv_layer_prod_reg[LAYER_SHIFT+:MQ_LAYER_W];
  wire [MQ_VADDR_W-1:0] layer_start = {{(MQ_VADDR_W - MQ_LAYER_W) {1'b0}}, layer_quotient} * VPL_C;
  wire [MQ_VADDR_W-1:0] layer_rem = conv_addr_reg - layer_start;
  wire [ROW_PROD_W-1:0] row_prod = {{ROW_MUL_W{1'b0}}, conv_rem_reg} * {{REM_W{1'b0}}, ROW_MUL_C};
  wire [MQ_ROW_W-1:0] row_quotient = row_prod[ROW_SHIFT+:MQ_ROW_W];
  wire [REM_W-1:0] row_start = {{(REM_W - MQ_ROW_W) {1'b0}}, row_quotient} * SLOTS_C;
  wire [REM_W-1:0] slot_rem = conv_rem_reg - row_start;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) conv_valid_reg <= 3'b000;
    else conv_valid_reg <= {conv_valid_reg[1:0], conv_start};
  end

  // The result is held, because a prefetched detector waits for its turn.
  always @(posedge clk) begin
    if (conv_start) begin
      conv_layer_prod_reg <= layer_prod;
      conv_addr_reg <= conv_in_addr;
    end
    if (conv_valid_reg[0]) begin
      conv_layer_reg[0] <= layer_quotient;
      conv_rem_reg <= layer_rem[REM_W-1:0];
    end
    if (conv_valid_reg[1]) begin
      conv_layer_reg[1] <= conv_layer_reg[0];
      conv_row_reg <= row_quotient;
      conv_slot_reg <= slot_rem[MQ_SLOT_W-1:0];
    end
  end

  // Neighbour table of the current detector
  reg nt_start;
  reg [MQ_LAYER_W-1:0] nt_layer_next;
  reg [MQ_ROW_W-1:0] nt_row_next;
  reg [MQ_SLOT_W-1:0] nt_slot_next;
  reg [MQ_LAYER_W-1:0] nt_layer_reg;
  reg [MQ_ROW_W-1:0] nt_row_reg;
  reg [MQ_SLOT_W-1:0] nt_slot_reg;
  reg [1:0] nt_stage_reg;
  reg [MQ_DIRS-1:0] nt_exists_reg;
  reg [MQ_DIRS-1:0] nt_boundary_reg;
  reg [MQ_LAYER_W-1:0] nt_far_layer_reg[0:MQ_DIRS-1];
  reg [MQ_ROW_W-1:0] nt_far_row_reg[0:MQ_DIRS-1];
  reg [MQ_SLOT_W-1:0] nt_far_slot_reg[0:MQ_DIRS-1];
  reg [MQ_VADDR_W-1:0] nt_far_addr_reg[0:MQ_DIRS-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      nt_stage_reg <= 2'd0;
    end else if (nt_start) begin
      nt_stage_reg <= 2'd2;
    end else if (nt_stage_reg != 2'd0) begin
      nt_stage_reg <= nt_stage_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (nt_start) begin
      nt_layer_reg <= nt_layer_next;
      nt_row_reg <= nt_row_next;
      nt_slot_reg <= nt_slot_next;
    end
  end

  generate
    for (direction = 0; direction < MQ_DIRS; direction = direction + 1) begin : g_nt
      localparam [MQ_DIR_W-1:0] DIR = direction;
      wire [MQ_NBR_W-1:0] info = mq_neighbour(cfg_distance, job_layers, job_top_open, nt_layer_reg, nt_row_reg,
                                              nt_slot_reg, DIR);
      wire [1:0] step = info[MQ_ROW_W+MQ_SLOT_W+:2];
      wire [MQ_LAYER_W-1:0] far_layer = (step == MQ_STEP_DOWN) ? nt_layer_reg - 1'b1 :
          (step == MQ_STEP_UP) ? nt_layer_reg + 1'b1 : nt_layer_reg;
      wire [MQ_VADDR_W-1:0] far_addr = mq_vaddr(nt_far_layer_reg[direction], nt_far_row_reg[direction],
                                                nt_far_slot_reg[direction]);

      always @(posedge clk) begin
        if (nt_stage_reg == 2'd2) begin
          nt_exists_reg[direction] <= info[MQ_NBR_W-1];
          nt_boundary_reg[direction] <= info[MQ_NBR_W-2];
          nt_far_layer_reg[direction] <= far_layer;
          nt_far_row_reg[direction] <= info[MQ_SLOT_W+:MQ_ROW_W];
          nt_far_slot_reg[direction] <= info[0+:MQ_SLOT_W];
        end
        if (nt_stage_reg == 2'd1) begin
          nt_far_addr_reg[direction] <= far_addr;
        end
      end
    end
  endgenerate

  // Detector being searched
  reg [MQ_DIR_W-1:0] x_dir_reg;
  reg [SELF_W-1:0] x_self_reg;
  reg [MQ_DIRS*MQ_RADIUS_W-1:0] x_radius_reg;
  reg [MQ_DIRS-1:0] x_erased_reg;
  reg [MQ_DIRS*MQ_WEIGHT_W-1:0] x_weights_reg;
  reg [4:0] pending_reg;
  reg nt_loaded_reg;
  reg prefetch_ready_reg;
  reg prefetch_half_reg;
  reg [MQ_DIRS-1:0] grown_mask_reg;
  reg [MQ_DIRS-1:0] bound_mask_reg;
  reg [MQ_DIRS-1:0] probe_mask_reg;
  reg [MQ_DIRS-1:0] seen_mask_reg;
  reg [MQ_DIRS-1:0] claim_mask_reg;
  reg [MQ_DIRS-1:0] child_mask_reg;
  wire [MQ_DIR_W-1:0] probe_dir = first_dir(probe_mask_reg);
  wire [MQ_DIR_W-1:0] claim_dir = first_dir(claim_mask_reg);
  wire [MQ_DIRS-1:0] probe_dir_mask = dir_bit(probe_dir);
  wire [MQ_DIRS-1:0] claim_dir_mask = dir_bit(claim_dir);
  wire [MQ_DIRS-1:0] x_dir_mask = dir_bit(x_dir_reg);
  wire [MQ_DIRS-1:0] seen_dir_mask = dir_bit(ra_tag_dir_reg[1]);
  wire [MQ_DIR_W-1:0] bound_first_dir = first_dir(bound_mask_reg);

  // Grown edges of the detector
  reg [MQ_DIRS-1:0] grown_next;
  reg [MQ_DIRS-1:0] bound_next;
  reg [MQ_WEIGHT_W-1:0] weight;
  reg [MQ_RADIUS_W:0] growth;
  wire [MQ_RADIUS_W-1:0] x_radius = x_self_reg[MQ_RADIUS_W-1:0];
  wire x_erased = x_self_reg[SELF_ERASED_BIT];

  always @(*) begin
    for (dir = 0; dir < MQ_DIRS; dir = dir + 1) begin
      weight = (x_erased || x_erased_reg[dir]) ? {MQ_WEIGHT_W{1'b0}} : x_weights_reg[dir*MQ_WEIGHT_W+:MQ_WEIGHT_W];
      growth = {1'b0, x_radius} + {1'b0, x_radius_reg[dir*MQ_RADIUS_W+:MQ_RADIUS_W]};
      grown_next[dir] = nt_exists_reg[dir] && !nt_boundary_reg[dir] && mq_edge_grown(growth, weight);
      bound_next[dir] = nt_exists_reg[dir] && nt_boundary_reg[dir] && mq_edge_grown({1'b0, x_radius}, weight);
    end
  end

  // Tree registers
  reg [MQ_VADDR_W-1:0] root_addr_reg;
  reg [MQ_LAYER_W-1:0] root_layer_reg;
  reg [MQ_ROW_W-1:0] root_row_reg;
  reg [MQ_SLOT_W-1:0] root_slot_reg;
  reg bound_found_reg;
  reg [MQ_VADDR_W-1:0] bound_addr_reg;
  reg [MQ_LAYER_W-1:0] bound_layer_reg;
  reg [MQ_ROW_W-1:0] bound_row_reg;
  reg [MQ_SLOT_W-1:0] bound_slot_reg;
  reg [MQ_DIR_W-1:0] bound_dir_reg;
  reg parity_reg;
  reg tree_overflow_reg;
  reg fallback_reg;

  // Level walk of the fallback search
  reg walk_search_reg;
  reg [MQ_VADDR_W-1:0] depth_reg;
  reg [MQ_VADDR_W-1:0] level_reg;
  reg level_seen_reg;
  reg cur_searched_reg;
  wire at_level = depth_reg == level_reg;

  // Queue
  reg [QUEUE_W-1:0] head_reg;
  reg [QUEUE_W-1:0] tail_reg;
  reg [QUEUE_W:0] count_reg;
  reg [ENTRY_W-1:0] pending_entry_reg;

  // The next queued detector is read while the current one is searched.
  wire prefetch_read = (state_reg == ST_EVAL) && !walk_search_reg && (count_reg != 0);

  // Once one detector misses the queue, every later one must miss it too, or
  // it would be searched ahead of the first.
  wire queue_open = !walk_search_reg && !tree_overflow_reg && (count_reg < QUEUE_LIMIT);
  wire [ENTRY_W-1:0] claim_entry = nt_far_addr_reg[claim_dir];
  wire head_odd = (state_reg == ST_POP_WAIT) ? head_reg[0] : prefetch_half_reg;
  // Entries are zero-extended window addresses.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ENTRY_W-1:0] head_entry = head_odd ? sl_rdata[SL_W-1-:ENTRY_W] : sl_rdata[ENTRY_W-1:0];
  /* verilator lint_on UNUSEDSIGNAL */

  // Walk registers
  reg [MQ_VADDR_W-1:0] cur_addr_reg;
  reg [MQ_LAYER_W-1:0] cur_layer_reg;
  reg [MQ_ROW_W-1:0] cur_row_reg;
  reg [MQ_SLOT_W-1:0] cur_slot_reg;
  reg [MQ_DIR_W-1:0] cur_dir_reg;
  wire [MQ_DIR_W-1:0] cur_back_dir;
  reg [MQ_DIRS-1:0] cur_children_reg;
  reg [MQ_DIR_W:0] cur_position_reg;
  reg cur_saved_reg;
  reg cur_defect_reg;
  wire cur_is_root = cur_dir_reg == MQ_DIR_NONE;
  assign cur_back_dir = reverse_dir(cur_dir_reg);
  wire [MQ_DIRS-1:0] children_left = cur_children_reg & dirs_from(cur_position_reg);
  wire [MQ_DIR_W-1:0] child_dir = first_dir(children_left);
  wire [MQ_DIR_W-1:0] ra_dir = ra_rdata[WORD_DIR_LSB+:MQ_DIR_W];
  wire [MQ_DIRS-1:0] ra_children = ra_rdata[MQ_DIRS-1:0] & ~dir_bit(ra_dir);
  wire ra_saved = |(ra_rdata[MQ_DIRS-1:0] & dir_bit(ra_dir));

  // Correction output
  reg ce_valid_reg;
  reg [MQ_LAYER_W-1:0] ce_layer_reg;
  reg [MQ_ROW_W-1:0] ce_row_reg;
  reg [MQ_SLOT_W-1:0] ce_slot_reg;
  reg [MQ_DIR_W-1:0] ce_dir_reg;
  reg emit_now;
  reg [MQ_LAYER_W-1:0] emit_layer;
  reg [MQ_ROW_W-1:0] emit_row;
  reg [MQ_SLOT_W-1:0] emit_slot;
  reg [MQ_DIR_W-1:0] emit_dir;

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
    ra_addr_next = cur_addr_reg;
    ra_wdata_next = {MQ_UF_W{1'b0}};
    sl_valid_next = 1'b0;
    sl_write_next = 1'b0;
    sl_index_next = head_reg[QUEUE_W-1:1];
    sl_wdata_next = {SL_W{1'b0}};
    nb_addr_next = scan_addr_reg;
    case (state_reg)
      ST_SEEK: begin
        ra_valid_next = cand_valid;
        ra_addr_next = cand_data[CAND_W-1-:MQ_VADDR_W];
      end
      ST_SEEK_WAIT: begin
        if (ra_back_self && !ra_back_mark) begin
          ra_valid_next = 1'b1;
          ra_write_next = 1'b1;
          ra_addr_next = root_addr_reg;
          ra_wdata_next = {WORD_MARK, MQ_DIR_NONE, {MQ_DIRS{1'b0}}};
          sl_valid_next = 1'b1;
          sl_write_next = 1'b1;
          sl_index_next = {SL_INDEX_W{1'b0}};
          sl_wdata_next = {{ENTRY_W{1'b0}}, root_addr_reg};
        end
      end
      ST_POP: begin
        sl_valid_next = count_reg != 0;
      end
      ST_EVAL: begin
        sl_valid_next = prefetch_read;
      end
      ST_NODE_ISSUE: begin
        ra_valid_next = 1'b1;
        ra_addr_next = x_addr_reg;
        if (!node_prefetched_reg) nb_addr_next = x_addr_reg;
      end
      ST_PROBE: begin
        ra_valid_next = probe_mask_reg != 0;
        ra_kind_next = TAG_PROBE;
        ra_addr_next = nt_far_addr_reg[probe_dir];
      end
      ST_CLAIM: begin
        if (claim_mask_reg != 0) begin
          ra_valid_next = 1'b1;
          ra_write_next = 1'b1;
          ra_addr_next = nt_far_addr_reg[claim_dir];
          ra_wdata_next = {WORD_MARK, reverse_dir(claim_dir), {MQ_DIRS{1'b0}}};
          sl_valid_next = queue_open;
          sl_write_next = 1'b1;
          sl_index_next = tail_reg[QUEUE_W-1:1];
          sl_wdata_next = tail_reg[0] ? {claim_entry, pending_entry_reg} : {{ENTRY_W{1'b0}}, claim_entry};
        end
      end
      ST_CLOSE: begin
        ra_valid_next = 1'b1;
        ra_write_next = 1'b1;
        ra_addr_next = x_addr_reg;
        ra_wdata_next = {WORD_MARK, x_dir_reg, child_mask_reg | dir_bit(x_dir_reg)};
      end
      ST_ENTER: begin
        ra_valid_next = 1'b1;
        nb_addr_next = cur_addr_reg;
      end
      ST_ENTER_WAIT: begin
        // The running parity on entry is kept in the child-mask bit of the
        // parent direction, which is never a child.
        if ((pending_reg == 5'd0) && !walk_search_reg && !cur_is_root && (cur_children_reg != 0)) begin
          ra_valid_next = 1'b1;
          ra_write_next = 1'b1;
          ra_wdata_next = {WORD_MARK, cur_dir_reg, cur_children_reg | (dir_bit(cur_dir_reg) & {MQ_DIRS{parity_reg}})};
        end
      end
      ST_UP, ST_PATH: begin
        ra_valid_next = 1'b1;
      end
      default: ;
    endcase
    if (prefetch_issue_reg) nb_addr_next = next_addr_reg;
  end

  // Outstanding reads of the current detector
  reg [4:0] pending_set;
  wire [4:0] pending_clear = {nt_stage_reg == 2'd1, conv_valid_reg[2], wrd_back, ra_back_self, nb_back_engine};

  always @(*) begin
    pending_set = 5'd0;
    if (prefetch_issue_reg) begin
      pending_set[PEND_NB] = 1'b1;
      pending_set[PEND_CONV] = 1'b1;
      pending_set[PEND_WRD] = 1'b1;
    end
    case (state_reg)
      ST_NODE_ISSUE: begin
        pending_set[PEND_RA] = 1'b1;
        pending_set[PEND_NT] = 1'b1;
        if (!node_prefetched_reg) begin
          pending_set[PEND_NB] = 1'b1;
          pending_set[PEND_CONV] = 1'b1;
          pending_set[PEND_WRD] = 1'b1;
        end
      end
      ST_ENTER: begin
        pending_set[PEND_NB] = 1'b1;
        pending_set[PEND_RA] = 1'b1;
        pending_set[PEND_NT] = 1'b1;
      end
      ST_UP, ST_PATH: begin
        pending_set[PEND_RA] = 1'b1;
        pending_set[PEND_NT] = 1'b1;
      end
      default: ;
    endcase
  end

  // Main sequence
  always @(*) begin
    nt_start = 1'b0;
    nt_layer_next = cur_layer_reg;
    nt_row_next = cur_row_reg;
    nt_slot_next = cur_slot_reg;
    if ((state_reg == ST_NODE_WAIT) && !pending_reg[PEND_CONV] && !nt_loaded_reg) begin
      nt_start = 1'b1;
      nt_layer_next = conv_layer_reg[1];
      nt_row_next = conv_row_reg;
      nt_slot_next = conv_slot_reg;
    end else if ((state_reg == ST_ENTER) || (state_reg == ST_UP) || (state_reg == ST_PATH)) begin
      nt_start = 1'b1;
    end
  end

  assign cand_pop = (state_reg == ST_SEEK) && cand_valid;

  always @(*) begin
    emit_now = 1'b0;
    emit_layer = cur_layer_reg;
    emit_row = cur_row_reg;
    emit_slot = cur_slot_reg;
    emit_dir = cur_dir_reg;
    case (state_reg)
      ST_LEAVE: emit_now = !walk_search_reg && !cur_is_root && (parity_reg != cur_saved_reg);
      ST_PATH_WAIT: begin
        emit_now = (pending_reg == 5'd0) && (cur_dir_reg != MQ_DIR_NONE);
      end
      ST_BOUND: begin
        emit_now = 1'b1;
        emit_layer = bound_layer_reg;
        emit_row = bound_row_reg;
        emit_slot = bound_slot_reg;
        emit_dir = bound_dir_reg;
      end
      default: ;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      emit_return_reg <= ST_IDLE;
      pending_reg <= 5'd0;
      ce_valid_reg <= 1'b0;
      fallback_reg <= 1'b0;
      walk_search_reg <= 1'b0;
      tree_overflow_reg <= 1'b0;
      node_prefetched_reg <= 1'b0;
      prefetch_issue_reg <= 1'b0;
      prefetch_ready_reg <= 1'b0;
      nt_loaded_reg <= 1'b0;
      count_reg <= {(QUEUE_W + 1) {1'b0}};
    end else begin
      pending_reg <= (pending_reg & ~pending_clear) | pending_set;
      prefetch_issue_reg <= sl_back && (state_reg != ST_POP_WAIT);
      if (sl_back && (state_reg != ST_POP_WAIT)) prefetch_ready_reg <= 1'b1;
      if (state_reg == ST_NODE_ISSUE) nt_loaded_reg <= 1'b0;
      if (nt_start && (state_reg == ST_NODE_WAIT)) nt_loaded_reg <= 1'b1;
      if (ce_valid_reg && ce_ready) ce_valid_reg <= 1'b0;
      if (emit_now) ce_valid_reg <= 1'b1;

      case (state_reg)
        ST_IDLE: begin
          if (peel_start) begin
            state_reg <= ST_SEEK;
            fallback_reg <= 1'b0;
          end
        end

        ST_SEEK: begin
          if (cand_valid) state_reg <= ST_SEEK_WAIT;
          else if (scan_idle) state_reg <= ST_DONE;
        end

        ST_SEEK_WAIT: begin
          tree_overflow_reg <= 1'b0;
          if (ra_back_self) begin
            if (ra_back_mark) begin
              state_reg <= ST_SEEK;
            end else begin
              count_reg <= {{QUEUE_W{1'b0}}, 1'b1};
              state_reg <= ST_POP;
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

        ST_NODE_ISSUE: state_reg <= ST_NODE_WAIT;

        ST_NODE_WAIT: begin
          if (pending_reg == 5'd0) state_reg <= ST_EVAL;
        end

        ST_EVAL: begin
          if (prefetch_read) count_reg <= count_reg - 1'b1;
          state_reg <= ST_PROBE;
        end

        ST_PROBE: begin
          if ((probe_mask_reg == 0) && (ra_tag_valid_reg == 2'b00)) state_reg <= ST_CLAIM;
        end

        ST_CLAIM: begin
          if (claim_mask_reg != 0) begin
            if (queue_open) begin
              count_reg <= count_reg + 1'b1;
            end else if (!walk_search_reg) begin
              tree_overflow_reg <= 1'b1;
              fallback_reg <= 1'b1;
            end
          end else begin
            state_reg <= ST_CLOSE;
          end
        end

        ST_CLOSE: begin
          node_prefetched_reg <= prefetch_ready_reg;
          prefetch_ready_reg <= 1'b0;
          if (walk_search_reg) state_reg <= ST_LEAVE;
          else if (prefetch_ready_reg) state_reg <= ST_NODE_ISSUE;
          else state_reg <= ST_POP;
        end

        ST_ENTER: state_reg <= ST_ENTER_WAIT;

        ST_ENTER_WAIT: begin
          if (pending_reg == 5'd0) begin
            if (!walk_search_reg || !at_level) state_reg <= ST_NEXT;
            else if (cur_searched_reg) state_reg <= ST_LEAVE;
            else begin
              node_prefetched_reg <= 1'b0;
              state_reg <= ST_NODE_ISSUE;
            end
          end
        end

        ST_NEXT: begin
          if ((children_left != 0) && !(walk_search_reg && at_level)) state_reg <= ST_ENTER;
          else state_reg <= ST_LEAVE;
        end

        ST_LEAVE: begin
          if (cur_is_root && walk_search_reg) begin
            if (!level_seen_reg) walk_search_reg <= 1'b0;
            state_reg <= ST_ENTER;
          end else if (cur_is_root) begin
            if (parity_reg && bound_found_reg) state_reg <= ST_PATH;
            else state_reg <= ST_SEEK;
          end else if (emit_now) begin
            emit_return_reg <= ST_UP;
            state_reg <= ST_EMIT;
          end else begin
            state_reg <= ST_UP;
          end
        end

        ST_UP: state_reg <= ST_UP_WAIT;

        ST_UP_WAIT: begin
          if (pending_reg == 5'd0) state_reg <= ST_NEXT;
        end

        ST_PATH: state_reg <= ST_PATH_WAIT;

        ST_PATH_WAIT: begin
          if (pending_reg == 5'd0) begin
            if (emit_now) begin
              emit_return_reg <= ST_PATH;
              state_reg <= ST_EMIT;
            end else begin
              state_reg <= ST_BOUND;
            end
          end
        end

        ST_BOUND: begin
          emit_return_reg <= ST_SEEK;
          state_reg <= ST_EMIT;
        end

        ST_EMIT: begin
          if (ce_valid_reg && ce_ready) state_reg <= emit_return_reg;
        end

        default: state_reg <= ST_IDLE;
      endcase
    end
  end

  // Data registers
  always @(posedge clk) begin
    if (state_reg == ST_SEEK) begin
      root_addr_reg <= cand_data[CAND_W-1-:MQ_VADDR_W];
      root_layer_reg <= cand_data[MQ_ROW_W+MQ_SLOT_W+:MQ_LAYER_W];
      root_row_reg <= cand_data[MQ_SLOT_W+:MQ_ROW_W];
      root_slot_reg <= cand_data[0+:MQ_SLOT_W];
    end

    if (state_reg == ST_SEEK_WAIT) begin
      head_reg <= {QUEUE_W{1'b0}};
      tail_reg <= {{(QUEUE_W - 1) {1'b0}}, 1'b1};
      pending_entry_reg <= root_addr_reg;
      bound_found_reg <= 1'b0;
    end

    if ((state_reg == ST_POP_WAIT) && sl_back) begin
      x_addr_reg <= head_entry[MQ_VADDR_W-1:0];
      head_reg <= head_reg + 1'b1;
    end

    if (prefetch_read) begin
      head_reg <= head_reg + 1'b1;
      prefetch_half_reg <= head_reg[0];
    end
    if (sl_back && (state_reg != ST_POP_WAIT)) next_addr_reg <= head_entry[MQ_VADDR_W-1:0];
    if ((state_reg == ST_CLOSE) && prefetch_ready_reg) x_addr_reg <= next_addr_reg;

    if (nb_back_engine) begin
      x_self_reg <= nb_self;
      x_radius_reg <= nb_radius;
      x_erased_reg <= nb_erased;
    end

    if (wrd_back) x_weights_reg <= wrd_weights;

    if ((state_reg == ST_NODE_WAIT) && ra_back_self) x_dir_reg <= ra_dir;

    // the parent is known to be visited, so it is not probed
    if (state_reg == ST_EVAL) begin
      grown_mask_reg <= grown_next & ~x_dir_mask;
      bound_mask_reg <= bound_next;
      probe_mask_reg <= grown_next & ~x_dir_mask;
      seen_mask_reg <= {MQ_DIRS{1'b0}};
    end

    if ((state_reg == ST_PROBE) && (probe_mask_reg != 0)) probe_mask_reg <= probe_mask_reg & ~probe_dir_mask;
    if (ra_back_probe && ra_back_mark) seen_mask_reg <= seen_mask_reg | seen_dir_mask;

    if ((state_reg == ST_PROBE) && (probe_mask_reg == 0) && (ra_tag_valid_reg == 2'b00)) begin
      claim_mask_reg <= grown_mask_reg & ~seen_mask_reg;
      child_mask_reg <= grown_mask_reg & ~seen_mask_reg;
    end

    if ((state_reg == ST_CLAIM) && (claim_mask_reg != 0)) begin
      claim_mask_reg <= claim_mask_reg & ~claim_dir_mask;
      if (queue_open) begin
        tail_reg <= tail_reg + 1'b1;
        pending_entry_reg <= claim_entry;
      end
    end

    if (state_reg == ST_CLOSE) begin
      if (!bound_found_reg && (bound_mask_reg != 0)) begin
        bound_found_reg <= 1'b1;
        bound_addr_reg <= x_addr_reg;
        bound_layer_reg <= nt_layer_reg;
        bound_row_reg <= nt_row_reg;
        bound_slot_reg <= nt_slot_reg;
        bound_dir_reg <= bound_first_dir;
      end
    end

    // walk from the root down the child masks
    if ((state_reg == ST_POP) && (count_reg == 0)) begin
      cur_addr_reg <= root_addr_reg;
      cur_layer_reg <= root_layer_reg;
      cur_row_reg <= root_row_reg;
      cur_slot_reg <= root_slot_reg;
      parity_reg <= 1'b0;
      depth_reg <= {MQ_VADDR_W{1'b0}};
      level_reg <= {{(MQ_VADDR_W - 1) {1'b0}}, 1'b1};
      level_seen_reg <= 1'b0;
    end

    // Every level walk restarts at the root. A level with no detector ends
    // the search, and the peel walk follows.
    if ((state_reg == ST_LEAVE) && cur_is_root && walk_search_reg) begin
      depth_reg <= {MQ_VADDR_W{1'b0}};
      level_reg <= level_reg + 1'b1;
      level_seen_reg <= 1'b0;
    end

    if ((state_reg == ST_ENTER_WAIT) && (pending_reg == 5'd0) && walk_search_reg) begin
      if (at_level) level_seen_reg <= 1'b1;
      if (at_level && !cur_searched_reg) x_addr_reg <= cur_addr_reg;
    end

    if ((state_reg == ST_NEXT) && (children_left != 0) && !(walk_search_reg && at_level)) depth_reg <= depth_reg + 1'b1;
    if ((state_reg == ST_LEAVE) && !cur_is_root) depth_reg <= depth_reg - 1'b1;

    if ((state_reg == ST_ENTER_WAIT) || (state_reg == ST_UP_WAIT) || (state_reg == ST_PATH_WAIT)) begin
      if (ra_back_self) begin
        cur_dir_reg <= ra_dir;
        cur_children_reg <= ra_children;
        cur_searched_reg <= (ra_dir == MQ_DIR_NONE) || ra_saved;
        if (state_reg == ST_UP_WAIT) cur_saved_reg <= ra_saved;
      end
      if (nb_back_engine) cur_defect_reg <= nb_self[SELF_DEFECT_BIT];
    end

    if ((state_reg == ST_ENTER_WAIT) && (pending_reg == 5'd0)) begin
      cur_position_reg <= {(MQ_DIR_W + 1) {1'b0}};
      if (!walk_search_reg) begin
        cur_saved_reg <= parity_reg;
        parity_reg <= parity_reg ^ cur_defect_reg;
      end
    end

    if ((state_reg == ST_NEXT) && (children_left != 0)) begin
      cur_addr_reg <= nt_far_addr_reg[child_dir];
      cur_layer_reg <= nt_far_layer_reg[child_dir];
      cur_row_reg <= nt_far_row_reg[child_dir];
      cur_slot_reg <= nt_far_slot_reg[child_dir];
    end

    if ((state_reg == ST_LEAVE) && !cur_is_root) begin
      cur_addr_reg <= nt_far_addr_reg[cur_dir_reg];
      cur_layer_reg <= nt_far_layer_reg[cur_dir_reg];
      cur_row_reg <= nt_far_row_reg[cur_dir_reg];
      cur_slot_reg <= nt_far_slot_reg[cur_dir_reg];
      cur_position_reg <= {1'b0, cur_back_dir} + 1'b1;
    end

    // path from the boundary detector to the root
    if ((state_reg == ST_LEAVE) && cur_is_root && !walk_search_reg) begin
      cur_addr_reg <= bound_addr_reg;
      cur_layer_reg <= bound_layer_reg;
      cur_row_reg <= bound_row_reg;
      cur_slot_reg <= bound_slot_reg;
    end

    if ((state_reg == ST_EMIT) && ce_valid_reg && ce_ready && (emit_return_reg == ST_PATH)) begin
      cur_addr_reg <= nt_far_addr_reg[cur_dir_reg];
      cur_layer_reg <= nt_far_layer_reg[cur_dir_reg];
      cur_row_reg <= nt_far_row_reg[cur_dir_reg];
      cur_slot_reg <= nt_far_slot_reg[cur_dir_reg];
    end

    if (emit_now) begin
      ce_layer_reg <= emit_layer;
      ce_row_reg <= emit_row;
      ce_slot_reg <= emit_slot;
      ce_dir_reg <= emit_dir;
    end
  end

  // Tag pipelines
  always @(posedge clk) begin
    if (!rst_n) begin
      nb_tag_valid_reg <= 3'b000;
      ra_tag_valid_reg <= 2'b00;
      wrd_tag_reg <= 2'b00;
      sl_tag_reg <= 2'b00;
    end else begin
      nb_tag_valid_reg <= {nb_tag_valid_reg[1:0], engine_nb || scan_issue};
      ra_tag_valid_reg <= {ra_tag_valid_reg[0], ra_valid_next && !ra_write_next};
      wrd_tag_reg <= {wrd_tag_reg[0], conv_valid_reg[2]};
      sl_tag_reg <= {sl_tag_reg[0], sl_valid_next && !sl_write_next};
    end
  end

  always @(posedge clk) begin
    nb_tag_scan_reg <= {nb_tag_scan_reg[1:0], !engine_nb};
    nb_tag_cand_reg[0] <= {scan_addr_reg, scan_layer_reg, scan_row_reg, scan_slot_reg};
    nb_tag_cand_reg[1] <= nb_tag_cand_reg[0];
    nb_tag_cand_reg[2] <= nb_tag_cand_reg[1];
    ra_tag_kind_reg[0] <= ra_kind_next;
    ra_tag_kind_reg[1] <= ra_tag_kind_reg[0];
    ra_tag_dir_reg[0] <= ra_tag_dir_next;
    ra_tag_dir_reg[1] <= ra_tag_dir_reg[0];
  end

  assign peel_done = state_reg == ST_DONE;
  assign peel_fallback = (state_reg == ST_DONE) && fallback_reg;

  assign nb_valid = engine_nb || scan_issue;
  assign nb_addr = nb_addr_next;

  assign wrd_valid = conv_valid_reg[2];
  assign wrd_type = job_type;
  assign wrd_row = conv_row_reg;
  assign wrd_slot = conv_slot_reg;
  assign wrd_class = layer_class(conv_layer_reg[1]);
  assign wrd_class_up = (conv_layer_reg[1] == top_layer) ? MQ_CLASS_BULK : layer_class(conv_layer_reg[1] + 1'b1);

  assign ra_valid = ra_valid_next;
  assign ra_write = ra_write_next;
  assign ra_addr = ra_addr_next;
  assign ra_wdata = ra_wdata_next;

  assign sl_valid = sl_valid_next;
  assign sl_write = sl_write_next;
  assign sl_index = sl_index_next;
  assign sl_wdata = sl_wdata_next;

  assign ce_valid = ce_valid_reg;
  assign ce_layer = ce_layer_reg;
  assign ce_row = ce_row_reg;
  assign ce_slot = ce_slot_reg;
  assign ce_dir = ce_dir_reg;

endmodule
