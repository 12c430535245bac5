// Detection history. Each type keeps a ring of 3d + 1 layer words, and both
// rings share one 1R1W RAM with the type as the lowest address bit. A word has
// the events in its low half and the erasures in its high half. Every ingress
// row goes straight into its layer word through the write mask. Reads and
// toggles share the read port, and a toggle writes back only the flipped event
// bit.
module mq_history #(
    parameter D_MAX = 17,
    parameter LSX   = 0
) (
    clk,
    rst_n,
    cfg_two_patches,
    cfg_merge_xx,
    cfg_distance,
    row_valid,
    row_ready,
    row_type,
    row_index,
    row_events,
    row_erasures,
    row_last,
    row_final,
    hist_space,
    hrd_valid,
    hrd_type,
    hrd_layer,
    hrd_rvalid,
    hrd_events,
    hrd_erasures,
    htg_valid,
    htg_ready,
    htg_type,
    htg_layer,
    htg_row,
    htg_slot,
    hcm_valid,
    hcm_type,
    hcm_layers,
    hist_flush,
    hist_layers_x,
    hist_layers_z,
    hist_full
);

  `include "mq_defs.vh"

  localparam WORD_W = 2 * MQ_VPL;
  localparam DEPTH = MQ_HIST_LAYERS;
  localparam ADDR_W = $clog2(DEPTH);
  localparam PTR_W = MQ_HLAYER_W;
  localparam DISTANCES = (D_MAX - 1) / 2;
  localparam SPAN_W = ((ADDR_W > MQ_LAYER_W) ? ADDR_W : MQ_LAYER_W) + 2;

  input wire clk;
  input wire rst_n;
  input wire cfg_two_patches;
  input wire cfg_merge_xx;
  input wire [MQ_D_W-1:0] cfg_distance;
  input wire row_valid;
  output wire row_ready;
  input wire row_type;
  input wire [MQ_ROW_W-1:0] row_index;
  input wire [MQ_SLOTS-1:0] row_events;
  input wire [MQ_SLOTS-1:0] row_erasures;
  input wire row_last;
  /* verilator lint_off UNUSEDSIGNAL */
  // The class of a layer is tracked by the window manager
  input wire row_final;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire hist_space;
  input wire hrd_valid;
  input wire hrd_type;
  input wire [MQ_LAYER_W-1:0] hrd_layer;
  output wire hrd_rvalid;
  output wire [MQ_VPL-1:0] hrd_events;
  output wire [MQ_VPL-1:0] hrd_erasures;
  input wire htg_valid;
  output wire htg_ready;
  input wire htg_type;
  input wire [MQ_LAYER_W-1:0] htg_layer;
  input wire [MQ_ROW_W-1:0] htg_row;
  input wire [MQ_SLOT_W-1:0] htg_slot;
  input wire hcm_valid;
  input wire hcm_type;
  input wire [MQ_LAYER_W-1:0] hcm_layers;
  input wire hist_flush;
  output wire [MQ_HLAYER_W-1:0] hist_layers_x;
  output wire [MQ_HLAYER_W-1:0] hist_layers_z;
  output wire hist_full;

  function [SPAN_W-1:0] span_of_layers;
    input [MQ_LAYER_W-1:0] layers;
    begin
      span_of_layers = {SPAN_W{1'b0}};
      span_of_layers[MQ_LAYER_W-1:0] = layers;
    end
  endfunction

  function [SPAN_W-1:0] span_of_addr;
    input [ADDR_W-1:0] addr;
    begin
      span_of_addr = {SPAN_W{1'b0}};
      span_of_addr[ADDR_W-1:0] = addr;
    end
  endfunction

  // The ring arithmetic adds through ripple chains. The flow maps every adder
  // to a parallel-prefix tree, which these few bits do not need.
  function [SPAN_W-1:0] ripple_add;
    input [SPAN_W-1:0] f_left;
    input [SPAN_W-1:0] f_right;
    input f_carry_in;
    reg f_carry;
    integer f_bit;
    begin
      ripple_add = {SPAN_W{1'b0}};
      f_carry = f_carry_in;
      for (f_bit = 0; f_bit < SPAN_W; f_bit = f_bit + 1) begin
        ripple_add[f_bit] = f_left[f_bit] ^ f_right[f_bit] ^ f_carry;
        f_carry = (f_left[f_bit] & f_right[f_bit]) | (f_carry & (f_left[f_bit] ^ f_right[f_bit]));
      end
    end
  endfunction

  // Ring length from the live distance
  reg [MQ_D_W-1:0] distance_reg;
  reg [PTR_W-1:0] ring_layers_reg;
  wire [PTR_W*DISTANCES-1:0] ring_layers_terms;
  reg [PTR_W-1:0] ring_layers_next;

  genvar gd;
  generate
    for (gd = 0; gd < DISTANCES; gd = gd + 1) begin : g_ring_length
      localparam [MQ_D_W-1:0] DISTANCE = 2 * gd + 3;
      localparam integer LAYERS = 3 * (2 * gd + 3) + 1;
      assign ring_layers_terms[gd*PTR_W+:PTR_W] = (cfg_distance == DISTANCE) ? LAYERS[PTR_W-1:0] : {PTR_W{1'b0}};
    end
  endgenerate

  integer k;

  always @* begin
    ring_layers_next = {PTR_W{1'b0}};
    for (k = 0; k < DISTANCES; k = k + 1) begin
      ring_layers_next = ring_layers_next | ring_layers_terms[k*PTR_W+:PTR_W];
    end
  end

  // A new distance means new ring bounds, so the rings restart at zero. The
  // distance changes only between experiments, when both rings are empty.
  wire ring_restart = (distance_reg != cfg_distance) || hist_flush;
  wire [SPAN_W-1:0] ring_span = {{(SPAN_W - PTR_W) {1'b0}}, ring_layers_reg};

  // Port sharing
  reg read_stage1_reg;
  reg read_stage2_reg;
  reg toggle_read_reg;
  reg toggle_write_reg;

  assign htg_ready = !toggle_read_reg && !toggle_write_reg && !hrd_valid;
  assign row_ready = !toggle_write_reg;

  wire toggle_fire = htg_valid && htg_ready;
  wire read_enable = read_stage1_reg || toggle_read_reg;
  wire row_fire = row_valid && row_ready;
  wire access_type = hrd_valid ? hrd_type : htg_type;
  wire [MQ_LAYER_W-1:0] access_layer = hrd_valid ? hrd_layer : htg_layer;

  // Per-type ring state, in layers
  reg [ADDR_W-1:0] commit_base_reg[0:1];
  reg [PTR_W-1:0] count_reg[0:1];
  reg [ADDR_W-1:0] write_base_reg[0:1];
  wire [ADDR_W-1:0] commit_base_next[0:1];
  wire [PTR_W-1:0] count_next[0:1];
  wire [ADDR_W-1:0] write_base_next[0:1];


  genvar gr;
  generate
    for (gr = 0; gr < 2; gr = gr + 1) begin : g_ring
      wire committing = hcm_valid && (hcm_type == gr);
      wire filled = row_fire && row_last && (row_type == gr);
      wire [SPAN_W-1:0] commit_sum = ripple_add(span_of_addr(commit_base_reg[gr]), span_of_layers(hcm_layers), 1'b0);
      wire [SPAN_W-1:0] commit_wrap = ripple_add(commit_sum, ~ring_span, 1'b1);
      wire [ADDR_W-1:0] commit_moved = commit_wrap[SPAN_W-1] ? commit_sum[ADDR_W-1:0] : commit_wrap[ADDR_W-1:0];
      wire [SPAN_W-1:0] base_step = ripple_add(span_of_addr(write_base_reg[gr]), {SPAN_W{1'b0}}, 1'b1);
      wire [ADDR_W-1:0] base_moved = (base_step == ring_span) ? {ADDR_W{1'b0}} : base_step[ADDR_W-1:0];
      wire [SPAN_W-1:0] count_sub = committing ? span_of_layers(hcm_layers) : {SPAN_W{1'b0}};
      wire [SPAN_W-1:0] count_less = ripple_add({{(SPAN_W - PTR_W) {1'b0}}, count_reg[gr]}, ~count_sub, 1'b1);
      wire [SPAN_W-1:0] count_step = ripple_add(count_less, {SPAN_W{1'b0}}, filled);
      wire unused_count_step = ^count_step[SPAN_W-1:PTR_W];

      assign commit_base_next[gr] = ring_restart ? {ADDR_W{1'b0}} : committing ? commit_moved : commit_base_reg[gr];
      assign count_next[gr] = ring_restart ? {PTR_W{1'b0}} : count_step[PTR_W-1:0];
      assign write_base_next[gr] = ring_restart ? {ADDR_W{1'b0}} : filled ? base_moved : write_base_reg[gr];
    end
  endgenerate

  // Read and toggle address
  wire [SPAN_W-1:0] access_sum = ripple_add(
      span_of_addr(commit_base_reg[access_type]), span_of_layers(access_layer), 1'b0
  );
  wire [SPAN_W-1:0] access_wrap = ripple_add(access_sum, ~ring_span, 1'b1);
  wire [ADDR_W-1:0] access_addr = access_wrap[SPAN_W-1] ? access_sum[ADDR_W-1:0] : access_wrap[ADDR_W-1:0];

  // Request and data stages
  reg request_type_reg;
  reg data_type_reg;
  reg [ADDR_W-1:0] request_addr_reg;
  reg [ADDR_W-1:0] data_addr_reg;
  reg [MQ_ROW_W-1:0] request_row_reg;
  reg [MQ_ROW_W-1:0] data_row_reg;
  reg [MQ_SLOT_W-1:0] request_slot_reg;
  reg [MQ_SLOT_W-1:0] data_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      distance_reg <= {MQ_D_W{1'b0}};
      ring_layers_reg <= {PTR_W{1'b0}};
      commit_base_reg[0] <= {ADDR_W{1'b0}};
      commit_base_reg[1] <= {ADDR_W{1'b0}};
      count_reg[0] <= {PTR_W{1'b0}};
      count_reg[1] <= {PTR_W{1'b0}};
      write_base_reg[0] <= {ADDR_W{1'b0}};
      write_base_reg[1] <= {ADDR_W{1'b0}};
      read_stage1_reg <= 1'b0;
      read_stage2_reg <= 1'b0;
      toggle_read_reg <= 1'b0;
      toggle_write_reg <= 1'b0;
    end else begin
      distance_reg <= cfg_distance;
      ring_layers_reg <= ring_layers_next;
      commit_base_reg[0] <= commit_base_next[0];
      commit_base_reg[1] <= commit_base_next[1];
      count_reg[0] <= count_next[0];
      count_reg[1] <= count_next[1];
      write_base_reg[0] <= write_base_next[0];
      write_base_reg[1] <= write_base_next[1];
      read_stage1_reg <= hrd_valid;
      read_stage2_reg <= read_stage1_reg;
      toggle_read_reg <= toggle_fire && !hist_flush;
      toggle_write_reg <= toggle_read_reg && !hist_flush;
    end
  end

  always @(posedge clk) begin
    if (hrd_valid || toggle_fire) request_type_reg <= access_type;
    if (read_enable) data_type_reg <= request_type_reg;
  end

  always @(posedge clk) begin
    request_addr_reg <= access_addr;
    data_addr_reg <= request_addr_reg;
    request_row_reg <= htg_row;
    data_row_reg <= request_row_reg;
    request_slot_reg <= htg_slot;
    data_slot_reg <= request_slot_reg;
  end

  // Write mask and data
  wire [WORD_W-1:0] read_word;
  genvar gw;
  wire [WORD_W-1:0] write_mask;
  wire [WORD_W-1:0] write_data;

  generate
    if (LSX == 0) begin : g_one_stride
      reg [MQ_PATCH_ROWS-1:0] row_select;
      reg [MQ_PATCH_ROWS-1:0] toggle_row_select;
      reg [MQ_PATCH_ROWS-1:0] row_enable;
      reg [MQ_PATCH_SLOTS-1:0] slot_flip;
      reg [WORD_W-1:0] row_mask;
      integer row;
      integer slot;

      always @* begin
        for (row = 0; row < MQ_PATCH_ROWS; row = row + 1) begin
          row_select[row] = (row_index == row[MQ_ROW_W-1:0]);
          toggle_row_select[row] = (data_row_reg == row[MQ_ROW_W-1:0]);
          row_enable[row] = toggle_write_reg ? toggle_row_select[row] : row_select[row];
        end
        for (slot = 0; slot < MQ_PATCH_SLOTS; slot = slot + 1) begin
          slot_flip[slot] = (data_slot_reg == slot[MQ_SLOT_W-1:0]);
        end
        row_mask = {WORD_W{1'b0}};
        for (row = 0; row < MQ_PATCH_ROWS; row = row + 1) begin
          for (slot = 0; slot < MQ_PATCH_SLOTS; slot = slot + 1) begin
            row_mask[row*MQ_PATCH_SLOTS+slot] = row_enable[row];
            row_mask[MQ_VPL+row*MQ_PATCH_SLOTS+slot] = !toggle_write_reg && row_select[row];
          end
        end
      end

      assign write_mask = row_mask;

      // A toggle writes its whole row of the read word back with one bit
      // flipped, so the mask needs no slot decode. Every row position gets the
      // same slots, so neither a row nor a toggle needs a shifter.
      wire [MQ_PATCH_SLOTS-1:0] read_rows[0:MQ_PATCH_ROWS-1];

      for (gw = 0; gw < MQ_PATCH_ROWS; gw = gw + 1) begin : g_read_row
        assign read_rows[gw] = read_word[gw*MQ_PATCH_SLOTS+:MQ_PATCH_SLOTS];
      end

      wire [MQ_PATCH_SLOTS-1:0] toggle_row_word = read_rows[data_row_reg[MQ_PATCH_ROW_W-1:0]];
      wire [MQ_PATCH_SLOTS-1:0] patch_row_events = row_events[MQ_PATCH_SLOTS-1:0];
      wire [MQ_PATCH_SLOTS-1:0] patch_row_erasures = row_erasures[MQ_PATCH_SLOTS-1:0];
      wire [MQ_PATCH_SLOTS-1:0] write_row_events = toggle_write_reg ? (toggle_row_word ^ slot_flip) : patch_row_events;
      localparam PAD_W = MQ_VPL - MQ_PATCH_ROWS * MQ_PATCH_SLOTS;

      if (PAD_W > 0) begin : g_padded
        assign write_data = {
          {PAD_W{1'b0}}, {MQ_PATCH_ROWS{patch_row_erasures}}, {PAD_W{1'b0}}, {MQ_PATCH_ROWS{write_row_events}}
        };
      end else begin : g_dense
        assign write_data = {{MQ_PATCH_ROWS{patch_row_erasures}}, {MQ_PATCH_ROWS{write_row_events}}};
      end
    end else begin : g_two_strides
      // Rows of the measured type in two-patch mode sit at the stride of
      // MQ_SLOTS, and every other row at MQ_PATCH_SLOTS.
      localparam NARROW_W = MQ_ROWS * MQ_PATCH_SLOTS;
      localparam WIDE_W = MQ_PATCH_ROWS * MQ_SLOTS;
      wire measured_type = cfg_merge_xx ? MQ_TYPE_X : MQ_TYPE_Z;
      wire wide_row = cfg_two_patches && (row_type == measured_type);
      wire wide_toggle = cfg_two_patches && (data_type_reg == measured_type);
      wire wide = toggle_write_reg ? wide_toggle : wide_row;
      reg [MQ_ROWS-1:0] row_select;
      reg [MQ_ROWS-1:0] toggle_row_select;
      reg [MQ_SLOTS-1:0] toggle_slot_select;
      reg [MQ_VPL-1:0] narrow_events_mask;
      reg [MQ_VPL-1:0] narrow_erasures_mask;
      reg [MQ_VPL-1:0] wide_events_mask;
      reg [MQ_VPL-1:0] wide_erasures_mask;
      integer row;
      integer slot;

      always @* begin
        for (row = 0; row < MQ_ROWS; row = row + 1) begin
          row_select[row] = (row_index == row[MQ_ROW_W-1:0]);
          toggle_row_select[row] = (data_row_reg == row[MQ_ROW_W-1:0]);
        end
        for (slot = 0; slot < MQ_SLOTS; slot = slot + 1) begin
          toggle_slot_select[slot] = (data_slot_reg == slot[MQ_SLOT_W-1:0]);
        end
        narrow_events_mask = {MQ_VPL{1'b0}};
        narrow_erasures_mask = {MQ_VPL{1'b0}};
        wide_events_mask = {MQ_VPL{1'b0}};
        wide_erasures_mask = {MQ_VPL{1'b0}};
        for (row = 0; row < MQ_ROWS; row = row + 1) begin
          for (slot = 0; slot < MQ_PATCH_SLOTS; slot = slot + 1) begin
            narrow_events_mask[row*MQ_PATCH_SLOTS+slot] = toggle_write_reg ? (toggle_row_select[row] && toggle_slot_select[slot]) :
                row_select[row];
            narrow_erasures_mask[row*MQ_PATCH_SLOTS+slot] = !toggle_write_reg && row_select[row];
          end
        end
        for (row = 0; row < MQ_PATCH_ROWS; row = row + 1) begin
          for (slot = 0; slot < MQ_SLOTS; slot = slot + 1) begin
            wide_events_mask[row*MQ_SLOTS+slot] = toggle_write_reg ? (toggle_row_select[row] && toggle_slot_select[slot]) :
                row_select[row];
            wide_erasures_mask[row*MQ_SLOTS+slot] = !toggle_write_reg && row_select[row];
          end
        end
      end

      // A toggle writes back the whole read word inverted, and the one-hot
      // mask keeps all but the flipped bit.
      wire [MQ_VPL-1:0] narrow_events;
      wire [MQ_VPL-1:0] narrow_erasures;

      if (MQ_VPL > NARROW_W) begin : g_narrow_padded
        assign narrow_events   = {{(MQ_VPL - NARROW_W) {1'b0}}, {MQ_ROWS{row_events[MQ_PATCH_SLOTS-1:0]}}};
        assign narrow_erasures = {{(MQ_VPL - NARROW_W) {1'b0}}, {MQ_ROWS{row_erasures[MQ_PATCH_SLOTS-1:0]}}};
      end else begin : g_narrow_dense
        assign narrow_events   = {MQ_ROWS{row_events[MQ_PATCH_SLOTS-1:0]}};
        assign narrow_erasures = {MQ_ROWS{row_erasures[MQ_PATCH_SLOTS-1:0]}};
      end

      wire [MQ_VPL-1:0] wide_events;
      wire [MQ_VPL-1:0] wide_erasures;

      if (MQ_VPL > WIDE_W) begin : g_wide_padded
        assign wide_events   = {{(MQ_VPL - WIDE_W) {1'b0}}, {MQ_PATCH_ROWS{row_events}}};
        assign wide_erasures = {{(MQ_VPL - WIDE_W) {1'b0}}, {MQ_PATCH_ROWS{row_erasures}}};
      end else begin : g_wide_dense
        assign wide_events   = {MQ_PATCH_ROWS{row_events}};
        assign wide_erasures = {MQ_PATCH_ROWS{row_erasures}};
      end

      wire [MQ_VPL-1:0] events_data = toggle_write_reg ? ~read_word[MQ_VPL-1:0] : wide ? wide_events : narrow_events;
      assign write_data = {wide ? wide_erasures : narrow_erasures, events_data};
      assign write_mask = wide ? {wide_erasures_mask, wide_events_mask} : {narrow_erasures_mask, narrow_events_mask};
    end
  endgenerate

  // Layer store. The RAM output moves only with a read, so the read data stay
  // put until the next read or toggle, and the load keeps a queued word there.
  wire row_write = row_fire && !hist_flush;
  wire write_type = toggle_write_reg ? data_type_reg : row_type;
  wire [ADDR_W-1:0] write_layer = toggle_write_reg ? data_addr_reg : write_base_reg[row_type];

  mq_ram_1r1w_mask #(
      .DEPTH(2 * DEPTH),
      .WIDTH(WORD_W)
  ) layer_ram (
      .clk(clk),
      .wr_en(toggle_write_reg || row_write),
      .wr_addr({write_layer, write_type}),
      .wr_data(write_data),
      .wr_mask(write_mask),
      .rd_en(read_enable),
      .rd_addr({request_addr_reg, request_type_reg}),
      .rd_data(read_word)
  );

  // Status
  assign hist_space = (count_reg[0] < ring_layers_reg) && (count_reg[1] < ring_layers_reg);
  assign hist_full = !hist_space;
  assign hist_layers_x = count_reg[0];
  assign hist_layers_z = count_reg[1];
  assign hrd_rvalid = read_stage2_reg;
  assign hrd_events = read_word[MQ_VPL-1:0];
  assign hrd_erasures = read_word[WORD_W-1:MQ_VPL];


  generate
    if (LSX == 0) begin : g_one_patch_ports
      wire unused_two_patch_ports = ^{cfg_two_patches, cfg_merge_xx};
    end
  endgenerate

endmodule
