// Status find engine of one port. Up to three finds are in flight, each walking
// parents from its hint until it reads a root, and the answers come back in the
// order the roots are reached, with the caller's tag. A new find asks for its
// first read in the cycle it arrives, when no waiting find is ahead of it. A
// status find never writes, so it may overlap any link.
module mq_uf_status (
    clk,
    rst_n,
    s_valid,
    s_ready,
    s_addr,
    s_tag,
    m_valid,
    m_tag,
    m_root,
    m_grow,
    rd_request,
    rd_addr,
    rd_grant,
    bank_word
);

  parameter D_MAX = 17;
  parameter LSX = 0;
  `include "mq_defs.vh"

  localparam TAG_W = 10;
  localparam SLOTS = 3;
  localparam SLOT_W = 2;

  input wire clk;
  input wire rst_n;
  input wire s_valid;
  output wire s_ready;
  input wire [MQ_VADDR_W-1:0] s_addr;
  input wire [TAG_W-1:0] s_tag;
  output wire m_valid;
  output wire [TAG_W-1:0] m_tag;
  output wire [MQ_VADDR_W-1:0] m_root;
  output wire m_grow;
  output wire rd_request;
  output wire [MQ_VADDR_W-1:0] rd_addr;
  input wire rd_grant;
  input wire [2*MQ_UF_W-1:0] bank_word;

  reg [SLOTS-1:0] busy_reg;
  reg [SLOTS-1:0] issued_reg;
  reg [MQ_VADDR_W-1:0] addr_reg[0:SLOTS-1];
  reg [TAG_W-1:0] tag_reg[0:SLOTS-1];
  reg [SLOT_W-1:0] turn_reg;

  reg pend1_valid_reg;
  reg [SLOT_W-1:0] pend1_slot_reg;
  reg pend1_bank_reg;
  reg pend2_valid_reg;
  reg [SLOT_W-1:0] pend2_slot_reg;
  reg pend2_bank_reg;

  reg m_valid_reg;
  reg [TAG_W-1:0] m_tag_reg;
  reg [MQ_VADDR_W-1:0] m_root_reg;
  reg m_grow_reg;

  reg [SLOT_W-1:0] free_slot;
  reg [SLOT_W-1:0] issue_slot;
  reg issue_any;

  integer index;

  // Entry slot
  always @(*) begin
    free_slot = {SLOT_W{1'b0}};
    for (index = SLOTS - 1; index >= 0; index = index - 1) begin
      if (!busy_reg[index]) free_slot = index[SLOT_W-1:0];
    end
  end

  // Round-robin issue from the slot after the last one issued, found as the
  // lowest waiting slot at or above the turn pointer or else the lowest one
  reg [SLOTS-1:0] waiting;
  reg [SLOTS-1:0] waiting_upper;
  reg [SLOTS-1:0] issue_pick;
  reg [MQ_VADDR_W-1:0] issue_addr;

  function [SLOTS-1:0] lowest_slot;
    input [SLOTS-1:0] slots;
    integer position;
    begin
      lowest_slot = {SLOTS{1'b0}};
      for (position = SLOTS - 1; position >= 0; position = position - 1) begin
        if (slots[position]) lowest_slot = {{(SLOTS - 1) {1'b0}}, 1'b1} << position;
      end
    end
  endfunction

  always @(*) begin
    waiting = busy_reg & ~issued_reg;
    for (index = 0; index < SLOTS; index = index + 1) begin
      waiting_upper[index] = waiting[index] && (index[SLOT_W-1:0] >= turn_reg);
    end
    issue_pick = (|waiting_upper) ? lowest_slot(waiting_upper) : lowest_slot(waiting);
    issue_any  = |waiting;
    issue_slot = {SLOT_W{1'b0}};
    issue_addr = {MQ_VADDR_W{1'b0}};
    for (index = 0; index < SLOTS; index = index + 1) begin
      issue_slot = issue_slot | (index[SLOT_W-1:0] & {SLOT_W{issue_pick[index]}});
      issue_addr = issue_addr | (addr_reg[index] & {MQ_VADDR_W{issue_pick[index]}});
    end
  end

  // A waiting find reads first, else a new one reads from the port.
  wire accept = s_valid && s_ready;
  wire [SLOT_W-1:0] read_slot = issue_any ? issue_slot : free_slot;
  wire issue = (issue_any || accept) && rd_grant;

  wire [MQ_UF_W-1:0] arrived_word = pend2_bank_reg ? bank_word[MQ_UF_W+:MQ_UF_W] : bank_word[0+:MQ_UF_W];
  wire arrived_child = arrived_word[MQ_UF_CHILD_BIT];

  assign s_ready = !(&busy_reg);
  assign rd_request = issue_any || accept;
  assign rd_addr = issue_any ? issue_addr : s_addr;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= {SLOTS{1'b0}};
      issued_reg <= {SLOTS{1'b0}};
      turn_reg <= {SLOT_W{1'b0}};
      pend1_valid_reg <= 1'b0;
      pend2_valid_reg <= 1'b0;
      m_valid_reg <= 1'b0;
    end else begin
      pend1_valid_reg <= issue;
      pend2_valid_reg <= pend1_valid_reg;
      m_valid_reg <= pend2_valid_reg && !arrived_child;
      if (issue) begin
        issued_reg[read_slot] <= 1'b1;
        turn_reg <= read_slot + 1'b1;
      end
      if (pend2_valid_reg) begin
        issued_reg[pend2_slot_reg] <= 1'b0;
        if (!arrived_child) busy_reg[pend2_slot_reg] <= 1'b0;
      end
      if (accept) busy_reg[free_slot] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      addr_reg[free_slot] <= s_addr;
      tag_reg[free_slot]  <= s_tag;
    end
    if (issue) begin
      pend1_slot_reg <= read_slot;
      pend1_bank_reg <= rd_addr[0];
    end
    pend2_slot_reg <= pend1_slot_reg;
    pend2_bank_reg <= pend1_bank_reg;
    if (pend2_valid_reg) begin
      if (arrived_child) addr_reg[pend2_slot_reg] <= arrived_word[MQ_VADDR_W-1:0];
      m_tag_reg <= tag_reg[pend2_slot_reg];
      m_root_reg <= addr_reg[pend2_slot_reg];
      m_grow_reg <= !arrived_child && arrived_word[MQ_UF_PARITY_BIT] && !arrived_word[MQ_UF_BOUNDARY_BIT];
    end
  end

  assign m_valid = m_valid_reg;
  assign m_tag   = m_tag_reg;
  assign m_root  = m_root_reg;
  assign m_grow  = m_grow_reg;

endmodule
