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
  parameter LSX = 0;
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
  logic [MQ_VPL-1:0] hrd_events;
  logic [MQ_VPL-1:0] hrd_erasures;
  logic htg_ready;
  logic [MQ_HLAYER_W-1:0] hist_layers_x;
  logic [MQ_HLAYER_W-1:0] hist_layers_z;
  logic hist_full;

  mq_history #(
      .D_MAX(D_MAX)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_two_patches(1'b0),
      .cfg_merge_xx (1'b0),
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

  wire unused = ^{hrd_rvalid, htg_ready, hist_full};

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

  // Layer contents. We keep our own copy of every ring slot of both types,
  // written row by row and flipped when a toggle writes back. The RAM starts
  // with arbitrary contents, so a slot is checked only once every row of it has
  // been written since the slot became the write slot.
  localparam [MQ_HLAYER_W-1:0] RING_SLOTS = 3 * D_MAX + 1;

  logic [MQ_HLAYER_W-1:0] write_slot[0:1];
  logic [MQ_HLAYER_W-1:0] commit_slot[0:1];
  logic [MQ_VPL-1:0] copy_events[0:1][0:RING_SLOTS-1];
  logic [MQ_VPL-1:0] copy_erasures[0:1][0:RING_SLOTS-1];
  logic [MQ_ROWS-1:0] copy_rows[0:1][0:RING_SLOTS-1];

  function automatic [MQ_HLAYER_W-1:0] ring_add(input [MQ_HLAYER_W-1:0] slot, input [MQ_LAYER_W-1:0] layers);
    logic [MQ_HLAYER_W+1:0] sum;
    begin
      sum = {2'b00, slot} + {{(MQ_HLAYER_W + 2 - MQ_LAYER_W) {1'b0}}, layers};
      if (sum >= {2'b00, RING_SLOTS}) sum = sum - {2'b00, RING_SLOTS};
      ring_add = sum[MQ_HLAYER_W-1:0];
    end
  endfunction

  // A read sees every write made before the cycle after its request, and a
  // toggle writes back two cycles after it is taken.
  wire htg_fire = htg_valid && htg_ready;
  wire row_write = row_fire && !hist_flush;
  logic [1:0] toggle_due;
  logic toggle_type[0:1];
  logic [MQ_HLAYER_W-1:0] toggle_slot[0:1];
  logic [MQ_VPL-1:0] toggle_mask[0:1];
  logic [1:0] read_due;
  logic read_type[0:1];
  logic [MQ_HLAYER_W-1:0] read_slot[0:1];
  logic answer_valid;
  logic [MQ_VPL-1:0] answer_events;
  logic [MQ_VPL-1:0] answer_erasures;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      toggle_due <= 2'b00;
      read_due <= 2'b00;
    end else begin
      toggle_due <= {toggle_due[0] && !hist_flush, htg_fire && !hist_flush};
      read_due <= {read_due[0], hrd_valid};
    end
    toggle_type[0] <= htg_type;
    toggle_type[1] <= toggle_type[0];
    toggle_slot[0] <= ring_add(commit_slot[htg_type], htg_layer);
    toggle_slot[1] <= toggle_slot[0];
    toggle_mask[0] <= {{(MQ_VPL - 1) {1'b0}}, 1'b1} << (htg_row * MQ_SLOTS + htg_slot);
    toggle_mask[1] <= toggle_mask[0];
    read_type[0] <= hrd_type;
    read_type[1] <= read_type[0];
    read_slot[0] <= ring_add(commit_slot[hrd_type], hrd_layer);
    read_slot[1] <= read_slot[0];
    answer_valid <= &copy_rows[read_type[0]][read_slot[0]];
    answer_events <= copy_events[read_type[0]][read_slot[0]];
    answer_erasures <= copy_erasures[read_type[0]][read_slot[0]];
  end

  always_ff @(posedge clk) begin
    if (!rst_n || hist_flush) begin
      write_slot[0] <= '0;
      write_slot[1] <= '0;
      commit_slot[0] <= '0;
      commit_slot[1] <= '0;
    end else begin
      for (int index = 0; index < 2; index++) begin
        if (layer_fire && row_type == index[0]) write_slot[index] <= ring_add(write_slot[index], 1);
        if (hcm_valid && hcm_type == index[0]) commit_slot[index] <= ring_add(commit_slot[index], hcm_layers);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < 2; index++) begin
      for (int slot = 0; slot < RING_SLOTS; slot++) begin
        if (!rst_n || hist_flush) begin
          copy_rows[index][slot] <= '0;
        end else if (row_write && row_type == index[0] && write_slot[index] == slot[MQ_HLAYER_W-1:0]) begin
          copy_rows[index][slot][row_index] <= 1'b1;
          copy_events[index][slot][row_index*MQ_SLOTS+:MQ_SLOTS] <= row_events;
          copy_erasures[index][slot][row_index*MQ_SLOTS+:MQ_SLOTS] <= row_erasures;
        end else if (layer_fire && row_type == index[0] &&
                     ring_add(write_slot[index], 1) == slot[MQ_HLAYER_W-1:0]) begin
          copy_rows[index][slot] <= '0;
        end else if (toggle_due[1] && toggle_type[1] == index[0] && toggle_slot[1] == slot[MQ_HLAYER_W-1:0]) begin
          copy_events[index][slot] <= copy_events[index][slot] ^ toggle_mask[1];
        end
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

      // The contract of the window manager: a read never meets a toggle, and a
      // row is never written into the word that a toggle is reading.
      assume (!hrd_valid || toggle_due == 2'b00);
      assume (!htg_valid || htg_slot < MQ_SLOTS);
      assume (!row_valid || row_index < MQ_ROWS);
      assume (!(row_fire && toggle_due[0] && toggle_type[0] == row_type && toggle_slot[0] == write_slot[row_type]));
    end
  end

  // Read data from the cycle before, to check that they hold between reads
  logic [1:0] out_of_reset;
  logic ram_read_last;
  logic [MQ_VPL-1:0] events_last;
  logic [MQ_VPL-1:0] erasures_last;

  always_ff @(posedge clk) begin
    out_of_reset <= {out_of_reset[0], rst_n};
    ram_read_last <= read_due[0] || toggle_due[0];
    events_last <= hrd_events;
    erasures_last <= hrd_erasures;
  end

  // Properties
  always_comb begin
    if (started && rst_n) begin
      assert (held[0] >= 0 && held[0] <= RING_LAYERS);
      assert (held[1] >= 0 && held[1] <= RING_LAYERS);
      assert ($signed({2'b00, hist_layers_x}) == held[0]);
      assert ($signed({2'b00, hist_layers_z}) == held[1]);
      if (settled) assert (hist_space == (held[0] < RING_LAYERS && held[1] < RING_LAYERS));
      if (read_due[1]) assert (hrd_rvalid);
      if (read_due[1] && answer_valid) begin
        assert (hrd_events == answer_events);
        assert (hrd_erasures == answer_erasures);
      end
      if (&out_of_reset && !ram_read_last) begin
        assert (hrd_events == events_last);
        assert (hrd_erasures == erasures_last);
      end
    end
  end

  // Reachability
  always_comb begin
    if (started && rst_n) begin
      cover (held[0] == RING_LAYERS && hcm_valid && hcm_type == 1'b0 && layer_fire);
      cover (read_due[1] && answer_valid && answer_events != '0 && answer_erasures != '0);
    end
  end

endmodule
