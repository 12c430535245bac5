// Bound checker for mq_history
module mq_history_checker #(
    parameter int LAYER_W  = 6,
    parameter int HLAYER_W = 6
) (
    input logic                clk,
    input logic                rst_n,
    input logic [HLAYER_W-1:0] ring_layers,
    input logic                row_valid,
    input logic                row_ready,
    input logic                row_type,
    input logic                hrd_valid,
    input logic                hrd_type,
    input logic [ LAYER_W-1:0] hrd_layer,
    input logic                hrd_rvalid,
    input logic                htg_valid,
    input logic                htg_ready,
    input logic                htg_type,
    input logic [ LAYER_W-1:0] htg_layer,
    input logic [        31:0] htg_fields,
    input logic                toggle_busy,
    input logic                hcm_valid,
    input logic                hcm_type,
    input logic [ LAYER_W-1:0] hcm_layers,
    input logic                hist_flush,
    input logic [HLAYER_W-1:0] hist_layers_x,
    input logic [HLAYER_W-1:0] hist_layers_z,
    input logic                hist_space
);

  logic [HLAYER_W-1:0] held[2];

  assign held[0] = hist_layers_x;
  assign held[1] = hist_layers_z;

  // Occupancy
  a_x_within_ring :
  assert property (@(posedge clk) disable iff (!rst_n) hist_layers_x <= ring_layers);

  a_z_within_ring :
  assert property (@(posedge clk) disable iff (!rst_n) hist_layers_z <= ring_layers);

  a_commit_held_layers :
  assert property (@(posedge clk) disable iff (!rst_n || hist_flush)
    hcm_valid |-> int'(hcm_layers) <= int'(held[hcm_type]));

  a_row_has_space :
  assert property (@(posedge clk) disable iff (!rst_n || hist_flush)
    row_valid && row_ready |-> held[row_type] < ring_layers);

  a_space_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
    hist_space == (hist_layers_x < ring_layers && hist_layers_z < ring_layers));

  // Reads and toggles
  a_read_toggle_apart :
  assert property (@(posedge clk) disable iff (!rst_n) hrd_valid |-> !htg_valid && !toggle_busy);

  a_read_held_layer :
  assert property (@(posedge clk) disable iff (!rst_n || hist_flush)
    hrd_valid |-> int'(hrd_layer) < int'(held[hrd_type]));

  a_toggle_held_layer :
  assert property (@(posedge clk) disable iff (!rst_n || hist_flush)
    htg_valid && htg_ready |-> int'(htg_layer) < int'(held[htg_type]));

  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n) hrd_valid |-> ##2 hrd_rvalid);

  a_read_answer :
  assert property (@(posedge clk) disable iff (!rst_n) hrd_rvalid |-> $past(hrd_valid, 2));

  a_toggle_held :
  assert property (@(posedge clk) disable iff (!rst_n) htg_valid && !htg_ready |=> htg_valid);

  a_toggle_stable :
  assert property (@(posedge clk) disable iff (!rst_n) htg_valid && !htg_ready |=> $stable(htg_fields));

endmodule

bind mq_history mq_history_checker #(
    .LAYER_W (MQ_LAYER_W),
    .HLAYER_W(MQ_HLAYER_W)
) history_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .ring_layers  (ring_layers_reg),
    .row_valid    (row_valid),
    .row_ready    (row_ready),
    .row_type     (row_type),
    .hrd_valid    (hrd_valid),
    .hrd_type     (hrd_type),
    .hrd_layer    (hrd_layer),
    .hrd_rvalid   (hrd_rvalid),
    .htg_valid    (htg_valid),
    .htg_ready    (htg_ready),
    .htg_type     (htg_type),
    .htg_layer    (htg_layer),
    .htg_fields   (32'({htg_type, htg_layer, htg_row, htg_slot})),
    .toggle_busy  (toggle_read_reg || toggle_write_reg),
    .hcm_valid    (hcm_valid),
    .hcm_type     (hcm_type),
    .hcm_layers   (hcm_layers),
    .hist_flush   (hist_flush),
    .hist_layers_x(hist_layers_x),
    .hist_layers_z(hist_layers_z),
    .hist_space   (hist_space)
);
