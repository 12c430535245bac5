// Single-port RAM wrapper
module mq_ram_sp #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 32,
    parameter ADDR_W = address_width(DEPTH)
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  function integer address_width;
    input integer depth;
    integer reach;
    begin
      address_width = 1;
      for (reach = 2; reach < depth; reach = reach * 2) address_width = address_width + 1;
    end
  endfunction

`ifdef MQ_MACROS
  mq_ram_sp_macro #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) macro_ram (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );
`else
  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

  // Every enabled cycle reads, so a write returns the old word at its address.
  always @(posedge clk) begin
    if (en) begin
      if (we) mem_reg[addr] <= wdata;
      rdata_reg <= mem_reg[addr];
    end
  end

  assign rdata = rdata_reg;
`endif

endmodule
