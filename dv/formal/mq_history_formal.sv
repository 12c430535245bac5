// Formal harness for the occupancy of mq_history
module mq_history_formal (
    clk,
    rst_n,
    round_start,
    round_end,
    row_valid,
    row_type,
    row_index,
    row_events,
    row_erasures,
    row_last,
    row_final,
    hrd_valid,
    hrd_type,
    hrd_layer,
    hrd_row,
    htg_valid,
    htg_type,
    htg_layer,
    htg_row,
    htg_slot,
    hcm_valid,
    hcm_type,
    hcm_layers,
    hist_flush
);

  parameter D_MAX = 3;
  `include "mq_defs.vh"

  localparam [MQ_D_W-1:0] DISTANCE = D_MAX;
  localparam REF_W = MQ_HLAYER_W + 2;
  localparam signed [REF_W-1:0] RING_LAYERS = 3 * D_MAX + 1;

  input logic clk;
  input logic rst_n;
  input logic round_start;
  input logic round_end;
  input logic row_valid;
  input logic row_type;
  input logic [MQ_ROW_W-1:0] row_index;
  input logic [MQ_SLOTS-1:0] row_events;
  input logic [MQ_SLOTS-1:0] row_erasures;
  input logic row_last;
  input logic row_final;
  input logic hrd_valid;
  input logic hrd_type;
  input logic [MQ_LAYER_W-1:0] hrd_layer;
  input logic [MQ_ROW_W-1:0] hrd_row;
  input logic htg_valid;
  input logic htg_type;
  input logic [MQ_LAYER_W-1:0] htg_layer;
  input logic [MQ_ROW_W-1:0] htg_row;
  input logic [MQ_SLOT_W-1:0] htg_slot;
  input logic hcm_valid;
  input logic hcm_type;
  input logic [MQ_LAYER_W-1:0] hcm_layers;
  input logic hist_flush;

  logic row_ready;
  logic hist_space;
  logic hrd_rvalid;
  logic [MQ_SLOTS-1:0] hrd_events;
  logic [MQ_SLOTS-1:0] hrd_erasures;
  logic htg_ready;
  logic [MQ_HLAYER_W-1:0] hist_layers_x;
  logic [MQ_HLAYER_W-1:0] hist_layers_z;
  logic hist_full;

  mq_history #(
      .D_MAX(D_MAX)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_distance (DISTANCE),
      .row_valid    (row_valid),
      .row_ready    (row_ready),
      .row_type     (row_type),
      .row_index    (row_index),
      .row_events   (row_events),
      .row_erasures (row_erasures),
      .row_last     (row_last),
      .row_final    (row_final),
      .hist_space   (hist_space),
      .hrd_valid    (hrd_valid),
      .hrd_type     (hrd_type),
      .hrd_layer    (hrd_layer),
      .hrd_row      (hrd_row),
      .hrd_rvalid   (hrd_rvalid),
      .hrd_events   (hrd_events),
      .hrd_erasures (hrd_erasures),
      .htg_valid    (htg_valid),
      .htg_ready    (htg_ready),
      .htg_type     (htg_type),
      .htg_layer    (htg_layer),
      .htg_row      (htg_row),
      .htg_slot     (htg_slot),
      .hcm_valid    (hcm_valid),
      .hcm_type     (hcm_type),
      .hcm_layers   (hcm_layers),
      .hist_flush   (hist_flush),
      .hist_layers_x(hist_layers_x),
      .hist_layers_z(hist_layers_z),
      .hist_full    (hist_full)
  );

  wire unused = ^{hrd_rvalid, hrd_events, hrd_erasures, htg_ready, hist_full};

  // Reset in the first cycle. The solver starts every trace from this
  // initial value, which is how the first cycle is found.
  /* verilator lint_off PROCASSINIT */
  logic started = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic settled;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // The ring length follows the distance one cycle after reset.
  always_ff @(posedge clk) settled <= rst_n;

  // Ingress rounds. A round starts only with space in both rings and adds at
  // most one layer per type.
  logic round_open;
  logic [1:0] layer_done;

  wire row_fire = row_valid && row_ready;
  wire layer_fire = row_fire && row_last;

  always_ff @(posedge clk) begin
    if (!rst_n || hist_flush) begin
      round_open <= 1'b0;
      layer_done <= 2'b00;
    end else if (round_start) begin
      round_open <= 1'b1;
      layer_done <= 2'b00;
    end else if (round_end) begin
      round_open <= 1'b0;
    end else if (layer_fire) begin
      layer_done[row_type] <= 1'b1;
    end
  end

  // Reference occupancy
  logic signed [REF_W-1:0] held[0:1];

  wire [REF_W-1:0] commit_wide = {{(REF_W - MQ_LAYER_W) {1'b0}}, hcm_layers};

  always_ff @(posedge clk) begin
    if (!rst_n || hist_flush) begin
      held[0] <= '0;
      held[1] <= '0;
    end else begin
      for (int index = 0; index < 2; index++) begin
        held[index] <= held[index] + ((layer_fire && row_type == index[0]) ? 1 : 0) -
            ((hcm_valid && hcm_type == index[0]) ? $signed(commit_wide) : 0);
      end
    end
  end

  // Writer and committer contract
  always_comb begin
    if (started && rst_n) begin
      assume (!round_start || (!round_open && hist_space && !hist_flush));
      assume (!round_end || (round_open && !round_start));
      assume (!row_valid || (round_open && !round_start && !round_end));
      assume (!(row_valid && row_last) || !layer_done[row_type]);
      assume (!hcm_valid || $signed(commit_wide) <= held[hcm_type]);
    end
  end

  // Properties
  always_comb begin
    if (started && rst_n) begin
      assert (held[0] >= 0 && held[0] <= RING_LAYERS);
      assert (held[1] >= 0 && held[1] <= RING_LAYERS);
      assert ($signed({2'b00, hist_layers_x}) == held[0]);
      assert ($signed({2'b00, hist_layers_z}) == held[1]);
      if (settled) assert (hist_space == (held[0] < RING_LAYERS && held[1] < RING_LAYERS));
    end
  end

  // Reachability
  always_comb begin
    if (started && rst_n) begin
      cover (held[0] == RING_LAYERS && hcm_valid && hcm_type == 1'b0 && layer_fire);
    end
  end

endmodule
