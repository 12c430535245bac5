// Walk of the ingress payload in the controller's ancilla order, one global row
// and step at a time with up to two plaquettes a step. It takes elements from
// the beat register, keeps the last two data rows for the corner parity of a
// FINAL packet, and assembles each X row word. In two-patch mode it also places
// every plaquette by role for pass A, pass B and the seam.
module mq_ingress_walk #(
    parameter D_MAX = 17,
    parameter LSX   = 0
) (
    clk,
    rst_n,
    cfg_distance,
    cfg_basis,
    two_patches,
    basis_measured,
    pass,
    packet_final,
    walk_active,
    walk_start,
    soft_reset_req,
    row_advance,
    beat_data,
    beat_count,
    walk_enable,
    walk_done,
    walk_row_index,
    walk_old_corners,
    step_go,
    pass_b,
    pass_turn,
    taken,
    seam_element,
    cut_bit,
    x_rows_sent,
    x_row_end,
    x_row_last,
    x_row_outcomes,
    x_row_erasures,
    x_round_read,
    x_round_read_row,
    x_round_write,
    z_present,
    z_outcome,
    z_erasure,
    z_slot,
    o_row,
    seam_present,
    m_present,
    m_outcome,
    m_erasure,
    m_slot
);

  `include "mq_defs.vh"

  localparam STEPS = MQ_PATCH_ROWS / 2;
  localparam STEP_W = (STEPS > 1) ? $clog2(STEPS) : 1;
  localparam integer LAST_STEP = STEPS - 1;
  localparam COUNT_W = 7;

  localparam [1:0] PASS_B = 2'd1;
  localparam [1:0] PASS_SEAM = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire [MQ_D_W-1:0] cfg_distance;
  input wire cfg_basis;
  input wire two_patches;
  input wire basis_measured;
  input wire [1:0] pass;
  input wire packet_final;
  input wire walk_active;
  input wire walk_start;
  input wire soft_reset_req;
  input wire row_advance;
  input wire [3:0] beat_data;
  input wire [COUNT_W-1:0] beat_count;
  output wire walk_enable;
  output wire walk_done;
  output wire [MQ_ROW_W-1:0] walk_row_index;
  output wire [2:0] walk_old_corners;
  output wire step_go;
  output wire pass_b;
  output wire pass_turn;
  output wire [1:0] taken;
  output wire seam_element;
  output wire cut_bit;
  output wire x_rows_sent;
  output wire x_row_end;
  output wire x_row_last;
  output wire [MQ_PATCH_SLOTS-1:0] x_row_outcomes;
  output wire [MQ_PATCH_SLOTS-1:0] x_row_erasures;
  output wire x_round_read;
  output wire [MQ_PATCH_ROW_W-1:0] x_round_read_row;
  output wire x_round_write;
  output wire z_present;
  output wire z_outcome;
  output wire z_erasure;
  output wire [MQ_D_W-1:0] z_slot;
  output wire [MQ_D_W-1:0] o_row;
  output wire seam_present;
  output wire m_present;
  output wire m_outcome;
  output wire m_erasure;
  output wire [MQ_D_W-1:0] m_slot;

  reg [MQ_ROW_W-1:0] walk_row_reg;
  reg [STEP_W-1:0] walk_step_reg;
  reg walk_done_reg;
  reg held_valid_reg;
  reg [1:0] held_reg;
  reg [MQ_PATCH_ROWS-1:0] data_row_reg;
  reg carry_new_reg;
  reg carry_old_reg;
  reg [MQ_PATCH_SLOTS-1:0] x_outcome_reg;
  reg [MQ_PATCH_SLOTS-1:0] x_erasure_reg;

  // Walk position
  wire [MQ_D_W-1:0] walk_row = {{(MQ_D_W - MQ_ROW_W) {1'b0}}, walk_row_reg};
  wire [MQ_D_W-1:0] walk_step = {{(MQ_D_W - STEP_W) {1'b0}}, walk_step_reg};
  wire [MQ_D_W-1:0] half_distance = {1'b0, cfg_distance[MQ_D_W-1:1]};
  wire row_even = !walk_row_reg[0];
  wire row_in_code = (walk_row <= cfg_distance);
  wire row_inner = (walk_row != {MQ_D_W{1'b0}}) && (walk_row < cfg_distance);
  wire row_readout = (walk_row < cfg_distance);
  wire row_readout_last = (walk_row == cfg_distance - 1'b1);
  wire step_first = (walk_step_reg == {STEP_W{1'b0}});
  assign pass_b = (pass == PASS_B);
  wire pass_seam = (pass == PASS_SEAM);
  wire step_last = pass_seam || (walk_step_reg == LAST_STEP[STEP_W-1:0]);
  wire walk_row_end = (walk_row_reg == MQ_PATCH_ROWS - 1);
  wire pass_last = !two_patches || (packet_final ? pass_b : pass_seam);
  wire step_to_half = (walk_step <= half_distance);
  wire step_below_half = (walk_step < half_distance);

  // Plaquettes of this step, at j = 2t and 2t + 1
  wire x_present = !pass_seam && row_in_code && (row_even ? (!step_first && step_to_half) : step_below_half);
  assign z_present = !pass_seam && row_inner && step_to_half;
  assign seam_present = pass_seam && row_in_code;
  wire first_needed = packet_final ? (row_readout && step_to_half) : (x_present || z_present || seam_present);
  wire second_needed = packet_final ? (row_readout && step_below_half) : (x_present && z_present);

  // X rows leave as soon as they are complete, so the step that ends one needs
  // the row register.
  assign x_rows_sent = !packet_final || (cfg_basis == MQ_TYPE_X);
  assign x_row_end   = !two_patches && step_last && row_in_code && x_rows_sent;
  assign x_row_last  = (walk_row == cfg_distance);

  // Element supply
  assign walk_enable = walk_active && !walk_done_reg;
  wire walk_run = walk_enable && !soft_reset_req;
  wire beat_has_one = (beat_count != {COUNT_W{1'b0}});
  wire beat_has_two = (beat_count > 7'd1);
  wire step_fed = !first_needed || (second_needed && !held_valid_reg ? beat_has_two : beat_has_one);
  assign step_go   = walk_run && step_fed && (!x_row_end || row_advance);
  assign pass_turn = step_go && step_last && walk_row_end && !pass_last;
  wire park = walk_run && second_needed && !held_valid_reg && (beat_count == 7'd1);
  wire [1:0] step_taken = {1'b0, first_needed} + {1'b0, second_needed} - {1'b0, held_valid_reg};
  assign taken = step_go ? step_taken : {1'b0, park};

  wire [1:0] beat_first = packet_final ? {1'b0, beat_data[0]} : beat_data[1:0];
  wire [1:0] beat_second = packet_final ? {1'b0, beat_data[1]} : beat_data[3:2];
  wire [1:0] element_first = held_valid_reg ? held_reg : beat_first;
  wire [1:0] element_second = held_valid_reg ? beat_first : beat_second;

  // Stabilizer outcomes, lower j first
  wire [1:0] x_element = (!row_even && z_present) ? element_second : element_first;
  wire [1:0] z_element = (row_even && x_present) ? element_second : element_first;

  // Corner parity from data rows i - 1 (old) and i (new)
  wire new_low = first_needed && element_first[0];
  wire new_high = second_needed && element_second[0];
  wire old_low = data_row_reg[0];
  wire old_high = data_row_reg[1];
  wire parity_low = carry_new_reg ^ carry_old_reg ^ new_low ^ old_low;
  wire parity_high = new_low ^ new_high ^ old_low ^ old_high;

  wire x_outcome = packet_final ? (row_even ? parity_low : parity_high) : x_element[0];
  assign z_outcome = packet_final ? (row_even ? parity_high : parity_low) : z_element[0];
  wire x_erasure = !packet_final && x_element[1];
  assign z_erasure = !packet_final && z_element[1];

  wire [MQ_D_W-1:0] x_slot = row_even ? walk_step - 1'b1 : walk_step;
  assign z_slot = (cfg_distance - 1'b1 - walk_row) >> 1;
  wire unused_slot_bits = ^x_slot[MQ_D_W-1:MQ_SLOT_W];

  // Placement by role in two-patch mode. Pass B moves M slots right by
  // (d + 1) / 2 and O rows down by d + 1, and the seam sits in M slot (d - 1) / 2.
  assign m_present = x_present || seam_present;
  assign m_outcome = pass_seam ? element_first[0] : x_outcome;
  assign m_erasure = pass_seam ? element_first[1] : x_erasure;
  assign m_slot = pass_seam ? half_distance : pass_b ? x_slot + half_distance + 1'b1 : x_slot;
  wire [MQ_D_W-1:0] o_row_base = {{(MQ_D_W - STEP_W - 1) {1'b0}}, walk_step_reg, row_even};
  assign o_row = pass_b ? o_row_base + cfg_distance + 1'b1 : o_row_base;

  // Raw parity on the cut, from column 0 of M or X, or from data row d - 1
  wire cut_column = two_patches ? basis_measured : (cfg_basis == MQ_TYPE_X);
  assign cut_bit = cut_column ? (step_first && new_low) : (row_readout_last && (new_low ^ new_high));

  // X row assembly, one row word per global row
  wire [MQ_PATCH_SLOTS-1:0] x_write_mask;

  genvar gs;
  generate
    for (gs = 0; gs < MQ_PATCH_SLOTS; gs = gs + 1) begin : g_x_slot
      assign x_write_mask[gs] = step_go && x_present && (x_slot[MQ_SLOT_W-1:0] == gs);
    end
  endgenerate

  assign x_row_outcomes = (x_outcome_reg & ~x_write_mask) | ({MQ_PATCH_SLOTS{x_outcome}} & x_write_mask);
  assign x_row_erasures = (x_erasure_reg & ~x_write_mask) | ({MQ_PATCH_SLOTS{x_erasure}} & x_write_mask);

  // Previous X round, word i read while row i is walked
  assign x_round_read = walk_start || (step_go && step_last && (walk_row_reg != MQ_PATCH_ROWS - 1));
  assign x_round_read_row = walk_start ? {MQ_PATCH_ROW_W{1'b0}} : walk_row_reg[MQ_PATCH_ROW_W-1:0] + 1'b1;
  assign x_round_write = !two_patches && step_go && step_last && row_in_code;

  // State
  always @(posedge clk) begin
    if (!rst_n) begin
      walk_row_reg   <= {MQ_ROW_W{1'b0}};
      walk_step_reg  <= {STEP_W{1'b0}};
      walk_done_reg  <= 1'b0;
      held_valid_reg <= 1'b0;
    end else if (walk_start) begin
      walk_row_reg   <= {MQ_ROW_W{1'b0}};
      walk_step_reg  <= {STEP_W{1'b0}};
      walk_done_reg  <= 1'b0;
      held_valid_reg <= 1'b0;
    end else if (step_go) begin
      walk_step_reg <= step_last ? {STEP_W{1'b0}} : walk_step_reg + 1'b1;
      if (step_last) walk_row_reg <= pass_turn ? {MQ_ROW_W{1'b0}} : walk_row_reg + 1'b1;
      if (step_last && walk_row_end && pass_last) walk_done_reg <= 1'b1;
      held_valid_reg <= 1'b0;
    end else if (park) begin
      held_valid_reg <= 1'b1;
    end
  end

  // Data path
  always @(posedge clk) begin
    if (park) held_reg <= beat_first;
    // In global row 0 the register stands for data row -1, which must read as
    // zeros, so every walk and every pass starts from a cleared register.
    if (walk_start || pass_turn) begin
      data_row_reg  <= {MQ_PATCH_ROWS{1'b0}};
      carry_new_reg <= 1'b0;
      carry_old_reg <= 1'b0;
    end else if (step_go) begin
      data_row_reg  <= {new_high, new_low, data_row_reg[MQ_PATCH_ROWS-1:2]};
      carry_new_reg <= !step_last && new_high;
      carry_old_reg <= !step_last && old_high;
    end
    x_outcome_reg <= x_row_outcomes;
    x_erasure_reg <= x_row_erasures;
  end

  // Outputs
  assign walk_done = walk_done_reg;
  assign walk_row_index = walk_row_reg;
  assign seam_element = element_first[0];
  assign walk_old_corners = {carry_old_reg, data_row_reg[1:0]};

endmodule
