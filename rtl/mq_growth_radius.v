// Radius memory ports of the growth engine. The write port takes init and load
// rows, clear visits, the peeler's radius clears or the lane entries, and the
// read port serves the visit pipeline or, during the peel phase, the peeler.
module mq_growth_radius (
    clk,
    rst_n,
    cfg_two_patches,
    job_measured,
    peel_active,
    peel_layer_quotient,
    peel_layer_remainder,
    peel_row_quotient,
    peel_row_remainder,
    peel_row_odd,
    peel_slot,
    peel_exists,
    peel_boundary,
    peel_far_erased,
    fill_select,
    fill_valid,
    fill_layer_quotient,
    fill_layer_remainder,
    fill_row_quotient,
    fill_row_remainder,
    fill_mask,
    fill_data,
    clear_select,
    clear_valid,
    clear_layer_quotient,
    clear_layer_remainder,
    clear_row_quotient,
    clear_row_remainder,
    lane_wr_valid,
    lane_wr_layer_quotient,
    lane_wr_layer_remainder,
    lane_wr_row_quotient,
    lane_wr_row_remainder,
    lane_wr_mask,
    lane_wr_data,
    visit_rd_valid,
    visit_rd_layer_quotient,
    visit_rd_layer_remainder,
    visit_rd_row_quotient,
    visit_rd_row_remainder,
    visit_rd_row_odd,
    visit_rd_slot,
    visit_rd_exists,
    mem_self,
    mem_near,
    mem_wr_valid,
    mem_wr_layer_quotient,
    mem_wr_layer_remainder,
    mem_wr_row_quotient,
    mem_wr_row_remainder,
    mem_wr_mask,
    mem_wr_data,
    nb_valid,
    nb_rvalid,
    nb_self,
    nb_radius,
    nb_erased,
    rc_valid,
    rc_addr,
    rc_idle,
    rc_full
);

  parameter D_MAX = 17;
  parameter LSX = 0;
  `include "mq_defs.vh"

  localparam ENTRY_W = 7;
  localparam WORD_W = MQ_SLOTS * ENTRY_W;
  localparam ERASED_BIT = 4;

  input wire clk;
  input wire rst_n;
  input wire cfg_two_patches;
  input wire job_measured;
  input wire peel_active;
  input wire [MQ_LAYER_W-1:0] peel_layer_quotient;
  input wire [1:0] peel_layer_remainder;
  input wire [MQ_ROW_W-1:0] peel_row_quotient;
  input wire [1:0] peel_row_remainder;
  input wire peel_row_odd;
  input wire [MQ_SLOT_W-1:0] peel_slot;
  input wire [MQ_DIRS-1:0] peel_exists;
  input wire [MQ_DIRS-1:0] peel_boundary;
  input wire [MQ_DIRS-1:0] peel_far_erased;

  input wire fill_select;
  input wire fill_valid;
  input wire [MQ_LAYER_W-1:0] fill_layer_quotient;
  input wire [1:0] fill_layer_remainder;
  input wire [MQ_ROW_W-1:0] fill_row_quotient;
  input wire [1:0] fill_row_remainder;
  input wire [MQ_SLOTS-1:0] fill_mask;
  input wire [WORD_W-1:0] fill_data;

  input wire clear_select;
  input wire clear_valid;
  input wire [MQ_LAYER_W-1:0] clear_layer_quotient;
  input wire [1:0] clear_layer_remainder;
  input wire [MQ_ROW_W-1:0] clear_row_quotient;
  input wire [1:0] clear_row_remainder;

  input wire lane_wr_valid;
  input wire [MQ_LAYER_W-1:0] lane_wr_layer_quotient;
  input wire [1:0] lane_wr_layer_remainder;
  input wire [MQ_ROW_W-1:0] lane_wr_row_quotient;
  input wire [1:0] lane_wr_row_remainder;
  input wire [MQ_SLOTS-1:0] lane_wr_mask;
  input wire [WORD_W-1:0] lane_wr_data;

  input wire visit_rd_valid;
  input wire [MQ_LAYER_W-1:0] visit_rd_layer_quotient;
  input wire [1:0] visit_rd_layer_remainder;
  input wire [MQ_ROW_W-1:0] visit_rd_row_quotient;
  input wire [1:0] visit_rd_row_remainder;
  input wire visit_rd_row_odd;
  input wire [MQ_SLOT_W-1:0] visit_rd_slot;
  input wire [MQ_DIRS-1:0] visit_rd_exists;
  output wire [ENTRY_W-1:0] mem_self;
  output wire [MQ_DIRS*ENTRY_W-1:0] mem_near;

  output reg mem_wr_valid;
  output reg [MQ_LAYER_W-1:0] mem_wr_layer_quotient;
  output reg [1:0] mem_wr_layer_remainder;
  output reg [MQ_ROW_W-1:0] mem_wr_row_quotient;
  output reg [1:0] mem_wr_row_remainder;
  output reg [MQ_SLOTS-1:0] mem_wr_mask;
  output reg [WORD_W-1:0] mem_wr_data;

  input wire nb_valid;
  output wire nb_rvalid;
  output wire [ENTRY_W-1:0] nb_self;
  output reg [MQ_DIRS*MQ_RADIUS_W-1:0] nb_radius;
  output reg [MQ_DIRS-1:0] nb_erased;

  input wire rc_valid;
  input wire [MQ_VADDR_W-1:0] rc_addr;
  output wire rc_idle;
  output wire rc_full;

  integer direction;

  localparam integer LOW_HALF_I = (1 << MQ_PATCH_SLOTS) - 1;
  localparam integer HIGH_HALF_I = LOW_HALF_I << MQ_FOLD_SLOT;
  localparam [MQ_SLOTS-1:0] LOW_HALF = LOW_HALF_I[MQ_SLOTS-1:0];
  localparam [MQ_SLOTS-1:0] HIGH_HALF = HIGH_HALF_I[MQ_SLOTS-1:0];
  localparam [MQ_ROW_W-1:0] FOLD_QUOTIENT = MQ_PATCH_ROWS / 3;

  // The mem build has one stride and no fold
  wire fold = (LSX != 0) && cfg_two_patches && !job_measured;

  // Whole-row writes of the clear phase keep to the half of their row
  reg [MQ_SLOTS-1:0] clear_row_mask;

  always @(*) begin
    clear_row_mask = {MQ_SLOTS{1'b1}};
    if (fold) clear_row_mask = (clear_row_quotient >= FOLD_QUOTIENT) ? HIGH_HALF : LOW_HALF;
  end

  // Radius clears. A clear is one masked entry write in the cycle after
  // rc_valid, and the write port is free during the peel phase.
  wire [MQ_LAYER_W-1:0] clear_layer;
  wire [MQ_LAYER_W-1:0] clear_entry_layer_quotient;
  wire [1:0] clear_entry_layer_remainder;
  wire [MQ_ROW_W-1:0] clear_row;
  wire [MQ_ROW_W-1:0] clear_entry_row_quotient;
  wire [1:0] clear_entry_row_remainder;
  wire [MQ_SLOT_W-1:0] clear_slot;

  mq_growth_locate #(
      .D_MAX(D_MAX),
      .LSX  (LSX)
  ) clear_locate (
      .measured(job_measured),
      .addr(rc_addr),
      .layer(clear_layer),
      .layer_quotient(clear_entry_layer_quotient),
      .layer_remainder(clear_entry_layer_remainder),
      .row(clear_row),
      .row_quotient(clear_entry_row_quotient),
      .row_remainder(clear_entry_row_remainder),
      .slot(clear_slot)
  );

  wire unused_clear_position = |{clear_layer, clear_row};

  reg clear_write_reg;
  reg [MQ_LAYER_W-1:0] clear_write_layer_quotient_reg;
  reg [1:0] clear_write_layer_remainder_reg;
  reg [MQ_ROW_W-1:0] clear_write_row_quotient_reg;
  reg [1:0] clear_write_row_remainder_reg;
  reg [MQ_SLOT_W-1:0] clear_write_slot_reg;
  reg [MQ_SLOTS-1:0] clear_write_mask;

  always @(posedge clk) begin
    if (!rst_n) begin
      clear_write_reg <= 1'b0;
    end else begin
      clear_write_reg <= rc_valid;
    end
  end

  always @(posedge clk) begin
    clear_write_layer_quotient_reg <= clear_entry_layer_quotient;
    clear_write_layer_remainder_reg <= clear_entry_layer_remainder;
    clear_write_row_quotient_reg <= clear_entry_row_quotient;
    clear_write_row_remainder_reg <= clear_entry_row_remainder;
    clear_write_slot_reg <= clear_slot;
  end

  integer slot;

  wire clear_write_half = (LSX != 0) && (clear_write_row_quotient_reg >= FOLD_QUOTIENT);
  wire [MQ_SLOT_W-1:0] clear_write_entry = clear_write_half ?
      clear_write_slot_reg + MQ_FOLD_SLOT[MQ_SLOT_W-1:0] : clear_write_slot_reg;

  always @(*) begin
    for (slot = 0; slot < MQ_SLOTS; slot = slot + 1) begin
      clear_write_mask[slot] = (clear_write_entry == slot[MQ_SLOT_W-1:0]);
    end
  end

  assign rc_full = 1'b0;
  assign rc_idle = !clear_write_reg;

  // Read port. The peeler's reads are located by the issue.
  reg mem_rd_valid;
  reg [MQ_LAYER_W-1:0] mem_rd_layer_quotient;
  reg [1:0] mem_rd_layer_remainder;
  reg [MQ_ROW_W-1:0] mem_rd_row_quotient;
  reg [1:0] mem_rd_row_remainder;
  reg mem_rd_row_odd;
  reg [MQ_SLOT_W-1:0] mem_rd_slot;
  reg [MQ_DIRS-1:0] mem_rd_exists;
  wire mem_out_valid;

  always @(*) begin
    if (peel_active) begin
      mem_rd_valid = nb_valid;
      mem_rd_layer_quotient = peel_layer_quotient;
      mem_rd_layer_remainder = peel_layer_remainder;
      mem_rd_row_quotient = peel_row_quotient;
      mem_rd_row_remainder = peel_row_remainder;
      mem_rd_row_odd = peel_row_odd;
      mem_rd_slot = peel_slot;
      mem_rd_exists = {MQ_DIRS{1'b1}};
    end else begin
      mem_rd_valid = visit_rd_valid;
      mem_rd_layer_quotient = visit_rd_layer_quotient;
      mem_rd_layer_remainder = visit_rd_layer_remainder;
      mem_rd_row_quotient = visit_rd_row_quotient;
      mem_rd_row_remainder = visit_rd_row_remainder;
      mem_rd_row_odd = visit_rd_row_odd;
      mem_rd_slot = visit_rd_slot;
      mem_rd_exists = visit_rd_exists;
    end
  end

  mq_radius_mem #(
      .D_MAX(D_MAX),
      .LSX  (LSX)
  ) radius_mem (
      .clk(clk),
      .rst_n(rst_n),
      .rd_valid(mem_rd_valid),
      .rd_layer_quotient(mem_rd_layer_quotient),
      .rd_layer_remainder(mem_rd_layer_remainder),
      .rd_row_quotient(mem_rd_row_quotient),
      .rd_row_remainder(mem_rd_row_remainder),
      .rd_row_odd(mem_rd_row_odd),
      .rd_slot(mem_rd_slot),
      .rd_exists(mem_rd_exists),
      .rd_out_valid(mem_out_valid),
      .rd_self(mem_self),
      .rd_near(mem_near),
      .wr_valid(mem_wr_valid),
      .wr_layer_quotient(mem_wr_layer_quotient),
      .wr_layer_remainder(mem_wr_layer_remainder),
      .wr_row_quotient(mem_wr_row_quotient),
      .wr_row_remainder(mem_wr_row_remainder),
      .wr_mask(mem_wr_mask),
      .wr_data(mem_wr_data)
  );

  // Write port
  always @(*) begin
    mem_wr_valid = 1'b0;
    mem_wr_layer_quotient = lane_wr_layer_quotient;
    mem_wr_layer_remainder = lane_wr_layer_remainder;
    mem_wr_row_quotient = lane_wr_row_quotient;
    mem_wr_row_remainder = lane_wr_row_remainder;
    mem_wr_mask = lane_wr_mask;
    mem_wr_data = lane_wr_data;
    if (fill_select) begin
      mem_wr_valid = fill_valid;
      mem_wr_layer_quotient = fill_layer_quotient;
      mem_wr_layer_remainder = fill_layer_remainder;
      mem_wr_row_quotient = fill_row_quotient;
      mem_wr_row_remainder = fill_row_remainder;
      mem_wr_mask = (LSX != 0) ? fill_mask : {MQ_SLOTS{1'b1}};
      mem_wr_data = fill_data;
    end else if (clear_select && clear_valid) begin
      mem_wr_valid = 1'b1;
      mem_wr_layer_quotient = clear_layer_quotient;
      mem_wr_layer_remainder = clear_layer_remainder;
      mem_wr_row_quotient = clear_row_quotient;
      mem_wr_row_remainder = clear_row_remainder;
      mem_wr_mask = clear_row_mask;
      mem_wr_data = {WORD_W{1'b0}};
    end else if (clear_write_reg) begin
      mem_wr_valid = 1'b1;
      mem_wr_layer_quotient = clear_write_layer_quotient_reg;
      mem_wr_layer_remainder = clear_write_layer_remainder_reg;
      mem_wr_row_quotient = clear_write_row_quotient_reg;
      mem_wr_row_remainder = clear_write_row_remainder_reg;
      mem_wr_mask = clear_write_mask;
      mem_wr_data = {WORD_W{1'b0}};
    end else if (!clear_select) begin
      mem_wr_valid = lane_wr_valid;
    end
  end

  // Peeler output masks, from the issue's geometry one cycle after the read
  reg [MQ_DIRS-1:0] peel_mask_reg[0:1];
  reg [MQ_DIRS-1:0] peel_erased_mask_reg[0:1];
  reg [MQ_DIRS-1:0] peel_mask_next;
  reg [MQ_DIRS-1:0] peel_erased_mask_next;

  // bottom-boundary and merge-boundary edges keep the erased bit of the
  // detector they replace
  always @(*) begin
    peel_mask_next = peel_exists & ~peel_boundary;
    if (LSX != 0) peel_erased_mask_next = peel_mask_next | peel_far_erased;
    else peel_erased_mask_next = peel_exists & (~peel_boundary | MQ_DIRS_BELOW);
  end

  always @(posedge clk) begin
    peel_mask_reg[0] <= peel_mask_next;
    peel_mask_reg[1] <= peel_mask_reg[0];
    peel_erased_mask_reg[0] <= peel_erased_mask_next;
    peel_erased_mask_reg[1] <= peel_erased_mask_reg[0];
  end

  assign nb_rvalid = mem_out_valid && peel_active;
  assign nb_self   = mem_self;

  always @(*) begin
    for (direction = 0; direction < MQ_DIRS; direction = direction + 1) begin
      nb_radius[direction*MQ_RADIUS_W+:MQ_RADIUS_W] = peel_mask_reg[1][direction] ?
          mem_near[direction*ENTRY_W+:MQ_RADIUS_W] : {MQ_RADIUS_W{1'b0}};
      nb_erased[direction] = peel_erased_mask_reg[1][direction] &&
          mem_near[direction*ENTRY_W+ERASED_BIT];
    end
  end

endmodule
