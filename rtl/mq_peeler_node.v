// Detector under search in the peeler. It captures the detector's own radius
// and erasure flag, its neighbours' radii and its edge weights, and finds the
// grown edges and the grown boundary edges. The probe step then reads the far
// end of every grown edge, lowest direction first, and each far end that comes
// back unmarked is claimed as a child in the cycle its word arrives. The
// detector's own word, which names its parent, can still be on its way when
// the answers are evaluated, so the parent is masked out of the probes in the
// cycle the word arrives. To keep that word out of the address sum, the lowest
// and the second-lowest direction left are both turned into addresses ahead,
// and the word only picks one of the two. In the lsx build the far erased bit
// counts only where the neighbour table says it does, which covers the
// merge-boundary edges of two-patch mode.
module mq_peeler_node (
    clk,
    job_measured,
    state,
    probe_issue,
    nb_back_engine,
    nb_self,
    nb_radius,
    nb_erased,
    wrd_back,
    wrd_weights,
    ra_back_self,
    ra_back_probe,
    ra_back_mark,
    ra_dir,
    ra_tag_dir,
    nt_exists,
    nt_boundary,
    nt_erased_used,
    nt_odd,
    nt_addr,
    x_dir,
    x_defect,
    probe_any,
    probe_dir,
    probe_addr,
    claim_now,
    claim_dir,
    child_mask,
    bound_any,
    bound_dir
);

  parameter D_MAX = 17;
  parameter LSX = 0;
  `include "mq_defs.vh"

  // neighbourhood entry
  localparam SELF_W = 7;
  localparam SELF_ERASED_BIT = 4;
  localparam SELF_DEFECT_BIT = 5;

  // radius + radius + weight complement + 1
  localparam MARGIN_W = MQ_WEIGHT_W + 2;

  // peeler states, shared with mq_peeler
  localparam STATE_W = 5;
  localparam [STATE_W-1:0] ST_NODE_ISSUE = 5'd5;
  localparam [STATE_W-1:0] ST_NODE_WAIT = 5'd6;
  localparam [STATE_W-1:0] ST_EVAL = 5'd7;
  localparam [STATE_W-1:0] ST_PROBE = 5'd8;

  input wire clk;
  input wire job_measured;
  input wire [STATE_W-1:0] state;
  input wire probe_issue;

  input wire nb_back_engine;
  input wire [SELF_W-1:0] nb_self;
  input wire [MQ_DIRS*MQ_RADIUS_W-1:0] nb_radius;
  input wire [MQ_DIRS-1:0] nb_erased;
  input wire wrd_back;
  input wire [MQ_DIRS*MQ_WEIGHT_W-1:0] wrd_weights;
  input wire ra_back_self;
  input wire ra_back_probe;
  input wire ra_back_mark;
  input wire [MQ_DIR_W-1:0] ra_dir;
  input wire [MQ_DIR_W-1:0] ra_tag_dir;
  input wire [MQ_DIRS-1:0] nt_exists;
  input wire [MQ_DIRS-1:0] nt_boundary;
  input wire [MQ_DIRS-1:0] nt_erased_used;
  input wire nt_odd;
  input wire [MQ_VADDR_W-1:0] nt_addr;

  output wire [MQ_DIR_W-1:0] x_dir;
  output wire x_defect;
  output wire probe_any;
  output wire [MQ_DIR_W-1:0] probe_dir;
  output wire [MQ_VADDR_W-1:0] probe_addr;
  output wire claim_now;
  output wire [MQ_DIR_W-1:0] claim_dir;
  output wire [MQ_DIRS-1:0] child_mask;
  output wire bound_any;
  output wire [MQ_DIR_W-1:0] bound_dir;

  integer dir;

  // Detector being searched
  reg [MQ_DIR_W-1:0] x_dir_reg;
  reg x_dir_valid_reg;
  reg [SELF_W-1:0] x_self_reg;
  reg [MQ_DIRS*MQ_RADIUS_W-1:0] x_radius_reg;
  reg [MQ_DIRS-1:0] x_erased_reg;
  reg [MQ_DIRS*MQ_WEIGHT_W-1:0] x_weights_reg;
  reg [MQ_DIR_W-1:0] bound_dir_reg;
  reg [MQ_DIRS-1:0] probe_mask_reg;
  reg [MQ_DIRS-1:0] child_mask_reg;
  wire [MQ_DIRS-1:0] probe_dir_mask = mq_dir_bit(probe_dir);

  // the parent is known to be visited, so it is not probed
  wire self_back = ra_back_self && ((state == ST_NODE_WAIT) || (state == ST_EVAL) || (state == ST_PROBE));
  wire [MQ_DIRS-1:0] parent_mask = self_back ? mq_dir_bit(ra_dir) :
      x_dir_valid_reg ? mq_dir_bit(x_dir_reg) : {MQ_DIRS{1'b0}};
  wire [MQ_DIRS-1:0] probe_left = probe_mask_reg & ~parent_mask;

  // Probe candidates from registers
  wire [MQ_DIRS-1:0] known_parent = mq_dir_bit(x_dir_reg) & {MQ_DIRS{x_dir_valid_reg}};
  wire [MQ_DIRS-1:0] probe_base = probe_mask_reg & ~known_parent;
  wire [MQ_DIR_W-1:0] first_dir = mq_first_dir(probe_base);
  wire [MQ_DIR_W-1:0] second_dir = mq_first_dir(probe_base & ~mq_dir_bit(first_dir));
  wire [MQ_VADDR_W-1:0] first_offset = mq_far_offset_stride(job_measured, nt_odd, first_dir);
  wire [MQ_VADDR_W-1:0] second_offset = mq_far_offset_stride(job_measured, nt_odd, second_dir);
  wire [MQ_VADDR_W-1:0] first_addr = nt_addr + first_offset;
  wire [MQ_VADDR_W-1:0] second_addr = nt_addr + second_offset;
  wire skip_first = self_back && (ra_dir == first_dir);

  assign probe_dir = skip_first ? second_dir : first_dir;
  assign probe_addr = skip_first ? second_addr : first_addr;
  assign claim_now = ra_back_probe && !ra_back_mark;
  assign claim_dir = ra_tag_dir;
  assign bound_dir = bound_dir_reg;

  // Grown edges of the detector
  reg [MQ_DIRS-1:0] grown_next;
  reg [MQ_DIRS-1:0] bound_next;
  reg [MQ_WEIGHT_W-1:0] weight;
  reg [MQ_RADIUS_W-1:0] far_radius;
  reg [MQ_WEIGHT_W-1:0] threshold;
  // only the carry out of the low bits is used
  /* verilator lint_off UNUSEDSIGNAL */
  reg [MARGIN_W-1:0] margin;
  /* verilator lint_on UNUSEDSIGNAL */
  reg grown;
  wire [MQ_RADIUS_W-1:0] x_radius = x_self_reg[MQ_RADIUS_W-1:0];
  wire x_erased = x_self_reg[SELF_ERASED_BIT];
  wire unused_self = x_self_reg[SELF_W-1];
  wire [MQ_DIRS-1:0] far_erased = (LSX != 0) ? x_erased_reg & nt_erased_used : x_erased_reg;

  // A boundary edge has no far end, so its far radius is taken as zero and the
  // same test serves both kinds of edge. An edge of weight 0 needs growth 1,
  // and the test x + f >= t is made as x + f + ~t + 1 >= 2^MQ_WEIGHT_W, which
  // needs one carry chain.
  always @(*) begin
    for (dir = 0; dir < MQ_DIRS; dir = dir + 1) begin
      weight = (x_erased || far_erased[dir]) ? {MQ_WEIGHT_W{1'b0}} : x_weights_reg[dir*MQ_WEIGHT_W+:MQ_WEIGHT_W];
      far_radius = nt_boundary[dir] ? {MQ_RADIUS_W{1'b0}} : x_radius_reg[dir*MQ_RADIUS_W+:MQ_RADIUS_W];
      threshold = (weight == {MQ_WEIGHT_W{1'b0}}) ? {{(MQ_WEIGHT_W - 1) {1'b0}}, 1'b1} : weight;
      margin = {2'b00, x_radius} + {2'b00, far_radius} + {2'b00, ~threshold} + 1'b1;
      grown = nt_exists[dir] && (margin[MARGIN_W-1:MQ_WEIGHT_W] != 0);
      grown_next[dir] = grown && !nt_boundary[dir];
      bound_next[dir] = grown && nt_boundary[dir];
    end
  end

  always @(posedge clk) begin
    if (nb_back_engine) begin
      x_self_reg <= nb_self;
      x_radius_reg <= nb_radius;
      x_erased_reg <= nb_erased;
    end

    if (wrd_back) x_weights_reg <= wrd_weights;

    if (state == ST_NODE_ISSUE) x_dir_valid_reg <= 1'b0;
    if (self_back) begin
      x_dir_reg <= ra_dir;
      x_dir_valid_reg <= 1'b1;
    end

    if (state == ST_EVAL) begin
      bound_dir_reg <= mq_first_dir(bound_next);
      probe_mask_reg <= grown_next & ~parent_mask;
      child_mask_reg <= {MQ_DIRS{1'b0}};
    end

    if (probe_issue) probe_mask_reg <= probe_left & ~probe_dir_mask;
    if (claim_now) child_mask_reg <= child_mask_reg | mq_dir_bit(claim_dir);
  end

  assign x_dir = self_back ? ra_dir : x_dir_reg;
  assign x_defect = x_self_reg[SELF_DEFECT_BIT];
  assign probe_any = probe_left != 0;
  assign child_mask = child_mask_reg | (claim_now ? mq_dir_bit(claim_dir) : {MQ_DIRS{1'b0}});
  assign bound_any = bound_dir_reg != MQ_DIR_NONE;

endmodule
