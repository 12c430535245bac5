// One-read one-write RAM model with a bit mask behind the fakeregfile macro shells
module mq_fakeregfile_model #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 64,
    parameter ADDR_W = 6
) (
    input  wire              rclk,
    input  wire              ren_in,
    input  wire [ADDR_W-1:0] raddr_in,
    output reg  [ WIDTH-1:0] rdata_out,
    input  wire              wclk,
    input  wire              wen_in,
    input  wire [ADDR_W-1:0] waddr_in,
    input  wire [ WIDTH-1:0] wdata_in,
    input  wire [ WIDTH-1:0] wmask_in
);

  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  integer index;

  // Write, with the whole array unknown after an unknown enable or address
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
      mem_reg[waddr_in] <= (mem_reg[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0) begin
      for (index = 0; index < DEPTH; index = index + 1) mem_reg[index] <= {WIDTH{1'bx}};
    end
  end

  // Read. A read that meets a write to its word returns the old word, and the
  // output holds while no read is enabled.
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && ^raddr_in !== 1'bx) begin
      rdata_out <= mem_reg[raddr_in];
    end else if (ren_in !== 1'b0) begin
      rdata_out <= {WIDTH{1'bx}};
    end
  end

endmodule
