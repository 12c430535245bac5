// Bound checker for mq_history
module mq_history_checker #(
    parameter int D_W      = 6,
    parameter int ROW_W    = 5,
    parameter int LAYER_W  = 6,
    parameter int HLAYER_W = 6,
    parameter int VPL      = 24
) (
    input logic                clk,
    input logic                rst_n,
    input logic [     D_W-1:0] distance,
    input logic                two_patches,
    input logic                measured_type,
    input logic [HLAYER_W-1:0] ring_layers,
    input logic                ring_restart,
    input logic                row_valid,
    input logic                row_ready,
    input logic                row_type,
    input logic [   ROW_W-1:0] row_index,
    input logic                row_last,
    input logic                hrd_valid,
    input logic                hrd_type,
    input logic [ LAYER_W-1:0] hrd_layer,
    input logic                hrd_rvalid,
    input logic [     VPL-1:0] hrd_events,
    input logic [     VPL-1:0] hrd_erasures,
    input logic                read_enable,
    input logic                htg_valid,
    input logic                htg_ready,
    input logic                htg_type,
    input logic [ LAYER_W-1:0] htg_layer,
    input logic [        31:0] htg_fields,
    input logic                toggle_busy,
    input logic                toggle_write,
    input logic [   2*VPL-1:0] write_mask,
    input logic [   2*VPL-1:0] write_data,
    input logic [   2*VPL-1:0] read_word,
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

  // The ring length is 0 only in the cycle after reset.
  a_ring_length :
  assert property (@(posedge clk) disable iff (!rst_n) distance == 0 || int'(ring_layers) == 3 * int'(distance) + 1);

  // Complete layers in minus committed layers, with no wrap either way
  logic signed [HLAYER_W+1:0] occupancy   [2];
  logic        [HLAYER_W+1:0] commit_wide;

  assign commit_wide = (HLAYER_W + 2)'(hcm_layers);

  always_ff @(posedge clk) begin
    if (!rst_n || ring_restart) begin
      occupancy[0] <= '0;
      occupancy[1] <= '0;
    end else begin
      for (int index = 0; index < 2; index++) begin
        occupancy[index] <= occupancy[index]
            + ((row_valid && row_ready && row_last && row_type == index[0]) ? 1 : 0)
            - ((hcm_valid && hcm_type == index[0]) ? $signed(commit_wide) : 0);
      end
    end
  end

  a_x_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy[0] >= 0 && $signed(
      {2'b00, hist_layers_x}
  ) == occupancy[0]);

  a_z_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy[1] >= 0 && $signed(
      {2'b00, hist_layers_z}
  ) == occupancy[1]);

  a_space_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
    hist_space == (hist_layers_x < ring_layers && hist_layers_z < ring_layers));

  // Rows of a layer, in order and one type at a time
  logic             layer_open;
  logic             layer_type;
  logic [ROW_W-1:0] layer_next_row;

  always_ff @(posedge clk) begin
    if (!rst_n || hist_flush) begin
      layer_open <= 1'b0;
    end else if (row_valid && row_ready) begin
      layer_open <= !row_last;
      layer_type <= row_type;
      layer_next_row <= row_index + 1'b1;
    end
  end

  a_row_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || hist_flush)
    row_valid && layer_open |-> row_type == layer_type && row_index == layer_next_row);

  a_row_first :
  assert property (@(posedge clk) disable iff (!rst_n || hist_flush) row_valid && !layer_open |-> row_index == '0);

  // O rows of two patches run to 2d + 1
  int last_row;

  assign last_row = (two_patches && row_type != measured_type) ? 2 * int'(distance) + 1 : int'(distance);

  a_row_last :
  assert property (@(posedge clk) disable iff (!rst_n || hist_flush)
    row_valid |-> row_last == (int'(row_index) == last_row));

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

  // The load keeps its next word in the RAM output, so the read data must not
  // move until the RAM is read again.
  a_read_data_held :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(read_enable) |-> $stable({hrd_events, hrd_erasures}));

  a_toggle_one_bit :
  assert property (@(posedge clk) disable iff (!rst_n) toggle_write |-> $onehot((write_data ^ read_word) & write_mask));

  a_toggle_stable :
  assert property (@(posedge clk) disable iff (!rst_n) htg_valid && !htg_ready |=> $stable(htg_fields));

endmodule

bind mq_history mq_history_checker #(
    .D_W     (MQ_D_W),
    .ROW_W   (MQ_ROW_W),
    .LAYER_W (MQ_LAYER_W),
    .HLAYER_W(MQ_HLAYER_W),
    .VPL     (MQ_VPL)
) history_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .distance     (distance_reg),
    .two_patches  ((LSX != 0) && cfg_two_patches),
    .measured_type(!cfg_merge_xx),
    .ring_layers  (ring_layers_reg),
    .ring_restart (ring_restart),
    .row_valid    (row_valid),
    .row_ready    (row_ready),
    .row_type     (row_type),
    .row_index    (row_index),
    .row_last     (row_last),
    .hrd_valid    (hrd_valid),
    .hrd_type     (hrd_type),
    .hrd_layer    (hrd_layer),
    .hrd_rvalid   (hrd_rvalid),
    .hrd_events   (hrd_events),
    .hrd_erasures (hrd_erasures),
    .read_enable  (read_enable),
    .htg_valid    (htg_valid),
    .htg_ready    (htg_ready),
    .htg_type     (htg_type),
    .htg_layer    (htg_layer),
    .htg_fields   (32'({htg_type, htg_layer, htg_row, htg_slot})),
    .toggle_busy  (toggle_read_reg || toggle_write_reg),
    .toggle_write (toggle_write_reg),
    .write_mask   (write_mask),
    .write_data   (write_data),
    .read_word    (read_word),
    .hcm_valid    (hcm_valid),
    .hcm_type     (hcm_type),
    .hcm_layers   (hcm_layers),
    .hist_flush   (hist_flush),
    .hist_layers_x(hist_layers_x),
    .hist_layers_z(hist_layers_z),
    .hist_space   (hist_space)
);
