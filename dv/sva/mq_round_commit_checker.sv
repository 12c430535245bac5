// Every round of each type committed and framed once, in order
module mq_round_commit_checker (
    clk,
    rst_n,
    cfg_rounds,
    cfg_basis,
    soft_reset_req,
    ing_first,
    ing_round_done,
    ing_final_done,
    ing_abort,
    hcm_valid,
    hcm_type,
    hcm_layers,
    rq_valid,
    rq_ready,
    rq_kind,
    rq_type,
    rq_round,
    rq_count,
    st_busy
);

  parameter D_MAX = 17;
  parameter LSX = 0;
  `include "mq_defs.vh"

  localparam LINE_W = MQ_ROUND_W + 1;

  input logic clk;
  input logic rst_n;
  input logic [MQ_ROUND_W-1:0] cfg_rounds;
  input logic cfg_basis;
  input logic soft_reset_req;
  input logic ing_first;
  input logic ing_round_done;
  input logic ing_final_done;
  input logic ing_abort;
  input logic hcm_valid;
  input logic hcm_type;
  input logic [MQ_LAYER_W-1:0] hcm_layers;
  input logic rq_valid;
  input logic rq_ready;
  input logic [3:0] rq_kind;
  input logic rq_type;
  input logic [MQ_ROUND_W-1:0] rq_round;
  input logic [MQ_LAYER_W-1:0] rq_count;
  input logic st_busy;

  // Rounds in, committed and framed per type in this experiment
  logic [LINE_W-1:0] received;
  logic final_received;
  logic [LINE_W-1:0] committed_x;
  logic [LINE_W-1:0] committed_z;
  logic [LINE_W-1:0] framed_x;
  logic [LINE_W-1:0] framed_z;
  logic stopped;
  logic busy_last;
  logic [MQ_ROUND_W-1:0] rounds;
  logic basis;

  wire frame_taken = rq_valid && rq_ready && rq_kind == MQ_REC_FRAME;
  wire logical_taken = rq_valid && rq_ready && rq_kind == MQ_REC_LOGICAL;
  wire [LINE_W-1:0] hcm_wide = LINE_W'(hcm_layers);
  wire [LINE_W-1:0] count_wide = LINE_W'(rq_count);
  wire [LINE_W-1:0] rounds_line = LINE_W'(rounds);
  wire [LINE_W-1:0] held_back = (final_received && hcm_type == basis) ? received + 1'b1 : received;
  wire ended = busy_last && !st_busy && !stopped;
  wire [LINE_W-1:0] committed_hcm = hcm_type ? committed_z : committed_x;
  wire [LINE_W-1:0] framed_rq = rq_type ? framed_z : framed_x;
  wire [LINE_W-1:0] committed_basis = basis ? committed_z : committed_x;
  wire [LINE_W-1:0] committed_other = basis ? committed_x : committed_z;

  // A record request may be taken in the cycle of its commit pulse.
  wire [LINE_W-1:0] through_x = committed_x + ((hcm_valid && hcm_type == MQ_TYPE_X) ? hcm_wide : '0);
  wire [LINE_W-1:0] through_z = committed_z + ((hcm_valid && hcm_type == MQ_TYPE_Z) ? hcm_wide : '0);
  wire [LINE_W-1:0] through_rq = rq_type ? through_z : through_x;
  wire [LINE_W-1:0] through_basis = basis ? through_z : through_x;

  always_ff @(posedge clk) begin
    if (!rst_n || ing_first) begin
      received       <= '0;
      final_received <= 1'b0;
      committed_x    <= '0;
      committed_z    <= '0;
      framed_x       <= '0;
      framed_z       <= '0;
      stopped        <= 1'b0;
    end else begin
      if (ing_round_done) received <= received + 1'b1;
      if (ing_final_done) final_received <= 1'b1;
      if (hcm_valid && hcm_type == MQ_TYPE_X) committed_x <= committed_x + hcm_wide;
      if (hcm_valid && hcm_type == MQ_TYPE_Z) committed_z <= committed_z + hcm_wide;
      if (frame_taken && rq_type == MQ_TYPE_X) framed_x <= framed_x + count_wide;
      if (frame_taken && rq_type == MQ_TYPE_Z) framed_z <= framed_z + count_wide;
      if (ing_abort || soft_reset_req) stopped <= 1'b1;
    end
  end

  // The configuration may be written again once the experiment ends.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_last <= 1'b0;
      rounds    <= '0;
      basis     <= MQ_TYPE_X;
    end else begin
      busy_last <= st_busy;
      if (ing_first) begin
        rounds <= cfg_rounds;
        basis  <= cfg_basis;
      end
    end
  end

  // A commit takes only rounds that are in, and never the same round twice.
  a_commit_received :
  assert property (@(posedge clk) disable iff (!rst_n)
    !hcm_valid || (hcm_layers != '0 && committed_hcm + hcm_wide <= held_back));

  // A FRAME run starts where the last one of its type ended and stops at the
  // commit line.
  a_frame_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    !frame_taken || (LINE_W'(rq_round) == framed_rq && framed_rq + count_wide == through_rq));

  a_logical_after_basis :
  assert property (@(posedge clk) disable iff (!rst_n)
    !logical_taken || (rq_type == basis && through_basis == rounds_line + 1'b1));

  // An experiment that ends without abort or soft reset has committed and
  // framed R + 1 layers of the basis type and R of the other.
  a_experiment_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
    !ended || (committed_basis == rounds_line + 1'b1 && committed_other == rounds_line &&
               framed_x == committed_x && framed_z == committed_z));

endmodule
