// Flip-flops of the ASAP7 library for the Verilator build of the netlist. The platform's
// models clock their state from signals that only the specify block drives, and Verilator
// ignores specify blocks.
module DFFHQx4_ASAP7_75t_R (
    output reg  Q,
    input  wire D,
    input  wire CLK
);

  always @(posedge CLK) Q <= D;

endmodule

module DFFHQNx1_ASAP7_75t_R (
    output reg  QN,
    input  wire D,
    input  wire CLK
);

  always @(posedge CLK) QN <= ~D;

endmodule

module DFFHQNx2_ASAP7_75t_R (
    output reg  QN,
    input  wire D,
    input  wire CLK
);

  always @(posedge CLK) QN <= ~D;

endmodule

module DFFHQNx3_ASAP7_75t_R (
    output reg  QN,
    input  wire D,
    input  wire CLK
);

  always @(posedge CLK) QN <= ~D;

endmodule
