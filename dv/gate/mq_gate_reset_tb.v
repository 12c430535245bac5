// Reset from X of the synthesized mq_decoder_mem netlist
`timescale 1ns / 1ps
module mq_gate_reset_tb;

  parameter RESET_CYCLES = 16;
  parameter IDLE_CYCLES = 200;

  reg         clk;
  reg         rst_n;
  reg  [63:0] s_axis_tdata;
  reg         s_axis_tvalid;
  reg         s_axis_tlast;
  reg         m_axis_tready;
  reg         s_apb_psel;
  reg         s_apb_penable;
  reg         s_apb_pwrite;
  reg  [11:0] s_apb_paddr;
  reg  [31:0] s_apb_pwdata;
  reg  [ 3:0] s_apb_pstrb;
  reg  [ 2:0] s_apb_pprot;
  wire        s_axis_tready;
  wire [63:0] m_axis_tdata;
  wire        m_axis_tvalid;
  wire        m_axis_tlast;
  wire [31:0] s_apb_prdata;
  wire        s_apb_pready;
  wire        s_apb_pslverr;
  wire        irq;

  mq_decoder_mem dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tlast (s_axis_tlast),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast (m_axis_tlast),
      .s_apb_psel   (s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite (s_apb_pwrite),
      .s_apb_paddr  (s_apb_paddr),
      .s_apb_pwdata (s_apb_pwdata),
      .s_apb_pstrb  (s_apb_pstrb),
      .s_apb_pprot  (s_apb_pprot),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pready (s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .irq          (irq)
  );

  wire [5:0] controls = {
    s_axis_tready, m_axis_tvalid, m_axis_tlast, s_apb_pready, s_apb_pslverr, irq
  };

  always #1 clk = ~clk;

  integer cycle;
  integer unknown_cycles;
  integer first_unknown;

  // Every register and macro word starts at X. The inputs are driven idle,
  // and the control outputs must be known from the first edge after reset.
  initial begin
    clk            = 1'b0;
    rst_n          = 1'b0;
    s_axis_tdata   = 64'd0;
    s_axis_tvalid  = 1'b0;
    s_axis_tlast   = 1'b0;
    m_axis_tready  = 1'b1;
    s_apb_psel     = 1'b0;
    s_apb_penable  = 1'b0;
    s_apb_pwrite   = 1'b0;
    s_apb_paddr    = 12'd0;
    s_apb_pwdata   = 32'd0;
    s_apb_pstrb    = 4'd0;
    s_apb_pprot    = 3'd0;
    unknown_cycles = 0;
    first_unknown  = -1;

    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;

    for (cycle = 0; cycle < IDLE_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if (^controls === 1'bx) begin
        if (first_unknown < 0) begin
          first_unknown = cycle;
          $display(
              "cycle %0d after reset: TREADY %b TVALID %b TLAST %b PREADY %b PSLVERR %b IRQ %b",
              cycle, s_axis_tready, m_axis_tvalid, m_axis_tlast, s_apb_pready, s_apb_pslverr, irq);
        end
        unknown_cycles = unknown_cycles + 1;
      end
    end

    if (unknown_cycles == 0) $display("PASS gate_reset");
    else
      $display(
          "FAIL gate_reset: a control output is unknown in %0d of %0d cycles after reset, first in cycle %0d",
          unknown_cycles,
          IDLE_CYCLES,
          first_unknown
      );
    $finish;
  end

endmodule
