// Grow phase figures per job for the testbench's performance report
module mq_growth_monitor (
    clk,
    rst_n,
    grow_start,
    grow_done,
    engine_state,
    pass_begin,
    visit_read,
    frontier_size
);

  // engine states of mq_growth
  localparam [4:0] STATE_STATUS = 5'd3;
  localparam [4:0] STATE_SETTLE = 5'd7;
  localparam int PARTS = 5;

  input logic clk;
  input logic rst_n;
  input logic grow_start;
  input logic grow_done;
  input logic [4:0] engine_state;
  input logic pass_begin;
  input logic visit_read;
  input logic [9:0] frontier_size;

  import "DPI-C" function void mq_growth_job(
    input int cycles,
    input int passes,
    input int status_parts,
    input int grow_visits,
    input int frontier_peak,
    input int status_cycles,
    input int grow_cycles,
    input int drain_cycles,
    input int rewake_cycles,
    input int settle_cycles,
    input int other_cycles
  );

  logic active;
  logic [4:0] state_last;
  int cycles;
  int passes;
  int status_parts;
  int grow_visits;
  int frontier_peak;
  int part_cycles[PARTS];
  int other_cycles;
  int part;

  always_comb part = int'(engine_state) - int'(STATE_STATUS);

  // Counts of one grow phase. The first pass begins in the cycle of grow_start.
  always_ff @(posedge clk) begin
    state_last <= engine_state;
    if (!rst_n || grow_start) begin
      active <= rst_n;
      cycles <= 0;
      passes <= (rst_n && pass_begin) ? 1 : 0;
      status_parts <= 0;
      grow_visits <= 0;
      frontier_peak <= 0;
      for (int index = 0; index < PARTS; index++) part_cycles[index] <= 0;
      other_cycles <= 0;
    end else if (active) begin
      cycles <= cycles + 1;
      if (pass_begin) passes <= passes + 1;
      if (engine_state == STATE_STATUS && state_last != STATE_STATUS)
        status_parts <= status_parts + 1;
      if (part == 1 && visit_read) grow_visits <= grow_visits + 1;
      if (int'(frontier_size) > frontier_peak) frontier_peak <= int'(frontier_size);
      if (engine_state >= STATE_STATUS && engine_state <= STATE_SETTLE)
        part_cycles[part] <= part_cycles[part] + 1;
      else other_cycles <= other_cycles + 1;
      if (grow_done) begin
        active <= 1'b0;
        mq_growth_job(cycles + 1, passes, status_parts, grow_visits, frontier_peak, part_cycles[0],
                      part_cycles[1], part_cycles[2], part_cycles[3], part_cycles[4], other_cycles);
      end
    end
  end

endmodule
