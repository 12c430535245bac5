// Union-find testbench top, driven from uf_tb.cpp
// The address inputs are 13 bits wide at every D_MAX, and only the low
// MQ_VADDR_W bits reach the unit.
/* verilator lint_off UNUSEDSIGNAL */
module uf_tb #(
    parameter int D_MAX = 17,
    parameter int LSX = 0
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        ld_valid,
    input  logic [12:0] ld_addr,
    input  logic [ 1:0] sf_valid,
    output logic [ 1:0] sf_ready,
    input  logic [12:0] sf_addr_0,
    input  logic [12:0] sf_addr_1,
    input  logic [ 9:0] sf_tag_0,
    input  logic [ 9:0] sf_tag_1,
    output logic [ 1:0] sfr_valid,
    output logic [ 9:0] sfr_tag_0,
    output logic [ 9:0] sfr_tag_1,
    output logic [12:0] sfr_root_0,
    output logic [12:0] sfr_root_1,
    output logic [ 1:0] sfr_grow,
    input  logic [ 1:0] un_valid,
    output logic [ 1:0] un_ready,
    input  logic [12:0] un_a_0,
    input  logic [12:0] un_a_1,
    input  logic [12:0] un_b_0,
    input  logic [12:0] un_b_1,
    input  logic [ 1:0] un_boundary,
    output logic        jn_valid,
    input  logic        jn_ready,
    output logic [12:0] jn_addr,
    output logic        cd_valid,
    output logic [ 1:0] cd_delta,
    output logic        cd_wake,
    output logic        uf_idle,
    input  logic [ 1:0] ra_valid,
    input  logic [ 1:0] ra_write,
    input  logic [12:0] ra_addr_0,
    input  logic [12:0] ra_addr_1,
    input  logic [15:0] ra_wdata_0,
    input  logic [15:0] ra_wdata_1,
    output logic [ 1:0] ra_rvalid,
    output logic [15:0] ra_rdata_0,
    output logic [15:0] ra_rdata_1,
    input  logic        uf_init_start,
    output logic        uf_init_done,
    output logic [ 7:0] d_max,
    output logic [ 7:0] vaddr_width,
    output logic [15:0] vertices,
    output logic [31:0] root_moves,
    output logic [31:0] hint_after_free,
    output logic [ 1:0] write_valid,
    output logic [12:0] write_vertex_0,
    output logic [12:0] write_vertex_1
);

  /* verilator lint_on UNUSEDSIGNAL */

  `include "mq_defs.vh"

  localparam int VA = MQ_VADDR_W;
  localparam int TAG_W = 10;

  // The driver sees fixed 13-bit addresses at every D_MAX
  logic [2*VA-1:0] unit_sf_addr;
  logic [2*VA-1:0] unit_sfr_root;
  logic [2*TAG_W-1:0] unit_sfr_tag;
  logic [2*VA-1:0] unit_un_a;
  logic [2*VA-1:0] unit_un_b;
  logic [VA-1:0] unit_jn_addr;

  assign unit_sf_addr = {sf_addr_1[VA-1:0], sf_addr_0[VA-1:0]};
  assign unit_un_a = {un_a_1[VA-1:0], un_a_0[VA-1:0]};
  assign unit_un_b = {un_b_1[VA-1:0], un_b_0[VA-1:0]};
  assign sfr_tag_0 = unit_sfr_tag[0+:TAG_W];
  assign sfr_tag_1 = unit_sfr_tag[TAG_W+:TAG_W];

  always_comb begin
    sfr_root_0 = '0;
    sfr_root_1 = '0;
    jn_addr = '0;
    sfr_root_0[VA-1:0] = unit_sfr_root[0+:VA];
    sfr_root_1[VA-1:0] = unit_sfr_root[VA+:VA];
    jn_addr[VA-1:0] = unit_jn_addr;
  end

  assign d_max = 8'(D_MAX);
  assign vaddr_width = 8'(VA);
  assign vertices = 16'(MQ_VERTS);

  // Roots that moved under a waiting slot, read from inside the lane
  always_ff @(posedge clk) begin
    if (!rst_n) root_moves <= '0;
    else root_moves <= root_moves + 32'(union_find.union_lane.root_moved);
  end

  // Bank writes of this cycle
  assign write_valid = union_find.bank_wr_en;
  assign write_vertex_0 = 13'(union_find.bank_wr_vertex[0+:VA]);
  assign write_vertex_1 = 13'(union_find.bank_wr_vertex[VA+:VA]);

  // Start hints whose source slot was already freed
  always_ff @(posedge clk) begin
    if (!rst_n) hint_after_free <= '0;
    else
      hint_after_free <= hint_after_free + 32'(union_find.union_lane.hint_after_free);
  end

  mq_union_find #(
      .D_MAX(D_MAX)
  ) union_find (
      .clk          (clk),
      .rst_n        (rst_n),
      .ld_valid     (ld_valid),
      .ld_addr      (ld_addr[VA-1:0]),
      .sf_valid     (sf_valid),
      .sf_ready     (sf_ready),
      .sf_addr      (unit_sf_addr),
      .sf_tag       ({sf_tag_1, sf_tag_0}),
      .sfr_valid    (sfr_valid),
      .sfr_tag      (unit_sfr_tag),
      .sfr_root     (unit_sfr_root),
      .sfr_grow     (sfr_grow),
      .un_valid     (un_valid),
      .un_ready     (un_ready),
      .un_a         (unit_un_a),
      .un_b         (unit_un_b),
      .un_boundary  (un_boundary),
      .jn_valid     (jn_valid),
      .jn_ready     (jn_ready),
      .jn_addr      (unit_jn_addr),
      .cd_valid     (cd_valid),
      .cd_delta     (cd_delta),
      .cd_wake      (cd_wake),
      .uf_idle      (uf_idle),
      .ra_valid     (ra_valid),
      .ra_write     (ra_write),
      .ra_addr      ({ra_addr_1[VA-1:0], ra_addr_0[VA-1:0]}),
      .ra_wdata     ({ra_wdata_1, ra_wdata_0}),
      .ra_rvalid    (ra_rvalid),
      .ra_rdata     ({ra_rdata_1, ra_rdata_0}),
      .uf_init_start(uf_init_start),
      .uf_init_done (uf_init_done)
  );

endmodule
