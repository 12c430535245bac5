// Radius memory answers against a shadow of every written entry
module mq_radius_mem_checker #(
    parameter int D_MAX = 17,
    parameter int LSX = 0
) (
    clk,
    rst_n,
    rd_valid,
    rd_layer_quotient,
    rd_layer_remainder,
    rd_row_quotient,
    rd_row_remainder,
    rd_row_odd,
    rd_slot,
    rd_exists,
    rd_out_valid,
    rd_self,
    rd_near,
    wr_valid,
    wr_layer_quotient,
    wr_layer_remainder,
    wr_row_quotient,
    wr_row_remainder,
    wr_mask,
    wr_data
);

  `include "mq_defs.vh"

  localparam int ENTRY_W = 7;
  localparam int WORD_W = MQ_SLOTS * ENTRY_W;
  localparam int ROW_WORDS = MQ_LAYERS * MQ_ROWS;
  localparam int LATENCY = 3;

  input logic clk;
  input logic rst_n;
  input logic rd_valid;
  input logic [MQ_LAYER_W-1:0] rd_layer_quotient;
  input logic [1:0] rd_layer_remainder;
  input logic [MQ_ROW_W-1:0] rd_row_quotient;
  input logic [1:0] rd_row_remainder;
  input logic rd_row_odd;
  input logic [MQ_SLOT_W-1:0] rd_slot;
  input logic [MQ_DIRS-1:0] rd_exists;
  input logic rd_out_valid;
  input logic [ENTRY_W-1:0] rd_self;
  input logic [MQ_DIRS*ENTRY_W-1:0] rd_near;
  input logic wr_valid;
  input logic [MQ_LAYER_W-1:0] wr_layer_quotient;
  input logic [1:0] wr_layer_remainder;
  input logic [MQ_ROW_W-1:0] wr_row_quotient;
  input logic [1:0] wr_row_remainder;
  input logic [MQ_SLOTS-1:0] wr_mask;
  input logic [WORD_W-1:0] wr_data;

  // The shadow keeps physical words. An O row from MQ_PATCH_ROWS on sits in
  // the upper entries of the word MQ_PATCH_ROWS rows below.
  function automatic int fold_row(input int row);
    return (LSX != 0 && row >= MQ_PATCH_ROWS) ? row - MQ_PATCH_ROWS : row;
  endfunction

  function automatic int fold_entry(input int row, input int slot);
    return (LSX != 0 && row >= MQ_PATCH_ROWS) ? slot + MQ_FOLD_SLOT : slot;
  endfunction

  // Shadow entries, each known once written since rst_n
  logic [ENTRY_W-1:0] shadow[ROW_WORDS][MQ_SLOTS];
  bit known[ROW_WORDS][MQ_SLOTS];
  int write_layer;
  int write_row;

  always_comb begin
    write_layer = int'(wr_layer_quotient) * 3 + int'(wr_layer_remainder);
    write_row   = fold_row(int'(wr_row_quotient) * 3 + int'(wr_row_remainder));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int row = 0; row < ROW_WORDS; row++) begin
        for (int slot = 0; slot < MQ_SLOTS; slot++) known[row][slot] <= 1'b0;
      end
    end else if (wr_valid && write_layer < MQ_LAYERS && write_row < MQ_ROWS) begin
      for (int slot = 0; slot < MQ_SLOTS; slot++) begin
        if (wr_mask[slot]) begin
          shadow[write_layer*MQ_ROWS+write_row][slot] <= wr_data[slot*ENTRY_W+:ENTRY_W];
          known[write_layer*MQ_ROWS+write_row][slot] <= 1'b1;
        end
      end
    end
  end

  // Reads in flight. An answer holds every write up to the cycle before it.
  int request_layer[LATENCY];
  int request_row[LATENCY];
  int request_slot[LATENCY];
  bit request_odd[LATENCY];
  logic [MQ_DIRS-1:0] request_exists[LATENCY];
  bit request_valid[LATENCY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < LATENCY; stage++) request_valid[stage] <= 1'b0;
    end else begin
      request_valid[0] <= rd_valid;
      for (int stage = 1; stage < LATENCY; stage++) request_valid[stage] <= request_valid[stage-1];
    end
    request_layer[0] <= int'(rd_layer_quotient) * 3 + int'(rd_layer_remainder);
    request_row[0] <= int'(rd_row_quotient) * 3 + int'(rd_row_remainder);
    request_slot[0] <= int'(rd_slot);
    request_odd[0] <= rd_row_odd;
    request_exists[0] <= rd_exists;
    for (int stage = 1; stage < LATENCY; stage++) begin
      request_layer[stage] <= request_layer[stage-1];
      request_row[stage] <= request_row[stage-1];
      request_slot[stage] <= request_slot[stage-1];
      request_odd[stage] <= request_odd[stage-1];
      request_exists[stage] <= request_exists[stage-1];
    end
  end

  a_answer_latency :
  assert property (@(posedge clk) disable iff (!rst_n) rd_out_valid == request_valid[LATENCY-1]);

  // Forwarding takes the first entry of a write, so every write that meets a
  // read in flight must repeat one entry in all of its slots
  logic uniform_write;

  always_comb begin
    uniform_write = 1'b1;
    for (int slot = 1; slot < MQ_SLOTS; slot++)
      if (wr_data[slot*ENTRY_W+:ENTRY_W] != wr_data[0+:ENTRY_W]) uniform_write = 1'b0;
  end

  a_forward_uniform :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_valid && (rd_valid || request_valid[0] || request_valid[1]) |-> uniform_write);

  // Far entry of each direction, as (layer step, row step, slot step from w)
  function automatic void far_step(input int direction, output int layer_step,
                                   output int row_step, output int slot_step);
    layer_step = 0;
    row_step = 0;
    slot_step = 0;
    case (direction)
      int'(MQ_DIR_NW): row_step = -1;
      int'(MQ_DIR_NE): begin
        row_step  = -1;
        slot_step = 1;
      end
      int'(MQ_DIR_SW): row_step = 1;
      int'(MQ_DIR_SE): begin
        row_step  = 1;
        slot_step = 1;
      end
      int'(MQ_DIR_DN): layer_step = -1;
      int'(MQ_DIR_UP): layer_step = 1;
      int'(MQ_DIR_DNW): begin
        layer_step = -1;
        row_step   = -1;
      end
      int'(MQ_DIR_DNE): begin
        layer_step = -1;
        row_step   = -1;
        slot_step  = 1;
      end
      int'(MQ_DIR_USW): begin
        layer_step = 1;
        row_step   = 1;
      end
      default: begin
        layer_step = 1;
        row_step   = 1;
        slot_step  = 1;
      end
    endcase
  endfunction

  // Entries outside the memory or never written are not compared
  always_ff @(posedge clk) begin
    int layer;
    int row;
    int slot;
    int west;
    int layer_step;
    int row_step;
    int slot_step;
    if (rst_n && rd_out_valid && request_valid[LATENCY-1]) begin
      layer = request_layer[LATENCY-1];
      row = request_row[LATENCY-1];
      slot = request_slot[LATENCY-1];
      west = request_odd[LATENCY-1] ? slot - 1 : slot;
      if (layer < MQ_LAYERS && row < MQ_ROWS && fold_entry(row, slot) < MQ_SLOTS &&
          known[layer*MQ_ROWS+fold_row(row)][fold_entry(row, slot)]) begin
        a_self_entry :
        assert (rd_self == shadow[layer*MQ_ROWS+fold_row(row)][fold_entry(row, slot)])
        else $error("radius entry (%0d, %0d, %0d) read as %h, written %h", layer, row, slot, rd_self,
                    shadow[layer*MQ_ROWS+fold_row(row)][fold_entry(row, slot)]);
      end
      for (int direction = 0; direction < MQ_DIRS; direction++) begin
        far_step(direction, layer_step, row_step, slot_step);
        if (!request_exists[LATENCY-1][direction]) begin
          a_missing_direction_zero :
          assert (rd_near[direction*ENTRY_W+:ENTRY_W] == '0);
        end else if (layer + layer_step >= 0 && layer + layer_step < MQ_LAYERS &&
                     row + row_step >= 0 && row + row_step < MQ_ROWS &&
                     (direction == int'(MQ_DIR_DN) || direction == int'(MQ_DIR_UP) ||
                      (west + slot_step >= 0 && west + slot_step < MQ_SLOTS))) begin
          /* verilator lint_off UNUSEDSIGNAL */
          int far_row;
          int far_slot;
          /* verilator lint_on UNUSEDSIGNAL */
          far_slot = (direction == int'(MQ_DIR_DN) || direction == int'(MQ_DIR_UP)) ? slot : west + slot_step;
          far_slot = fold_entry(row + row_step, far_slot);
          far_row  = (layer + layer_step) * MQ_ROWS + fold_row(row + row_step);
          if (far_slot < MQ_SLOTS && known[far_row][far_slot]) begin
            a_near_entry :
            assert (rd_near[direction*ENTRY_W+:ENTRY_W] == shadow[far_row][far_slot])
            else $error("direction %0d of (%0d, %0d, %0d) read as %h, written %h", direction, layer,
                        row, slot, rd_near[direction*ENTRY_W+:ENTRY_W], shadow[far_row][far_slot]);
          end
        end
      end
    end
  end

endmodule
