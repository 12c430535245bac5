// Tree walk of the peeler. It holds the detector the walk stands on and moves
// it from the root down the child masks and back up the parent directions,
// keeping the running defect parity. In an odd cluster the boundary detector
// counts as one more defect, so the same walk emits the boundary path. The
// walk also counts the depth for the level walks of the fallback search, and it
// registers every correction edge it emits. Going down, it keeps the parent's
// word, so a child that is left without having gone further down returns to
// its parent without reading it again. The walk keeps addresses only. The
// coordinates of the detector it stands on are those of the selected
// neighbour table set, and the step to the next one is derived outside.
module mq_peeler_walk (
    clk,
    rst_n,
    job_measured,
    state,
    walk_start,
    walk_search,
    enter_ready,
    root_addr,
    bound_addr,
    bound_layer,
    bound_row,
    bound_slot,
    bound_dir,
    bound_flip,
    ra_back_self,
    ra_dir,
    ra_mask,
    nb_back_engine,
    nb_defect,
    nt_layer,
    nt_row,
    nt_slot,
    nt_addr,
    cur_addr,
    cur_dir,
    move_dir,
    up_addr,
    down_addr,
    cur_children,
    cur_is_root,
    parent_cached,
    parent_done,
    dive,
    cur_searched,
    children_any,
    at_level,
    level_seen,
    parity,
    emit_now,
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

  // peeler states, shared with mq_peeler
  localparam STATE_W = 5;
  localparam [STATE_W-1:0] ST_ENTER_WAIT = 5'd12;
  localparam [STATE_W-1:0] ST_NEXT = 5'd13;
  localparam [STATE_W-1:0] ST_LEAVE = 5'd14;
  localparam [STATE_W-1:0] ST_UP_WAIT = 5'd16;
  localparam [STATE_W-1:0] ST_BOUND = 5'd19;
  localparam [STATE_W-1:0] ST_EMIT = 5'd20;

  input wire clk;
  input wire rst_n;
  input wire job_measured;
  input wire [STATE_W-1:0] state;
  input wire walk_start;
  input wire walk_search;
  input wire enter_ready;

  input wire [MQ_VADDR_W-1:0] root_addr;
  input wire [MQ_VADDR_W-1:0] bound_addr;
  input wire [MQ_LAYER_W-1:0] bound_layer;
  input wire [MQ_ROW_W-1:0] bound_row;
  input wire [MQ_SLOT_W-1:0] bound_slot;
  input wire [MQ_DIR_W-1:0] bound_dir;
  input wire bound_flip;

  input wire ra_back_self;
  input wire [MQ_DIR_W-1:0] ra_dir;
  input wire [MQ_DIRS-1:0] ra_mask;
  input wire nb_back_engine;
  input wire nb_defect;

  input wire [MQ_LAYER_W-1:0] nt_layer;
  input wire [MQ_ROW_W-1:0] nt_row;
  input wire [MQ_SLOT_W-1:0] nt_slot;
  input wire [MQ_VADDR_W-1:0] nt_addr;

  output wire [MQ_VADDR_W-1:0] cur_addr;
  output wire [MQ_DIR_W-1:0] cur_dir;
  output wire [MQ_DIR_W-1:0] move_dir;
  output wire [MQ_VADDR_W-1:0] up_addr;
  output wire [MQ_VADDR_W-1:0] down_addr;
  output wire [MQ_DIRS-1:0] cur_children;
  output wire cur_is_root;
  output wire parent_cached;
  output wire parent_done;
  output wire dive;
  output wire cur_searched;
  output wire children_any;
  output wire at_level;
  output wire level_seen;
  output wire parity;
  output reg emit_now;

  output wire ce_valid;
  input wire ce_ready;
  output wire [MQ_LAYER_W-1:0] ce_layer;
  output wire [MQ_ROW_W-1:0] ce_row;
  output wire [MQ_SLOT_W-1:0] ce_slot;
  output wire [MQ_DIR_W-1:0] ce_dir;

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

  // Level walk of the fallback search
  reg [MQ_VADDR_W-1:0] depth_reg;
  reg [MQ_VADDR_W-1:0] level_reg;
  reg level_seen_reg;
  reg cur_searched_reg;

  assign at_level = depth_reg == level_reg;

  // Walk registers
  reg [MQ_VADDR_W-1:0] cur_addr_reg;
  reg [MQ_VADDR_W-1:0] parent_addr_reg;
  reg [MQ_VADDR_W-1:0] down_addr_reg;
  reg [MQ_DIR_W-1:0] cur_dir_reg;
  reg [MQ_DIRS-1:0] cur_children_reg;
  reg [MQ_DIR_W:0] cur_position_reg;
  reg cur_saved_reg;
  reg cur_defect_reg;
  wire defect_in = nb_defect ^ (bound_flip && (cur_addr_reg == bound_addr));
  reg parity_reg;
  wire [MQ_DIR_W-1:0] cur_back_dir = mq_reverse_dir(cur_dir_reg);
  wire entering = state == ST_ENTER_WAIT;
  wire [MQ_DIR_W:0] first_position = entering ? {(MQ_DIR_W + 1) {1'b0}} : cur_position_reg;
  wire [MQ_DIRS-1:0] children_left = cur_children_reg & dirs_from(first_position);
  wire [MQ_DIR_W-1:0] child_dir = mq_first_dir(children_left);
  wire [MQ_DIRS-1:0] ra_children = ra_mask & ~mq_dir_bit(ra_dir);
  wire ra_saved = |(ra_mask & mq_dir_bit(ra_dir));

  assign cur_is_root = cur_dir_reg == MQ_DIR_NONE;
  assign children_any = children_left != 0;

  // Parent of the current detector
  reg cache_valid_reg;
  reg [MQ_DIR_W-1:0] cache_dir_reg;
  reg [MQ_DIRS-1:0] cache_children_reg;
  reg cache_saved_reg;
  reg cache_searched_reg;
  reg [MQ_VADDR_W-1:0] cache_parent_addr_reg;
  reg cache_odd_reg;
  // The peel walk goes down to the first child in the cycle it has entered a
  // detector, unless the parity write of a non-root detector would need the
  // bank of the child's read.
  assign dive = entering && enter_ready && !walk_search && (children_left != 0) &&
      (cur_is_root || (down_addr_reg[0] != cur_addr_reg[0]));
  wire walk_down = (((state == ST_NEXT) && (children_left != 0)) || dive) && !walk_search;

  assign parent_cached = cache_valid_reg && !walk_search;
  assign parent_done = (cache_children_reg & dirs_from({1'b0, cur_back_dir} + 1'b1)) == 0;

  always @(posedge clk) begin
    if (!rst_n) cache_valid_reg <= 1'b0;
    else if (walk_down) cache_valid_reg <= 1'b1;
    else if (walk_start || (state == ST_NEXT) || (state == ST_LEAVE)) cache_valid_reg <= 1'b0;
  end

  always @(posedge clk) begin
    if (walk_down) begin
      cache_dir_reg <= cur_dir_reg;
      cache_children_reg <= cur_children_reg;
      cache_saved_reg <= entering ? parity_reg : cur_saved_reg;
      cache_searched_reg <= cur_searched_reg;
    end
  end

  // Move addresses. They are registered, because they go on to the RAM ports
  // in the cycle of the move. The parent is where the walk came down from, or
  // the cached grandparent on a cached return, and after an uncached return it
  // is formed in ST_NEXT. The next child is formed as the detector's word
  // arrives, or from the cache when the walk returns to a cached parent.
  wire cached_return = (state == ST_LEAVE) && !cur_is_root && parent_cached;
  wire move_down = ((state == ST_NEXT) || dive) && (children_left != 0);
  wire word_back = ra_back_self && (entering || (state == ST_UP_WAIT) || (state == ST_EMIT));
  wire [MQ_DIR_W-1:0] word_child_dir = mq_first_dir(ra_children & dirs_from(first_position));
  wire [MQ_DIR_W-1:0] cache_child_dir = mq_first_dir(cache_children_reg & dirs_from({1'b0, cur_back_dir} + 1'b1));

  // One sum serves all three, as they never fall in the same cycle.
  reg [MQ_VADDR_W-1:0] sum_base;
  reg sum_odd;
  reg [MQ_DIR_W-1:0] sum_dir;

  always @(*) begin
    sum_base = nt_addr;
    sum_odd = nt_row[0];
    sum_dir = cur_dir_reg;
    if (word_back) begin
      sum_dir = word_child_dir;
    end else if (cached_return) begin
      sum_base = parent_addr_reg;
      sum_odd = cache_odd_reg;
      sum_dir = cache_child_dir;
    end
  end

  wire [MQ_VADDR_W-1:0] move_sum = sum_base + mq_far_offset_stride(job_measured, sum_odd, sum_dir);

  always @(posedge clk) begin
    if (word_back || cached_return) down_addr_reg <= move_sum;

    if (move_down) begin
      parent_addr_reg <= cur_addr_reg;
      cache_parent_addr_reg <= move_sum;
      cache_odd_reg <= nt_row[0];
    end else if (state == ST_NEXT) begin
      parent_addr_reg <= move_sum;
    end else if (cached_return) begin
      parent_addr_reg <= cache_parent_addr_reg;
    end
  end

  // Correction output
  reg ce_valid_reg;
  reg [MQ_LAYER_W-1:0] ce_layer_reg;
  reg [MQ_ROW_W-1:0] ce_row_reg;
  reg [MQ_SLOT_W-1:0] ce_slot_reg;
  reg [MQ_DIR_W-1:0] ce_dir_reg;
  reg [MQ_LAYER_W-1:0] emit_layer;
  reg [MQ_ROW_W-1:0] emit_row;
  reg [MQ_SLOT_W-1:0] emit_slot;
  reg [MQ_DIR_W-1:0] emit_dir;

  always @(*) begin
    emit_now = 1'b0;
    emit_layer = nt_layer;
    emit_row = nt_row;
    emit_slot = nt_slot;
    emit_dir = cur_dir_reg;
    case (state)
      ST_LEAVE: emit_now = !walk_search && !cur_is_root && (parity_reg != cur_saved_reg);
      ST_BOUND: begin
        emit_now = 1'b1;
        emit_layer = bound_layer;
        emit_row = bound_row;
        emit_slot = bound_slot;
        emit_dir = bound_dir;
      end
      default: ;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ce_valid_reg <= 1'b0;
    end else begin
      if (ce_valid_reg && ce_ready) ce_valid_reg <= 1'b0;
      if (emit_now) ce_valid_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    // walk from the root down the child masks
    if (walk_start) begin
      cur_addr_reg <= root_addr;
      parity_reg <= 1'b0;
      depth_reg <= {MQ_VADDR_W{1'b0}};
      level_reg <= {{(MQ_VADDR_W - 1) {1'b0}}, 1'b1};
      level_seen_reg <= 1'b0;
    end

    // Every level walk restarts at the root. A level with no detector ends
    // the search, and the peel walk follows.
    if ((state == ST_LEAVE) && cur_is_root && walk_search) begin
      depth_reg <= {MQ_VADDR_W{1'b0}};
      level_reg <= level_reg + 1'b1;
      level_seen_reg <= 1'b0;
    end

    if ((state == ST_ENTER_WAIT) && enter_ready && walk_search && at_level) level_seen_reg <= 1'b1;

    if ((((state == ST_NEXT) && !(walk_search && at_level)) || dive) && (children_left != 0))
      depth_reg <= depth_reg + 1'b1;
    if ((state == ST_LEAVE) && !cur_is_root) depth_reg <= depth_reg - 1'b1;

    // The parent read issued with a clear can come back while an edge waits in
    // ST_EMIT.
    if ((state == ST_ENTER_WAIT) || (state == ST_UP_WAIT) || (state == ST_EMIT)) begin
      if (ra_back_self) begin
        cur_dir_reg <= ra_dir;
        cur_children_reg <= ra_children;
        cur_searched_reg <= (ra_dir == MQ_DIR_NONE) || ra_saved;
        if (state != ST_ENTER_WAIT) cur_saved_reg <= ra_saved;
      end
      if (nb_back_engine) cur_defect_reg <= defect_in;
    end

    if ((state == ST_ENTER_WAIT) && enter_ready) begin
      cur_position_reg <= {(MQ_DIR_W + 1) {1'b0}};
      if (!walk_search) begin
        cur_saved_reg <= parity_reg;
        parity_reg <= parity_reg ^ (nb_back_engine ? defect_in : cur_defect_reg);
      end
    end

    if (move_down) begin
      cur_addr_reg <= down_addr_reg;
    end

    if (cached_return) begin
      cur_dir_reg <= cache_dir_reg;
      cur_children_reg <= cache_children_reg;
      cur_saved_reg <= cache_saved_reg;
      cur_searched_reg <= cache_searched_reg;
    end

    if ((state == ST_LEAVE) && !cur_is_root) begin
      cur_addr_reg <= parent_addr_reg;
      cur_position_reg <= {1'b0, cur_back_dir} + 1'b1;
    end

    if (emit_now) begin
      ce_layer_reg <= emit_layer;
      ce_row_reg <= emit_row;
      ce_slot_reg <= emit_slot;
      ce_dir_reg <= emit_dir;
    end
  end

  assign cur_addr = cur_addr_reg;
  assign cur_dir = cur_dir_reg;
  // up to the parent when leaving, otherwise down to the next child
  assign move_dir = (state == ST_LEAVE) ? cur_dir_reg : child_dir;
  assign up_addr = parent_addr_reg;
  assign down_addr = down_addr_reg;
  assign cur_children = cur_children_reg;
  assign cur_searched = cur_searched_reg;
  assign level_seen = level_seen_reg;
  assign parity = parity_reg;

  assign ce_valid = ce_valid_reg;
  assign ce_layer = ce_layer_reg;
  assign ce_row = ce_row_reg;
  assign ce_slot = ce_slot_reg;
  assign ce_dir = ce_dir_reg;

endmodule
