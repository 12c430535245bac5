// Probe answers of the growth issue. A probe takes a credit when it is issued
// and gives it back when its radius entry arrives, and only an entry whose
// detector is still active is queued for its status find. Dropping the others
// is how complete detectors leave the lists.
module mq_growth_probe (
    clk,
    rst_n,
    enter,
    leave,
    active,
    leave_addr,
    leave_root,
    credit,
    idle,
    probe_valid,
    probe_ready,
    probe_addr,
    probe_root
);

  parameter D_MAX = 17;
  parameter LSX = 0;
  `include "mq_defs.vh"

  localparam PROBE_DEPTH = 8;
  localparam PROBE_COUNT_W = 4;

  input wire clk;
  input wire rst_n;
  input wire enter;
  input wire leave;
  input wire active;
  input wire [MQ_VADDR_W-1:0] leave_addr;
  input wire [MQ_VADDR_W-1:0] leave_root;
  output wire credit;
  output wire idle;
  output wire probe_valid;
  input wire probe_ready;
  output wire [MQ_VADDR_W-1:0] probe_addr;
  output wire [MQ_VADDR_W-1:0] probe_root;

  wire probe_space;
  wire [PROBE_COUNT_W-1:0] probe_count;
  reg [PROBE_COUNT_W-1:0] flight_reg;

  mq_fifo #(
      .DEPTH(PROBE_DEPTH),
      .WIDTH(2 * MQ_VADDR_W)
  ) probe_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(leave && active),
      .s_ready(probe_space),
      .s_data({leave_addr, leave_root}),
      .m_valid(probe_valid),
      .m_ready(probe_ready),
      .m_data({probe_addr, probe_root}),
      .count(probe_count)
  );

  // Probes in flight
  always @(posedge clk) begin
    if (!rst_n) begin
      flight_reg <= {PROBE_COUNT_W{1'b0}};
    end else begin
      case ({
        enter, leave
      })
        2'b10:   flight_reg <= flight_reg + 1'b1;
        2'b01:   flight_reg <= flight_reg - 1'b1;
        default: flight_reg <= flight_reg;
      endcase
    end
  end

  wire unused_probe_space = probe_space;
  assign credit = ({1'b0, probe_count} + {1'b0, flight_reg}) < PROBE_DEPTH;
  assign idle   = (flight_reg == {PROBE_COUNT_W{1'b0}}) && !probe_valid;

endmodule
