// Pass pipeline of the peeler. It reads a chunk of the search list from its
// last entry down, reads each detector's vertex word for the toggle that its
// children left, and retires the entries in order at up to one per cycle. An
// odd entry emits the edge to its parent and toggles the parent in the
// pending-parent register, which writes its toggle to the parent's vertex word
// only when a child of another parent turns odd first. Such a write marks
// every entry of the window that has the same address, because its read may
// already have gone out.
module mq_peeler_pass (
    clk,
    rst_n,
    job_measured,
    start,
    start_base,
    start_low,
    start_high,
    start_bound_index,
    start_odd,
    start_bound_layer,
    start_bound_row,
    start_bound_slot,
    start_bound_dir,
    start_epoch,
    busy,
    list_valid,
    list_index,
    list_rvalid,
    list_rdata,
    read_valid,
    read_addr,
    read_grant,
    ra_rdata,
    write_valid,
    write_addr,
    write_data,
    rc_valid,
    rc_addr,
    root_retire,
    root_parity,
    ce_valid,
    ce_ready,
    ce_layer,
    ce_row,
    ce_slot,
    ce_dir,
    ce_idle
);

  parameter D_MAX = 17;
  parameter LSX = 0;
  parameter SL_DEPTH = 512;
  parameter INDEX_W = 13;
  `include "mq_defs.vh"

  localparam BANKS = 2;
  localparam SL_INDEX_W = $clog2(SL_DEPTH);
  localparam SL_W = 2 * MQ_VADDR_W;
  localparam WINDOW = 8;
  localparam WINDOW_W = 3;
  localparam WRITES = 4;
  localparam WRITES_W = 2;
  localparam EDGE_W = MQ_LAYER_W + MQ_ROW_W + MQ_SLOT_W + MQ_DIR_W;
  localparam ENTRY_W = 1 + MQ_DIR_W + MQ_LAYER_W + MQ_ROW_W + MQ_SLOT_W;

  // list entry {defect, parent direction, layer, row, slot}
  localparam SLOT_LSB = 0;
  localparam ROW_LSB = MQ_SLOT_W;
  localparam LAYER_LSB = ROW_LSB + MQ_ROW_W;
  localparam PARENT_LSB = LAYER_LSB + MQ_LAYER_W;
  localparam DEFECT_BIT = PARENT_LSB + MQ_DIR_W;

  // vertex word {2'b11, toggle, epoch, 12'b0}
  localparam TOGGLE_BIT = 13;

  input wire clk;
  input wire rst_n;
  input wire job_measured;

  input wire start;
  input wire [SL_INDEX_W-1:0] start_base;
  input wire [INDEX_W-1:0] start_low;
  input wire [INDEX_W-1:0] start_high;
  input wire [INDEX_W-1:0] start_bound_index;
  input wire start_odd;
  input wire [MQ_LAYER_W-1:0] start_bound_layer;
  input wire [MQ_ROW_W-1:0] start_bound_row;
  input wire [MQ_SLOT_W-1:0] start_bound_slot;
  input wire [MQ_DIR_W-1:0] start_bound_dir;
  input wire start_epoch;
  output wire busy;

  output wire list_valid;
  output wire [SL_INDEX_W-1:0] list_index;
  input wire list_rvalid;
  input wire [SL_W-1:0] list_rdata;

  output wire read_valid;
  output wire [MQ_VADDR_W-1:0] read_addr;
  input wire read_grant;
  input wire [BANKS*MQ_UF_W-1:0] ra_rdata;

  output wire write_valid;
  output wire [MQ_VADDR_W-1:0] write_addr;
  output wire [MQ_UF_W-1:0] write_data;

  output wire rc_valid;
  output wire [MQ_VADDR_W-1:0] rc_addr;
  output wire root_retire;
  output wire root_parity;

  output wire ce_valid;
  input wire ce_ready;
  output wire [MQ_LAYER_W-1:0] ce_layer;
  output wire [MQ_ROW_W-1:0] ce_row;
  output wire [MQ_SLOT_W-1:0] ce_slot;
  output wire [MQ_DIR_W-1:0] ce_dir;
  output wire ce_idle;

  integer entry;

  wire measured = (LSX != 0) && job_measured;

  // Chunk
  reg active_reg;
  reg [SL_INDEX_W-1:0] base_reg;
  reg [INDEX_W-1:0] low_reg;
  reg [INDEX_W-1:0] next_reg;
  reg reads_left_reg;
  reg [INDEX_W-1:0] bound_index_reg;
  reg odd_reg;
  reg [MQ_LAYER_W-1:0] bound_layer_reg;
  reg [MQ_ROW_W-1:0] bound_row_reg;
  reg [MQ_SLOT_W-1:0] bound_slot_reg;
  reg [MQ_DIR_W-1:0] bound_dir_reg;
  reg epoch_reg;

  // Window of entries from list read to retire
  reg [WINDOW-1:0] slot_valid_reg;
  reg [WINDOW-1:0] has_entry_reg;
  reg [WINDOW-1:0] read_sent_reg;
  reg [WINDOW-1:0] answered_reg;
  reg [WINDOW-1:0] marked_reg;
  reg [WINDOW-1:0] dirty_reg;
  reg [WINDOW-1:0] toggle_reg;
  reg [WINDOW-1:0] written_reg;
  reg [WINDOW-1:0] flip_reg;
  reg [WINDOW-1:0] root_reg;
  reg [WINDOW-1:0] last_reg;
  reg [MQ_VADDR_W-1:0] addr_reg[0:WINDOW-1];
  reg [ENTRY_W-1:0] entry_reg[0:WINDOW-1];
  reg [WINDOW_W-1:0] alloc_reg;
  reg [WINDOW_W-1:0] read_ptr_reg;
  reg [WINDOW_W-1:0] head_reg;
  reg [WINDOW_W:0] count_reg;

  // Reads in flight
  reg [1:0] list_flight_reg;
  reg [WINDOW_W-1:0] list_flight_entry_reg[0:1];
  reg [1:0] word_flight_reg;
  reg [WINDOW_W-1:0] word_flight_entry_reg[0:1];
  reg [1:0] word_flight_bank_reg;

  // Pending parent
  reg pending_valid_reg;
  reg pending_toggle_reg;
  reg [MQ_VADDR_W-1:0] pending_addr_reg;

  // Write buffer, drained one write per cycle with the highest priority
  reg [WRITES-1:0] write_valid_reg;
  reg [MQ_VADDR_W-1:0] write_addr_reg[0:WRITES-1];
  reg [WRITES-1:0] write_toggle_reg;
  reg [WRITES_W-1:0] write_head_reg;
  reg [WRITES_W-1:0] write_tail_reg;
  reg [WRITES_W:0] write_count_reg;

  // List reads
  assign list_valid = active_reg && reads_left_reg && (count_reg < WINDOW);
  assign list_index = base_reg + next_reg[SL_INDEX_W-1:0];

  // Entry arriving from the list
  wire list_back = list_flight_reg[1] && list_rvalid;
  wire [WINDOW_W-1:0] fill = list_flight_entry_reg[1];
  wire [MQ_LAYER_W-1:0] fill_layer = list_rdata[LAYER_LSB+:MQ_LAYER_W];
  wire [MQ_ROW_W-1:0] fill_row = list_rdata[ROW_LSB+:MQ_ROW_W];
  wire [MQ_SLOT_W-1:0] fill_slot = list_rdata[SLOT_LSB+:MQ_SLOT_W];
  wire [MQ_VADDR_W-1:0] fill_addr = mq_vaddr_stride(measured, fill_layer, fill_row, fill_slot);
  wire unused_list_rdata = ^list_rdata[SL_W-1:ENTRY_W];

  // Toggle reads, in window order
  wire read_ready = slot_valid_reg[read_ptr_reg] && has_entry_reg[read_ptr_reg] && !read_sent_reg[read_ptr_reg];
  assign read_valid = read_ready;
  assign read_addr  = addr_reg[read_ptr_reg];
  wire read_issue = read_ready && read_grant;
  wire word_back = word_flight_reg[1];
  wire [MQ_UF_W-1:0] word = ra_rdata[word_flight_bank_reg[1]*MQ_UF_W+:MQ_UF_W];

  // Entry at the head of the window
  wire [ENTRY_W-1:0] head_entry = entry_reg[head_reg];
  wire [MQ_VADDR_W-1:0] head_addr = addr_reg[head_reg];
  wire [MQ_DIR_W-1:0] head_parent_dir = head_entry[PARENT_LSB+:MQ_DIR_W];
  wire [MQ_ROW_W-1:0] head_row = head_entry[ROW_LSB+:MQ_ROW_W];
  wire head_ready = slot_valid_reg[head_reg] && answered_reg[head_reg];
  wire pending_here = pending_valid_reg && (pending_addr_reg == head_addr);
  wire head_toggle = toggle_reg[head_reg] || marked_reg[head_reg] || (pending_here && pending_toggle_reg);
  wire head_flip = odd_reg && flip_reg[head_reg];
  wire head_parity = head_entry[DEFECT_BIT] ^ head_toggle ^ head_flip;
  wire head_root = root_reg[head_reg];
  wire emit_edge = head_parity && !head_root;
  wire emit_bound = head_root && odd_reg;
  wire [MQ_VADDR_W-1:0] parent_addr = head_addr + mq_far_offset_stride(measured, head_row[0], head_parent_dir);

  // Pending register after the head has taken its own toggle
  wire pending_left = pending_valid_reg && !pending_here;
  wire same_parent = pending_left && (pending_addr_reg == parent_addr);
  wire evict = emit_edge && pending_left && !same_parent && pending_toggle_reg;
  wire clear_word = written_reg[head_reg] || dirty_reg[head_reg];

  // A toggle whose parent already sits in the window goes to that entry as a
  // mark and is not written at all.
  reg evict_hit;
  wire evict_write = evict && !evict_hit;

  wire edge_in_ready;
  wire room = (write_count_reg + 2'd2) <= WRITES;
  wire retire = head_ready && room && (!(emit_edge || emit_bound) || edge_in_ready);
  wire chunk_end = retire && last_reg[head_reg];

  wire [1:0] writes_in = {1'b0, retire && evict_write} + {1'b0, retire && clear_word};
  wire write_pop = write_valid_reg[write_head_reg];
  wire [MQ_VADDR_W-1:0] evict_addr = pending_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
      reads_left_reg <= 1'b0;
      pending_valid_reg <= 1'b0;
    end else begin
      if (start) begin
        active_reg <= 1'b1;
        reads_left_reg <= 1'b1;
      end else if (list_valid && (next_reg == low_reg)) begin
        reads_left_reg <= 1'b0;
      end

      if (chunk_end) active_reg <= 1'b0;

      if (retire) begin
        if (emit_edge && !same_parent) begin
          pending_valid_reg <= 1'b1;
        end else if (pending_here) begin
          pending_valid_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      base_reg <= start_base;
      low_reg <= start_low;
      next_reg <= start_high - 1'b1;
      bound_index_reg <= start_bound_index;
      odd_reg <= start_odd;
      bound_layer_reg <= start_bound_layer;
      bound_row_reg <= start_bound_row;
      bound_slot_reg <= start_bound_slot;
      bound_dir_reg <= start_bound_dir;
      epoch_reg <= start_epoch;
    end else if (list_valid) begin
      next_reg <= next_reg - 1'b1;
    end

    if (retire && emit_edge) begin
      if (same_parent) begin
        pending_toggle_reg <= !pending_toggle_reg;
      end else begin
        pending_addr_reg   <= parent_addr;
        pending_toggle_reg <= 1'b1;
      end
    end
  end

  // Window
  always @(posedge clk) begin
    if (!rst_n) begin
      slot_valid_reg <= {WINDOW{1'b0}};
      alloc_reg <= {WINDOW_W{1'b0}};
      read_ptr_reg <= {WINDOW_W{1'b0}};
      head_reg <= {WINDOW_W{1'b0}};
      count_reg <= {(WINDOW_W + 1) {1'b0}};
      list_flight_reg <= 2'b00;
      word_flight_reg <= 2'b00;
    end else begin
      list_flight_reg <= {list_flight_reg[0], list_valid};
      word_flight_reg <= {word_flight_reg[0], read_issue};
      count_reg <= count_reg + {{WINDOW_W{1'b0}}, list_valid} - {{WINDOW_W{1'b0}}, retire};
      if (list_valid) begin
        slot_valid_reg[alloc_reg] <= 1'b1;
        alloc_reg <= alloc_reg + 1'b1;
      end
      if (read_issue) read_ptr_reg <= read_ptr_reg + 1'b1;
      if (retire) begin
        slot_valid_reg[head_reg] <= 1'b0;
        head_reg <= head_reg + 1'b1;
      end
    end
  end

  // Entries, answers and marks. An eviction marks every other entry of its
  // address whose entry has arrived, and an arriving entry compares itself
  // with the evictions still waiting in the write buffer.
  reg fill_waiting;

  always @(*) begin
    fill_waiting = 1'b0;
    for (entry = 0; entry < WRITES; entry = entry + 1) begin
      if (write_valid_reg[entry] && write_toggle_reg[entry] && (write_addr_reg[entry] == fill_addr))
        fill_waiting = 1'b1;
    end
    evict_hit = list_back && (fill_addr == evict_addr);
    for (entry = 0; entry < WINDOW; entry = entry + 1) begin
      if (slot_valid_reg[entry] && has_entry_reg[entry] && (addr_reg[entry] == evict_addr) &&
          (entry[WINDOW_W-1:0] != head_reg))
        evict_hit = 1'b1;
    end
  end

  always @(posedge clk) begin
    list_flight_entry_reg[0] <= alloc_reg;
    list_flight_entry_reg[1] <= list_flight_entry_reg[0];
    word_flight_entry_reg[0] <= read_ptr_reg;
    word_flight_entry_reg[1] <= word_flight_entry_reg[0];
    word_flight_bank_reg <= {word_flight_bank_reg[0], read_addr[0]};

    if (list_valid) begin
      flip_reg[alloc_reg] <= next_reg == bound_index_reg;
      root_reg[alloc_reg] <= next_reg == {INDEX_W{1'b0}};
      last_reg[alloc_reg] <= next_reg == low_reg;
      has_entry_reg[alloc_reg] <= 1'b0;
      read_sent_reg[alloc_reg] <= 1'b0;
      answered_reg[alloc_reg] <= 1'b0;
      marked_reg[alloc_reg] <= 1'b0;
    end

    for (entry = 0; entry < WINDOW; entry = entry + 1) begin
      if (retire && evict && slot_valid_reg[entry] && has_entry_reg[entry] && (addr_reg[entry] == evict_addr) &&
          (entry[WINDOW_W-1:0] != head_reg))
        marked_reg[entry] <= 1'b1;
    end

    if (list_back) begin
      entry_reg[fill] <= list_rdata[ENTRY_W-1:0];
      addr_reg[fill] <= fill_addr;
      has_entry_reg[fill] <= 1'b1;
      marked_reg[fill] <= fill_waiting || (retire && evict && (evict_addr == fill_addr));
      dirty_reg[fill] <= fill_waiting;
    end

    if (read_issue) read_sent_reg[read_ptr_reg] <= 1'b1;

    if (word_back) begin
      answered_reg[word_flight_entry_reg[1]] <= 1'b1;
      toggle_reg[word_flight_entry_reg[1]]   <= (word[MQ_UF_W-1-:2] == 2'b11) && word[TOGGLE_BIT];
      written_reg[word_flight_entry_reg[1]]  <= word != {MQ_UF_W{1'b0}};
    end
  end

  // Write buffer
  wire [MQ_UF_W-1:0] toggle_word = {2'b11, 1'b1, epoch_reg, {(MQ_UF_W - 4) {1'b0}}};
  wire [WRITES_W-1:0] second_slot = write_tail_reg + 1'b1;
  wire first_is_evict = retire && evict_write;
  wire [MQ_VADDR_W-1:0] first_addr = first_is_evict ? evict_addr : head_addr;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_valid_reg <= {WRITES{1'b0}};
      write_head_reg  <= {WRITES_W{1'b0}};
      write_tail_reg  <= {WRITES_W{1'b0}};
      write_count_reg <= {(WRITES_W + 1) {1'b0}};
    end else begin
      write_count_reg <= write_count_reg + {{(WRITES_W - 1) {1'b0}}, writes_in} - {{WRITES_W{1'b0}}, write_pop};
      if (write_pop) begin
        write_valid_reg[write_head_reg] <= 1'b0;
        write_head_reg <= write_head_reg + 1'b1;
      end
      if (writes_in != 2'd0) begin
        write_valid_reg[write_tail_reg] <= 1'b1;
        write_tail_reg <= write_tail_reg + writes_in;
      end
      if (writes_in == 2'd2) write_valid_reg[second_slot] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (writes_in != 2'd0) begin
      write_addr_reg[write_tail_reg]   <= first_addr;
      write_toggle_reg[write_tail_reg] <= first_is_evict;
    end
    if (writes_in == 2'd2) begin
      write_addr_reg[second_slot]   <= head_addr;
      write_toggle_reg[second_slot] <= 1'b0;
    end
  end

  assign write_valid = write_pop;
  assign write_addr = write_addr_reg[write_head_reg];
  assign write_data = write_toggle_reg[write_head_reg] ? toggle_word : {MQ_UF_W{1'b0}};

  // Retire
  assign rc_valid = retire;
  assign rc_addr = head_addr;
  assign root_retire = retire && head_root;
  assign root_parity = head_parity;

  // Correction edges
  wire edge_valid;
  wire [EDGE_W-1:0] edge_data;
  wire [2:0] edge_count;

  mq_fifo #(
      .DEPTH(4),
      .WIDTH(EDGE_W)
  ) edge_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(retire && (emit_edge || emit_bound)),
      .s_ready(edge_in_ready),
      .s_data(emit_bound ? {bound_layer_reg, bound_row_reg, bound_slot_reg, bound_dir_reg} :
              {head_entry[LAYER_LSB+:MQ_LAYER_W], head_row, head_entry[SLOT_LSB+:MQ_SLOT_W], head_parent_dir}),
      .m_valid(edge_valid),
      .m_ready(ce_ready),
      .m_data(edge_data),
      .count(edge_count)
  );

  assign ce_valid = edge_valid;
  assign {ce_layer, ce_row, ce_slot, ce_dir} = edge_data;
  assign ce_idle = edge_count == 3'd0;

  assign busy = active_reg || (write_count_reg != 0);

endmodule
