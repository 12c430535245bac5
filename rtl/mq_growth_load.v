// Init and load of the growth engine. Init zeroes every row word of the radius
// memory, one per cycle. Load reads the window from the history a layer word at
// a time, moves its flagged rows one by one into a row register, writes each
// row's radius word and gives up one flagged detector per cycle in address
// order, to touch it and to seed the union-find unit with it if it is a defect.
// We hold one word and leave the next one waiting in the history's read output.
// In two-patch mode the rows of M and O have their own strides, and an O row
// writes only its half of a folded radius word.
module mq_growth_load (
    clk,
    rst_n,
    cfg_two_patches,
    job_measured,
    last_slot,
    last_row,
    top_layer,
    job_type,
    init_start,
    init_active,
    init_last,
    load_start,
    load_active,
    load_finished,
    load_defect,
    load_touch,
    pending_addr,
    hrd_valid,
    hrd_type,
    hrd_layer,
    hrd_rvalid,
    hrd_events,
    hrd_erasures,
    ld_valid,
    ld_addr,
    fill_valid,
    fill_layer_quotient,
    fill_layer_remainder,
    fill_row_quotient,
    fill_row_remainder,
    fill_mask,
    fill_data
);

  parameter D_MAX = 17;
  parameter LSX = 0;
  `include "mq_defs.vh"

  localparam ENTRY_W = 7;
  localparam WORD_W = MQ_SLOTS * ENTRY_W;
  localparam ERASED_BIT = 4;
  localparam DEFECT_BIT = 5;
  localparam FLAG_BIT = 6;

  input wire clk;
  input wire rst_n;
  input wire cfg_two_patches;
  input wire job_measured;
  input wire [MQ_SLOT_W-1:0] last_slot;
  input wire [MQ_ROW_W-1:0] last_row;
  input wire [MQ_LAYER_W-1:0] top_layer;
  input wire job_type;

  input wire init_start;
  input wire init_active;
  output wire init_last;
  input wire load_start;
  input wire load_active;
  output wire load_finished;
  output wire load_defect;
  output wire load_touch;
  output wire [MQ_VADDR_W-1:0] pending_addr;

  output wire hrd_valid;
  output wire hrd_type;
  output wire [MQ_HLAYER_W-1:0] hrd_layer;
  input wire hrd_rvalid;
  input wire [MQ_VPL-1:0] hrd_events;
  input wire [MQ_VPL-1:0] hrd_erasures;

  output reg ld_valid;
  output reg [MQ_VADDR_W-1:0] ld_addr;

  output reg fill_valid;
  output reg [MQ_LAYER_W-1:0] fill_layer_quotient;
  output reg [1:0] fill_layer_remainder;
  output reg [MQ_ROW_W-1:0] fill_row_quotient;
  output reg [1:0] fill_row_remainder;
  output reg [MQ_SLOTS-1:0] fill_mask;
  output reg [WORD_W-1:0] fill_data;

  localparam QUEUE_DEPTH = 2;
  localparam integer LOW_HALF_I = (1 << MQ_PATCH_SLOTS) - 1;
  localparam integer HIGH_HALF_I = LOW_HALF_I << MQ_FOLD_SLOT;
  localparam [MQ_SLOTS-1:0] LOW_HALF = LOW_HALF_I[MQ_SLOTS-1:0];
  localparam [MQ_SLOTS-1:0] HIGH_HALF = HIGH_HALF_I[MQ_SLOTS-1:0];

  integer row;
  integer slot;

  // The mem build has one stride and no fold
  wire measured = (LSX != 0) && job_measured;
  wire fold = (LSX != 0) && cfg_two_patches && !job_measured;

  // Live rows and slots of the job
  reg [MQ_ROWS-1:0] row_live;
  reg [MQ_SLOTS-1:0] slot_live;

  always @(*) begin
    for (row = 0; row < MQ_ROWS; row = row + 1) begin
      row_live[row] = (row[MQ_ROW_W:0] <= {1'b0, last_row});
    end
    for (slot = 0; slot < MQ_SLOTS; slot = slot + 1) begin
      slot_live[slot] = (slot[MQ_SLOT_W:0] <= {1'b0, last_slot});
    end
  end

  // Layer requests
  reg request_active_reg;
  reg [MQ_LAYER_W-1:0] request_layer_reg;
  reg [1:0] flight_reg;
  reg waiting_valid_reg;
  reg [MQ_ROWS-1:0] head_rows_reg;

  wire head_valid = |head_rows_reg;
  wire [2:0] words_held = {2'b00, flight_reg[0]} + {2'b00, flight_reg[1]} + {2'b00, head_valid} +
      {2'b00, waiting_valid_reg};
  wire request_fire = request_active_reg && (words_held < QUEUE_DEPTH);

  assign hrd_valid = request_fire;
  assign hrd_type  = job_type;
  assign hrd_layer = {{(MQ_HLAYER_W - MQ_LAYER_W) {1'b0}}, request_layer_reg};

  // Arrivals, empty layers dropped. The read output still holds a waiting word,
  // because no read is issued while one waits.
  reg [MQ_VADDR_W-1:0] arrival_base_reg;
  reg [MQ_LAYER_W-1:0] arrival_layer_quotient_reg;
  reg [1:0] arrival_layer_remainder_reg;
  reg [MQ_ROWS-1:0] arrival_rows;

  always @(*) begin
    for (row = 0; row < MQ_ROWS; row = row + 1) begin
      arrival_rows[row] = row_live[row] &&
          |((hrd_events[row*MQ_PATCH_SLOTS+:MQ_PATCH_SLOTS] |
             hrd_erasures[row*MQ_PATCH_SLOTS+:MQ_PATCH_SLOTS]) & slot_live[MQ_PATCH_SLOTS-1:0]);
    end
    if (measured) begin
      arrival_rows = {MQ_ROWS{1'b0}};
      for (row = 0; row < MQ_PATCH_ROWS; row = row + 1) begin
        arrival_rows[row] = row_live[row] &&
            |((hrd_events[row*MQ_SLOTS+:MQ_SLOTS] | hrd_erasures[row*MQ_SLOTS+:MQ_SLOTS]) & slot_live);
      end
    end
  end

  wire arrival_take = hrd_rvalid && |arrival_rows;

  // Head word
  localparam HEAD_W = MQ_VPL;

  reg [HEAD_W-1:0] head_events_reg;
  reg [HEAD_W-1:0] head_erasures_reg;
  reg [MQ_VADDR_W-1:0] head_base_reg;
  reg [MQ_LAYER_W-1:0] head_layer_quotient_reg;
  reg [1:0] head_layer_remainder_reg;

  // Lowest flagged row of the head
  wire [MQ_ROWS-1:0] row_lowest = head_rows_reg & (~head_rows_reg + 1'b1);
  wire head_last_row = ~|(head_rows_reg & ~row_lowest);
  reg [MQ_ROW_W-1:0] move_row;
  reg [MQ_ROW_W-1:0] move_row_quotient;
  reg [1:0] move_row_remainder;
  reg [MQ_VADDR_W-1:0] move_offset;
  reg [MQ_VADDR_W-1:0] move_measured_offset;
  reg move_folded;

  // Bank split and offsets of each row, at both strides
  wire [MQ_ROWS*MQ_ROW_W-1:0] row_quotient_terms;
  wire [MQ_ROWS*2-1:0] row_remainder_terms;
  wire [MQ_ROWS*MQ_VADDR_W-1:0] row_offset_terms;
  wire [MQ_ROWS*MQ_VADDR_W-1:0] row_measured_offset_terms;
  wire [MQ_ROWS-1:0] row_folded_terms;
  wire [MQ_PATCH_SLOTS-1:0] head_event_rows[0:MQ_ROWS-1];
  wire [MQ_PATCH_SLOTS-1:0] head_erasure_rows[0:MQ_ROWS-1];
  wire [MQ_SLOTS-1:0] head_measured_event_rows[0:MQ_ROWS-1];
  wire [MQ_SLOTS-1:0] head_measured_erasure_rows[0:MQ_ROWS-1];

  genvar gu;
  generate
    for (gu = 0; gu < MQ_ROWS; gu = gu + 1) begin : g_row_constants
      localparam [MQ_ROW_W-1:0] QUOTIENT = gu / 3;
      localparam integer REMAINDER_I = gu % 3;
      localparam [1:0] REMAINDER = REMAINDER_I[1:0];
      localparam [MQ_VADDR_W-1:0] OFFSET = gu * MQ_PATCH_SLOTS;
      localparam [MQ_VADDR_W-1:0] MEASURED_OFFSET = (gu < MQ_PATCH_ROWS) ? gu * MQ_SLOTS : 0;
      assign row_quotient_terms[gu*MQ_ROW_W+:MQ_ROW_W] = QUOTIENT;
      assign row_remainder_terms[gu*2+:2] = REMAINDER;
      assign row_offset_terms[gu*MQ_VADDR_W+:MQ_VADDR_W] = OFFSET;
      assign row_measured_offset_terms[gu*MQ_VADDR_W+:MQ_VADDR_W] = MEASURED_OFFSET;
      assign row_folded_terms[gu] = (gu >= MQ_PATCH_ROWS);
      assign head_event_rows[gu] = head_events_reg[gu*MQ_PATCH_SLOTS+:MQ_PATCH_SLOTS];
      assign head_erasure_rows[gu] = head_erasures_reg[gu*MQ_PATCH_SLOTS+:MQ_PATCH_SLOTS];
      if (gu < MQ_PATCH_ROWS) begin : g_measured
        assign head_measured_event_rows[gu]   = head_events_reg[gu*MQ_SLOTS+:MQ_SLOTS];
        assign head_measured_erasure_rows[gu] = head_erasures_reg[gu*MQ_SLOTS+:MQ_SLOTS];
      end else begin : g_unmeasured
        assign head_measured_event_rows[gu]   = {MQ_SLOTS{1'b0}};
        assign head_measured_erasure_rows[gu] = {MQ_SLOTS{1'b0}};
      end
    end
  endgenerate

  always @(*) begin
    move_row = {MQ_ROW_W{1'b0}};
    move_row_quotient = {MQ_ROW_W{1'b0}};
    move_row_remainder = 2'd0;
    move_offset = {MQ_VADDR_W{1'b0}};
    move_measured_offset = {MQ_VADDR_W{1'b0}};
    move_folded = 1'b0;
    for (row = 0; row < MQ_ROWS; row = row + 1) begin
      if (row_lowest[row]) begin
        move_row = move_row | row[MQ_ROW_W-1:0];
        move_row_quotient = move_row_quotient | row_quotient_terms[row*MQ_ROW_W+:MQ_ROW_W];
        move_row_remainder = move_row_remainder | row_remainder_terms[row*2+:2];
        move_offset = move_offset | row_offset_terms[row*MQ_VADDR_W+:MQ_VADDR_W];
        move_measured_offset = move_measured_offset | row_measured_offset_terms[row*MQ_VADDR_W+:MQ_VADDR_W];
        move_folded = move_folded | row_folded_terms[row];
      end
    end
  end

  // Row register input, one multiplexer for each stride
  reg [  MQ_SLOTS-1:0] move_events;
  reg [  MQ_SLOTS-1:0] move_erasures;
  reg [MQ_VADDR_W-1:0] move_base_offset;

  always @(*) begin
    move_events = {MQ_SLOTS{1'b0}};
    move_erasures = {MQ_SLOTS{1'b0}};
    move_events[MQ_PATCH_SLOTS-1:0] = head_event_rows[move_row];
    move_erasures[MQ_PATCH_SLOTS-1:0] = head_erasure_rows[move_row];
    move_base_offset = move_offset;
    if (measured) begin
      move_events = head_measured_event_rows[move_row];
      move_erasures = head_measured_erasure_rows[move_row];
      move_base_offset = move_measured_offset;
    end
    move_events   = move_events & slot_live;
    move_erasures = move_erasures & slot_live;
  end

  // Row register, lowest flagged slot first
  reg [MQ_SLOTS-1:0] row_pending_reg;
  reg [MQ_SLOTS-1:0] row_events_reg;
  reg [MQ_SLOTS-1:0] row_erasures_reg;
  reg row_folded_reg;
  reg [MQ_VADDR_W-1:0] row_base_reg;
  reg [MQ_LAYER_W-1:0] row_layer_quotient_reg;
  reg [1:0] row_layer_remainder_reg;
  reg [MQ_ROW_W-1:0] row_quotient_reg;
  reg [1:0] row_remainder_reg;
  reg row_fresh_reg;
  reg [MQ_SLOT_W-1:0] pick_slot;

  wire pick_valid = |row_pending_reg;
  wire [MQ_SLOTS-1:0] slot_lowest = row_pending_reg & (~row_pending_reg + 1'b1);
  wire row_last = ~|(row_pending_reg & ~slot_lowest);
  wire row_move = head_valid && (!pick_valid || row_last);
  wire head_pop = row_move && head_last_row;

  always @(*) begin
    pick_slot = {MQ_SLOT_W{1'b0}};
    for (slot = 0; slot < MQ_SLOTS; slot = slot + 1) begin
      if (slot_lowest[slot]) pick_slot = pick_slot | slot[MQ_SLOT_W-1:0];
    end
  end

  wire pick_defect = |(slot_lowest & row_events_reg);
  wire [MQ_VADDR_W-1:0] pick_addr = row_base_reg + {{(MQ_VADDR_W - MQ_SLOT_W) {1'b0}}, pick_slot};

  // Radius word of the row. An O row of two patches writes its own half only,
  // the upper one from row MQ_PATCH_ROWS on, because the other half belongs to
  // the row that shares the word.
  reg [WORD_W-1:0] row_word;
  reg [MQ_SLOTS-1:0] row_mask;

  always @(*) begin
    row_word = {WORD_W{1'b0}};
    for (slot = 0; slot < MQ_SLOTS; slot = slot + 1) begin
      row_word[slot*ENTRY_W+ERASED_BIT] = row_erasures_reg[slot];
      row_word[slot*ENTRY_W+DEFECT_BIT] = row_events_reg[slot];
      row_word[slot*ENTRY_W+FLAG_BIT]   = row_events_reg[slot];
    end
    row_mask = {MQ_SLOTS{1'b1}};
    if ((LSX != 0) && fold) row_mask = LOW_HALF;
    if ((LSX != 0) && row_folded_reg) begin
      row_word = row_word << (MQ_FOLD_SLOT * ENTRY_W);
      row_mask = HIGH_HALF;
    end
  end

  // Queue
  wire head_from_arrival = arrival_take && (!head_valid || head_pop);
  wire head_from_waiting = waiting_valid_reg && head_pop;
  wire head_load = head_from_arrival || head_from_waiting;
  wire waiting_load = arrival_take && !head_from_arrival;
  wire arrival_leave = (hrd_rvalid && !waiting_load) || head_from_waiting;

  always @(posedge clk) begin
    if (!rst_n) begin
      request_active_reg <= 1'b0;
      request_layer_reg <= {MQ_LAYER_W{1'b0}};
      flight_reg <= 2'b00;
      head_rows_reg <= {MQ_ROWS{1'b0}};
      waiting_valid_reg <= 1'b0;
      row_pending_reg <= {MQ_SLOTS{1'b0}};
      row_fresh_reg <= 1'b0;
      arrival_base_reg <= {MQ_VADDR_W{1'b0}};
      arrival_layer_quotient_reg <= {MQ_LAYER_W{1'b0}};
      arrival_layer_remainder_reg <= 2'd0;
    end else begin
      flight_reg <= {flight_reg[0], request_fire};

      if (load_start) begin
        request_active_reg <= 1'b1;
        request_layer_reg <= {MQ_LAYER_W{1'b0}};
        arrival_base_reg <= {MQ_VADDR_W{1'b0}};
        arrival_layer_quotient_reg <= {MQ_LAYER_W{1'b0}};
        arrival_layer_remainder_reg <= 2'd0;
      end else begin
        if (request_fire) begin
          request_layer_reg <= request_layer_reg + 1'b1;
          if (request_layer_reg == top_layer) request_active_reg <= 1'b0;
        end

        // next layer, with a mod-3 counter for the bank split
        if (arrival_leave) begin
          arrival_base_reg <= arrival_base_reg + MQ_VPL[MQ_VADDR_W-1:0];
          if (arrival_layer_remainder_reg == 2'd2) begin
            arrival_layer_remainder_reg <= 2'd0;
            arrival_layer_quotient_reg  <= arrival_layer_quotient_reg + 1'b1;
          end else begin
            arrival_layer_remainder_reg <= arrival_layer_remainder_reg + 1'b1;
          end
        end
      end

      if (head_load) head_rows_reg <= arrival_rows;
      else if (row_move) head_rows_reg <= head_rows_reg & ~row_lowest;
      waiting_valid_reg <= (waiting_valid_reg && !head_from_waiting) || waiting_load;

      if (row_move) row_pending_reg <= move_events | move_erasures;
      else row_pending_reg <= row_pending_reg & ~slot_lowest;
      row_fresh_reg <= row_move;
    end
  end

  always @(posedge clk) begin
    if (head_load) begin
      head_events_reg <= hrd_events[HEAD_W-1:0];
      head_erasures_reg <= hrd_erasures[HEAD_W-1:0];
      head_base_reg <= arrival_base_reg;
      head_layer_quotient_reg <= arrival_layer_quotient_reg;
      head_layer_remainder_reg <= arrival_layer_remainder_reg;
    end

    if (row_move) begin
      row_events_reg <= move_events;
      row_erasures_reg <= move_erasures;
      row_base_reg <= head_base_reg + move_base_offset;
      row_folded_reg <= fold && move_folded;
      row_layer_quotient_reg <= head_layer_quotient_reg;
      row_layer_remainder_reg <= head_layer_remainder_reg;
      row_quotient_reg <= move_row_quotient;
      row_remainder_reg <= move_row_remainder;
    end
  end

  // Picked detector, registered for the lists
  reg pick_valid_reg;
  reg pick_defect_reg;
  reg [MQ_VADDR_W-1:0] pick_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_reg  <= 1'b0;
      pick_defect_reg <= 1'b0;
    end else begin
      pick_valid_reg  <= pick_valid;
      pick_defect_reg <= pick_valid && pick_defect;
    end
  end

  always @(posedge clk) begin
    pick_addr_reg <= pick_addr;
  end

  assign pending_addr = pick_addr_reg;
  assign load_touch = pick_valid_reg;
  assign load_defect = pick_defect_reg;
  assign load_finished = load_active && !request_active_reg && (flight_reg == 2'b00) && !head_valid &&
      !waiting_valid_reg && !pick_valid && !pick_valid_reg;

  // Loads into the union-find unit
  always @(posedge clk) begin
    if (!rst_n) begin
      ld_valid <= 1'b0;
    end else begin
      ld_valid <= load_active && load_defect;
    end
  end

  always @(posedge clk) begin
    ld_addr <= pending_addr;
  end

  // Init sweep over every row word
  reg [MQ_LAYER_W-1:0] init_layer_quotient_reg;
  reg [1:0] init_layer_remainder_reg;
  reg [MQ_ROW_W-1:0] init_row_quotient_reg;
  reg [1:0] init_row_remainder_reg;
  localparam INIT_LAST_ROW_I = MQ_PATCH_ROWS - 1;
  localparam INIT_LAST_LAYER_I = MQ_LAYERS - 1;
  localparam [MQ_ROW_W-1:0] INIT_LAST_ROW_QUOTIENT = INIT_LAST_ROW_I / 3;
  localparam integer INIT_LAST_ROW_REMAINDER_I = INIT_LAST_ROW_I % 3;
  localparam [1:0] INIT_LAST_ROW_REMAINDER = INIT_LAST_ROW_REMAINDER_I[1:0];
  localparam [MQ_LAYER_W-1:0] INIT_LAST_LAYER_QUOTIENT = INIT_LAST_LAYER_I / 3;
  localparam integer INIT_LAST_LAYER_REMAINDER_I = INIT_LAST_LAYER_I % 3;
  localparam [1:0] INIT_LAST_LAYER_REMAINDER = INIT_LAST_LAYER_REMAINDER_I[1:0];
  wire init_last_row = (init_row_quotient_reg == INIT_LAST_ROW_QUOTIENT) &&
      (init_row_remainder_reg == INIT_LAST_ROW_REMAINDER);

  assign init_last = init_last_row && (init_layer_quotient_reg == INIT_LAST_LAYER_QUOTIENT) &&
      (init_layer_remainder_reg == INIT_LAST_LAYER_REMAINDER);

  always @(posedge clk) begin
    if (!rst_n || init_start) begin
      init_layer_quotient_reg <= {MQ_LAYER_W{1'b0}};
      init_layer_remainder_reg <= 2'd0;
      init_row_quotient_reg <= {MQ_ROW_W{1'b0}};
      init_row_remainder_reg <= 2'd0;
    end else if (init_active) begin
      if (!init_last_row) begin
        if (init_row_remainder_reg == 2'd2) begin
          init_row_remainder_reg <= 2'd0;
          init_row_quotient_reg  <= init_row_quotient_reg + 1'b1;
        end else begin
          init_row_remainder_reg <= init_row_remainder_reg + 1'b1;
        end
      end else begin
        init_row_quotient_reg  <= {MQ_ROW_W{1'b0}};
        init_row_remainder_reg <= 2'd0;
        if (init_layer_remainder_reg == 2'd2) begin
          init_layer_remainder_reg <= 2'd0;
          init_layer_quotient_reg  <= init_layer_quotient_reg + 1'b1;
        end else begin
          init_layer_remainder_reg <= init_layer_remainder_reg + 1'b1;
        end
      end
    end
  end

  // Row word writes, zero during init
  always @(*) begin
    if (init_active) begin
      fill_valid = 1'b1;
      fill_layer_quotient = init_layer_quotient_reg;
      fill_layer_remainder = init_layer_remainder_reg;
      fill_row_quotient = init_row_quotient_reg;
      fill_row_remainder = init_row_remainder_reg;
      fill_mask = {MQ_SLOTS{1'b1}};
      fill_data = {WORD_W{1'b0}};
    end else begin
      fill_valid = row_fresh_reg;
      fill_layer_quotient = row_layer_quotient_reg;
      fill_layer_remainder = row_layer_remainder_reg;
      fill_row_quotient = row_quotient_reg;
      fill_row_remainder = row_remainder_reg;
      fill_mask = row_mask;
      fill_data = row_word;
    end
  end

endmodule
