// Bound checker for mq_fifo
module mq_fifo_checker #(
    parameter int DEPTH  = 4,
    parameter int WIDTH  = 8,
    parameter int ADDR_W = $clog2(DEPTH)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             s_valid,
    input logic             s_ready,
    input logic [WIDTH-1:0] s_data,
    input logic             m_valid,
    input logic             m_ready,
    input logic [WIDTH-1:0] m_data,
    input logic [ ADDR_W:0] count
);

  logic push;
  logic pop;

  assign push = s_valid && s_ready;
  assign pop  = m_valid && m_ready;

  // Shadow queue
  logic [WIDTH-1:0] shadow [DEPTH];
  logic [ ADDR_W:0] pushed;
  logic [ ADDR_W:0] popped;
  logic [ ADDR_W:0] stored;

  assign stored = pushed - popped;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pushed <= '0;
      popped <= '0;
    end else begin
      if (push) begin
        shadow[pushed[ADDR_W-1:0]] <= s_data;
        pushed <= pushed + 1'b1;
      end
      if (pop) popped <= popped + 1'b1;
    end
  end

  // Capacity
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> int'(stored) < DEPTH);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> stored != 0);

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) count == stored);

  // First-word fall-through and full throughput
  a_valid_when_stored :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid == (stored != 0));

  // s_ready comes out of reset low and rises one cycle later.
  a_ready_below_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    $past(rst_n) |-> s_ready == (int'(stored) != DEPTH));

  // Order
  a_data_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_valid |-> m_data == shadow[popped[ADDR_W-1:0]]);

  a_output_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_valid && !m_ready |=> m_valid && $stable(m_data));

  // Reset
  a_idle_after_reset :
  assert property (@(posedge clk) !rst_n |=> !s_ready && !m_valid && count == 0);

  a_flags_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown({s_ready, m_valid, count}));

endmodule
