// Visit pipeline of the growth lanes. The issue sends at most one visit per
// cycle to either lane, so the two lanes share this one pipeline, and the lane
// bit of each visit only picks the union queue its grown edges go to. A visit
// adds the step to its radius, writes its own entry one cycle after the data
// arrives, clears the active flag of a complete detector, finds the edges that
// became grown and offers the smallest share.
module mq_growth_visit (
    clk,
    rst_n,
    in_valid,
    in_lane,
    in_kind,
    in_settle,
    in_addr,
    in_row_odd,
    in_layer_quotient,
    in_layer_remainder,
    in_row_quotient,
    in_row_remainder,
    in_slot,
    in_step,
    in_exists,
    in_boundary,
    in_far_erased,
    in_adjust,
    in_adjust_flag_only,
    in_self,
    in_near,
    in_weights,
    wr_valid,
    wr_layer_quotient,
    wr_layer_remainder,
    wr_row_quotient,
    wr_row_remainder,
    wr_mask,
    wr_data,
    share_valid,
    share_value,
    edge_valid,
    edge_lane,
    edge_counted,
    edge_addr,
    edge_row_odd,
    edge_code_high,
    edge_code_low,
    idle,
    retired
);

  parameter D_MAX = 17;
  parameter LSX = 0;
  `include "mq_defs.vh"

  localparam ENTRY_W = 7;
  localparam WORD_W = MQ_SLOTS * ENTRY_W;
  localparam ERASED_BIT = 4;
  localparam FLAG_BIT = 6;

  // visit kinds
  localparam KIND_W = 3;
  localparam [KIND_W-1:0] KIND_GROW = 3'd0;
  localparam [KIND_W-1:0] KIND_MARK = 3'd1;
  localparam [KIND_W-1:0] KIND_SETTLE = 3'd2;
  localparam [KIND_W-1:0] KIND_SILENT = 3'd3;
  localparam [KIND_W-1:0] KIND_REPORT = 3'd4;
  localparam [KIND_W-1:0] KIND_RECHECK = 3'd6;

  localparam [MQ_RADIUS_W-1:0] NO_SHARE = MQ_RADIUS_MAX;

  input wire clk;
  input wire rst_n;

  input wire in_valid;
  input wire in_lane;
  input wire [KIND_W-1:0] in_kind;
  input wire in_settle;
  input wire [MQ_VADDR_W-1:0] in_addr;
  input wire in_row_odd;
  input wire [MQ_LAYER_W-1:0] in_layer_quotient;
  input wire [1:0] in_layer_remainder;
  input wire [MQ_ROW_W-1:0] in_row_quotient;
  input wire [1:0] in_row_remainder;
  input wire [MQ_SLOT_W-1:0] in_slot;
  input wire [MQ_RADIUS_W-1:0] in_step;
  input wire [MQ_DIRS-1:0] in_exists;
  input wire [MQ_DIRS-1:0] in_boundary;
  input wire [MQ_DIRS-1:0] in_far_erased;
  input wire [MQ_DIRS-1:0] in_adjust;
  input wire in_adjust_flag_only;
  input wire [ENTRY_W-1:0] in_self;
  input wire [MQ_DIRS*ENTRY_W-1:0] in_near;
  input wire [MQ_DIRS*MQ_WEIGHT_W-1:0] in_weights;

  output wire wr_valid;
  output wire [MQ_LAYER_W-1:0] wr_layer_quotient;
  output wire [1:0] wr_layer_remainder;
  output wire [MQ_ROW_W-1:0] wr_row_quotient;
  output wire [1:0] wr_row_remainder;
  output reg [MQ_SLOTS-1:0] wr_mask;
  output wire [WORD_W-1:0] wr_data;

  output reg share_valid;
  output reg [MQ_RADIUS_W-1:0] share_value;

  output wire edge_valid;
  output wire edge_lane;
  output wire edge_counted;
  output wire [MQ_VADDR_W-1:0] edge_addr;
  output wire edge_row_odd;
  output wire [MQ_DIRS-1:0] edge_code_high;
  output wire [MQ_DIRS-1:0] edge_code_low;

  output wire idle;
  output wire retired;

  integer direction;
  integer slot;

  function [MQ_RADIUS_W-1:0] saturated_sum;
    input [MQ_RADIUS_W-1:0] left;
    input [MQ_RADIUS_W-1:0] right;
    reg [MQ_RADIUS_W:0] sum;
    begin
      sum = {1'b0, left} + {1'b0, right};
      saturated_sum = sum[MQ_RADIUS_W] ? MQ_RADIUS_MAX[MQ_RADIUS_W-1:0] : sum[MQ_RADIUS_W-1:0];
    end
  endfunction

  // Directions whose far end has the higher window address
  localparam [MQ_DIRS-1:0] UPWARD = (1 << MQ_DIR_SW) | (1 << MQ_DIR_SE) | (1 << MQ_DIR_UP) |
      (1 << MQ_DIR_USW) | (1 << MQ_DIR_USE);

  // Stage A, effective radii and thresholds
  reg a_valid_reg;
  reg a_lane_reg;
  reg [KIND_W-1:0] a_kind_reg;
  reg a_mark_settle_reg;
  reg [MQ_VADDR_W-1:0] a_addr_reg;
  reg a_row_odd_reg;
  reg [MQ_LAYER_W-1:0] a_layer_quotient_reg;
  reg [1:0] a_layer_remainder_reg;
  reg [MQ_ROW_W-1:0] a_row_quotient_reg;
  reg [1:0] a_row_remainder_reg;
  reg [MQ_SLOT_W-1:0] a_slot_reg;
  reg a_active_reg;
  reg [ENTRY_W-1:0] a_self_reg;
  reg [MQ_RADIUS_W-1:0] a_radius_old_reg;
  reg [MQ_RADIUS_W-1:0] a_radius_new_reg;
  reg [MQ_DIRS*MQ_RADIUS_W-1:0] a_far_radius_reg;
  reg [MQ_DIRS-1:0] a_far_flag_reg;
  reg [MQ_DIRS*MQ_WEIGHT_W-1:0] a_threshold_reg;
  reg [MQ_DIRS-1:0] a_exists_reg;
  reg [MQ_DIRS-1:0] a_boundary_reg;

  reg [MQ_RADIUS_W-1:0] step_used;
  reg [MQ_RADIUS_W-1:0] radius_new;
  reg [MQ_RADIUS_W-1:0] far_radius;
  reg [MQ_WEIGHT_W-1:0] weight;
  reg far_erased_used;
  reg [MQ_DIRS*MQ_RADIUS_W-1:0] far_radius_next;
  reg [MQ_DIRS-1:0] far_flag_next;
  reg [MQ_DIRS*MQ_WEIGHT_W-1:0] threshold_next;

  always @(*) begin
    step_used = {MQ_RADIUS_W{1'b0}};
    if ((in_kind == KIND_GROW) || ((in_kind == KIND_SILENT) && in_self[FLAG_BIT]))
      step_used = in_step;
    radius_new = saturated_sum(in_self[MQ_RADIUS_W-1:0], step_used);
    for (direction = 0; direction < MQ_DIRS; direction = direction + 1) begin
      far_radius = in_near[direction*ENTRY_W+:MQ_RADIUS_W];
      if (in_adjust[direction] && !in_adjust_flag_only)
        far_radius = saturated_sum(far_radius, in_step);
      far_radius_next[direction*MQ_RADIUS_W+:MQ_RADIUS_W] = far_radius;
      far_flag_next[direction] = in_near[direction*ENTRY_W+FLAG_BIT] || in_adjust[direction];
      // Erasure puts the weight to 0, which grows at the first unit of radius. A
      // bottom-boundary or merge-boundary edge takes the erasure of the detector
      // it replaces.
      weight = in_weights[direction*MQ_WEIGHT_W+:MQ_WEIGHT_W];
      far_erased_used = (LSX != 0) ? in_far_erased[direction] : MQ_DIRS_BELOW[direction];
      if (in_self[ERASED_BIT] || ((!in_boundary[direction] || far_erased_used) &&
                                  in_near[direction*ENTRY_W+ERASED_BIT]))
        weight = {MQ_WEIGHT_W{1'b0}};
      threshold_next[direction*MQ_WEIGHT_W+:MQ_WEIGHT_W] = (weight == 0) ? {{(MQ_WEIGHT_W - 1) {1'b0}}, 1'b1} : weight;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      a_valid_reg <= 1'b0;
    end else begin
      a_valid_reg <= in_valid;
    end
  end

  always @(posedge clk) begin
    a_lane_reg <= in_lane;
    a_kind_reg <= in_kind;
    a_mark_settle_reg <= in_settle && (in_kind == KIND_MARK);
    a_addr_reg <= in_addr;
    a_row_odd_reg <= in_row_odd;
    a_layer_quotient_reg <= in_layer_quotient;
    a_layer_remainder_reg <= in_layer_remainder;
    a_row_quotient_reg <= in_row_quotient;
    a_row_remainder_reg <= in_row_remainder;
    a_slot_reg <= in_slot;
    a_active_reg <= in_self[FLAG_BIT];
    a_self_reg <= in_self;
    a_radius_old_reg <= in_self[MQ_RADIUS_W-1:0];
    a_radius_new_reg <= radius_new;
    a_far_radius_reg <= far_radius_next;
    a_far_flag_reg <= far_flag_next;
    a_threshold_reg <= threshold_next;
    a_exists_reg <= in_exists;
    a_boundary_reg <= in_boundary;
  end

  // Entry write. Grow visits always write, because a recheck may already have
  // cleared the flag of a detector that still has to take this step. A mark
  // that settles leaves the flag clear when its detector is complete already,
  // and that counts as a retirement, because the entry is on the frontier.
  reg [ENTRY_W-1:0] entry_new;
  reg complete;
  wire check_kind = (a_kind_reg == KIND_GROW) || (a_kind_reg == KIND_SILENT) || (a_kind_reg == KIND_SETTLE) ||
                    (a_kind_reg == KIND_RECHECK);
  wire retire = ((check_kind && a_active_reg) || a_mark_settle_reg) && complete;
  assign retired = a_valid_reg && retire;

  // a folded O row keeps its entries in the upper half of the word
  localparam [MQ_ROW_W-1:0] FOLD_QUOTIENT = MQ_PATCH_ROWS / 3;
  wire write_half = (LSX != 0) && (a_row_quotient_reg >= FOLD_QUOTIENT);
  wire [MQ_SLOT_W-1:0] write_slot = write_half ? a_slot_reg + MQ_FOLD_SLOT[MQ_SLOT_W-1:0] : a_slot_reg;

  always @(*) begin
    entry_new = a_self_reg;
    entry_new[MQ_RADIUS_W-1:0] = a_radius_new_reg;
    if (a_kind_reg == KIND_MARK) entry_new[FLAG_BIT] = 1'b1;
    if (retire) entry_new[FLAG_BIT] = 1'b0;
    for (slot = 0; slot < MQ_SLOTS; slot = slot + 1) begin
      wr_mask[slot] = (write_slot == slot[MQ_SLOT_W-1:0]);
    end
  end

  assign wr_data = {MQ_SLOTS{entry_new}};

  assign wr_valid = a_valid_reg && ((a_kind_reg == KIND_MARK) || (a_kind_reg == KIND_GROW) ||
                                    ((a_kind_reg == KIND_SILENT) && a_active_reg) || retire);
  assign wr_layer_quotient = a_layer_quotient_reg;
  assign wr_layer_remainder = a_layer_remainder_reg;
  assign wr_row_quotient = a_row_quotient_reg;
  assign wr_row_remainder = a_row_remainder_reg;

  // Stage B, grown edges and shares
  reg b_valid_reg;
  reg b_lane_reg;
  reg b_counted_reg;
  reg b_offer_reg;
  reg [MQ_VADDR_W-1:0] b_addr_reg;
  reg b_row_odd_reg;
  reg [MQ_DIRS-1:0] b_report_reg;
  reg [MQ_DIRS-1:0] b_recheck_reg;
  reg [MQ_DIRS-1:0] b_boundary_reg;
  reg [(MQ_DIRS+1)*MQ_RADIUS_W-1:0] b_share_reg;

  // radius this end needs to reach the weight, negative when the far end covers it
  reg signed [MQ_RADIUS_W+1:0] need;
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [MQ_RADIUS_W+1:0] gap;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [MQ_RADIUS_W-1:0] threshold;
  reg grown_old;
  reg grown_new;
  reg [MQ_DIRS-1:0] report_next;
  reg [MQ_RADIUS_W-1:0] far_radius_b;
  reg [(MQ_DIRS+1)*MQ_RADIUS_W-1:0] share_next;
  reg [MQ_DIRS-1:0] recheck_next;
  wire offer = !complete && ((a_kind_reg == KIND_GROW) || ((a_kind_reg == KIND_SETTLE) && a_active_reg) ||
                             a_mark_settle_reg);

  always @(*) begin
    gap = {(MQ_RADIUS_W + 2) {1'b0}};
    complete = 1'b1;
    for (direction = 0; direction < MQ_DIRS; direction = direction + 1) begin
      threshold = a_threshold_reg[direction*MQ_WEIGHT_W+:MQ_WEIGHT_W];
      need = $signed({2'b00, threshold});
      if (!a_boundary_reg[direction])
        need = need - $signed({2'b00, a_far_radius_reg[direction*MQ_RADIUS_W+:MQ_RADIUS_W]});
      grown_old = (need <= $signed({2'b00, a_radius_old_reg}));
      grown_new = (need <= $signed({2'b00, a_radius_new_reg}));
      if (a_exists_reg[direction] && !grown_new) complete = 1'b0;

      // The slow path reports each grown edge once per pass from the end with
      // the larger radius, the upper end on a tie. Radii hold still during the
      // scan, whereas flags change as detectors join, so the choice never
      // depends on a flag.
      far_radius_b = a_far_radius_reg[direction*MQ_RADIUS_W+:MQ_RADIUS_W];
      if (a_kind_reg == KIND_REPORT) begin
        report_next[direction] = a_exists_reg[direction] && grown_new &&
            (a_boundary_reg[direction] || (a_radius_new_reg > far_radius_b) ||
             ((a_radius_new_reg == far_radius_b) && UPWARD[direction]));
      end else begin
        report_next[direction] = a_exists_reg[direction] && grown_new && !grown_old;
      end
      recheck_next[direction] = report_next[direction] && !a_boundary_reg[direction] && a_far_flag_reg[direction];

      // A free far end or the boundary needs this side to cover the whole
      // weight, and a clustered far end meets it halfway.
      share_next[direction*MQ_RADIUS_W+:MQ_RADIUS_W] = NO_SHARE;
      if (a_exists_reg[direction] && !grown_new) begin
        if (a_boundary_reg[direction] || !a_far_flag_reg[direction]) begin
          share_next[direction*MQ_RADIUS_W+:MQ_RADIUS_W] = threshold - a_radius_new_reg;
        end else begin
          gap = need - $signed({2'b00, a_radius_new_reg}) + 6'sd1;
          share_next[direction*MQ_RADIUS_W+:MQ_RADIUS_W] = gap[MQ_RADIUS_W:1];
        end
      end
    end
    share_next[MQ_DIRS*MQ_RADIUS_W+:MQ_RADIUS_W] = NO_SHARE - a_radius_new_reg;
    if (a_radius_new_reg == MQ_RADIUS_MAX[MQ_RADIUS_W-1:0])
      share_next[MQ_DIRS*MQ_RADIUS_W+:MQ_RADIUS_W] = NO_SHARE;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg <= 1'b0;
    end else begin
      b_valid_reg <= a_valid_reg;
    end
  end

  always @(posedge clk) begin
    b_lane_reg <= a_lane_reg;
    b_counted_reg <= (a_kind_reg != KIND_MARK) && (a_kind_reg != KIND_RECHECK);
    b_offer_reg <= offer;
    b_addr_reg <= a_addr_reg;
    b_row_odd_reg <= a_row_odd_reg;
    b_report_reg <= ((a_kind_reg == KIND_GROW) || (a_kind_reg == KIND_REPORT)) ? report_next : {MQ_DIRS{1'b0}};
    b_recheck_reg <= (a_kind_reg == KIND_GROW) ? recheck_next : {MQ_DIRS{1'b0}};
    b_boundary_reg <= a_boundary_reg;
    b_share_reg <= share_next;
  end

  // Stages C and D, minimum share of four inputs per level
  reg c_valid_reg;
  reg [3*MQ_RADIUS_W-1:0] c_share_reg;
  reg [3*MQ_RADIUS_W-1:0] c_share_next;
  integer group;

  // eleven shares padded to three groups of four
  wire [12*MQ_RADIUS_W-1:0] share_padded = {NO_SHARE, b_share_reg};
  reg [MQ_RADIUS_W-1:0] pair_first;
  reg [MQ_RADIUS_W-1:0] pair_second;
  reg [MQ_RADIUS_W-1:0] item_first;
  reg [MQ_RADIUS_W-1:0] item_second;

  always @(*) begin
    for (group = 0; group < 3; group = group + 1) begin
      item_first = share_padded[(4*group)*MQ_RADIUS_W+:MQ_RADIUS_W];
      item_second = share_padded[(4*group+1)*MQ_RADIUS_W+:MQ_RADIUS_W];
      pair_first = (item_second < item_first) ? item_second : item_first;
      item_first = share_padded[(4*group+2)*MQ_RADIUS_W+:MQ_RADIUS_W];
      item_second = share_padded[(4*group+3)*MQ_RADIUS_W+:MQ_RADIUS_W];
      pair_second = (item_second < item_first) ? item_second : item_first;
      c_share_next[group*MQ_RADIUS_W+:MQ_RADIUS_W] = (pair_second < pair_first) ? pair_second : pair_first;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      c_valid_reg <= 1'b0;
      share_valid <= 1'b0;
    end else begin
      c_valid_reg <= b_valid_reg && b_offer_reg;
      share_valid <= c_valid_reg;
    end
  end

  reg [MQ_RADIUS_W-1:0] share_minimum;

  always @(*) begin
    share_minimum = c_share_reg[0+:MQ_RADIUS_W];
    if (c_share_reg[MQ_RADIUS_W+:MQ_RADIUS_W] < share_minimum)
      share_minimum = c_share_reg[MQ_RADIUS_W+:MQ_RADIUS_W];
    if (c_share_reg[2*MQ_RADIUS_W+:MQ_RADIUS_W] < share_minimum)
      share_minimum = c_share_reg[2*MQ_RADIUS_W+:MQ_RADIUS_W];
  end

  always @(posedge clk) begin
    c_share_reg <= c_share_next;
    share_value <= share_minimum;
  end


  // Grown edges to the union queue of the visit's lane. Each direction is
  // coded in two bits (none 00, edge 01, boundary edge 10, edge with a
  // recheck 11), because a boundary edge never takes a recheck.
  assign edge_valid = b_valid_reg;
  assign edge_lane = b_lane_reg;
  assign edge_counted = b_counted_reg;
  assign edge_addr = b_addr_reg;
  assign edge_row_odd = b_row_odd_reg;
  assign edge_code_high = b_report_reg & (b_boundary_reg | b_recheck_reg);
  assign edge_code_low = b_report_reg & ~b_boundary_reg;

  assign idle = !a_valid_reg && !b_valid_reg && !c_valid_reg && !share_valid;

endmodule
