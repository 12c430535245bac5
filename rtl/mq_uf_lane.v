// The union lane of the unit. Unions wait in a ring of slots, each with a
// walker per end that finds its root with path halving, and the walkers compare
// every write of the unit with their address a cycle after it, so the words
// they hold stay current. The oldest slot links once both walkers have stopped,
// through a decide stage and a commit stage, so the next slot can link in the
// cycle those writes land. The lane is the only writer of links, so it needs
// no lock.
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
    snoop_valid,
    snoop_addr,
    snoop_data,
    ev_request,
    ev_join,
    ev_join_addr,
    ev_delta,
    ev_wake,
    ev_grant,
    busy
);

  parameter D_MAX = 17;
  parameter LSX = 0;
  `include "mq_defs.vh"

  localparam BANKS = 2;
  localparam ENDS = 2;
  parameter SLOTS = 2;
  localparam SLOT_W = 1;
  localparam [SLOT_W-1:0] SLOT_STEP = (SLOTS > 1) ? 1'b1 : 1'b0;
  localparam WALKERS = SLOTS * ENDS;
  localparam WALKER_W = SLOT_W + 1;

  localparam PAD_W = MQ_UF_SIZE_W - MQ_VADDR_W;
  localparam [MQ_UF_W-1:0] FREE_WORD = {MQ_UF_W{1'b0}};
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
  input wire [BANKS-1:0] snoop_valid;
  input wire [BANKS*MQ_VADDR_W-1:0] snoop_addr;
  input wire [BANKS*MQ_UF_W-1:0] snoop_data;
  output wire ev_request;
  output wire ev_join;
  output wire [MQ_VADDR_W-1:0] ev_join_addr;
  output wire [1:0] ev_delta;
  output wire ev_wake;
  input wire ev_grant;
  output wire busy;

  integer walker;
  integer bank;
  integer age;
  integer side;

  // Slots
  reg [SLOTS-1:0] slot_valid_reg;
  reg [SLOTS-1:0] slot_boundary_reg;
  reg [SLOT_W-1:0] head_reg;
  reg [SLOT_W-1:0] tail_reg;

  // Walkers, walker 2s + e is end e of slot s
  reg [MQ_VADDR_W-1:0] cur_reg[0:WALKERS-1];
  reg [MQ_VADDR_W-1:0] prev_reg[0:WALKERS-1];
  reg [MQ_UF_W-1:0] word_reg[0:WALKERS-1];
  reg [WALKERS-1:0] have_reg;
  reg [WALKERS-1:0] pending_reg;
  reg [WALKERS-1:0] phase_reg;

  // Reads in flight, per bank
  reg [BANKS-1:0] read1_valid_reg;
  reg [WALKER_W-1:0] read1_walker_reg[0:BANKS-1];
  reg [BANKS-1:0] read2_valid_reg;
  reg [WALKER_W-1:0] read2_walker_reg[0:BANKS-1];

  // Path halving write, overwritten by a newer one. It only targets a word
  // that was read as a child, and a child never becomes a root again, so it
  // may land at any time.
  reg halve_valid_reg;
  reg [MQ_VADDR_W-1:0] halve_addr_reg;
  reg [MQ_VADDR_W-1:0] halve_parent_reg;

  // Commit stage: link writes and the event they will post
  reg commit_valid_reg;
  reg [1:0] write_valid_reg;
  reg [MQ_VADDR_W-1:0] write_addr_reg[0:1];
  reg [MQ_UF_W-1:0] write_data_reg[0:1];
  reg plan_valid_reg;
  reg plan_join_reg;
  reg [MQ_VADDR_W-1:0] plan_addr_reg;
  reg [1:0] plan_delta_reg;
  reg plan_wake_reg;

  // Posted event
  reg event_pending_reg;
  reg event_join_reg;
  reg [MQ_VADDR_W-1:0] event_addr_reg;
  reg [1:0] event_delta_reg;
  reg event_wake_reg;

  // Walker inputs
  reg [WALKERS-1:0] live;
  reg [WALKERS-1:0] arrive;
  reg [WALKERS-1:0] snoop_cur;
  reg [WALKERS-1:0] to_parent;
  reg [WALKERS-1:0] lost;
  reg [WALKERS-1:0] to_root;
  reg [WALKERS-1:0] want;
  reg [MQ_UF_W-1:0] base_word[0:WALKERS-1];
  reg [MQ_VADDR_W-1:0] target[0:WALKERS-1];
  reg [MQ_VADDR_W-1:0] issue_addr[0:WALKERS-1];
  reg [MQ_UF_W-1:0] seen_data[0:WALKERS-1];
  reg [MQ_VADDR_W-1:0] slot_addr;
  reg [MQ_UF_W-1:0] slot_data;
  reg walker_bank;

  // Read data arrives with every write up to the cycle before forwarded, and
  // the snoop shows the write of that cycle, so an arriving word needs no
  // snoop. A child is followed in the same cycle, because a write next to it
  // can only halve that child and its parent is still an ancestor. A held
  // root takes a snooped write, and a held root that became a child walks on.
  always @(*) begin
    for (walker = 0; walker < WALKERS; walker = walker + 1) begin
      live[walker] = slot_valid_reg[walker/ENDS] && ((walker % ENDS == 0) || !slot_boundary_reg[walker/ENDS]);
      walker_bank = cur_reg[walker][0];
      slot_addr = walker_bank ? snoop_addr[MQ_VADDR_W+:MQ_VADDR_W] : snoop_addr[0+:MQ_VADDR_W];
      slot_data = walker_bank ? snoop_data[MQ_UF_W+:MQ_UF_W] : snoop_data[0+:MQ_UF_W];
      seen_data[walker] = slot_data;
      snoop_cur[walker] = live[walker] && snoop_valid[walker_bank] && (slot_addr == cur_reg[walker]);
      arrive[walker] = pending_reg[walker] && read2_valid_reg[walker_bank] && (read2_walker_reg[walker_bank] == walker[WALKER_W-1:0]);

      base_word[walker] = walker_bank ? bank_word[MQ_UF_W+:MQ_UF_W] : bank_word[0+:MQ_UF_W];
      to_parent[walker] = 1'b0;
      to_root[walker] = 1'b0;
      target[walker] = cur_reg[walker];
      if (arrive[walker]) begin
        if (base_word[walker][MQ_UF_CHILD_BIT]) begin
          to_parent[walker] = 1'b1;
          target[walker] = base_word[walker][MQ_VADDR_W-1:0];
        end else begin
          to_root[walker] = 1'b1;
        end
      end
      lost[walker] = have_reg[walker] && snoop_cur[walker] && slot_data[MQ_UF_CHILD_BIT];

      want[walker] = live[walker] && ((!have_reg[walker] && !pending_reg[walker]) || (arrive[walker] && base_word[walker][MQ_UF_CHILD_BIT]));
      issue_addr[walker] = arrive[walker] ? base_word[walker][MQ_VADDR_W-1:0] : cur_reg[walker];

    end
  end

  assign s_ready = !slot_valid_reg[tail_reg];
  wire accept = s_valid && s_ready;

  // Start hint. A new slot with the same a as the last one starts where that
  // slot's walker of a stands, since any ancestor of a is a valid start. Only
  // a live walker snoops, so its word is taken only while its slot is occupied
  // and a freed slot's hint reads its address again. The hint is dropped while
  // the lane is idle, because the raw ports and the sweep rewrite words then.
  reg [MQ_VADDR_W-1:0] last_a_reg;
  reg hint_valid_reg;
  wire [WALKER_W-1:0] last_walker = {tail_reg - SLOT_STEP, 1'b0};
  wire hint = hint_valid_reg && (s_a == last_a_reg);
  wire hint_have = hint && ((have_reg[last_walker] && live[last_walker] && !lost[last_walker]) || to_root[last_walker]);
  wire [MQ_VADDR_W-1:0] hint_cur = to_parent[last_walker] ? target[last_walker] : cur_reg[last_walker];
  wire [MQ_UF_W-1:0] hint_word = to_root[last_walker] ? base_word[last_walker] : (snoop_cur[last_walker] ? seen_data[last_walker] : word_reg[last_walker]);

  // A new slot asks for its reads in the cycle it is filled, the youngest of
  // all, unless it starts from the hint.
  reg [WALKERS-1:0] request;
  reg [MQ_VADDR_W-1:0] request_addr[0:WALKERS-1];

  always @(*) begin
    for (walker = 0; walker < WALKERS; walker = walker + 1) begin
      request[walker] = want[walker];
      request_addr[walker] = issue_addr[walker];
    end
    if (accept) begin
      request[{tail_reg, 1'b0}] = !hint;
      request_addr[{tail_reg, 1'b0}] = s_a;
      request[{tail_reg, 1'b1}] = !s_boundary;
      request_addr[{tail_reg, 1'b1}] = s_b;
    end
  end

  // Read issue, oldest slot first
  reg [WALKER_W-1:0] read_walker[0:BANKS-1];
  reg [ WALKERS-1:0] granted;
  reg [WALKER_W-1:0] candidate;

  always @(*) begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      rd_request[bank]  = 1'b0;
      read_walker[bank] = {WALKER_W{1'b0}};
      for (age = SLOTS - 1; age >= 0; age = age - 1) begin
        for (side = ENDS - 1; side >= 0; side = side - 1) begin
          candidate = {head_reg + age[SLOT_W-1:0], side[0]};
          if (request[candidate] && (request_addr[candidate][0] == bank[0])) begin
            rd_request[bank]  = 1'b1;
            read_walker[bank] = candidate;
          end
        end
      end
      rd_addr[bank*MQ_VADDR_W+:MQ_VADDR_W] = request_addr[read_walker[bank]];
    end
  end

  always @(*) begin
    granted = {WALKERS{1'b0}};
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      if (rd_request[bank] && rd_grant[bank]) granted[read_walker[bank]] = 1'b1;
    end
  end

  // Oldest slot
  wire [WALKER_W-1:0] head_a = {head_reg, 1'b0};
  wire [WALKER_W-1:0] head_b = {head_reg, 1'b1};
  wire head_boundary = slot_boundary_reg[head_reg];
  wire stopped_a = (have_reg[head_a] && !lost[head_a]) || !live[head_a];
  wire stopped_b = (have_reg[head_b] && !lost[head_b]) || !live[head_b];
  wire head_stopped = slot_valid_reg[head_reg] && stopped_a && stopped_b;
  wire [MQ_VADDR_W-1:0] root_a = cur_reg[head_a];
  wire [MQ_VADDR_W-1:0] root_b = cur_reg[head_b];

  // The commit stage writes its words in the cycle this slot may link. The
  // new parent word in write slot 1 is forwarded, and a slot whose root is
  // the target of write slot 0 (a new child or a marked root) waits a cycle.
  // The snooped write of the cycle before is forwarded behind it, because the
  // walkers take it only at the end of this cycle.
  wire forward_a = commit_valid_reg && write_valid_reg[1] && (write_addr_reg[1] == root_a);
  wire forward_b = commit_valid_reg && write_valid_reg[1] && !head_boundary && (write_addr_reg[1] == root_b);
  wire [MQ_UF_W-1:0] word_a = forward_a ? write_data_reg[1] : (snoop_cur[head_a] ? seen_data[head_a] : word_reg[head_a]);
  wire [MQ_UF_W-1:0] word_b = forward_b ? write_data_reg[1] : (snoop_cur[head_b] ? seen_data[head_b] : word_reg[head_b]);
  wire forward_block = commit_valid_reg && write_valid_reg[0] && ((write_addr_reg[0] == root_a) || (!head_boundary && (write_addr_reg[0] == root_b)));

  // Lock check on the head words
  wire same_root = (root_a == root_b);
  // A forwarded parent word is never free, so the free test runs on the
  // sources beside the compares rather than behind the forward.
  wire free_a = !forward_a && (snoop_cur[head_a] ? (seen_data[head_a] == FREE_WORD) : (word_reg[head_a] == FREE_WORD));
  wire free_b = !forward_b && (snoop_cur[head_b] ? (seen_data[head_b] == FREE_WORD) : (word_reg[head_b] == FREE_WORD));
  wire need_write = head_boundary ? (!free_a && !word_a[MQ_UF_BOUNDARY_BIT]) : (!same_root && !(free_a && free_b));

  // Decide stage. The granted slot's roots and words wait here for a cycle,
  // and the link is worked out from these registers, so the size order and
  // the size add never follow the forwarding compares.
  reg decide_valid_reg;
  reg decide_boundary_reg;
  reg [MQ_VADDR_W-1:0] decide_root_a_reg;
  reg [MQ_VADDR_W-1:0] decide_root_b_reg;
  reg [MQ_UF_W-1:0] decide_word_a_reg;
  reg [MQ_UF_W-1:0] decide_word_b_reg;
  reg decide_free_a_reg;
  reg decide_free_b_reg;

  // Link decision
  wire [MQ_UF_SIZE_W-1:0] size_a = decide_word_a_reg[MQ_UF_SIZE_W-1:0];
  wire [MQ_UF_SIZE_W-1:0] size_b = decide_word_b_reg[MQ_UF_SIZE_W-1:0];
  wire fast = decide_free_a_reg ^ decide_free_b_reg;
  wire a_under_b = decide_free_a_reg || (!decide_free_b_reg && ((size_a < size_b) || ((size_a == size_b) && (decide_root_a_reg > decide_root_b_reg))));
  wire [MQ_VADDR_W-1:0] child_addr = a_under_b ? decide_root_a_reg : decide_root_b_reg;
  wire [MQ_VADDR_W-1:0] parent_addr = a_under_b ? decide_root_b_reg : decide_root_a_reg;
  wire [MQ_UF_SIZE_W-1:0] merged_size = size_a + size_b + {{(MQ_UF_SIZE_W - 1) {1'b0}}, fast};
  wire parity_a = decide_word_a_reg[MQ_UF_PARITY_BIT];
  wire parity_b = decide_word_b_reg[MQ_UF_PARITY_BIT];
  wire edge_a = decide_word_a_reg[MQ_UF_BOUNDARY_BIT];
  wire edge_b = decide_word_b_reg[MQ_UF_BOUNDARY_BIT];
  wire grows_a = parity_a && !edge_a;
  wire grows_b = parity_b && !edge_b;
  wire grows_merged = (parity_a ^ parity_b) && !(edge_a || edge_b);
  wire [1:0] merged_delta = {1'b0, grows_merged} - {1'b0, grows_a} - {1'b0, grows_b};
  wire [MQ_UF_W-1:0] merged_word = {1'b0, edge_a || edge_b, parity_a ^ parity_b, merged_size};
  wire [MQ_UF_W-1:0] child_word = {1'b1, 2'b00, {PAD_W{1'b0}}, parent_addr};
  wire [MQ_UF_W-1:0] marked_word = decide_word_a_reg | ({{(MQ_UF_W - 1) {1'b0}}, 1'b1} << MQ_UF_BOUNDARY_BIT);

  // Commit stage. Slot 0 holds the child or the marked root and slot 1 the
  // new parent word, and slot 0 goes first when both sit in one bank.
  reg [BANKS-1:0] write_slot;
  reg [1:0] slot_written;
  wire lane_active = (|slot_valid_reg) || decide_valid_reg || commit_valid_reg;

  always @(*) begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      write_slot[bank] = !(write_valid_reg[0] && (write_addr_reg[0][0] == bank[0]));
      wr_link[bank] = commit_valid_reg && write_valid_reg[write_slot[bank]] && (write_addr_reg[write_slot[bank]][0] == bank[0]);
      wr_request[bank] = wr_link[bank] || (lane_active && halve_valid_reg && (halve_addr_reg[0] == bank[0]));
      wr_addr[bank*MQ_VADDR_W+:MQ_VADDR_W] = wr_link[bank] ? write_addr_reg[write_slot[bank]] : halve_addr_reg;
      wr_data[bank*MQ_UF_W+:MQ_UF_W] = wr_link[bank] ? write_data_reg[write_slot[bank]] : {1'b1, 2'b00, {PAD_W{1'b0}}, halve_parent_reg};
    end
  end

  always @(*) begin
    slot_written = 2'b00;
    for (side = 0; side < BANKS; side = side + 1) begin
      if (wr_link[side] && wr_grant[side]) slot_written[write_slot[side]] = 1'b1;
    end
  end

  wire halve_written = halve_valid_reg && wr_request[halve_addr_reg[0]] && !wr_link[halve_addr_reg[0]] && wr_grant[halve_addr_reg[0]];
  wire writes_finish = commit_valid_reg && ((write_valid_reg & ~slot_written) == 2'b00);
  wire event_slot = !event_pending_reg || ev_grant;
  wire commit_done = writes_finish && (!plan_valid_reg || event_slot);
  wire commit_free = !commit_valid_reg || commit_done;

  // Link. The next slot may link in the cycle the commit stage writes its last
  // word. The head waits while the decide stage is full, because the words it
  // holds do not show that union yet.
  wire head_ready = head_stopped && !forward_block && !decide_valid_reg;
  wire retire_quiet = head_ready && !need_write;
  wire link = head_ready && need_write && commit_free;
  wire retire = retire_quiet || link;

  // Only the unit testbench reads these, to count roots that moved under a
  // waiting slot and hints taken after their slot was freed.
  /* verilator lint_off UNUSEDSIGNAL */
  wire root_moved = |lost;
  wire hint_after_free = accept && hint && !slot_valid_reg[last_walker[WALKER_W-1:1]];
  /* verilator lint_on UNUSEDSIGNAL */

  // Event
  assign ev_request = event_pending_reg;
  assign ev_join = event_join_reg;
  assign ev_join_addr = event_addr_reg;
  assign ev_delta = event_delta_reg;
  assign ev_wake = event_wake_reg;

  assign busy = lane_active || event_pending_reg;


  // Control
  always @(posedge clk) begin
    if (!rst_n) begin
      slot_valid_reg <= {SLOTS{1'b0}};
      head_reg <= {SLOT_W{1'b0}};
      tail_reg <= {SLOT_W{1'b0}};
      have_reg <= {WALKERS{1'b0}};
      hint_valid_reg <= 1'b0;
      pending_reg <= {WALKERS{1'b0}};
      phase_reg <= {WALKERS{1'b0}};
      read1_valid_reg <= {BANKS{1'b0}};
      read2_valid_reg <= {BANKS{1'b0}};
      halve_valid_reg <= 1'b0;
      decide_valid_reg <= 1'b0;
      commit_valid_reg <= 1'b0;
      write_valid_reg <= 2'b00;
      plan_valid_reg <= 1'b0;
      event_pending_reg <= 1'b0;
    end else begin
      // walkers
      for (walker = 0; walker < WALKERS; walker = walker + 1) begin
        if (to_root[walker]) begin
          have_reg[walker] <= 1'b1;
          pending_reg[walker] <= 1'b0;
        end
        if (lost[walker]) begin
          have_reg[walker]  <= 1'b0;
          phase_reg[walker] <= 1'b0;
        end
        if (to_parent[walker]) begin
          pending_reg[walker] <= granted[walker];
          phase_reg[walker]   <= !phase_reg[walker];
        end else if (granted[walker]) begin
          pending_reg[walker] <= 1'b1;
        end
      end

      // slots
      if (accept) begin
        slot_valid_reg[tail_reg] <= 1'b1;
        tail_reg <= tail_reg + SLOT_STEP;
        have_reg[{tail_reg, 1'b0}] <= hint_have;
        have_reg[{tail_reg, 1'b1}] <= 1'b0;
        pending_reg[{tail_reg, 1'b0}] <= granted[{tail_reg, 1'b0}];
        pending_reg[{tail_reg, 1'b1}] <= granted[{tail_reg, 1'b1}];
        phase_reg[{tail_reg, 1'b0}] <= 1'b0;
        phase_reg[{tail_reg, 1'b1}] <= 1'b0;
      end
      if (accept) hint_valid_reg <= 1'b1;
      else if (!busy) hint_valid_reg <= 1'b0;
      if (retire) begin
        slot_valid_reg[head_reg] <= 1'b0;
        head_reg <= head_reg + SLOT_STEP;
      end

      // reads
      read1_valid_reg <= rd_request & rd_grant;
      read2_valid_reg <= read1_valid_reg;

      // path halving
      if (halve_written || !lane_active) halve_valid_reg <= 1'b0;
      if (|(arrive & to_parent & phase_reg)) halve_valid_reg <= 1'b1;

      // commit
      if (commit_valid_reg) write_valid_reg <= write_valid_reg & ~slot_written;
      if (commit_done) commit_valid_reg <= 1'b0;
      decide_valid_reg <= link;
      if (decide_valid_reg) begin
        commit_valid_reg <= 1'b1;
        write_valid_reg <= decide_boundary_reg ? 2'b01 : 2'b11;
        plan_valid_reg   <= decide_boundary_reg ? grows_a : (fast || (merged_delta != DELTA_ZERO) || grows_merged);
      end

      // event
      if (ev_grant) event_pending_reg <= 1'b0;
      if (commit_done && plan_valid_reg) event_pending_reg <= 1'b1;
    end
  end

  // Datapath
  always @(posedge clk) begin
    for (walker = 0; walker < WALKERS; walker = walker + 1) begin
      if (to_root[walker]) word_reg[walker] <= base_word[walker];
      else if (snoop_cur[walker] && have_reg[walker]) word_reg[walker] <= seen_data[walker];
      if (to_parent[walker]) begin
        cur_reg[walker] <= target[walker];
        if (!phase_reg[walker]) prev_reg[walker] <= cur_reg[walker];
      end
    end

    if (accept) begin
      last_a_reg <= s_a;
      cur_reg[{tail_reg, 1'b0}] <= hint ? hint_cur : s_a;
      word_reg[{tail_reg, 1'b0}] <= hint_word;
      cur_reg[{tail_reg, 1'b1}] <= s_b;
      slot_boundary_reg[tail_reg] <= s_boundary;
    end

    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      read1_walker_reg[bank] <= read_walker[bank];
      read2_walker_reg[bank] <= read1_walker_reg[bank];
    end

    for (walker = WALKERS - 1; walker >= 0; walker = walker - 1) begin
      if (arrive[walker] && to_parent[walker] && phase_reg[walker]) begin
        halve_addr_reg   <= prev_reg[walker];
        halve_parent_reg <= target[walker];
      end
    end

    if (link) begin
      decide_boundary_reg <= head_boundary;
      decide_root_a_reg   <= root_a;
      decide_root_b_reg   <= root_b;
      decide_word_a_reg   <= word_a;
      decide_word_b_reg   <= word_b;
      decide_free_a_reg   <= free_a;
      decide_free_b_reg   <= free_b;
    end

    if (decide_valid_reg) begin
      if (decide_boundary_reg) begin
        write_addr_reg[0] <= decide_root_a_reg;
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

    if (commit_done && plan_valid_reg) begin
      event_join_reg  <= plan_join_reg;
      event_addr_reg  <= plan_addr_reg;
      event_delta_reg <= plan_delta_reg;
      event_wake_reg  <= plan_wake_reg;
    end
  end

endmodule
