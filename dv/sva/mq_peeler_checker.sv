// Bound checker for mq_peeler
module mq_peeler_checker #(
    parameter int D_MAX = 17,
    parameter int SL_DEPTH = 512
) (
    clk,
    rst_n,
    cfg_distance,
    job_layers,
    job_top_open,
    job_bottom_open,
    peel_start,
    peel_done,
    peel_fallback,
    nb_valid,
    nb_addr,
    nb_rvalid,
    wrd_valid,
    wrd_row,
    wrd_slot,
    wrd_class,
    wrd_class_up,
    wrd_rvalid,
    ra_valid,
    ra_write,
    ra_addr,
    ra_wdata,
    ra_rvalid,
    sl_valid,
    sl_write,
    sl_index,
    sl_rvalid,
    ce_valid,
    ce_ready,
    ce_layer,
    ce_row,
    ce_slot,
    ce_dir
);

  `include "mq_defs.vh"

  localparam int SL_INDEX_W = $clog2(SL_DEPTH);

  input logic clk;
  input logic rst_n;
  input logic [MQ_D_W-1:0] cfg_distance;
  input logic [MQ_LAYER_W-1:0] job_layers;
  input logic job_top_open;
  input logic job_bottom_open;
  input logic peel_start;
  input logic peel_done;
  input logic peel_fallback;
  input logic nb_valid;
  input logic [MQ_VADDR_W-1:0] nb_addr;
  input logic nb_rvalid;
  input logic wrd_valid;
  input logic [MQ_ROW_W-1:0] wrd_row;
  input logic [MQ_SLOT_W-1:0] wrd_slot;
  input logic [1:0] wrd_class;
  input logic [1:0] wrd_class_up;
  input logic wrd_rvalid;
  input logic ra_valid;
  input logic ra_write;
  input logic [MQ_VADDR_W-1:0] ra_addr;
  input logic [MQ_UF_W-1:0] ra_wdata;
  input logic ra_rvalid;
  input logic sl_valid;
  input logic sl_write;
  input logic [SL_INDEX_W-1:0] sl_index;
  input logic sl_rvalid;
  input logic ce_valid;
  input logic ce_ready;
  input logic [MQ_LAYER_W-1:0] ce_layer;
  input logic [MQ_ROW_W-1:0] ce_row;
  input logic [MQ_SLOT_W-1:0] ce_slot;
  input logic [MQ_DIR_W-1:0] ce_dir;

  // Peel phase
  logic active;
  logic [2:0] since_reset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      since_reset <= '0;
    end else begin
      if (peel_start) active <= 1'b1;
      if (peel_done) active <= 1'b0;
      if (since_reset != 3'd7) since_reset <= since_reset + 1'b1;
    end
  end

  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) peel_start |-> !active);

  a_done_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n) peel_done |-> active);

  a_ports_quiet_outside_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      !active |-> !(nb_valid || wrd_valid || ra_valid || sl_valid || ce_valid));

  a_done_with_nothing_pending :
  assert property (@(posedge clk) disable iff (!rst_n) peel_done |-> !ce_valid);

  a_fallback_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) peel_fallback |-> peel_done);

  // Addresses
  a_nb_addr_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) nb_valid |-> int'(nb_addr) < MQ_VERTS);

  a_ra_addr_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) ra_valid |-> int'(ra_addr) < MQ_VERTS);

  a_sl_index_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) sl_valid |-> int'(sl_index) < SL_DEPTH);

  // Vertex words written by the peeler never look like union-find words.
  a_ra_marked :
  assert property (@(posedge clk) disable iff (!rst_n) ra_valid && ra_write |-> ra_wdata[15:14] == 2'b11);

  a_wrd_request_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      wrd_valid |-> int'(wrd_row) <= int'(cfg_distance) && int'(wrd_slot) <= (int'(cfg_distance) - 3) / 2 &&
      wrd_class != 2'd3 && wrd_class_up != 2'd3);

  // Every read is answered after its fixed latency. The answer valids are
  // shared with the growth engine, so only this direction is checked.
  a_nb_answered :
  assert property (@(posedge clk) disable iff (!rst_n || since_reset < 3'd4) $past(nb_valid, 3) |-> nb_rvalid);

  a_wrd_answered :
  assert property (@(posedge clk) disable iff (!rst_n || since_reset < 3'd3) $past(wrd_valid, 2) |-> wrd_rvalid);

  a_ra_answered :
  assert property (@(posedge clk) disable iff (!rst_n || since_reset < 3'd3)
      $past(ra_valid && !ra_write, 2) |-> ra_rvalid);

  a_sl_answered :
  assert property (@(posedge clk) disable iff (!rst_n || since_reset < 3'd3)
      $past(sl_valid && !sl_write, 2) |-> sl_rvalid);

  // Correction edges
  logic [MQ_NBR_W-1:0] ce_edge;

  always_comb ce_edge = mq_neighbour(cfg_distance, job_layers, job_top_open, job_bottom_open, ce_layer, ce_row, ce_slot, ce_dir);

  a_ce_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ce_valid && !ce_ready |=> ce_valid && $stable({ce_layer, ce_row, ce_slot, ce_dir}));

  a_ce_edge_exists :
  assert property (@(posedge clk) disable iff (!rst_n) ce_valid |-> ce_edge[MQ_NBR_W-1]);

  a_ce_detector_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      ce_valid |-> ce_layer < job_layers && int'(ce_row) <= int'(cfg_distance) &&
      int'(ce_slot) <= (int'(cfg_distance) - 3) / 2);

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({peel_done, nb_valid, wrd_valid, ra_valid, sl_valid, ce_valid}));

endmodule
