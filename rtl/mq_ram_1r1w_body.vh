// Body of the 1R1W wrappers, included after the ports and write_mask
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
    .wr_mask(write_mask),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .rd_data(rd_data)
);
`else
reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
reg [WIDTH-1:0] rd_data_reg;
integer bit_index;

// Masked write
always @(posedge clk) begin
  if (wr_en) begin
    for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin
      if (write_mask[bit_index]) mem_reg[wr_addr][bit_index] <= wr_data[bit_index];
    end
  end
end

// A read of the address being written in the same cycle returns the old word.
always @(posedge clk) begin
  if (rd_en) rd_data_reg <= mem_reg[rd_addr];
end

assign rd_data = rd_data_reg;
`endif
