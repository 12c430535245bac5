// One-port RAM model behind the fakeram7 macro shells, for gate-level simulation
module mq_fakeram_model #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 32,
    parameter ADDR_W = 6
) (
    input  wire              clk,
    input  wire              ce_in,
    input  wire              we_in,
    input  wire [ADDR_W-1:0] addr_in,
    input  wire [ WIDTH-1:0] wd_in,
    output reg  [ WIDTH-1:0] rd_out
);

  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  integer index;

  // An unknown enable, write enable or address may hit any word, so the whole
  // array goes unknown, as a real macro would leave it.
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0 && ^addr_in !== 1'bx) begin
      rd_out <= mem_reg[addr_in];
    end else if (ce_in === 1'b1 && we_in === 1'b1 && ^addr_in !== 1'bx) begin
      mem_reg[addr_in] <= wd_in;
      rd_out <= mem_reg[addr_in];
    end else if (ce_in !== 1'b0) begin
      for (index = 0; index < DEPTH; index = index + 1) mem_reg[index] <= {WIDTH{1'bx}};
      rd_out <= {WIDTH{1'bx}};
    end
  end

endmodule
