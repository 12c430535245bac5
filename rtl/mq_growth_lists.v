// Frontier, dormant and touched lists of the growth engine. The frontier and
// dormant entries share one RAM, and the peeler borrows it as its search list
// during the peel phase. The touched list only appends, and it flags an
// overflow instead of dropping an entry silently.
module mq_growth_lists (
    clk,
    rst_n,
    peel_active,
    list_rd_valid,
    list_rd_index,
    list_rd_out_valid,
    list_rd_data,
    list_wr_valid,
    list_wr_index,
    list_wr_data,
    sl_valid,
    sl_write,
    sl_index,
    sl_wdata,
    sl_rvalid,
    sl_rdata,
    touched_clear,
    touched_valid,
    touched_addr,
    touched_count,
    touched_overflow,
    touched_rd_valid,
    touched_rd_index,
    touched_rd_out_valid,
    touched_rd_data,
    dl_valid,
    dl_index,
    dl_rvalid
);

  parameter D_MAX = 17;
  `include "mq_defs.vh"

  localparam LIST_DEPTH = 512;
  localparam LIST_INDEX_W = 9;
  localparam LIST_W = 2 * MQ_VADDR_W;
  localparam TOUCHED_DEPTH = 768;
  localparam TOUCHED_INDEX_W = 10;

  input wire clk;
  input wire rst_n;
  input wire peel_active;

  input wire list_rd_valid;
  input wire [LIST_INDEX_W-1:0] list_rd_index;
  output reg list_rd_out_valid;
  output reg [LIST_W-1:0] list_rd_data;
  input wire list_wr_valid;
  input wire [LIST_INDEX_W-1:0] list_wr_index;
  input wire [LIST_W-1:0] list_wr_data;

  input wire sl_valid;
  input wire sl_write;
  input wire [LIST_INDEX_W-1:0] sl_index;
  input wire [LIST_W-1:0] sl_wdata;
  output wire sl_rvalid;
  output wire [LIST_W-1:0] sl_rdata;

  input wire touched_clear;
  input wire touched_valid;
  input wire [MQ_VADDR_W-1:0] touched_addr;
  output reg [TOUCHED_INDEX_W:0] touched_count;
  output reg touched_overflow;
  input wire touched_rd_valid;
  input wire [TOUCHED_INDEX_W-1:0] touched_rd_index;
  output reg touched_rd_out_valid;
  output reg [MQ_VADDR_W-1:0] touched_rd_data;
  input wire dl_valid;
  input wire [TOUCHED_INDEX_W-1:0] dl_index;
  output reg dl_rvalid;

  // Frontier and dormant RAM, handed to the peeler in the peel phase
  wire list_read = peel_active ? (sl_valid && !sl_write) : list_rd_valid;
  wire [LIST_INDEX_W-1:0] list_read_index = peel_active ? sl_index : list_rd_index;
  wire list_write = peel_active ? (sl_valid && sl_write) : list_wr_valid;
  wire [LIST_INDEX_W-1:0] list_write_index = peel_active ? sl_index : list_wr_index;
  wire [LIST_W-1:0] list_write_data = peel_active ? sl_wdata : list_wr_data;
  wire [LIST_W-1:0] list_ram_data;
  reg list_read_reg;

  mq_ram_1r1w #(
      .DEPTH (LIST_DEPTH),
      .WIDTH (LIST_W),
      .ADDR_W(LIST_INDEX_W)
  ) list_ram (
      .clk(clk),
      .wr_en(list_write),
      .wr_addr(list_write_index),
      .wr_data(list_write_data),
      .rd_en(list_read),
      .rd_addr(list_read_index),
      .rd_data(list_ram_data)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      list_read_reg <= 1'b0;
      list_rd_out_valid <= 1'b0;
    end else begin
      list_read_reg <= list_read;
      list_rd_out_valid <= list_read_reg;
    end
  end

  always @(posedge clk) begin
    list_rd_data <= list_ram_data;
  end

  assign sl_rvalid = list_rd_out_valid;
  assign sl_rdata  = list_rd_data;

  // Touched list
  localparam [TOUCHED_INDEX_W:0] TOUCHED_FULL = TOUCHED_DEPTH;

  wire touched_write = touched_valid && (touched_count != TOUCHED_FULL);
  wire [MQ_VADDR_W-1:0] touched_ram_data;
  reg touched_read_reg;
  reg defect_read_reg;

  // the peeler reads the defect list at the head of the touched list
  wire defect_read = peel_active && dl_valid;
  wire touched_read = defect_read || (touched_rd_valid && !peel_active);
  wire [TOUCHED_INDEX_W-1:0] touched_read_index = peel_active ? dl_index : touched_rd_index;

  mq_ram_1r1w #(
      .DEPTH (TOUCHED_DEPTH),
      .WIDTH (MQ_VADDR_W),
      .ADDR_W(TOUCHED_INDEX_W)
  ) touched_ram (
      .clk(clk),
      .wr_en(touched_write),
      .wr_addr(touched_count[TOUCHED_INDEX_W-1:0]),
      .wr_data(touched_addr),
      .rd_en(touched_read),
      .rd_addr(touched_read_index),
      .rd_data(touched_ram_data)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      touched_count <= {(TOUCHED_INDEX_W + 1) {1'b0}};
      touched_overflow <= 1'b0;
      touched_read_reg <= 1'b0;
      touched_rd_out_valid <= 1'b0;
      defect_read_reg <= 1'b0;
      dl_rvalid <= 1'b0;
    end else begin
      if (touched_clear) begin
        touched_count <= {(TOUCHED_INDEX_W + 1) {1'b0}};
        touched_overflow <= 1'b0;
      end else if (touched_valid) begin
        if (touched_write) touched_count <= touched_count + 1'b1;
        else touched_overflow <= 1'b1;
      end
      touched_read_reg <= touched_rd_valid && !peel_active;
      touched_rd_out_valid <= touched_read_reg;
      defect_read_reg <= defect_read;
      dl_rvalid <= defect_read_reg;
    end
  end

  always @(posedge clk) begin
    touched_rd_data <= touched_ram_data;
  end

endmodule
