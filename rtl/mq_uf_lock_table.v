// Root lock table of the two union lanes. A lane asks for its one or two roots
// at once and gets all of them or none, so two lanes can never wait on each
// other. When both lanes ask for overlapping roots in the same cycle, the grant
// alternates between them.
module mq_uf_lock_table (
    clk,
    rst_n,
    lock_request,
    lock_first,
    lock_second,
    lock_pair,
    lock_grant,
    lock_release,
    held_valid,
    held_addr
);

  parameter D_MAX = 17;
  parameter LSX = 0;
  `include "mq_defs.vh"

  localparam LANES = 2;
  localparam ENTRIES = 2 * LANES;

  input wire clk;
  input wire rst_n;
  input wire [LANES-1:0] lock_request;
  input wire [LANES*MQ_VADDR_W-1:0] lock_first;
  input wire [LANES*MQ_VADDR_W-1:0] lock_second;
  input wire [LANES-1:0] lock_pair;
  output reg [LANES-1:0] lock_grant;
  input wire [LANES-1:0] lock_release;
  output wire [ENTRIES-1:0] held_valid;
  output wire [ENTRIES*MQ_VADDR_W-1:0] held_addr;

  reg [ENTRIES-1:0] held_valid_reg;
  reg [ENTRIES-1:0] held_valid_next;
  reg [MQ_VADDR_W-1:0] held_addr_reg[0:ENTRIES-1];
  reg priority_reg;

  wire [MQ_VADDR_W-1:0] first_0 = lock_first[0+:MQ_VADDR_W];
  wire [MQ_VADDR_W-1:0] first_1 = lock_first[MQ_VADDR_W+:MQ_VADDR_W];
  wire [MQ_VADDR_W-1:0] second_0 = lock_second[0+:MQ_VADDR_W];
  wire [MQ_VADDR_W-1:0] second_1 = lock_second[MQ_VADDR_W+:MQ_VADDR_W];

  // Held by the other lane
  wire held_first_0 = (held_valid_reg[2] && (held_addr_reg[2] == first_0)) || (held_valid_reg[3] && (held_addr_reg[3] == first_0));
  wire held_second_0 = (held_valid_reg[2] && (held_addr_reg[2] == second_0)) || (held_valid_reg[3] && (held_addr_reg[3] == second_0));
  wire held_first_1 = (held_valid_reg[0] && (held_addr_reg[0] == first_1)) || (held_valid_reg[1] && (held_addr_reg[1] == first_1));
  wire held_second_1 = (held_valid_reg[0] && (held_addr_reg[0] == second_1)) || (held_valid_reg[1] && (held_addr_reg[1] == second_1));

  wire blocked_0 = held_first_0 || (lock_pair[0] && held_second_0);
  wire blocked_1 = held_first_1 || (lock_pair[1] && held_second_1);

  // Requests of the same cycle that share a root
  wire overlap = (first_0 == first_1) || (lock_pair[1] && (first_0 == second_1)) || (lock_pair[0] && (second_0 == first_1)) || (lock_pair[0] && lock_pair[1] && (second_0 == second_1));

  wire contention = lock_request[0] && !blocked_0 && lock_request[1] && !blocked_1 && overlap;

  always @(*) begin
    lock_grant[0] = lock_request[0] && !blocked_0;
    lock_grant[1] = lock_request[1] && !blocked_1;
    if (contention) begin
      if (priority_reg) lock_grant[0] = 1'b0;
      else lock_grant[1] = 1'b0;
    end
  end

  always @(*) begin
    held_valid_next = held_valid_reg;
    if (lock_release[0]) held_valid_next[1:0] = 2'b00;
    if (lock_release[1]) held_valid_next[3:2] = 2'b00;
    if (lock_grant[0]) held_valid_next[1:0] = {lock_pair[0], 1'b1};
    if (lock_grant[1]) held_valid_next[3:2] = {lock_pair[1], 1'b1};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      held_valid_reg <= {ENTRIES{1'b0}};
      priority_reg   <= 1'b0;
    end else begin
      held_valid_reg <= held_valid_next;
      if (contention) priority_reg <= ~priority_reg;
    end
  end

  always @(posedge clk) begin
    if (lock_grant[0]) begin
      held_addr_reg[0] <= first_0;
      held_addr_reg[1] <= second_0;
    end
    if (lock_grant[1]) begin
      held_addr_reg[2] <= first_1;
      held_addr_reg[3] <= second_1;
    end
  end

  assign held_valid = held_valid_reg;
  assign held_addr  = {held_addr_reg[3], held_addr_reg[2], held_addr_reg[1], held_addr_reg[0]};

endmodule
