// Cluster tracker. We keep the number of growing clusters, loaded with one per
// defect and moved by the deltas of the union-find unit, and the smallest share
// the lanes offer in a pass, which becomes the next step. At the end of each
// pass the engine asks whether to stop, which happens when no cluster grows or
// the job has run past its watchdog limit.
module mq_cluster_tracker (
    clk,
    rst_n,
    cfg_watchdog,
    job_start,
    job_end,
    defect_load,
    cd_valid,
    cd_delta,
    share_valid,
    share_value,
    pass_start,
    pass_end,
    uf_idle,
    next_step,
    growing_count,
    verdict_valid,
    verdict_stop,
    verdict_error,
    watchdog_expired
);

  parameter D_MAX = 17;
  parameter LSX = 0;
  `include "mq_defs.vh"

  localparam COUNT_W = MQ_VADDR_W + 1;
  localparam LANES = 2;
  localparam [MQ_RADIUS_W-1:0] NO_SHARE = MQ_RADIUS_MAX;

  input wire clk;
  input wire rst_n;
  input wire [MQ_CYCLE_W-1:0] cfg_watchdog;
  input wire job_start;
  input wire job_end;
  input wire defect_load;
  input wire cd_valid;
  input wire [1:0] cd_delta;
  input wire [LANES-1:0] share_valid;
  input wire [LANES*MQ_RADIUS_W-1:0] share_value;
  input wire pass_start;
  input wire pass_end;
  input wire uf_idle;
  output reg [MQ_RADIUS_W-1:0] next_step;
  output reg [COUNT_W-1:0] growing_count;
  output reg verdict_valid;
  output reg verdict_stop;
  output reg verdict_error;
  output reg watchdog_expired;

  // Growing-cluster count
  wire [COUNT_W-1:0] delta_extended = {{(COUNT_W - 2) {cd_delta[1]}}, cd_delta};

  always @(posedge clk) begin
    if (!rst_n) begin
      growing_count <= {COUNT_W{1'b0}};
    end else if (job_start) begin
      growing_count <= {COUNT_W{1'b0}};
    end else begin
      growing_count <= growing_count + (defect_load ? {{(COUNT_W - 1) {1'b0}}, 1'b1} : {COUNT_W{1'b0}}) +
                       (cd_valid ? delta_extended : {COUNT_W{1'b0}});
    end
  end

  // Smallest share of the pass
  reg [MQ_RADIUS_W-1:0] lane_minimum;
  reg [MQ_RADIUS_W-1:0] lane_share;
  integer lane;

  always @(*) begin
    lane_minimum = NO_SHARE;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lane_share = share_value[lane*MQ_RADIUS_W+:MQ_RADIUS_W];
      if (share_valid[lane] && (lane_share < lane_minimum)) lane_minimum = lane_share;
    end
  end

  reg [MQ_RADIUS_W-1:0] minimum_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      minimum_reg <= NO_SHARE;
    end else if (pass_start) begin
      minimum_reg <= NO_SHARE;
    end else if (lane_minimum < minimum_reg) begin
      minimum_reg <= lane_minimum;
    end
  end

  // The step is 0 only when nothing was offered, which cannot happen while a
  // cluster grows. A step of 1 keeps the pass rule safe all the same.
  always @(*) begin
    next_step = (minimum_reg == {MQ_RADIUS_W{1'b0}}) ? {{(MQ_RADIUS_W - 1) {1'b0}}, 1'b1} : minimum_reg;
  end

  // Watchdog, counting every cycle of the job
  reg [MQ_CYCLE_W-1:0] cycles_reg;
  reg running_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycles_reg <= {MQ_CYCLE_W{1'b0}};
      running_reg <= 1'b0;
      watchdog_expired <= 1'b0;
    end else if (job_start) begin
      cycles_reg <= {MQ_CYCLE_W{1'b0}};
      running_reg <= 1'b1;
      watchdog_expired <= 1'b0;
    end else if (job_end) begin
      running_reg <= 1'b0;
    end else if (running_reg && !watchdog_expired) begin
      cycles_reg <= cycles_reg + 1'b1;
      if (cycles_reg + 1'b1 >= cfg_watchdog) watchdog_expired <= 1'b1;
    end
  end

  // Pass verdict, given as soon as the union-find unit is idle after the
  // settle part, which is often in the cycle the pass ends
  reg pending_reg;

  always @(*) begin
    verdict_valid = (pass_end || pending_reg) && uf_idle && !cd_valid;
    verdict_stop  = (growing_count == {COUNT_W{1'b0}}) || watchdog_expired;
    verdict_error = watchdog_expired && (growing_count != {COUNT_W{1'b0}});
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= 1'b0;
    end else begin
      pending_reg <= (pass_end || pending_reg) && !verdict_valid;
    end
  end

endmodule
