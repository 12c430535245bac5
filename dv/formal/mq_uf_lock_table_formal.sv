// Formal harness for mq_uf_lock_table
module mq_uf_lock_table_formal (
    clk,
    rst_n,
    lock_request,
    lock_first,
    lock_second,
    lock_pair,
    lock_release
);

  parameter D_MAX = 3;
  parameter LSX = 0;
  `include "mq_defs.vh"

  localparam VA = MQ_VADDR_W;

  input logic clk;
  input logic rst_n;
  input logic [1:0] lock_request;
  input logic [2*VA-1:0] lock_first;
  input logic [2*VA-1:0] lock_second;
  input logic [1:0] lock_pair;
  input logic [1:0] lock_release;

  logic [1:0] lock_grant;
  logic [3:0] held_valid;
  logic [4*VA-1:0] held_addr;

  mq_uf_lock_table #(
      .D_MAX(D_MAX)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .lock_request(lock_request),
      .lock_first  (lock_first),
      .lock_second (lock_second),
      .lock_pair   (lock_pair),
      .lock_grant  (lock_grant),
      .lock_release(lock_release),
      .held_valid  (held_valid),
      .held_addr   (held_addr)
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

  // Lane contract
  wire [1:0] holding = {|held_valid[3:2], |held_valid[1:0]};

  always_comb begin
    if (started && rst_n) begin
      assume (!lock_request[0] || !holding[0] || lock_release[0]);
      assume (!lock_request[1] || !holding[1] || lock_release[1]);
      assume (!lock_release[0] || holding[0]);
      assume (!lock_release[1] || holding[1]);
    end
  end

  // Roots
  wire [VA-1:0] first_0 = lock_first[0+:VA];
  wire [VA-1:0] first_1 = lock_first[VA+:VA];
  wire [VA-1:0] second_0 = lock_second[0+:VA];
  wire [VA-1:0] second_1 = lock_second[VA+:VA];
  wire [VA-1:0] held_0 = held_addr[0+:VA];
  wire [VA-1:0] held_1 = held_addr[VA+:VA];
  wire [VA-1:0] held_2 = held_addr[2*VA+:VA];
  wire [VA-1:0] held_3 = held_addr[3*VA+:VA];

  function automatic logic held_by_0(input logic [VA-1:0] root);
    held_by_0 = (held_valid[0] && held_0 == root) || (held_valid[1] && held_1 == root);
  endfunction

  function automatic logic held_by_1(input logic [VA-1:0] root);
    held_by_1 = (held_valid[2] && held_2 == root) || (held_valid[3] && held_3 == root);
  endfunction

  wire free_0 = !held_by_1(first_0) && !(lock_pair[0] && held_by_1(second_0));
  wire free_1 = !held_by_0(first_1) && !(lock_pair[1] && held_by_0(second_1));
  wire overlap = (first_0 == first_1) || (lock_pair[1] && first_0 == second_1) ||
      (lock_pair[0] && second_0 == first_1) || (lock_pair[0] && lock_pair[1] && second_0 == second_1);

  // Last cycle's grants and releases
  logic [1:0] granted;
  logic [1:0] released;
  logic [2*VA-1:0] granted_first;
  logic [2*VA-1:0] granted_second;
  logic [1:0] granted_pair;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      granted  <= 2'b00;
      released <= 2'b00;
    end else begin
      granted  <= lock_grant;
      released <= lock_release;
    end
    granted_first  <= lock_first;
    granted_second <= lock_second;
    granted_pair   <= lock_pair;
  end

  // Properties
  always_comb begin
    if (started && rst_n) begin
      assert (!(held_valid[0] && held_by_1(held_0)) && !(held_valid[1] && held_by_1(held_1)));

      assert (!lock_grant[0] || (lock_request[0] && free_0));
      assert (!lock_grant[1] || (lock_request[1] && free_1));
      assert (!(lock_grant[0] && lock_grant[1] && overlap));
      assert (!(lock_request[0] && free_0) || lock_grant[0] || (lock_grant[1] && overlap));
      assert (!(lock_request[1] && free_1) || lock_grant[1] || (lock_grant[0] && overlap));

      assert (!(released[0] && !granted[0]) || held_valid[1:0] == 2'b00);
      assert (!(released[1] && !granted[1]) || held_valid[3:2] == 2'b00);
      assert (!granted[0] || (held_valid[1:0] == {granted_pair[0], 1'b1} && held_0 == granted_first[0+:VA] &&
                              (!granted_pair[0] || held_1 == granted_second[0+:VA])));
      assert (!granted[1] || (held_valid[3:2] == {granted_pair[1], 1'b1} && held_2 == granted_first[VA+:VA] &&
                              (!granted_pair[1] || held_3 == granted_second[VA+:VA])));
    end
  end

  // Reachability
  always_comb begin
    if (started && rst_n) begin
      cover (held_valid == 4'b1111);
      cover (lock_request == 2'b11 && free_0 && free_1 && overlap && lock_grant[1]);
      cover (lock_request[0] && !free_0 && lock_release[1]);
      cover (lock_release[0] && lock_grant[0] && held_valid[1:0] == 2'b11);
    end
  end

endmodule
