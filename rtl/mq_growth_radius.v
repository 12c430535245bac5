// Radius memory ports of the growth engine. The write port takes init and load
// rows, clear visits, the peeler's radius clears or the lane writes, and the
// read port serves the visit pipeline or, during the peel phase, the peeler.
// A radius clear is a read-modify-write of its row that waits for a free read
// cycle, and until it lands we mask its word out of every peeler answer.
module mq_growth_radius (
    clk,
    rst_n,
    cfg_distance,
    job_layers,
    job_top_open,
    job_bottom_open,
    peel_active,
    fill_select,
    fill_valid,
    fill_layer_quotient,
    fill_layer_remainder,
    fill_row_quotient,
    fill_row_remainder,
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
    mem_row_word,
    mem_wr_valid,
    mem_wr_layer_quotient,
    mem_wr_layer_remainder,
    mem_wr_row_quotient,
    mem_wr_row_remainder,
    mem_wr_data,
    nb_valid,
    nb_addr,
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
  `include "mq_defs.vh"

  localparam LANES = 2;
  localparam ENTRY_W = 7;
  localparam WORD_W = MQ_SLOTS * ENTRY_W;
  localparam ERASED_BIT = 4;

  input wire clk;
  input wire rst_n;
  input wire [MQ_D_W-1:0] cfg_distance;
  input wire [MQ_LAYER_W-1:0] job_layers;
  input wire job_top_open;
  input wire job_bottom_open;
  input wire peel_active;

  input wire fill_select;
  input wire fill_valid;
  input wire [MQ_LAYER_W-1:0] fill_layer_quotient;
  input wire [1:0] fill_layer_remainder;
  input wire [MQ_ROW_W-1:0] fill_row_quotient;
  input wire [1:0] fill_row_remainder;
  input wire [WORD_W-1:0] fill_data;

  input wire clear_select;
  input wire clear_valid;
  input wire [MQ_LAYER_W-1:0] clear_layer_quotient;
  input wire [1:0] clear_layer_remainder;
  input wire [MQ_ROW_W-1:0] clear_row_quotient;
  input wire [1:0] clear_row_remainder;

  input wire [LANES-1:0] lane_wr_valid;
  input wire [LANES*MQ_LAYER_W-1:0] lane_wr_layer_quotient;
  input wire [LANES*2-1:0] lane_wr_layer_remainder;
  input wire [LANES*MQ_ROW_W-1:0] lane_wr_row_quotient;
  input wire [LANES*2-1:0] lane_wr_row_remainder;
  input wire [LANES*WORD_W-1:0] lane_wr_data;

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
  output wire [WORD_W-1:0] mem_row_word;

  output reg mem_wr_valid;
  output reg [MQ_LAYER_W-1:0] mem_wr_layer_quotient;
  output reg [1:0] mem_wr_layer_remainder;
  output reg [MQ_ROW_W-1:0] mem_wr_row_quotient;
  output reg [1:0] mem_wr_row_remainder;
  output reg [WORD_W-1:0] mem_wr_data;

  input wire nb_valid;
  input wire [MQ_VADDR_W-1:0] nb_addr;
  output wire nb_rvalid;
  output wire [ENTRY_W-1:0] nb_self;
  output reg [MQ_DIRS*MQ_RADIUS_W-1:0] nb_radius;
  output reg [MQ_DIRS-1:0] nb_erased;

  input wire rc_valid;
  input wire [MQ_VADDR_W-1:0] rc_addr;
  output wire rc_idle;
  output wire rc_full;

  localparam CLEAR_DEPTH = 8;
  localparam CLEAR_INDEX_W = 3;
  localparam CLEAR_FLIGHT = 3;

  integer direction;
  integer entry;

  // Radius clear queue. Entries stay visible to the answer mask until their
  // row is written.
  reg [MQ_VADDR_W-1:0] clear_addr_reg[0:CLEAR_DEPTH-1];
  reg [CLEAR_DEPTH-1:0] clear_pending_reg;
  reg [CLEAR_INDEX_W-1:0] clear_head_reg;
  reg [CLEAR_INDEX_W-1:0] clear_tail_reg;
  reg [CLEAR_FLIGHT-1:0] clear_flight_reg;
  reg [MQ_VADDR_W-1:0] clear_flight_addr_reg[0:CLEAR_FLIGHT-1];
  reg [MQ_SLOT_W-1:0] clear_slot_reg[0:CLEAR_FLIGHT-1];
  wire clear_queued = clear_pending_reg[clear_head_reg];
  wire read_busy = peel_active ? nb_valid : visit_rd_valid;
  wire clear_issue = clear_queued && !read_busy;
  wire [MQ_VADDR_W-1:0] clear_head_addr = clear_addr_reg[clear_head_reg];

  assign rc_full = clear_pending_reg[clear_tail_reg];
  assign rc_idle = !clear_queued && (clear_flight_reg == {CLEAR_FLIGHT{1'b0}});

  // Read port
  wire [MQ_LAYER_W-1:0] peel_layer;
  wire [MQ_LAYER_W-1:0] peel_layer_quotient;
  wire [1:0] peel_layer_remainder;
  wire [MQ_ROW_W-1:0] peel_row;
  wire [MQ_ROW_W-1:0] peel_row_quotient;
  wire [1:0] peel_row_remainder;
  wire [MQ_SLOT_W-1:0] peel_slot;

  wire [MQ_VADDR_W-1:0] peel_read_addr = nb_valid ? nb_addr : clear_head_addr;

  mq_growth_locate #(
      .D_MAX(D_MAX)
  ) peel_locate (
      .addr(peel_read_addr),
      .layer(peel_layer),
      .layer_quotient(peel_layer_quotient),
      .layer_remainder(peel_layer_remainder),
      .row(peel_row),
      .row_quotient(peel_row_quotient),
      .row_remainder(peel_row_remainder),
      .slot(peel_slot)
  );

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
    if (peel_active || clear_issue) begin
      mem_rd_valid = nb_valid || clear_issue;
      mem_rd_layer_quotient = peel_layer_quotient;
      mem_rd_layer_remainder = peel_layer_remainder;
      mem_rd_row_quotient = peel_row_quotient;
      mem_rd_row_remainder = peel_row_remainder;
      mem_rd_row_odd = peel_row[0];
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
      .D_MAX(D_MAX)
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
      .rd_row_word(mem_row_word),
      .wr_valid(mem_wr_valid),
      .wr_layer_quotient(mem_wr_layer_quotient),
      .wr_layer_remainder(mem_wr_layer_remainder),
      .wr_row_quotient(mem_wr_row_quotient),
      .wr_row_remainder(mem_wr_row_remainder),
      .wr_data(mem_wr_data)
  );

  // Clear queue and read-modify-write
  reg [MQ_SLOTS*ENTRY_W-1:0] slot_mask;
  wire clear_write = clear_flight_reg[CLEAR_FLIGHT-1] && !(clear_select && clear_valid) && !fill_select;
  reg [MQ_LAYER_W-1:0] clear_write_layer_quotient;
  reg [1:0] clear_write_layer_remainder;
  reg [MQ_ROW_W-1:0] clear_write_row_quotient;
  reg [1:0] clear_write_row_remainder;
  reg [MQ_LAYER_W-1:0] clear_layer_quotient_reg[0:CLEAR_FLIGHT-1];
  reg [1:0] clear_layer_remainder_reg[0:CLEAR_FLIGHT-1];
  reg [MQ_ROW_W-1:0] clear_row_quotient_reg[0:CLEAR_FLIGHT-1];
  reg [1:0] clear_row_remainder_reg[0:CLEAR_FLIGHT-1];
  wire [WORD_W-1:0] clear_write_data = mem_row_word & ~slot_mask;

  always @(*) begin
    slot_mask = {(MQ_SLOTS * ENTRY_W) {1'b0}};
    for (entry = 0; entry < MQ_SLOTS; entry = entry + 1) begin
      if (clear_slot_reg[CLEAR_FLIGHT-1] == entry[MQ_SLOT_W-1:0])
        slot_mask[entry*ENTRY_W+:ENTRY_W] = {ENTRY_W{1'b1}};
    end
    clear_write_layer_quotient = clear_layer_quotient_reg[CLEAR_FLIGHT-1];
    clear_write_layer_remainder = clear_layer_remainder_reg[CLEAR_FLIGHT-1];
    clear_write_row_quotient = clear_row_quotient_reg[CLEAR_FLIGHT-1];
    clear_write_row_remainder = clear_row_remainder_reg[CLEAR_FLIGHT-1];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      clear_pending_reg <= {CLEAR_DEPTH{1'b0}};
      clear_head_reg <= {CLEAR_INDEX_W{1'b0}};
      clear_tail_reg <= {CLEAR_INDEX_W{1'b0}};
      clear_flight_reg <= {CLEAR_FLIGHT{1'b0}};
    end else begin
      if (clear_issue) begin
        clear_pending_reg[clear_head_reg] <= 1'b0;
        clear_head_reg <= clear_head_reg + 1'b1;
      end
      if (rc_valid) begin
        clear_pending_reg[clear_tail_reg] <= 1'b1;
        clear_tail_reg <= clear_tail_reg + 1'b1;
      end
      clear_flight_reg <= {clear_flight_reg[CLEAR_FLIGHT-2:0], clear_issue};
    end
  end

  always @(posedge clk) begin
    if (rc_valid) clear_addr_reg[clear_tail_reg] <= rc_addr;
    clear_flight_addr_reg[0] <= clear_head_addr;
    clear_slot_reg[0] <= peel_slot;
    clear_layer_quotient_reg[0] <= peel_layer_quotient;
    clear_layer_remainder_reg[0] <= peel_layer_remainder;
    clear_row_quotient_reg[0] <= peel_row_quotient;
    clear_row_remainder_reg[0] <= peel_row_remainder;
    for (entry = 1; entry < CLEAR_FLIGHT; entry = entry + 1) begin
      clear_flight_addr_reg[entry] <= clear_flight_addr_reg[entry-1];
      clear_slot_reg[entry] <= clear_slot_reg[entry-1];
      clear_layer_quotient_reg[entry] <= clear_layer_quotient_reg[entry-1];
      clear_layer_remainder_reg[entry] <= clear_layer_remainder_reg[entry-1];
      clear_row_quotient_reg[entry] <= clear_row_quotient_reg[entry-1];
      clear_row_remainder_reg[entry] <= clear_row_remainder_reg[entry-1];
    end
  end

  // Write port
  always @(*) begin
    mem_wr_valid = 1'b0;
    mem_wr_layer_quotient = lane_wr_valid[1] ? lane_wr_layer_quotient[MQ_LAYER_W+:MQ_LAYER_W] : lane_wr_layer_quotient[0+:MQ_LAYER_W];
    mem_wr_layer_remainder = lane_wr_valid[1] ? lane_wr_layer_remainder[2+:2] : lane_wr_layer_remainder[0+:2];
    mem_wr_row_quotient = lane_wr_valid[1] ? lane_wr_row_quotient[MQ_ROW_W+:MQ_ROW_W] : lane_wr_row_quotient[0+:MQ_ROW_W];
    mem_wr_row_remainder = lane_wr_valid[1] ? lane_wr_row_remainder[2+:2] : lane_wr_row_remainder[0+:2];
    mem_wr_data = lane_wr_valid[1] ? lane_wr_data[WORD_W+:WORD_W] : lane_wr_data[0+:WORD_W];
    if (fill_select) begin
      mem_wr_valid = fill_valid;
      mem_wr_layer_quotient = fill_layer_quotient;
      mem_wr_layer_remainder = fill_layer_remainder;
      mem_wr_row_quotient = fill_row_quotient;
      mem_wr_row_remainder = fill_row_remainder;
      mem_wr_data = fill_data;
    end else if (clear_select && clear_valid) begin
      mem_wr_valid = 1'b1;
      mem_wr_layer_quotient = clear_layer_quotient;
      mem_wr_layer_remainder = clear_layer_remainder;
      mem_wr_row_quotient = clear_row_quotient;
      mem_wr_row_remainder = clear_row_remainder;
      mem_wr_data = {WORD_W{1'b0}};
    end else if (clear_write) begin
      mem_wr_valid = 1'b1;
      mem_wr_layer_quotient = clear_write_layer_quotient;
      mem_wr_layer_remainder = clear_write_layer_remainder;
      mem_wr_row_quotient = clear_write_row_quotient;
      mem_wr_row_remainder = clear_write_row_remainder;
      mem_wr_data = clear_write_data;
    end else if (!clear_select) begin
      mem_wr_valid = |lane_wr_valid;
    end
  end

  // Answer mask of pending clears, on the answer's own address
  reg [MQ_VADDR_W-1:0] answer_addr_reg[0:2];
  reg [2:0] answer_odd_reg;
  reg [MQ_VADDR_W-1:0] pending_offset;
  reg [MQ_DIRS:0] cleared;

  always @(posedge clk) begin
    answer_addr_reg[0] <= nb_addr;
    answer_addr_reg[1] <= answer_addr_reg[0];
    answer_addr_reg[2] <= answer_addr_reg[1];
    answer_odd_reg <= {answer_odd_reg[1:0], peel_row[0]};
  end

  always @(*) begin
    cleared = {(MQ_DIRS + 1) {1'b0}};
    for (entry = 0; entry < CLEAR_DEPTH + CLEAR_FLIGHT; entry = entry + 1) begin
      if (entry < CLEAR_DEPTH) pending_offset = clear_addr_reg[entry] - answer_addr_reg[2];
      else pending_offset = clear_flight_addr_reg[entry-CLEAR_DEPTH] - answer_addr_reg[2];
      if ((entry < CLEAR_DEPTH) ? clear_pending_reg[entry] : clear_flight_reg[entry-CLEAR_DEPTH]) begin
        if (pending_offset == {MQ_VADDR_W{1'b0}}) cleared[MQ_DIRS] = 1'b1;
        for (direction = 0; direction < MQ_DIRS; direction = direction + 1) begin
          if (pending_offset == mq_far_offset(answer_odd_reg[2], direction[MQ_DIR_W-1:0]))
            cleared[direction] = 1'b1;
        end
      end
    end
  end

  // peeler output mask
  reg [MQ_LAYER_W-1:0] peel_layer_reg;
  reg [MQ_ROW_W-1:0] peel_row_reg;
  reg [MQ_SLOT_W-1:0] peel_slot_reg;
  reg [MQ_DIRS-1:0] peel_mask_reg[0:1];
  reg [MQ_DIRS-1:0] peel_erased_mask_reg[0:1];
  reg [MQ_NBR_W-1:0] peel_neighbour;
  reg [MQ_DIRS-1:0] peel_mask_next;
  reg [MQ_DIRS-1:0] peel_erased_mask_next;

  always @(*) begin
    for (direction = 0; direction < MQ_DIRS; direction = direction + 1) begin
      peel_neighbour = mq_neighbour(
        cfg_distance,
        job_layers,
        job_top_open,
        job_bottom_open,
        peel_layer_reg,
        peel_row_reg,
        peel_slot_reg,
        direction[MQ_DIR_W-1:0]
      );
      peel_mask_next[direction] = peel_neighbour[MQ_NBR_W-1] && !peel_neighbour[MQ_NBR_W-2];
      // bottom-boundary edges keep the erased bit of their layer-0 far end
      peel_erased_mask_next[direction] = peel_neighbour[MQ_NBR_W-1] &&
          (!peel_neighbour[MQ_NBR_W-2] || MQ_DIRS_BELOW[direction]);
    end
  end

  always @(posedge clk) begin
    peel_layer_reg <= peel_layer;
    peel_row_reg <= peel_row;
    peel_slot_reg <= peel_slot;
    peel_mask_reg[0] <= peel_mask_next;
    peel_mask_reg[1] <= peel_mask_reg[0];
    peel_erased_mask_reg[0] <= peel_erased_mask_next;
    peel_erased_mask_reg[1] <= peel_erased_mask_reg[0];
  end

  assign nb_rvalid = mem_out_valid && peel_active && !clear_flight_reg[CLEAR_FLIGHT-1];
  assign nb_self   = cleared[MQ_DIRS] ? {ENTRY_W{1'b0}} : mem_self;

  always @(*) begin
    for (direction = 0; direction < MQ_DIRS; direction = direction + 1) begin
      nb_radius[direction*MQ_RADIUS_W+:MQ_RADIUS_W] = (peel_mask_reg[1][direction] && !cleared[direction]) ?
          mem_near[direction*ENTRY_W+:MQ_RADIUS_W] : {MQ_RADIUS_W{1'b0}};
      nb_erased[direction] = peel_erased_mask_reg[1][direction] && !cleared[direction] &&
          mem_near[direction*ENTRY_W+ERASED_BIT];
    end
  end

endmodule
