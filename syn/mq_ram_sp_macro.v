// Maps mq_ram_sp onto the ASAP7 fakeram7 macros for the OpenROAD flow. One
// shape is chosen at elaboration and tiled in rows by depth and in columns by
// width. Every tile sees the low address bits, the high bits enable one row, and
// a row select registered with the access picks the read data a cycle later.
module mq_ram_sp_macro #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 32,
    parameter ADDR_W = 6
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  // Shape table
  localparam SHAPE_64X21 = 0;
  localparam SHAPE_64X25 = 1;
  localparam SHAPE_64X28 = 2;
  localparam SHAPE_128X64 = 3;
  localparam SHAPE_256X32 = 4;
  localparam SHAPE_256X34 = 5;
  localparam SHAPE_2048X39 = 6;
  localparam SHAPE_64X256 = 7;
  localparam SHAPE_256X256 = 8;
  localparam SHAPE_COUNT = 9;

  function integer shape_depth;
    input integer shape;
    case (shape)
      SHAPE_64X21: shape_depth = 64;
      SHAPE_64X25: shape_depth = 64;
      SHAPE_64X28: shape_depth = 64;
      SHAPE_128X64: shape_depth = 128;
      SHAPE_256X32: shape_depth = 256;
      SHAPE_256X34: shape_depth = 256;
      SHAPE_2048X39: shape_depth = 2048;
      SHAPE_64X256: shape_depth = 64;
      default: shape_depth = 256;
    endcase
  endfunction

  function integer shape_width;
    input integer shape;
    case (shape)
      SHAPE_64X21: shape_width = 21;
      SHAPE_64X25: shape_width = 25;
      SHAPE_64X28: shape_width = 28;
      SHAPE_128X64: shape_width = 64;
      SHAPE_256X32: shape_width = 32;
      SHAPE_256X34: shape_width = 34;
      SHAPE_2048X39: shape_width = 39;
      SHAPE_64X256: shape_width = 256;
      default: shape_width = 256;
    endcase
  endfunction

  // Macro outline plus the 2 um placement halo on each side, in 0.01 um^2
  function integer shape_footprint;
    input integer shape;
    case (shape)
      SHAPE_64X21: shape_footprint = 14592;
      SHAPE_64X25: shape_footprint = 17200;
      SHAPE_64X28: shape_footprint = 18700;
      SHAPE_128X64: shape_footprint = 53248;
      SHAPE_256X32: shape_footprint = 57040;
      SHAPE_256X34: shape_footprint = 59800;
      SHAPE_2048X39: shape_footprint = 416264;
      SHAPE_64X256: shape_footprint = 189484;
      default: shape_footprint = 328240;
    endcase
  endfunction

  function integer tile_count;
    input integer shape;
    input integer depth;
    input integer width;
    tile_count = ((depth + shape_depth(shape) - 1) / shape_depth(shape)) *
        ((width + shape_width(shape) - 1) / shape_width(shape));
  endfunction

  // We take the shape with the smallest total footprint, then the fewest tiles.
  // Counting the halo keeps us from tiling a memory out of dozens of small macros.
  function integer best_shape;
    input integer depth;
    input integer width;
    integer shape;
    integer area;
    integer best_area;
    begin
      best_shape = 0;
      best_area  = tile_count(0, depth, width) * shape_footprint(0);
      for (shape = 1; shape < SHAPE_COUNT; shape = shape + 1) begin
        area = tile_count(shape, depth, width) * shape_footprint(shape);
        if (area < best_area || (area == best_area &&
            tile_count(shape, depth, width) < tile_count(best_shape, depth, width))) begin
          best_shape = shape;
          best_area  = area;
        end
      end
    end
  endfunction

  function integer log2;
    input integer value;
    integer reach;
    begin
      log2 = 0;
      for (reach = 1; reach < value; reach = reach * 2) log2 = log2 + 1;
    end
  endfunction

  localparam SHAPE = best_shape(DEPTH, WIDTH);
  localparam TILE_DEPTH = shape_depth(SHAPE);
  localparam TILE_WIDTH = shape_width(SHAPE);
  localparam TILE_ADDR_W = log2(TILE_DEPTH);
  localparam ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam ROW_W = ADDR_W > TILE_ADDR_W ? ADDR_W - TILE_ADDR_W : 1;
  localparam LINE_W = COLUMNS * TILE_WIDTH;

  // Address split and padded data
  wire [TILE_ADDR_W+ROW_W-1:0] address = addr;
  wire [LINE_W-1:0] write_line = wdata;
  wire [LINE_W-1:0] read_line[0:ROWS-1];
  reg [ROW_W-1:0] read_row_reg;

  // Tiles that are not enabled keep their output, as compiled SRAMs do, so the
  // row select only moves on an access. The fakeram7 Verilog model drives X
  // instead, which is why it is never used in simulation.
  always @(posedge clk) begin
    if (en) read_row_reg <= address[TILE_ADDR_W+:ROW_W];
  end

  assign rdata = read_line[read_row_reg][WIDTH-1:0];

  genvar row;
  genvar column;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      wire hit = en && address[TILE_ADDR_W+:ROW_W] == row;

      for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
        wire [TILE_WIDTH-1:0] tile_out;

        assign read_line[row][column*TILE_WIDTH+:TILE_WIDTH] = tile_out;

        if (SHAPE == SHAPE_64X21) begin : g_64x21
          fakeram7_64x21 tile (
              .clk    (clk),
              .ce_in  (hit),
              .we_in  (we),
              .addr_in(address[TILE_ADDR_W-1:0]),
              .wd_in  (write_line[column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (tile_out)
          );
        end else if (SHAPE == SHAPE_64X25) begin : g_64x25
          fakeram7_64x25 tile (
              .clk    (clk),
              .ce_in  (hit),
              .we_in  (we),
              .addr_in(address[TILE_ADDR_W-1:0]),
              .wd_in  (write_line[column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (tile_out)
          );
        end else if (SHAPE == SHAPE_64X28) begin : g_64x28
          fakeram7_64x28 tile (
              .clk    (clk),
              .ce_in  (hit),
              .we_in  (we),
              .addr_in(address[TILE_ADDR_W-1:0]),
              .wd_in  (write_line[column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (tile_out)
          );
        end else if (SHAPE == SHAPE_128X64) begin : g_128x64
          fakeram7_128x64 tile (
              .clk    (clk),
              .ce_in  (hit),
              .we_in  (we),
              .addr_in(address[TILE_ADDR_W-1:0]),
              .wd_in  (write_line[column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (tile_out)
          );
        end else if (SHAPE == SHAPE_256X32) begin : g_256x32
          fakeram7_256x32 tile (
              .clk    (clk),
              .ce_in  (hit),
              .we_in  (we),
              .addr_in(address[TILE_ADDR_W-1:0]),
              .wd_in  (write_line[column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (tile_out)
          );
        end else if (SHAPE == SHAPE_256X34) begin : g_256x34
          fakeram7_256x34 tile (
              .clk    (clk),
              .ce_in  (hit),
              .we_in  (we),
              .addr_in(address[TILE_ADDR_W-1:0]),
              .wd_in  (write_line[column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (tile_out)
          );
        end else if (SHAPE == SHAPE_2048X39) begin : g_2048x39
          fakeram7_2048x39 tile (
              .clk    (clk),
              .ce_in  (hit),
              .we_in  (we),
              .addr_in(address[TILE_ADDR_W-1:0]),
              .wd_in  (write_line[column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (tile_out)
          );
        end else if (SHAPE == SHAPE_64X256) begin : g_64x256
          fakeram7_64x256 tile (
              .clk    (clk),
              .ce_in  (hit),
              .we_in  (we),
              .addr_in(address[TILE_ADDR_W-1:0]),
              .wd_in  (write_line[column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (tile_out)
          );
        end else if (SHAPE == SHAPE_256X256) begin : g_256x256
          fakeram7_256x256 tile (
              .clk    (clk),
              .ce_in  (hit),
              .we_in  (we),
              .addr_in(address[TILE_ADDR_W-1:0]),
              .wd_in  (write_line[column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (tile_out)
          );
        end
      end
    end
  endgenerate

endmodule
