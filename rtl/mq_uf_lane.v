// One union lane. It finds the roots of both ends with path halving, locks
// them, re-reads them under the lock and links by size, or sets the boundary
// flag for a boundary request. A root that stopped being a root by the time of
// the re-read sends the lane back to its find, starting from that root. The
// lane has a read and a write request per bank, so both ends walk together.
module mq_uf_lane (
    clk,
    rst_n,
    s_valid,
    s_ready,
    s_a,
    s_b,
    s_boundary,
    rd_request,
    rd_addr,
    rd_grant,
    bank_word,
    wr_request,
    wr_link,
    wr_addr,
    wr_data,
    wr_grant,
    lock_request,
    lock_first,
    lock_second,
    lock_pair,
    lock_grant,
    lock_release,
    ev_request,
    ev_join,
    ev_join_addr,
    ev_delta,
    ev_wake,
    ev_grant,
    busy
);

  parameter D_MAX = 17;
  `include "mq_defs.vh"

  localparam BANKS = 2;
  localparam ENDS = 2;
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] STATE_IDLE = 3'd0;
  localparam [STATE_W-1:0] STATE_FIND = 3'd1;
  localparam [STATE_W-1:0] STATE_LOCK = 3'd2;
  localparam [STATE_W-1:0] STATE_VERIFY = 3'd3;
  localparam [STATE_W-1:0] STATE_WRITE = 3'd4;

  localparam PAD_W = MQ_UF_SIZE_W - MQ_VADDR_W;
  localparam [1:0] DELTA_ZERO = 2'd0;
  localparam [1:0] DELTA_MINUS_ONE = 2'b11;

  input wire clk;
  input wire rst_n;
  input wire s_valid;
  output wire s_ready;
  input wire [MQ_VADDR_W-1:0] s_a;
  input wire [MQ_VADDR_W-1:0] s_b;
  input wire s_boundary;
  output reg [BANKS-1:0] rd_request;
  output reg [BANKS*MQ_VADDR_W-1:0] rd_addr;
  input wire [BANKS-1:0] rd_grant;
  input wire [BANKS*MQ_UF_W-1:0] bank_word;
  output reg [BANKS-1:0] wr_request;
  output reg [BANKS-1:0] wr_link;
  output reg [BANKS*MQ_VADDR_W-1:0] wr_addr;
  output reg [BANKS*MQ_UF_W-1:0] wr_data;
  input wire [BANKS-1:0] wr_grant;
  output wire lock_request;
  output wire [MQ_VADDR_W-1:0] lock_first;
  output wire [MQ_VADDR_W-1:0] lock_second;
  output wire lock_pair;
  input wire lock_grant;
  output wire lock_release;
  output wire ev_request;
  output wire ev_join;
  output wire [MQ_VADDR_W-1:0] ev_join_addr;
  output wire [1:0] ev_delta;
  output wire ev_wake;
  input wire ev_grant;
  output wire busy;

  integer side;

  reg [STATE_W-1:0] state_reg;
  reg [STATE_W-1:0] state_next;
  reg boundary_reg;

  // walkers, end 0 is a and end 1 is b
  reg [MQ_VADDR_W-1:0] cur_reg[0:ENDS-1];
  reg [MQ_VADDR_W-1:0] prev_reg[0:ENDS-1];
  reg [MQ_UF_W-1:0] word_reg[0:ENDS-1];
  reg [ENDS-1:0] done_reg;
  reg [ENDS-1:0] issued_reg;
  reg [ENDS-1:0] phase_reg;
  reg turn_reg;

  // reads in flight, one per end at most
  reg [ENDS-1:0] pend1_valid_reg;
  reg [ENDS-1:0] pend1_bank_reg;
  reg [ENDS-1:0] pend2_valid_reg;
  reg [ENDS-1:0] pend2_bank_reg;

  // Path halving write, dropped when the port is busy. It only targets a word
  // that was read as a child, and a child never becomes a root again, so it
  // needs no lock.
  reg halve_valid_reg;
  reg [MQ_VADDR_W-1:0] halve_addr_reg;
  reg [MQ_VADDR_W-1:0] halve_parent_reg;

  // link writes and the event they will post
  reg [1:0] write_valid_reg;
  reg [MQ_VADDR_W-1:0] write_addr_reg[0:1];
  reg [MQ_UF_W-1:0] write_data_reg[0:1];
  reg plan_valid_reg;
  reg plan_join_reg;
  reg [MQ_VADDR_W-1:0] plan_addr_reg;
  reg [1:0] plan_delta_reg;
  reg plan_wake_reg;

  // posted event, the lane may start its next union meanwhile
  reg event_pending_reg;
  reg event_join_reg;
  reg [MQ_VADDR_W-1:0] event_addr_reg;
  reg [1:0] event_delta_reg;
  reg event_wake_reg;

  // Read return
  reg [MQ_UF_W-1:0] arrived_word[0:ENDS-1];
  reg [ENDS-1:0] arrived_child;
  reg [ENDS-1:0] arrived_root;

  always @(*) begin
    for (side = 0; side < ENDS; side = side + 1) begin
      arrived_word[side] = pend2_bank_reg[side] ? bank_word[MQ_UF_W+:MQ_UF_W] : bank_word[0+:MQ_UF_W];
      arrived_child[side] = pend2_valid_reg[side] && arrived_word[side][MQ_UF_CHILD_BIT];
      arrived_root[side] = pend2_valid_reg[side] && !arrived_word[side][MQ_UF_CHILD_BIT];
    end
  end

  wire retry = (|arrived_child) && (state_reg == STATE_VERIFY);

  // Read issue. A walker that has just read a child asks for its parent in
  // the same cycle, so one step of a find takes two cycles.
  wire finding = (state_reg == STATE_FIND) || (state_reg == STATE_VERIFY);
  wire [ENDS-1:0] ready_end = {ENDS{finding}} & ~done_reg & (~issued_reg | arrived_child);
  wire [MQ_VADDR_W-1:0] next_addr_0 = arrived_child[0] ? arrived_word[0][MQ_VADDR_W-1:0] : cur_reg[0];
  wire [MQ_VADDR_W-1:0] next_addr_1 = arrived_child[1] ? arrived_word[1][MQ_VADDR_W-1:0] : cur_reg[1];
  reg [ENDS-1:0] want[0:BANKS-1];
  reg [BANKS-1:0] read_end;
  reg [ENDS-1:0] read_granted;
  reg read_clash;

  always @(*) begin
    read_clash = 1'b0;
    for (side = 0; side < BANKS; side = side + 1) begin
      want[side] = ready_end & {next_addr_1[0] == side[0], next_addr_0[0] == side[0]};
      read_end[side] = want[side][1] && (!want[side][0] || turn_reg);
      rd_request[side] = |want[side];
      rd_addr[side*MQ_VADDR_W+:MQ_VADDR_W] = read_end[side] ? next_addr_1 : next_addr_0;
      if (&want[side]) read_clash = 1'b1;
    end
  end

  always @(*) begin
    read_granted = {ENDS{1'b0}};
    for (side = 0; side < BANKS; side = side + 1) begin
      if (rd_request[side] && rd_grant[side]) read_granted[read_end[side]] = 1'b1;
    end
  end

  // Roots found
  wire all_done = &done_reg;
  wire same_root = (cur_reg[0] == cur_reg[1]);
  wire root_has_boundary = word_reg[0][MQ_UF_BOUNDARY_BIT];
  wire need_lock = boundary_reg ? !root_has_boundary : !same_root;
  wire found = (state_reg == STATE_FIND) && all_done;
  wire link_ready = (state_reg == STATE_VERIFY) && all_done;

  // Link decision
  wire [MQ_UF_SIZE_W-1:0] size_a = word_reg[0][MQ_UF_SIZE_W-1:0];
  wire [MQ_UF_SIZE_W-1:0] size_b = word_reg[1][MQ_UF_SIZE_W-1:0];
  wire free_a = (word_reg[0] == {MQ_UF_W{1'b0}});
  wire free_b = (word_reg[1] == {MQ_UF_W{1'b0}});
  wire fast = free_a ^ free_b;
  wire a_under_b = free_a || (!free_b && ((size_a < size_b) || ((size_a == size_b) && (cur_reg[0] > cur_reg[1]))));
  wire [MQ_VADDR_W-1:0] child_addr = a_under_b ? cur_reg[0] : cur_reg[1];
  wire [MQ_VADDR_W-1:0] parent_addr = a_under_b ? cur_reg[1] : cur_reg[0];
  wire [MQ_UF_SIZE_W-1:0] merged_size = size_a + size_b + {{(MQ_UF_SIZE_W - 1) {1'b0}}, fast};
  wire parity_a = word_reg[0][MQ_UF_PARITY_BIT];
  wire parity_b = word_reg[1][MQ_UF_PARITY_BIT];
  wire edge_a = word_reg[0][MQ_UF_BOUNDARY_BIT];
  wire edge_b = word_reg[1][MQ_UF_BOUNDARY_BIT];
  wire grows_a = parity_a && !edge_a;
  wire grows_b = parity_b && !edge_b;
  wire grows_merged = (parity_a ^ parity_b) && !(edge_a || edge_b);
  wire [1:0] merged_delta = {1'b0, grows_merged} - {1'b0, grows_a} - {1'b0, grows_b};
  wire [MQ_UF_W-1:0] merged_word = {1'b0, edge_a || edge_b, parity_a ^ parity_b, merged_size};
  wire [MQ_UF_W-1:0] child_word = {1'b1, 2'b00, {PAD_W{1'b0}}, parent_addr};
  wire [MQ_UF_W-1:0] marked_word = word_reg[0] | ({{(MQ_UF_W - 1) {1'b0}}, 1'b1} << MQ_UF_BOUNDARY_BIT);

  // Write issue. Slot 0 holds the child or the marked root and slot 1 the
  // new parent word, and slot 0 goes first when both sit in one bank.
  wire in_write = (state_reg == STATE_WRITE);
  wire halving = (state_reg == STATE_FIND) && halve_valid_reg;
  reg [BANKS-1:0] write_slot;
  reg [1:0] slot_written;

  always @(*) begin
    for (side = 0; side < BANKS; side = side + 1) begin
      write_slot[side] = !(write_valid_reg[0] && (write_addr_reg[0][0] == side[0]));
      wr_link[side] = in_write && write_valid_reg[write_slot[side]] && (write_addr_reg[write_slot[side]][0] == side[0]);
      wr_request[side] = wr_link[side] || (halving && (halve_addr_reg[0] == side[0]));
      wr_addr[side*MQ_VADDR_W+:MQ_VADDR_W] = wr_link[side] ? write_addr_reg[write_slot[side]] : halve_addr_reg;
      wr_data[side*MQ_UF_W+:MQ_UF_W] = wr_link[side] ? write_data_reg[write_slot[side]] : {1'b1, 2'b00, {PAD_W{1'b0}}, halve_parent_reg};
    end
  end

  always @(*) begin
    slot_written = 2'b00;
    for (side = 0; side < BANKS; side = side + 1) begin
      if (wr_link[side] && wr_grant[side]) slot_written[write_slot[side]] = 1'b1;
    end
  end

  wire halve_written = halving && wr_grant[halve_addr_reg[0]];
  wire writes_finish = in_write && ((write_valid_reg & ~slot_written) == 2'b00);
  wire event_slot = !plan_valid_reg || !event_pending_reg || ev_grant;
  wire complete = writes_finish && event_slot;

  // Lock. It is released in the cycle of the last link write, so a re-read by
  // the other lane, issued two cycles later at the earliest, sees that write.
  assign lock_request = (state_reg == STATE_LOCK) || (found && need_lock);
  assign lock_first = cur_reg[0];
  assign lock_second = cur_reg[1];
  assign lock_pair = !boundary_reg;
  assign lock_release = retry || writes_finish;

  // Event
  assign ev_request = event_pending_reg;
  assign ev_join = event_join_reg;
  assign ev_join_addr = event_addr_reg;
  assign ev_delta = event_delta_reg;
  assign ev_wake = event_wake_reg;

  assign s_ready = (state_reg == STATE_IDLE);
  assign busy = (state_reg != STATE_IDLE) || event_pending_reg;

  // Next state
  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      STATE_IDLE: begin
        if (s_valid) state_next = STATE_FIND;
      end
      STATE_FIND: begin
        if (all_done) begin
          if (!need_lock) state_next = STATE_IDLE;
          else if (lock_grant) state_next = STATE_VERIFY;
          else state_next = STATE_LOCK;
        end
      end
      STATE_LOCK: begin
        if (lock_grant) state_next = STATE_VERIFY;
      end
      STATE_VERIFY: begin
        if (retry) state_next = STATE_FIND;
        else if (all_done) state_next = STATE_WRITE;
      end
      STATE_WRITE: begin
        if (complete) state_next = STATE_IDLE;
      end
      default: state_next = STATE_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
      done_reg <= {ENDS{1'b0}};
      issued_reg <= {ENDS{1'b0}};
      phase_reg <= {ENDS{1'b0}};
      turn_reg <= 1'b0;
      pend1_valid_reg <= {ENDS{1'b0}};
      pend2_valid_reg <= {ENDS{1'b0}};
      halve_valid_reg <= 1'b0;
      write_valid_reg <= 2'b00;
      plan_valid_reg <= 1'b0;
      event_pending_reg <= 1'b0;
    end else begin
      state_reg <= state_next;

      // accept
      if ((state_reg == STATE_IDLE) && s_valid) begin
        done_reg  <= {s_boundary, 1'b0};
        phase_reg <= {ENDS{1'b0}};
      end

      // return
      for (side = 0; side < ENDS; side = side + 1) begin
        if (pend2_valid_reg[side]) issued_reg[side] <= 1'b0;
        if (arrived_child[side]) phase_reg[side] <= !phase_reg[side];
        if (arrived_root[side]) done_reg[side] <= 1'b1;
      end

      // issue
      pend1_valid_reg <= read_granted;
      pend2_valid_reg <= pend1_valid_reg;
      for (side = 0; side < ENDS; side = side + 1) begin
        if (read_granted[side]) issued_reg[side] <= 1'b1;
      end
      if (read_clash) turn_reg <= !turn_reg;

      // path halving, end 0 first when both ends could halve
      if (halve_written) halve_valid_reg <= 1'b0;
      if ((state_reg == STATE_FIND) && (|(arrived_child & phase_reg))) halve_valid_reg <= 1'b1;
      if (state_reg != STATE_FIND) halve_valid_reg <= 1'b0;

      // re-read under the lock
      if (lock_request && lock_grant) begin
        done_reg  <= {boundary_reg, 1'b0};
        phase_reg <= {ENDS{1'b0}};
      end

      // link
      if (link_ready) begin
        if (boundary_reg) begin
          write_valid_reg <= {1'b0, !free_a && !edge_a};
          plan_valid_reg  <= !free_a && grows_a;
        end else begin
          write_valid_reg <= {2{!(free_a && free_b)}};
          plan_valid_reg  <= fast || (merged_delta != DELTA_ZERO) || grows_merged;
        end
      end
      if (in_write) write_valid_reg <= write_valid_reg & ~slot_written;

      // event
      if (ev_grant) event_pending_reg <= 1'b0;
      if (complete && plan_valid_reg) event_pending_reg <= 1'b1;
    end
  end

  // Datapath
  always @(posedge clk) begin
    if ((state_reg == STATE_IDLE) && s_valid) begin
      cur_reg[0]   <= s_a;
      cur_reg[1]   <= s_b;
      boundary_reg <= s_boundary;
    end

    pend1_bank_reg <= {next_addr_1[0], next_addr_0[0]};
    pend2_bank_reg <= pend1_bank_reg;

    for (side = 0; side < ENDS; side = side + 1) begin
      if (arrived_child[side]) begin
        cur_reg[side] <= arrived_word[side][MQ_VADDR_W-1:0];
        if (!phase_reg[side]) prev_reg[side] <= cur_reg[side];
      end
      if (arrived_root[side]) word_reg[side] <= arrived_word[side];
    end

    if (arrived_child[1] && phase_reg[1]) begin
      halve_addr_reg   <= prev_reg[1];
      halve_parent_reg <= arrived_word[1][MQ_VADDR_W-1:0];
    end
    if (arrived_child[0] && phase_reg[0]) begin
      halve_addr_reg   <= prev_reg[0];
      halve_parent_reg <= arrived_word[0][MQ_VADDR_W-1:0];
    end

    if (link_ready) begin
      if (boundary_reg) begin
        write_addr_reg[0] <= cur_reg[0];
        write_data_reg[0] <= marked_word;
        plan_join_reg <= 1'b0;
        plan_delta_reg <= DELTA_MINUS_ONE;
        plan_wake_reg <= 1'b0;
      end else begin
        write_addr_reg[0] <= child_addr;
        write_data_reg[0] <= child_word;
        plan_join_reg <= fast;
        plan_delta_reg <= fast ? DELTA_ZERO : merged_delta;
        plan_wake_reg <= !fast && grows_merged;
      end
      write_addr_reg[1] <= parent_addr;
      write_data_reg[1] <= merged_word;
      plan_addr_reg <= child_addr;
    end

    if (complete && plan_valid_reg) begin
      event_join_reg  <= plan_join_reg;
      event_addr_reg  <= plan_addr_reg;
      event_delta_reg <= plan_delta_reg;
      event_wake_reg  <= plan_wake_reg;
    end
  end

endmodule
