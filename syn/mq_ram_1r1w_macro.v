// Maps mq_ram_1r1w and mq_ram_1r1w_mask onto the ASAP7 fakeregfile macros for
// the OpenROAD flow. One shape is chosen at elaboration and tiled in rows by
// depth and in columns by width. Every tile sees the low address bits, the high
// bits enable one row for each port, and a row select registered with the read
// picks the read data a cycle later.
module mq_ram_1r1w_macro #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 32,
    parameter ADDR_W = 6
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire [ WIDTH-1:0] wr_mask,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

  // Shape table
  localparam SHAPE_32X46 = 0;
  localparam SHAPE_64X64 = 1;
  localparam SHAPE_128X64 = 2;
  localparam SHAPE_COUNT = 3;

  function integer shape_depth;
    input integer shape;
    case (shape)
      SHAPE_32X46: shape_depth = 32;
      SHAPE_64X64: shape_depth = 64;
      default:     shape_depth = 128;
    endcase
  endfunction

  function integer shape_width;
    input integer shape;
    case (shape)
      SHAPE_32X46: shape_width = 46;
      default:     shape_width = 64;
    endcase
  endfunction

  // Macro outline plus the 2 um placement halo on each side, in 0.01 um^2
  function integer shape_footprint;
    input integer shape;
    case (shape)
      SHAPE_32X46: shape_footprint = 21008;
      SHAPE_64X64: shape_footprint = 39680;
      default: shape_footprint = 46624;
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
  wire [TILE_ADDR_W+ROW_W-1:0] write_address = wr_addr;
  wire [TILE_ADDR_W+ROW_W-1:0] read_address = rd_addr;
  wire [LINE_W-1:0] write_line = wr_data;
  wire [LINE_W-1:0] write_mask = wr_mask;
  wire [LINE_W-1:0] read_line[0:ROWS-1];
  reg [ROW_W-1:0] read_row_reg;

  // The block relies on old-word reads when a read meets a write and on output
  // held between reads. The fakeregfile macros define neither, so both are assumed.
  always @(posedge clk) begin
    if (rd_en) read_row_reg <= read_address[TILE_ADDR_W+:ROW_W];
  end

  assign rd_data = read_line[read_row_reg][WIDTH-1:0];

  genvar row;
  genvar column;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      wire write_hit = wr_en && write_address[TILE_ADDR_W+:ROW_W] == row;
      wire read_hit = rd_en && read_address[TILE_ADDR_W+:ROW_W] == row;

      for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
        wire [TILE_WIDTH-1:0] tile_out;

        assign read_line[row][column*TILE_WIDTH+:TILE_WIDTH] = tile_out;

        if (SHAPE == SHAPE_32X46) begin : g_32x46
          fakeregfile_32x46 tile (
              .rclk     (clk),
              .ren_in   (read_hit),
              .raddr_in (read_address[TILE_ADDR_W-1:0]),
              .rdata_out(tile_out),
              .wclk     (clk),
              .wen_in   (write_hit),
              .waddr_in (write_address[TILE_ADDR_W-1:0]),
              .wdata_in (write_line[column*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in (write_mask[column*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (SHAPE == SHAPE_64X64) begin : g_64x64
          fakeregfile_64x64 tile (
              .rclk     (clk),
              .ren_in   (read_hit),
              .raddr_in (read_address[TILE_ADDR_W-1:0]),
              .rdata_out(tile_out),
              .wclk     (clk),
              .wen_in   (write_hit),
              .waddr_in (write_address[TILE_ADDR_W-1:0]),
              .wdata_in (write_line[column*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in (write_mask[column*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (SHAPE == SHAPE_128X64) begin : g_128x64
          fakeregfile_128x64 tile (
              .rclk     (clk),
              .ren_in   (read_hit),
              .raddr_in (read_address[TILE_ADDR_W-1:0]),
              .rdata_out(tile_out),
              .wclk     (clk),
              .wen_in   (write_hit),
              .waddr_in (write_address[TILE_ADDR_W-1:0]),
              .wdata_in (write_line[column*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in (write_mask[column*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end
    end
  endgenerate

endmodule
