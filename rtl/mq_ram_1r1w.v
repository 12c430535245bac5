// One-read one-write RAM wrapper
module mq_ram_1r1w #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 32,
    parameter ADDR_W = address_width(DEPTH)
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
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
  mq_ram_1r1w_macro #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) macro_ram (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .wr_mask({WIDTH{1'b1}}),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );
`else
  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  reg [WIDTH-1:0] rd_data_reg;

  always @(posedge clk) begin
    if (wr_en) mem_reg[wr_addr] <= wr_data;
  end

  // A read of the address being written in the same cycle returns the old word.
  always @(posedge clk) begin
    if (rd_en) rd_data_reg <= mem_reg[rd_addr];
  end

  assign rd_data = rd_data_reg;
`endif

endmodule
