// Init and load of the growth engine. Init zeroes every row word of the radius
// memory, one per cycle. Load reads the window from the history buffer a row
// at a time, writes each row word with its defect and erasure flags, and then
// walks the row's flagged detectors, lowest slot first, to touch them and to
// seed the union-find unit with the defects.
module mq_growth_load (
    clk,
    rst_n,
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
    hrd_row,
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
    fill_data
);

  parameter D_MAX = 17;
  `include "mq_defs.vh"

  localparam ENTRY_W = 7;
  localparam WORD_W = MQ_SLOTS * ENTRY_W;
  localparam ERASED_BIT = 4;
  localparam DEFECT_BIT = 5;
  localparam FLAG_BIT = 6;
  localparam STREAM_DEPTH = 4;

  input wire clk;
  input wire rst_n;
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
  output wire [MQ_ROW_W-1:0] hrd_row;
  input wire hrd_rvalid;
  input wire [MQ_SLOTS-1:0] hrd_events;
  input wire [MQ_SLOTS-1:0] hrd_erasures;

  output reg ld_valid;
  output reg [MQ_VADDR_W-1:0] ld_addr;

  output reg fill_valid;
  output reg [MQ_LAYER_W-1:0] fill_layer_quotient;
  output reg [1:0] fill_layer_remainder;
  output reg [MQ_ROW_W-1:0] fill_row_quotient;
  output reg [1:0] fill_row_remainder;
  output reg [WORD_W-1:0] fill_data;

  integer slot;

  // Live slots of the job
  reg [MQ_SLOTS-1:0] live_slots;

  always @(*) begin
    for (slot = 0; slot < MQ_SLOTS; slot = slot + 1) begin
      live_slots[slot] = (slot[MQ_SLOT_W:0] <= {1'b0, last_slot});
    end
  end

  // Load
  reg load_request_active_reg;
  reg [MQ_LAYER_W-1:0] request_layer_reg;
  reg [MQ_ROW_W-1:0] request_row_reg;
  reg [1:0] load_flight_reg;
  reg load_rows_active_reg;
  reg [MQ_LAYER_W-1:0] row_layer_reg;
  reg [MQ_LAYER_W-1:0] row_layer_quotient_reg;
  reg [1:0] row_layer_remainder_reg;
  reg [MQ_ROW_W-1:0] row_row_reg;
  reg [MQ_ROW_W-1:0] row_row_quotient_reg;
  reg [1:0] row_row_remainder_reg;
  reg [MQ_VADDR_W-1:0] row_base_reg;
  reg [MQ_VADDR_W-1:0] row_layer_base_reg;
  reg [MQ_SLOTS-1:0] row_pending_reg;
  reg [MQ_SLOTS-1:0] row_events_reg;
  reg row_busy_reg;

  wire row_fifo_valid;
  wire row_fifo_ready;
  wire [2*MQ_SLOTS-1:0] row_fifo_data;
  wire [2:0] row_fifo_count;
  wire row_fifo_pop;

  wire load_room = ({1'b0, row_fifo_count} + {2'b00, load_flight_reg[0]} + {2'b00, load_flight_reg[1]}) < STREAM_DEPTH;
  wire load_request = load_request_active_reg && load_room;

  assign hrd_valid = load_request;
  assign hrd_type  = job_type;
  assign hrd_layer = {{(MQ_HLAYER_W - MQ_LAYER_W) {1'b0}}, request_layer_reg};
  assign hrd_row   = request_row_reg;

  mq_fifo #(
      .DEPTH(STREAM_DEPTH),
      .WIDTH(2 * MQ_SLOTS)
  ) row_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(hrd_rvalid),
      .s_ready(row_fifo_ready),
      .s_data({hrd_events, hrd_erasures}),
      .m_valid(row_fifo_valid),
      .m_ready(row_fifo_pop),
      .m_data(row_fifo_data),
      .count(row_fifo_count)
  );

  wire unused_row_fifo_ready = row_fifo_ready;
  assign row_fifo_pop = row_fifo_valid && !row_busy_reg && load_rows_active_reg;

  wire [MQ_SLOTS-1:0] fifo_events = row_fifo_data[2*MQ_SLOTS-1:MQ_SLOTS] & live_slots;
  wire [MQ_SLOTS-1:0] fifo_erasures = row_fifo_data[MQ_SLOTS-1:0] & live_slots;
  reg  [  WORD_W-1:0] load_word;

  always @(*) begin
    load_word = {WORD_W{1'b0}};
    for (slot = 0; slot < MQ_SLOTS; slot = slot + 1) begin
      load_word[slot*ENTRY_W+ERASED_BIT] = fifo_erasures[slot];
      load_word[slot*ENTRY_W+DEFECT_BIT] = fifo_events[slot];
      load_word[slot*ENTRY_W+FLAG_BIT]   = fifo_events[slot];
    end
  end

  // one pending detector per cycle, lowest slot first
  wire [ MQ_SLOTS-1:0] pending_lowest = row_pending_reg & (~row_pending_reg + 1'b1);
  reg  [MQ_SLOT_W-1:0] pending_slot;

  always @(*) begin
    pending_slot = {MQ_SLOT_W{1'b0}};
    for (slot = 0; slot < MQ_SLOTS; slot = slot + 1) begin
      if (pending_lowest[slot]) pending_slot = pending_slot | slot[MQ_SLOT_W-1:0];
    end
  end

  wire pending_any = (row_pending_reg != {MQ_SLOTS{1'b0}});
  wire pending_defect = |(pending_lowest & row_events_reg);
  wire row_last = (row_row_reg == last_row) && (row_layer_reg == top_layer);

  assign pending_addr = row_base_reg + {{(MQ_VADDR_W - MQ_SLOT_W) {1'b0}}, pending_slot};

  always @(posedge clk) begin
    if (!rst_n) begin
      load_request_active_reg <= 1'b0;
      load_rows_active_reg <= 1'b0;
      load_flight_reg <= 2'b00;
      row_busy_reg <= 1'b0;
      row_pending_reg <= {MQ_SLOTS{1'b0}};
      row_events_reg <= {MQ_SLOTS{1'b0}};
      request_layer_reg <= {MQ_LAYER_W{1'b0}};
      request_row_reg <= {MQ_ROW_W{1'b0}};
      row_layer_reg <= {MQ_LAYER_W{1'b0}};
      row_layer_quotient_reg <= {MQ_LAYER_W{1'b0}};
      row_layer_remainder_reg <= 2'd0;
      row_row_reg <= {MQ_ROW_W{1'b0}};
      row_row_quotient_reg <= {MQ_ROW_W{1'b0}};
      row_row_remainder_reg <= 2'd0;
      row_base_reg <= {MQ_VADDR_W{1'b0}};
      row_layer_base_reg <= {MQ_VADDR_W{1'b0}};
    end else begin
      load_flight_reg <= {load_flight_reg[0], load_request};
      if (load_start) begin
        load_request_active_reg <= 1'b1;
        load_rows_active_reg <= 1'b1;
        request_layer_reg <= {MQ_LAYER_W{1'b0}};
        request_row_reg <= {MQ_ROW_W{1'b0}};
        row_layer_reg <= {MQ_LAYER_W{1'b0}};
        row_layer_quotient_reg <= {MQ_LAYER_W{1'b0}};
        row_layer_remainder_reg <= 2'd0;
        row_row_reg <= {MQ_ROW_W{1'b0}};
        row_row_quotient_reg <= {MQ_ROW_W{1'b0}};
        row_row_remainder_reg <= 2'd0;
        row_base_reg <= {MQ_VADDR_W{1'b0}};
        row_layer_base_reg <= {MQ_VADDR_W{1'b0}};
      end else begin
        if (load_request) begin
          if (request_row_reg != last_row) begin
            request_row_reg <= request_row_reg + 1'b1;
          end else begin
            request_row_reg   <= {MQ_ROW_W{1'b0}};
            request_layer_reg <= request_layer_reg + 1'b1;
            if (request_layer_reg == top_layer) load_request_active_reg <= 1'b0;
          end
        end

        if (row_fifo_pop) begin
          row_busy_reg <= 1'b1;
          row_pending_reg <= fifo_events | fifo_erasures;
          row_events_reg <= fifo_events;
        end else if (row_busy_reg) begin
          row_pending_reg <= row_pending_reg & ~pending_lowest;
          if (!pending_any || (row_pending_reg == pending_lowest)) begin
            row_busy_reg <= 1'b0;
            // next row, with mod-3 counters for the bank split
            if (row_last) load_rows_active_reg <= 1'b0;
            if (row_row_reg != last_row) begin
              row_row_reg  <= row_row_reg + 1'b1;
              row_base_reg <= row_base_reg + MQ_SLOTS[MQ_VADDR_W-1:0];
              if (row_row_remainder_reg == 2'd2) begin
                row_row_remainder_reg <= 2'd0;
                row_row_quotient_reg  <= row_row_quotient_reg + 1'b1;
              end else begin
                row_row_remainder_reg <= row_row_remainder_reg + 1'b1;
              end
            end else begin
              row_row_reg <= {MQ_ROW_W{1'b0}};
              row_row_quotient_reg <= {MQ_ROW_W{1'b0}};
              row_row_remainder_reg <= 2'd0;
              row_layer_reg <= row_layer_reg + 1'b1;
              row_layer_base_reg <= row_layer_base_reg + MQ_VPL[MQ_VADDR_W-1:0];
              row_base_reg <= row_layer_base_reg + MQ_VPL[MQ_VADDR_W-1:0];
              if (row_layer_remainder_reg == 2'd2) begin
                row_layer_remainder_reg <= 2'd0;
                row_layer_quotient_reg  <= row_layer_quotient_reg + 1'b1;
              end else begin
                row_layer_remainder_reg <= row_layer_remainder_reg + 1'b1;
              end
            end
          end
        end
      end
    end
  end

  assign load_finished = load_active && !load_rows_active_reg && !row_busy_reg;
  assign load_defect = row_busy_reg && pending_any && pending_defect;
  assign load_touch = row_busy_reg && pending_any;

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
  reg [MQ_LAYER_W-1:0] init_layer_reg;
  reg [MQ_ROW_W-1:0] init_row_quotient_reg;
  reg [1:0] init_row_remainder_reg;
  reg [MQ_ROW_W-1:0] init_row_reg;
  localparam INIT_LAST_ROW_I = MQ_ROWS - 1;
  localparam INIT_LAST_LAYER_I = MQ_LAYERS - 1;
  localparam [MQ_ROW_W-1:0] INIT_LAST_ROW = INIT_LAST_ROW_I[MQ_ROW_W-1:0];
  localparam [MQ_LAYER_W-1:0] INIT_LAST_LAYER = INIT_LAST_LAYER_I[MQ_LAYER_W-1:0];
  wire init_last_row = (init_row_reg == INIT_LAST_ROW);

  assign init_last = init_last_row && (init_layer_reg == INIT_LAST_LAYER);

  always @(posedge clk) begin
    if (!rst_n || init_start) begin
      init_layer_reg <= {MQ_LAYER_W{1'b0}};
      init_layer_quotient_reg <= {MQ_LAYER_W{1'b0}};
      init_layer_remainder_reg <= 2'd0;
      init_row_reg <= {MQ_ROW_W{1'b0}};
      init_row_quotient_reg <= {MQ_ROW_W{1'b0}};
      init_row_remainder_reg <= 2'd0;
    end else if (init_active) begin
      if (!init_last_row) begin
        init_row_reg <= init_row_reg + 1'b1;
        if (init_row_remainder_reg == 2'd2) begin
          init_row_remainder_reg <= 2'd0;
          init_row_quotient_reg  <= init_row_quotient_reg + 1'b1;
        end else begin
          init_row_remainder_reg <= init_row_remainder_reg + 1'b1;
        end
      end else begin
        init_row_reg <= {MQ_ROW_W{1'b0}};
        init_row_quotient_reg <= {MQ_ROW_W{1'b0}};
        init_row_remainder_reg <= 2'd0;
        init_layer_reg <= init_layer_reg + 1'b1;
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
      fill_data = {WORD_W{1'b0}};
    end else begin
      fill_valid = row_fifo_pop;
      fill_layer_quotient = row_layer_quotient_reg;
      fill_layer_remainder = row_layer_remainder_reg;
      fill_row_quotient = row_row_quotient_reg;
      fill_row_remainder = row_row_remainder_reg;
      fill_data = load_word;
    end
  end

endmodule
