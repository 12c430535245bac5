// Synchronous FIFO in flops with first-word fall-through. The head entry drives
// m_data straight from storage, while m_valid, s_ready and count come from their
// own registers, so neither side sees logic from the other side's handshake. A
// full FIFO drops s_ready even when it is being popped, which still sustains one
// push and one pop per cycle below full.
module mq_fifo #(
    parameter DEPTH  = 4,
    parameter WIDTH  = 8,
    parameter ADDR_W = address_width(DEPTH)
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data,
    output wire [ ADDR_W:0] count
);

  function integer address_width;
    input integer depth;
    integer reach;
    begin
      address_width = 1;
      for (reach = 2; reach < depth; reach = reach * 2) address_width = address_width + 1;
    end
  endfunction

  localparam [ADDR_W:0] EMPTY_COUNT = 0;
  localparam [ADDR_W:0] FULL_COUNT = DEPTH[ADDR_W:0];

  reg  [ WIDTH-1:0] storage_reg       [0:DEPTH-1];
  reg  [ADDR_W-1:0] write_pointer_reg;
  reg  [ADDR_W-1:0] read_pointer_reg;
  reg  [  ADDR_W:0] count_reg;
  reg  [  ADDR_W:0] count_next;
  reg               s_ready_reg;
  reg               m_valid_reg;

  wire              push = s_valid && s_ready_reg;
  wire              pop = m_valid_reg && m_ready;

  // Occupancy
  always @(*) begin
    case ({push, pop})
      2'b10:   count_next = count_reg + 1'b1;
      2'b01:   count_next = count_reg - 1'b1;
      default: count_next = count_reg;
    endcase
  end

  // Pointers and flags
  always @(posedge clk) begin
    if (!rst_n) begin
      write_pointer_reg <= {ADDR_W{1'b0}};
      read_pointer_reg  <= {ADDR_W{1'b0}};
      count_reg         <= EMPTY_COUNT;
      s_ready_reg       <= 1'b0;
      m_valid_reg       <= 1'b0;
    end else begin
      if (push) write_pointer_reg <= write_pointer_reg + 1'b1;
      if (pop) read_pointer_reg <= read_pointer_reg + 1'b1;
      count_reg   <= count_next;
      s_ready_reg <= count_next != FULL_COUNT;
      m_valid_reg <= count_next != EMPTY_COUNT;
    end
  end

  // Storage
  always @(posedge clk) begin
    if (push) storage_reg[write_pointer_reg] <= s_data;
  end

  assign s_ready = s_ready_reg;
  assign m_valid = m_valid_reg;
  assign m_data  = storage_reg[read_pointer_reg];
  assign count   = count_reg;

endmodule
