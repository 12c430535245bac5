// Bound checker for mq_weight_table
module mq_weight_table_checker #(
    parameter int D_MAX = 17,
    parameter int LSX = 0
) (
    clk,
    rst_n,
    cfg_two_patches,
    cfg_merge_xx,
    wrd_valid,
    wrd_type,
    wrd_row,
    wrd_class,
    wrd_class_up,
    wrd_rvalid,
    wrd_weights,
    wt_req_valid,
    wt_req_ready,
    wt_req_write,
    wt_req_addr,
    wt_req_data,
    wt_rsp_valid,
    wt_rsp_data,
    wt_init_busy,
    access_read,
    access_bank,
    access_word
);

  `include "mq_defs.vh"

  localparam int WT_ADDR_W = 15;
  // one sweep cycle per word of the deepest bank
  localparam int INIT_CYCLES = ((MQ_PATCH_ROWS + 1) / 2) * ((MQ_SLOTS + 1) / 2);
  localparam int ADDR_W = $clog2(INIT_CYCLES);
  localparam int EVEN_DEPTH = INIT_CYCLES;
  localparam int ODD_DEPTH = ((MQ_PATCH_ROWS + 1) / 2) * (MQ_SLOTS / 2);

  input logic clk;
  input logic rst_n;
  input logic cfg_two_patches;
  input logic cfg_merge_xx;
  input logic wrd_valid;
  input logic wrd_type;
  input logic [MQ_ROW_W-1:0] wrd_row;
  input logic [1:0] wrd_class;
  input logic [1:0] wrd_class_up;
  input logic wrd_rvalid;
  input logic [MQ_DIRS*MQ_WEIGHT_W-1:0] wrd_weights;
  input logic wt_req_valid;
  input logic wt_req_ready;
  input logic wt_req_write;
  input logic [WT_ADDR_W-1:0] wt_req_addr;
  input logic [MQ_WEIGHT_W-1:0] wt_req_data;
  input logic wt_rsp_valid;
  input logic [MQ_WEIGHT_W-1:0] wt_rsp_data;
  input logic wt_init_busy;
  input logic access_read;
  input logic [3:0] access_bank;
  input logic [ADDR_W-1:0] access_word;

  logic [1:0] since_reset;
  logic outstanding;
  int init_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_reset <= '0;
      outstanding <= 1'b0;
      init_cycles <= 0;
    end else begin
      if (since_reset != 2'd3) since_reset <= since_reset + 1'b1;
      if (wt_req_valid && wt_req_ready) outstanding <= 1'b1;
      else if (wt_rsp_valid) outstanding <= 1'b0;
      if (wt_init_busy) init_cycles <= init_cycles + 1;
    end
  end

  // Initialization sweep
  a_busy_out_of_reset :
  assert property (@(posedge clk) $past(!rst_n) && rst_n |-> wt_init_busy);

  a_sweep_ends :
  assert property (@(posedge clk) disable iff (!rst_n) init_cycles <= INIT_CYCLES);

  a_sweep_length :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(wt_init_busy) |-> init_cycles == INIT_CYCLES);

  a_sweep_once :
  assert property (@(posedge clk) disable iff (!rst_n) !wt_init_busy |=> !wt_init_busy);

  a_no_request_taken_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) wt_init_busy |-> !wt_req_ready);

  a_no_lane_read_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) wt_init_busy |-> !wrd_valid);

  // Lane reads
  a_lane_request_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      wrd_valid |-> int'(wrd_row) < MQ_ROWS && wrd_class != 2'd3 && wrd_class_up != 2'd3);

  // Only O rows of two-patch mode reach the folded half of the grid, and M is
  // X for an XX merge.
  a_lane_fold_only_for_other :
  assert property (@(posedge clk) disable iff (!rst_n)
      wrd_valid && int'(wrd_row) >= MQ_PATCH_ROWS |-> LSX != 0 && cfg_two_patches && wrd_type == cfg_merge_xx);

  a_lane_latency :
  assert property (@(posedge clk) disable iff (!rst_n || since_reset < 2'd2) wrd_rvalid == $past(wrd_valid, 2));

  a_lane_weights_known :
  assert property (@(posedge clk) disable iff (!rst_n) wrd_rvalid |-> !$isunknown(wrd_weights));

  // Register access, one at a time
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n || wt_init_busy)
      wt_req_valid && !wt_req_ready |=> wt_req_valid && $stable({wt_req_write, wt_req_addr, wt_req_data}));

  a_no_second_request :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding && !wt_rsp_valid |-> !wt_req_ready);

  a_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) wt_rsp_valid |-> outstanding);

  // An APB read borrows the lane's own-word select in the next cycle.
  a_access_read_in_gap :
  assert property (@(posedge clk) disable iff (!rst_n) !(access_read && wrd_valid));

  // The banks take only their low address bits, so a word past the bank
  // depth would alias an entry instead of reaching the RAM range check.
  a_access_in_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_read |-> access_bank < 4'd12 && int'(access_word) < (access_bank[0] ? ODD_DEPTH : EVEN_DEPTH));

  a_response_known :
  assert property (@(posedge clk) disable iff (!rst_n) wt_rsp_valid |-> !$isunknown(wt_rsp_data));

  // The response word is registered, so it changes only with a response.
  a_response_held :
  assert property (@(posedge clk) disable iff (!rst_n || since_reset == 2'd0) $changed(wt_rsp_data) |-> wt_rsp_valid);

endmodule
