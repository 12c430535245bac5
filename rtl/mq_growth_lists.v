// Frontier, dormant and touched lists of the growth engine. The frontier and
// dormant entries share one RAM, and the peeler borrows it as its search list
// during the peel phase. The touched list only appends, and it flags an
// overflow instead of dropping an entry silently. Both RAMs pack several
// entries into a row and write one of them through the mask.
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
    sl_rd_valid,
    sl_rd_index,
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
  parameter LSX = 0;
  `include "mq_defs.vh"

  localparam LIST_DEPTH = 512;
  localparam LIST_INDEX_W = 9;
  localparam LIST_W = 2 * MQ_VADDR_W;
  localparam TOUCHED_DEPTH = 768;
  localparam TOUCHED_INDEX_W = 10;
  localparam LIST_ROWS = LIST_DEPTH / 2;
  localparam LIST_ROW_W = 2 * LIST_W;
  localparam TOUCHED_PARTS = 4;
  localparam TOUCHED_PART_W = 2;
  localparam TOUCHED_ROWS = TOUCHED_DEPTH / TOUCHED_PARTS;
  localparam TOUCHED_ROW_W = TOUCHED_PARTS * MQ_VADDR_W;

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
  input wire sl_rd_valid;
  input wire [LIST_INDEX_W-1:0] sl_rd_index;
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
  wire list_read = peel_active ? sl_rd_valid : list_rd_valid;
  wire [LIST_INDEX_W-1:0] list_read_index = peel_active ? sl_rd_index : list_rd_index;
  wire list_write = peel_active ? (sl_valid && sl_write) : list_wr_valid;
  wire [LIST_INDEX_W-1:0] list_write_index = peel_active ? sl_index : list_wr_index;
  wire [LIST_W-1:0] list_write_data = peel_active ? sl_wdata : list_wr_data;
  wire [LIST_ROW_W-1:0] list_ram_data;
  reg list_read_reg;
  reg list_half_reg;

  // two entries a row, the write masked to one half
  wire list_write_half = list_write_index[0];
  wire [LIST_ROW_W-1:0] list_write_mask = {{LIST_W{list_write_half}}, {LIST_W{!list_write_half}}};

  mq_ram_1r1w_mask #(
      .DEPTH (LIST_ROWS),
      .WIDTH (LIST_ROW_W),
      .ADDR_W(LIST_INDEX_W - 1)
  ) list_ram (
      .clk(clk),
      .wr_en(list_write),
      .wr_addr(list_write_index[LIST_INDEX_W-1:1]),
      .wr_data({list_write_data, list_write_data}),
      .wr_mask(list_write_mask),
      .rd_en(list_read),
      .rd_addr(list_read_index[LIST_INDEX_W-1:1]),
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
    if (list_read) list_half_reg <= list_read_index[0];
    list_rd_data <= list_half_reg ? list_ram_data[LIST_ROW_W-1:LIST_W] : list_ram_data[LIST_W-1:0];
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

  // four entries a row, the write masked to one quarter
  wire [TOUCHED_PART_W-1:0] touched_write_part = touched_count[TOUCHED_PART_W-1:0];
  reg [TOUCHED_ROW_W-1:0] touched_write_mask;
  wire [TOUCHED_ROW_W-1:0] touched_ram_row;
  reg [TOUCHED_PART_W-1:0] touched_part_reg;
  integer part;

  always @(*) begin
    for (part = 0; part < TOUCHED_PARTS; part = part + 1) begin
      touched_write_mask[part*MQ_VADDR_W+:MQ_VADDR_W] = {MQ_VADDR_W{touched_write_part == part[TOUCHED_PART_W-1:0]}};
    end
  end

  mq_ram_1r1w_mask #(
      .DEPTH (TOUCHED_ROWS),
      .WIDTH (TOUCHED_ROW_W),
      .ADDR_W(TOUCHED_INDEX_W - TOUCHED_PART_W)
  ) touched_ram (
      .clk(clk),
      .wr_en(touched_write),
      .wr_addr(touched_count[TOUCHED_INDEX_W-1:TOUCHED_PART_W]),
      .wr_data({TOUCHED_PARTS{touched_addr}}),
      .wr_mask(touched_write_mask),
      .rd_en(touched_read),
      .rd_addr(touched_read_index[TOUCHED_INDEX_W-1:TOUCHED_PART_W]),
      .rd_data(touched_ram_row)
  );

  always @(posedge clk) begin
    if (touched_read) touched_part_reg <= touched_read_index[TOUCHED_PART_W-1:0];
  end

  assign touched_ram_data = touched_ram_row[touched_part_reg*MQ_VADDR_W+:MQ_VADDR_W];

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
