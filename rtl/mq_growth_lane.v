// Union queue of a growth lane. Every visit sent to the lane takes a queue
// credit at issue, and its grown edges come in from the shared visit pipeline
// as one entry. The emitter sends the edges of an entry to the union port one
// per cycle and queues the far end of each edge that a grow visit finished for
// a recheck when that end is active.
module mq_growth_lane (
    clk,
    rst_n,
    issue,
    can_issue,
    idle,
    measured,
    edge_valid,
    edge_counted,
    edge_addr,
    edge_row_odd,
    edge_code_high,
    edge_code_low,
    un_valid,
    un_ready,
    un_a,
    un_b,
    un_boundary,
    recheck_valid,
    recheck_ready,
    recheck_addr
);

  parameter D_MAX = 17;
  parameter LSX = 0;
  parameter RECHECK_DEPTH = 8;
  `include "mq_defs.vh"

  localparam QUEUE_DEPTH = 4;
  localparam QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam QUEUE_W = MQ_VADDR_W + 1 + 2 * MQ_DIRS;
  localparam RECHECK_COUNT_W = $clog2(RECHECK_DEPTH + 1);
  localparam RESERVE_W = 4;

  input wire clk;
  input wire rst_n;
  input wire issue;
  output wire can_issue;
  output wire idle;
  input wire measured;

  input wire edge_valid;
  input wire edge_counted;
  input wire [MQ_VADDR_W-1:0] edge_addr;
  input wire edge_row_odd;
  input wire [MQ_DIRS-1:0] edge_code_high;
  input wire [MQ_DIRS-1:0] edge_code_low;

  output wire un_valid;
  input wire un_ready;
  output wire [MQ_VADDR_W-1:0] un_a;
  output wire [MQ_VADDR_W-1:0] un_b;
  output wire un_boundary;

  output wire recheck_valid;
  input wire recheck_ready;
  output wire [MQ_VADDR_W-1:0] recheck_addr;

  integer direction;

  function [MQ_VADDR_W-1:0] far_address;
    input [MQ_VADDR_W-1:0] addr;
    input odd;
    input [MQ_DIR_W-1:0] dir;
    reg [MQ_VADDR_W-1:0] offset;
    begin
      offset = mq_far_offset_stride(measured, odd, dir);
      far_address = addr + offset;
    end
  endfunction

  // Union queue with reservations taken at issue
  wire queue_push = edge_valid && ((edge_code_high | edge_code_low) != {MQ_DIRS{1'b0}});
  wire queue_valid;
  wire queue_space;
  wire queue_pop;
  wire [QUEUE_W-1:0] queue_data;
  wire [MQ_DIRS-1:0] pop_code_high = queue_data[2*MQ_DIRS-1:MQ_DIRS];
  wire [MQ_DIRS-1:0] pop_code_low = queue_data[MQ_DIRS-1:0];
  wire [QUEUE_COUNT_W-1:0] queue_count;
  reg [RESERVE_W-1:0] reserved_reg;

  mq_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(QUEUE_W)
  ) queue (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(queue_push),
      .s_ready(queue_space),
      .s_data({edge_addr, edge_row_odd, edge_code_high, edge_code_low}),
      .m_valid(queue_valid),
      .m_ready(queue_pop),
      .m_data(queue_data),
      .count(queue_count)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      reserved_reg <= {RESERVE_W{1'b0}};
    end else begin
      case ({
        issue, edge_valid && edge_counted
      })
        2'b10:   reserved_reg <= reserved_reg + 1'b1;
        2'b01:   reserved_reg <= reserved_reg - 1'b1;
        default: reserved_reg <= reserved_reg;
      endcase
    end
  end

  wire unused_queue_space = queue_space;
  assign can_issue = ({1'b0, queue_count} + {1'b0, reserved_reg}) < QUEUE_DEPTH;

  // Edge emitter
  reg [MQ_VADDR_W-1:0] emit_addr_reg;
  reg emit_odd_reg;
  reg [MQ_DIRS-1:0] emit_mask_reg;
  reg [MQ_DIRS-1:0] emit_boundary_reg;
  reg [MQ_DIRS-1:0] emit_recheck_reg;
  reg out_valid_reg;
  reg [MQ_VADDR_W-1:0] out_a_reg;
  reg [MQ_VADDR_W-1:0] out_b_reg;
  reg out_boundary_reg;

  reg [MQ_DIR_W-1:0] emit_dir;
  reg [MQ_DIRS-1:0] emit_lowest;

  always @(*) begin
    emit_dir = {MQ_DIR_W{1'b0}};
    emit_lowest = emit_mask_reg & (~emit_mask_reg + 1'b1);
    for (direction = 0; direction < MQ_DIRS; direction = direction + 1) begin
      if (emit_lowest[direction]) emit_dir = emit_dir | direction[MQ_DIR_W-1:0];
    end
  end

  reg [MQ_VADDR_W-1:0] emit_far;

  always @(*) begin
    emit_far = far_address(emit_addr_reg, emit_odd_reg, emit_dir);
  end

  // Rechecks
  wire recheck_space;
  wire emit_recheck = |(emit_recheck_reg & emit_lowest);
  wire [RECHECK_COUNT_W-1:0] recheck_count;

  wire emit_have = (emit_mask_reg != {MQ_DIRS{1'b0}});
  wire out_free = (!out_valid_reg || un_ready) && (!emit_recheck || recheck_space);
  wire emit_step = emit_have && out_free;
  assign queue_pop = queue_valid && (!emit_have || (out_free && (emit_mask_reg == emit_lowest)));

  mq_fifo #(
      .DEPTH(RECHECK_DEPTH),
      .WIDTH(MQ_VADDR_W)
  ) recheck_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(emit_step && emit_recheck),
      .s_ready(recheck_space),
      .s_data(emit_far),
      .m_valid(recheck_valid),
      .m_ready(recheck_ready),
      .m_data(recheck_addr),
      .count(recheck_count)
  );

  wire unused_recheck_count = |recheck_count;

  always @(posedge clk) begin
    if (!rst_n) begin
      emit_mask_reg <= {MQ_DIRS{1'b0}};
      out_valid_reg <= 1'b0;
    end else begin
      if (queue_pop) begin
        emit_mask_reg <= pop_code_high | pop_code_low;
      end else if (emit_step) begin
        emit_mask_reg <= emit_mask_reg & ~emit_lowest;
      end
      if (!out_valid_reg || un_ready) out_valid_reg <= emit_step;
    end
  end

  always @(posedge clk) begin
    if (queue_pop) begin
      emit_addr_reg <= queue_data[QUEUE_W-1-:MQ_VADDR_W];
      emit_odd_reg <= queue_data[2*MQ_DIRS];
      emit_boundary_reg <= pop_code_high & ~pop_code_low;
      emit_recheck_reg <= pop_code_high & pop_code_low;
    end
    if (emit_step) begin
      out_a_reg <= emit_addr_reg;
      out_b_reg <= emit_far;
      out_boundary_reg <= |(emit_boundary_reg & emit_lowest);
    end
  end

  assign un_valid = out_valid_reg;
  assign un_a = out_a_reg;
  assign un_b = out_boundary_reg ? out_a_reg : out_b_reg;
  assign un_boundary = out_boundary_reg;

  assign idle = (reserved_reg == {RESERVE_W{1'b0}}) && !queue_valid && !emit_have && !out_valid_reg &&
                !recheck_valid;

endmodule
