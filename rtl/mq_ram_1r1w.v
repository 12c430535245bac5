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

  wire [WIDTH-1:0] write_mask = {WIDTH{1'b1}};

  `include "mq_ram_1r1w_body.vh"

endmodule
