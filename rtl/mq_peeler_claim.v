// Stream and claim window of the peeler's search. Evaluated detectors with
// grown edges wait in a small FIFO, and the stream turns the head's edges into
// far ends, one per cycle in direction order, each with a read of its vertex
// word. The root of a later run takes the same way with no parent. The window
// keeps the far ends in order from their read to their claim decision, and a
// claim marks every later far end of the same address, so a read that went out
// before the claim write still sees the detector as claimed.
module mq_peeler_claim (
    clk,
    rst_n,
    cfg_distance,
    job_layers,
    job_top_open,
    job_bottom_open,
    job_measured,
    job_merge_layer,
    job_split_layer,
    eval_valid,
    eval_addr,
    eval_layer,
    eval_row,
    eval_slot,
    eval_children,
    eval_room,
    root_valid,
    root_ready,
    root_addr,
    root_layer,
    root_row,
    root_slot,
    read_valid,
    read_addr,
    read_grant,
    ra_rdata,
    head_valid,
    head_root,
    head_addr,
    head_layer,
    head_row,
    head_slot,
    head_parent_dir,
    head_word,
    head_marked,
    head_take,
    head_claim,
    idle,
    walk_active,
    walk_addr,
    walk_layer,
    walk_row,
    walk_slot,
    walk_dir,
    walk_far_exists,
    walk_far_boundary,
    walk_far_addr,
    walk_far_layer,
    walk_far_row,
    walk_far_slot
);

  parameter D_MAX = 17;
  parameter LSX = 0;
  `include "mq_defs.vh"

  localparam BANKS = 2;
  localparam EVAL_DEPTH = 4;
  localparam WINDOW = 4;
  localparam WINDOW_W = 2;
  localparam FIFO_W = MQ_VADDR_W + MQ_LAYER_W + MQ_ROW_W + MQ_SLOT_W + MQ_DIRS;

  // The claim decision reads only the tag, toggle and run bits of a vertex
  // word and whether it is zero, so the window keeps those and a flag for
  // the low bits.
  localparam WORD_TOP_W = 4;
  localparam WORD_LOW_W = MQ_UF_W - WORD_TOP_W;

  input wire clk;
  input wire rst_n;
  input wire [MQ_D_W-1:0] cfg_distance;
  input wire [MQ_LAYER_W-1:0] job_layers;
  input wire job_top_open;
  input wire job_bottom_open;
  input wire job_measured;
  input wire [MQ_MLAYER_W-1:0] job_merge_layer;
  input wire [MQ_MLAYER_W-1:0] job_split_layer;

  input wire eval_valid;
  input wire [MQ_VADDR_W-1:0] eval_addr;
  input wire [MQ_LAYER_W-1:0] eval_layer;
  input wire [MQ_ROW_W-1:0] eval_row;
  input wire [MQ_SLOT_W-1:0] eval_slot;
  input wire [MQ_DIRS-1:0] eval_children;
  output wire [2:0] eval_room;

  input wire root_valid;
  output wire root_ready;
  input wire [MQ_VADDR_W-1:0] root_addr;
  input wire [MQ_LAYER_W-1:0] root_layer;
  input wire [MQ_ROW_W-1:0] root_row;
  input wire [MQ_SLOT_W-1:0] root_slot;

  output wire read_valid;
  output wire [MQ_VADDR_W-1:0] read_addr;
  input wire read_grant;
  input wire [BANKS*MQ_UF_W-1:0] ra_rdata;

  output wire head_valid;
  output wire head_root;
  output wire [MQ_VADDR_W-1:0] head_addr;
  output wire [MQ_LAYER_W-1:0] head_layer;
  output wire [MQ_ROW_W-1:0] head_row;
  output wire [MQ_SLOT_W-1:0] head_slot;
  output wire [MQ_DIR_W-1:0] head_parent_dir;
  output wire [MQ_UF_W-1:0] head_word;
  output wire head_marked;
  input wire head_take;
  input wire head_claim;

  output wire idle;

  input wire walk_active;
  input wire [MQ_VADDR_W-1:0] walk_addr;
  input wire [MQ_LAYER_W-1:0] walk_layer;
  input wire [MQ_ROW_W-1:0] walk_row;
  input wire [MQ_SLOT_W-1:0] walk_slot;
  input wire [MQ_DIR_W-1:0] walk_dir;
  output wire walk_far_exists;
  output wire walk_far_boundary;
  output wire [MQ_VADDR_W-1:0] walk_far_addr;
  output wire [MQ_LAYER_W-1:0] walk_far_layer;
  output wire [MQ_ROW_W-1:0] walk_far_row;
  output wire [MQ_SLOT_W-1:0] walk_far_slot;

  integer entry;

  wire measured = (LSX != 0) && job_measured;

  // Evaluated detectors with children to probe
  wire fifo_valid;
  wire fifo_pop;
  wire [FIFO_W-1:0] fifo_data;
  wire [2:0] fifo_count;
  wire unused_fifo_ready;

  mq_fifo #(
      .DEPTH(EVAL_DEPTH),
      .WIDTH(FIFO_W)
  ) eval_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(eval_valid && (eval_children != 0)),
      .s_ready(unused_fifo_ready),
      .s_data({eval_addr, eval_layer, eval_row, eval_slot, eval_children}),
      .m_valid(fifo_valid),
      .m_ready(fifo_pop),
      .m_data(fifo_data),
      .count(fifo_count)
  );

  assign eval_room = EVAL_DEPTH[2:0] - fifo_count;

  wire [MQ_VADDR_W-1:0] stream_addr;
  wire [MQ_LAYER_W-1:0] stream_layer;
  wire [MQ_ROW_W-1:0] stream_row;
  wire [MQ_SLOT_W-1:0] stream_slot;
  wire [MQ_DIRS-1:0] fifo_children;
  assign {stream_addr, stream_layer, stream_row, stream_slot, fifo_children} = fifo_data;

  // Edges of the head detector still to stream
  reg [MQ_DIRS-1:0] done_reg;
  wire [MQ_DIRS-1:0] left = fifo_children & ~done_reg;
  wire [MQ_DIR_W-1:0] dir = mq_first_dir(left);
  wire last_edge = (left & ~mq_dir_bit(dir)) == {MQ_DIRS{1'b0}};

  // Far end of the current edge. The tree walk runs while the stream is idle
  // and takes this logic for its own moves.
  wire [MQ_VADDR_W-1:0] near_addr = walk_active ? walk_addr : stream_addr;
  wire [MQ_LAYER_W-1:0] near_layer = walk_active ? walk_layer : stream_layer;
  wire [MQ_ROW_W-1:0] near_row = walk_active ? walk_row : stream_row;
  wire [MQ_SLOT_W-1:0] near_slot = walk_active ? walk_slot : stream_slot;
  wire [MQ_DIR_W-1:0] near_dir = walk_active ? walk_dir : dir;
  wire [MQ_MODES_W-1:0] modes = (LSX != 0) ? mq_layer_modes(
      near_layer, job_merge_layer, job_split_layer
  ) : {MQ_MODES_W{1'b0}};
  // the merge flag is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MQ_NBR_MODES_W-1:0] far = mq_neighbour_modes(
      cfg_distance,
      job_layers,
      job_top_open,
      job_bottom_open,
      measured,
      modes,
      near_layer,
      near_row,
      near_slot,
      near_dir
  );
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0] far_step = far[MQ_ROW_W+MQ_SLOT_W+:2];
  wire [MQ_LAYER_W-1:0] far_layer = (far_step == MQ_STEP_DOWN) ? near_layer - 1'b1 :
      (far_step == MQ_STEP_UP) ? near_layer + 1'b1 : near_layer;
  wire [MQ_VADDR_W-1:0] far_addr = near_addr + mq_far_offset_stride(measured, near_row[0], near_dir);

  assign walk_far_exists = far[MQ_NBR_MODES_W-1];
  assign walk_far_boundary = far[MQ_NBR_MODES_W-2];
  assign walk_far_addr = far_addr;
  assign walk_far_layer = far_layer;
  assign walk_far_row = far[MQ_SLOT_W+:MQ_ROW_W];
  assign walk_far_slot = far[0+:MQ_SLOT_W];

  // Window of far ends between read and claim
  reg [WINDOW-1:0] slot_valid_reg;
  reg [WINDOW-1:0] answered_reg;
  reg [WINDOW-1:0] marked_reg;
  reg [WINDOW-1:0] root_reg;
  reg [MQ_VADDR_W-1:0] addr_reg[0:WINDOW-1];
  reg [MQ_LAYER_W-1:0] layer_reg[0:WINDOW-1];
  reg [MQ_ROW_W-1:0] row_reg[0:WINDOW-1];
  reg [MQ_SLOT_W-1:0] slot_reg[0:WINDOW-1];
  reg [MQ_DIR_W-1:0] parent_dir_reg[0:WINDOW-1];
  reg [WORD_TOP_W-1:0] word_top_reg[0:WINDOW-1];
  reg [WINDOW-1:0] word_low_reg;
  reg [WINDOW_W-1:0] alloc_reg;
  reg [WINDOW_W-1:0] head_reg;
  reg [WINDOW_W:0] count_reg;

  // Reads in flight: window entry and bank
  reg [1:0] flight_valid_reg;
  reg [WINDOW_W-1:0] flight_entry_reg[0:1];
  reg [1:0] flight_bank_reg;

  wire window_room = count_reg < WINDOW;
  wire stream_root = !fifo_valid && root_valid;
  assign read_valid = (fifo_valid || root_valid) && window_room;
  assign read_addr  = stream_root ? root_addr : far_addr;
  wire issue = read_valid && read_grant;
  assign fifo_pop   = issue && !stream_root && last_edge;
  assign root_ready = issue && stream_root;

  always @(posedge clk) begin
    if (!rst_n) done_reg <= {MQ_DIRS{1'b0}};
    else if (fifo_pop) done_reg <= {MQ_DIRS{1'b0}};
    else if (issue && !stream_root) done_reg <= done_reg | mq_dir_bit(dir);
  end

  wire [MQ_UF_W-1:0] answer = ra_rdata[flight_bank_reg[1]*MQ_UF_W+:MQ_UF_W];
  wire pop = head_take;

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_valid_reg <= {WINDOW{1'b0}};
      answered_reg <= {WINDOW{1'b0}};
      alloc_reg <= {WINDOW_W{1'b0}};
      head_reg <= {WINDOW_W{1'b0}};
      count_reg <= {(WINDOW_W + 1) {1'b0}};
      flight_valid_reg <= 2'b00;
    end else begin
      flight_valid_reg <= {flight_valid_reg[0], issue};
      count_reg <= count_reg + {{WINDOW_W{1'b0}}, issue} - {{WINDOW_W{1'b0}}, pop};
      if (issue) begin
        slot_valid_reg[alloc_reg] <= 1'b1;
        answered_reg[alloc_reg] <= 1'b0;
        alloc_reg <= alloc_reg + 1'b1;
      end
      if (flight_valid_reg[1]) answered_reg[flight_entry_reg[1]] <= 1'b1;
      if (pop) begin
        slot_valid_reg[head_reg] <= 1'b0;
        head_reg <= head_reg + 1'b1;
      end
    end
  end

  // A claim marks every other far end of the same address. One whose read
  // goes out in the claim's own cycle gets the old word from the RAM, so it is
  // compared as it enters.
  always @(posedge clk) begin
    flight_entry_reg[0] <= alloc_reg;
    flight_entry_reg[1] <= flight_entry_reg[0];
    flight_bank_reg <= {flight_bank_reg[0], read_addr[0]};

    for (entry = 0; entry < WINDOW; entry = entry + 1) begin
      if (head_claim && slot_valid_reg[entry] && (addr_reg[entry] == head_addr) && (entry[WINDOW_W-1:0] != head_reg))
        marked_reg[entry] <= 1'b1;
    end

    if (issue) begin
      addr_reg[alloc_reg] <= read_addr;
      layer_reg[alloc_reg] <= stream_root ? root_layer : far_layer;
      row_reg[alloc_reg] <= stream_root ? root_row : far[MQ_SLOT_W+:MQ_ROW_W];
      slot_reg[alloc_reg] <= stream_root ? root_slot : far[0+:MQ_SLOT_W];
      parent_dir_reg[alloc_reg] <= stream_root ? MQ_DIR_NONE : mq_reverse_dir(dir);
      root_reg[alloc_reg] <= stream_root;
      marked_reg[alloc_reg] <= head_claim && (read_addr == head_addr);
    end

    if (flight_valid_reg[1]) begin
      word_top_reg[flight_entry_reg[1]] <= answer[WORD_LOW_W+:WORD_TOP_W];
      word_low_reg[flight_entry_reg[1]] <= answer[0+:WORD_LOW_W] != {WORD_LOW_W{1'b0}};
    end
  end

  assign head_valid = slot_valid_reg[head_reg] && answered_reg[head_reg];
  assign head_root = root_reg[head_reg];
  assign head_addr = addr_reg[head_reg];
  assign head_layer = layer_reg[head_reg];
  assign head_row = row_reg[head_reg];
  assign head_slot = slot_reg[head_reg];
  assign head_parent_dir = parent_dir_reg[head_reg];
  assign head_word = {word_top_reg[head_reg], {(WORD_LOW_W - 1) {1'b0}}, word_low_reg[head_reg]};
  assign head_marked = marked_reg[head_reg];

  assign idle = !fifo_valid && (count_reg == 0);

endmodule
