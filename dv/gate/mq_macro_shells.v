// Shells with the port names of the ASAP7 memory macros that syn/mq_ram_*_macro.v
// instantiates, each on the behavioural model of its kind

module fakeram7_64x21 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 5:0] addr_in,
    input  wire [20:0] wd_in,
    output wire [20:0] rd_out
);

  mq_fakeram_model #(
      .DEPTH (64),
      .WIDTH (21),
      .ADDR_W(6)
  ) model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_64x25 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 5:0] addr_in,
    input  wire [24:0] wd_in,
    output wire [24:0] rd_out
);

  mq_fakeram_model #(
      .DEPTH (64),
      .WIDTH (25),
      .ADDR_W(6)
  ) model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_64x28 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 5:0] addr_in,
    input  wire [27:0] wd_in,
    output wire [27:0] rd_out
);

  mq_fakeram_model #(
      .DEPTH (64),
      .WIDTH (28),
      .ADDR_W(6)
  ) model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_128x64 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 6:0] addr_in,
    input  wire [63:0] wd_in,
    output wire [63:0] rd_out
);

  mq_fakeram_model #(
      .DEPTH (128),
      .WIDTH (64),
      .ADDR_W(7)
  ) model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_256x32 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 7:0] addr_in,
    input  wire [31:0] wd_in,
    output wire [31:0] rd_out
);

  mq_fakeram_model #(
      .DEPTH (256),
      .WIDTH (32),
      .ADDR_W(8)
  ) model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_256x34 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 7:0] addr_in,
    input  wire [33:0] wd_in,
    output wire [33:0] rd_out
);

  mq_fakeram_model #(
      .DEPTH (256),
      .WIDTH (34),
      .ADDR_W(8)
  ) model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_2048x39 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [10:0] addr_in,
    input  wire [38:0] wd_in,
    output wire [38:0] rd_out
);

  mq_fakeram_model #(
      .DEPTH (2048),
      .WIDTH (39),
      .ADDR_W(11)
  ) model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_64x256 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  5:0] addr_in,
    input  wire [255:0] wd_in,
    output wire [255:0] rd_out
);

  mq_fakeram_model #(
      .DEPTH (64),
      .WIDTH (256),
      .ADDR_W(6)
  ) model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_256x256 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  7:0] addr_in,
    input  wire [255:0] wd_in,
    output wire [255:0] rd_out
);

  mq_fakeram_model #(
      .DEPTH (256),
      .WIDTH (256),
      .ADDR_W(8)
  ) model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeregfile_32x46 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 4:0] raddr_in,
    output wire [45:0] rdata_out,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 4:0] waddr_in,
    input  wire [45:0] wdata_in,
    input  wire [45:0] wmask_in
);

  mq_fakeregfile_model #(
      .DEPTH (32),
      .WIDTH (46),
      .ADDR_W(5)
  ) model (
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out),
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in)
  );

endmodule

module fakeregfile_64x64 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 5:0] raddr_in,
    output wire [63:0] rdata_out,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 5:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);

  mq_fakeregfile_model #(
      .DEPTH (64),
      .WIDTH (64),
      .ADDR_W(6)
  ) model (
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out),
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in)
  );

endmodule

module fakeregfile_128x64 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 6:0] raddr_in,
    output wire [63:0] rdata_out,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);

  mq_fakeregfile_model #(
      .DEPTH (128),
      .WIDTH (64),
      .ADDR_W(7)
  ) model (
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out),
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in)
  );

endmodule
