// Tree walk of the peeler's slow path. It peels one cluster whose search
// frontier does not fit the search list, one detector at a time, and keeps
// the breadth-first tree in the vertex words as {2'b11, T, 0, 7'b0, defect,
// parent direction}. A child is a neighbour whose word points back, so the
// walk goes down to the first child in direction order and up through the
// parent direction. The search expands the detectors of one depth per walk
// from the root, and the pass then retires them from the deepest level up.
module mq_peeler_walk (
    clk,
    rst_n,
    start,
    root_addr,
    root_layer,
    root_row,
    root_slot,
    busy,
    done,
    level_start,
    issue_hold,
    issue_valid,
    issue_layer,
    issue_row,
    issue_slot,
    issue_parent_dir,
    near_addr,
    near_dir,
    far_exists,
    far_boundary,
    far_addr,
    far_layer,
    far_row,
    far_slot,
    eval_valid,
    eval_children,
    eval_defect,
    eval_bound_dir,
    word_valid,
    word_write,
    word_addr,
    word_wdata,
    ra_rdata,
    claim,
    claim_addr,
    rc_valid,
    rc_addr,
    root_retire,
    root_parity,
    cluster_odd,
    bound_found,
    ce_valid,
    ce_ready,
    ce_layer,
    ce_row,
    ce_slot,
    ce_dir
);

  parameter D_MAX = 17;
  parameter LSX = 0;
  `include "mq_defs.vh"

  localparam BANKS = 2;
  localparam DEPTH_W = MQ_VADDR_W;

  // walk word {2'b11, toggle, 0, 7'b0, defect, parent direction}
  localparam TOGGLE_BIT = 13;
  localparam DEFECT_BIT = 4;
  localparam [MQ_UF_W-1:0] TOGGLE_MASK = 1 << TOGGLE_BIT;

  localparam [3:0] IDLE = 4'd0;
  localparam [3:0] VISIT = 4'd1;
  localparam [3:0] SCAN = 4'd2;
  localparam [3:0] DOWN = 4'd3;
  localparam [3:0] UP = 4'd4;
  localparam [3:0] UP_WAIT = 4'd5;
  localparam [3:0] EXPAND = 4'd6;
  localparam [3:0] EVALUATE = 4'd7;
  localparam [3:0] CLAIM = 4'd8;
  localparam [3:0] CLAIM_WAIT = 4'd9;
  localparam [3:0] PEEL = 4'd10;
  localparam [3:0] LEVEL = 4'd11;
  localparam [3:0] FINISH = 4'd12;

  localparam [MQ_DIR_W-1:0] SCAN_END = MQ_DIRS;

  input wire clk;
  input wire rst_n;

  input wire start;
  input wire [MQ_VADDR_W-1:0] root_addr;
  input wire [MQ_LAYER_W-1:0] root_layer;
  input wire [MQ_ROW_W-1:0] root_row;
  input wire [MQ_SLOT_W-1:0] root_slot;
  output wire busy;
  output wire done;
  output wire level_start;

  input wire issue_hold;
  output wire issue_valid;
  output wire [MQ_LAYER_W-1:0] issue_layer;
  output wire [MQ_ROW_W-1:0] issue_row;
  output wire [MQ_SLOT_W-1:0] issue_slot;
  output wire [MQ_DIR_W-1:0] issue_parent_dir;

  // Far end of the current detector in near_dir, formed by the claim stage
  output wire [MQ_VADDR_W-1:0] near_addr;
  output wire [MQ_DIR_W-1:0] near_dir;
  input wire far_exists;
  input wire far_boundary;
  input wire [MQ_VADDR_W-1:0] far_addr;
  input wire [MQ_LAYER_W-1:0] far_layer;
  input wire [MQ_ROW_W-1:0] far_row;
  input wire [MQ_SLOT_W-1:0] far_slot;
  input wire eval_valid;
  input wire [MQ_DIRS-1:0] eval_children;
  input wire eval_defect;
  input wire [MQ_DIR_W-1:0] eval_bound_dir;

  output reg word_valid;
  output reg word_write;
  output reg [MQ_VADDR_W-1:0] word_addr;
  output reg [MQ_UF_W-1:0] word_wdata;
  input wire [BANKS*MQ_UF_W-1:0] ra_rdata;
  output wire claim;
  output wire [MQ_VADDR_W-1:0] claim_addr;

  output wire rc_valid;
  output wire [MQ_VADDR_W-1:0] rc_addr;
  output wire root_retire;
  output wire root_parity;
  output wire cluster_odd;
  output wire bound_found;

  output wire ce_valid;
  input wire ce_ready;
  output wire [MQ_LAYER_W-1:0] ce_layer;
  output wire [MQ_ROW_W-1:0] ce_row;
  output wire [MQ_SLOT_W-1:0] ce_slot;
  output wire [MQ_DIR_W-1:0] ce_dir;

  reg [3:0] state_reg;
  reg searching_reg;
  reg claimed_reg;
  reg [DEPTH_W-1:0] depth_reg;
  reg [DEPTH_W-1:0] level_reg;

  // Current detector
  reg [MQ_VADDR_W-1:0] addr_reg;
  reg [MQ_LAYER_W-1:0] layer_reg;
  reg [MQ_ROW_W-1:0] row_reg;
  reg [MQ_SLOT_W-1:0] slot_reg;
  reg [MQ_DIR_W-1:0] parent_dir_reg;
  reg toggle_reg;
  reg defect_reg;
  reg child_odd_reg;

  // Scan and claims
  reg [MQ_DIR_W-1:0] scan_dir_reg;
  reg [MQ_DIR_W-1:0] move_dir_reg;
  reg child_toggle_reg;
  reg child_defect_reg;
  reg [MQ_DIRS-1:0] children_reg;
  reg [MQ_VADDR_W-1:0] far_addr_reg;

  // Parity and boundary detector of the cluster
  reg odd_reg;
  reg bound_found_reg;
  reg [MQ_LAYER_W-1:0] bound_layer_reg;
  reg [MQ_ROW_W-1:0] bound_row_reg;
  reg [MQ_SLOT_W-1:0] bound_slot_reg;
  reg [MQ_DIR_W-1:0] bound_dir_reg;

  // Word reads in flight
  reg [1:0] flight_reg;
  reg [MQ_DIR_W-1:0] flight_dir_reg[0:1];
  reg [1:0] flight_bank_reg;

  // Correction edge
  reg edge_valid_reg;
  reg [MQ_LAYER_W-1:0] edge_layer_reg;
  reg [MQ_ROW_W-1:0] edge_row_reg;
  reg [MQ_SLOT_W-1:0] edge_slot_reg;
  reg [MQ_DIR_W-1:0] edge_dir_reg;

  // Far end of the direction of this state
  reg [MQ_DIR_W-1:0] dir;

  always @(*) begin
    case (state_reg)
      DOWN: dir = move_dir_reg;
      UP: dir = parent_dir_reg;
      CLAIM: dir = mq_first_dir(children_reg);
      default: dir = scan_dir_reg;
    endcase
  end

  assign near_addr = addr_reg;
  assign near_dir  = dir;

  // Word answers
  wire [MQ_UF_W-1:0] answer = ra_rdata[flight_bank_reg[1]*MQ_UF_W+:MQ_UF_W];
  wire answer_valid = flight_reg[1];
  wire answer_walk = answer[MQ_UF_W-1-:2] == 2'b11;
  wire answer_child = answer_valid && answer_walk && (answer[MQ_DIR_W-1:0] == mq_reverse_dir(flight_dir_reg[1]));

  // Scan for the next child
  wire scan_left = scan_dir_reg != SCAN_END;
  wire scan_hit = (state_reg == SCAN) && answer_child;
  wire scan_read = (state_reg == SCAN) && scan_left && !answer_child && far_exists && !far_boundary &&
      (scan_dir_reg != parent_dir_reg);
  wire scan_over = !scan_left && !flight_reg[0] && !answer_child;

  // Expansion and claims. The root's word is written even without a defect,
  // because a word of 0 would count as unclaimed.
  wire at_root = depth_reg == {DEPTH_W{1'b0}};
  wire expand_write = (state_reg == EVALUATE) && eval_valid && (eval_defect || at_root);
  wire claim_read = (state_reg == CLAIM) && (children_reg != {MQ_DIRS{1'b0}});
  assign claim = (state_reg == CLAIM_WAIT) && answer_valid && !answer_walk;
  assign claim_addr = far_addr_reg;

  // Moves up
  wire up_read = (state_reg == UP) && !at_root;
  wire up_write = (state_reg == UP_WAIT) && answer_valid && child_odd_reg;

  // Pass of one detector
  wire at_bound = bound_found_reg && (layer_reg == bound_layer_reg) && (row_reg == bound_row_reg) &&
      (slot_reg == bound_slot_reg);
  wire parity = defect_reg ^ toggle_reg ^ (odd_reg && at_bound);
  wire emit = at_root ? odd_reg : parity;
  wire peel = (state_reg == PEEL) && (!emit || !edge_valid_reg || ce_ready);

  // Vertex word port
  always @(*) begin
    word_valid = 1'b1;
    word_write = 1'b0;
    word_addr  = far_addr;
    word_wdata = {MQ_UF_W{1'b0}};
    if (expand_write) begin
      word_write = 1'b1;
      word_addr  = addr_reg;
      word_wdata = {2'b11, 9'b0, eval_defect, parent_dir_reg};
    end else if (claim) begin
      word_write = 1'b1;
      word_addr  = far_addr_reg;
      word_wdata = {2'b11, 9'b0, 1'b0, mq_reverse_dir(move_dir_reg)};
    end else if (up_write) begin
      word_write = 1'b1;
      word_addr  = addr_reg;
      word_wdata = answer ^ TOGGLE_MASK;
    end else if (peel) begin
      word_write = 1'b1;
      word_addr  = addr_reg;
    end else if (!(scan_read || claim_read || up_read)) begin
      word_valid = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) flight_reg <= 2'b00;
    else if (scan_hit) flight_reg <= 2'b00;
    else flight_reg <= {flight_reg[0], word_valid && !word_write};
  end

  always @(posedge clk) begin
    flight_dir_reg[0] <= dir;
    flight_dir_reg[1] <= flight_dir_reg[0];
    flight_bank_reg   <= {flight_bank_reg[0], word_addr[0]};
  end

  // Walk
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= IDLE;
      edge_valid_reg <= 1'b0;
    end else begin
      if (edge_valid_reg && ce_ready) edge_valid_reg <= 1'b0;

      case (state_reg)
        IDLE: if (start) state_reg <= VISIT;
        VISIT: state_reg <= (depth_reg != level_reg) ? SCAN : searching_reg ? EXPAND : PEEL;
        SCAN:
        if (scan_hit) state_reg <= DOWN;
        else if (scan_over) state_reg <= UP;
        DOWN: state_reg <= VISIT;
        UP: state_reg <= at_root ? LEVEL : UP_WAIT;
        UP_WAIT: if (answer_valid) state_reg <= SCAN;
        EXPAND: if (!issue_hold) state_reg <= EVALUATE;
        EVALUATE: if (eval_valid) state_reg <= CLAIM;
        CLAIM: state_reg <= claim_read ? CLAIM_WAIT : UP;
        CLAIM_WAIT: if (answer_valid) state_reg <= CLAIM;
        PEEL:
        if (peel) begin
          if (emit) edge_valid_reg <= 1'b1;
          state_reg <= at_root ? FINISH : UP;
        end
        LEVEL: state_reg <= VISIT;
        FINISH: if (!edge_valid_reg) state_reg <= IDLE;
        default: state_reg <= IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    case (state_reg)
      IDLE: begin
        addr_reg <= root_addr;
        layer_reg <= root_layer;
        row_reg <= root_row;
        slot_reg <= root_slot;
        parent_dir_reg <= MQ_DIR_NONE;
        depth_reg <= {DEPTH_W{1'b0}};
        level_reg <= {DEPTH_W{1'b0}};
        searching_reg <= 1'b1;
        claimed_reg <= 1'b0;
        child_odd_reg <= 1'b0;
        toggle_reg <= 1'b0;
        odd_reg <= 1'b0;
        bound_found_reg <= 1'b0;
      end
      VISIT: scan_dir_reg <= {MQ_DIR_W{1'b0}};
      SCAN: begin
        if (scan_hit) begin
          move_dir_reg <= flight_dir_reg[1];
          child_toggle_reg <= answer[TOGGLE_BIT];
          child_defect_reg <= answer[DEFECT_BIT];
        end else if (scan_left) begin
          scan_dir_reg <= scan_dir_reg + 1'b1;
        end
      end
      DOWN: begin
        addr_reg <= far_addr;
        layer_reg <= far_layer;
        row_reg <= far_row;
        slot_reg <= far_slot;
        parent_dir_reg <= mq_reverse_dir(move_dir_reg);
        toggle_reg <= child_toggle_reg;
        defect_reg <= child_defect_reg;
        depth_reg <= depth_reg + 1'b1;
      end
      UP:
      if (!at_root) begin
        addr_reg <= far_addr;
        layer_reg <= far_layer;
        row_reg <= far_row;
        slot_reg <= far_slot;
        depth_reg <= depth_reg - 1'b1;
        scan_dir_reg <= mq_reverse_dir(parent_dir_reg) + 1'b1;
      end
      UP_WAIT:
      if (answer_valid) begin
        parent_dir_reg <= answer[MQ_DIR_W-1:0];
        toggle_reg <= answer[TOGGLE_BIT] ^ child_odd_reg;
        defect_reg <= answer[DEFECT_BIT];
        child_odd_reg <= 1'b0;
      end
      EVALUATE:
      if (eval_valid) begin
        children_reg <= eval_children;
        defect_reg   <= eval_defect;
        if (eval_defect) odd_reg <= !odd_reg;
        if (!bound_found_reg && (eval_bound_dir != MQ_DIR_NONE)) begin
          bound_found_reg <= 1'b1;
          bound_layer_reg <= layer_reg;
          bound_row_reg   <= row_reg;
          bound_slot_reg  <= slot_reg;
          bound_dir_reg   <= eval_bound_dir;
        end
      end
      CLAIM:
      if (claim_read) begin
        far_addr_reg <= far_addr;
        move_dir_reg <= dir;
        children_reg <= children_reg & ~mq_dir_bit(dir);
      end
      CLAIM_WAIT: if (claim) claimed_reg <= 1'b1;
      PEEL: if (peel) child_odd_reg <= parity;
      // At the root after a whole level. A search level that claimed
      // nothing was the deepest, and the pass begins there.
      LEVEL: begin
        claimed_reg <= 1'b0;
        if (!searching_reg) level_reg <= level_reg - 1'b1;
        else if (claimed_reg) level_reg <= level_reg + 1'b1;
        else searching_reg <= 1'b0;
      end
      default: ;
    endcase

    if (peel && emit) begin
      edge_layer_reg <= at_root ? bound_layer_reg : layer_reg;
      edge_row_reg   <= at_root ? bound_row_reg : row_reg;
      edge_slot_reg  <= at_root ? bound_slot_reg : slot_reg;
      edge_dir_reg   <= at_root ? bound_dir_reg : parent_dir_reg;
    end
  end

  assign busy = state_reg != IDLE;
  assign done = (state_reg == FINISH) && !edge_valid_reg;
  assign level_start = (state_reg == VISIT) && at_root;

  assign issue_valid = (state_reg == EXPAND) && !issue_hold;
  assign issue_layer = layer_reg;
  assign issue_row = row_reg;
  assign issue_slot = slot_reg;
  assign issue_parent_dir = parent_dir_reg;

  assign rc_valid = peel;
  assign rc_addr = addr_reg;
  assign root_retire = peel && at_root;
  assign root_parity = parity;
  assign cluster_odd = odd_reg;
  assign bound_found = bound_found_reg;

  assign ce_valid = edge_valid_reg;
  assign ce_layer = edge_layer_reg;
  assign ce_row = edge_row_reg;
  assign ce_slot = edge_slot_reg;
  assign ce_dir = edge_dir_reg;

endmodule
