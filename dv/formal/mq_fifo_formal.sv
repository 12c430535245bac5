// Formal harness for mq_fifo
module mq_fifo_formal #(
    parameter int DEPTH = 4,
    parameter int WIDTH = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic             s_valid,
    input logic [WIDTH-1:0] s_data,
    input logic             m_ready,
    input logic [WIDTH-1:0] tracked_data
);

  localparam int ADDR_W = $clog2(DEPTH);

  logic             s_ready;
  logic             m_valid;
  logic [WIDTH-1:0] m_data;
  logic [ ADDR_W:0] count;

  mq_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .count  (count)
  );

  // Reset in the first cycle. The solver starts every trace from this
  // initial value, which is how the first cycle is found.
  /* verilator lint_off PROCASSINIT */
  logic started = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  // Entries in and out
  logic [ADDR_W:0] pushed;
  logic [ADDR_W:0] popped;
  wire  [ADDR_W:0] stored = pushed - popped;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pushed <= '0;
      popped <= '0;
    end else begin
      if (push) pushed <= pushed + 1'b1;
      if (pop) popped <= popped + 1'b1;
    end
  end

  // Tracked value, a free input held for the whole trace
  logic [WIDTH-1:0] tracked_hold;

  always_ff @(posedge clk) tracked_hold <= tracked_data;

  always_comb begin
    if (started) assume (tracked_data == tracked_hold);
  end

  // Tracked entry and the entries ahead of it
  logic tracked_in;
  logic [ADDR_W:0] tracked_ahead;

  wire mark = push && !tracked_in && s_data == tracked_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked_in    <= 1'b0;
      tracked_ahead <= '0;
    end else if (mark) begin
      tracked_in    <= 1'b1;
      tracked_ahead <= stored - {{ADDR_W{1'b0}}, pop};
    end else if (tracked_in && pop) begin
      if (tracked_ahead == 0) tracked_in <= 1'b0;
      else tracked_ahead <= tracked_ahead - 1'b1;
    end
  end

  // Properties
  always_comb begin
    if (started && rst_n) begin
      assert (!push || int'(stored) < DEPTH);
      assert (!pop || stored != 0);
      assert (count == stored);
      assert (dut.write_pointer_reg == pushed[ADDR_W-1:0] && dut.read_pointer_reg == popped[ADDR_W-1:0]);
      assert (m_valid == (stored != 0));
      assert (!(tracked_in && tracked_ahead == 0) || (m_valid && m_data == tracked_data));
    end
  end

  // Reachability
  always_comb begin
    if (started && rst_n) begin
      cover (tracked_in && int'(tracked_ahead) == DEPTH - 1);
      cover (push && pop && int'(stored) == DEPTH - 1);
    end
  end

endmodule
