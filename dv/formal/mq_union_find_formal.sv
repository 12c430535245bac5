// Formal harness for the union-find forest, driven as the growth engine drives it
module mq_union_find_formal (
    clk,
    rst_n,
    ld_valid,
    ld_addr,
    un_valid,
    un_a,
    un_b,
    un_boundary,
    jn_ready
);

  parameter D_MAX = 3;
  parameter LSX = 0;
  // 1 ties the second union port idle
  parameter PORTS_USED = 2;
  `include "mq_defs.vh"

  localparam TAG_W = 10;
  localparam VA = MQ_VADDR_W;

  input logic clk;
  input logic rst_n;
  input logic ld_valid;
  input logic [VA-1:0] ld_addr;
  input logic [1:0] un_valid;
  input logic [2*VA-1:0] un_a;
  input logic [2*VA-1:0] un_b;
  input logic [1:0] un_boundary;
  input logic jn_ready;

  logic [1:0] sf_ready;
  logic [1:0] sfr_valid;
  logic [2*TAG_W-1:0] sfr_tag;
  logic [2*VA-1:0] sfr_root;
  logic [1:0] sfr_grow;
  logic [1:0] un_ready;
  logic jn_valid;
  logic [VA-1:0] jn_addr;
  logic cd_valid;
  logic [1:0] cd_delta;
  logic cd_wake;
  logic uf_idle;
  logic ra_rvalid;
  logic [MQ_UF_W-1:0] ra_rdata;
  logic uf_init_done;
  logic [1:0] un_driven;

  assign un_driven = PORTS_USED == 1 ? {1'b0, un_valid[0]} : un_valid;

  // Reset in the first cycle. The solver starts every trace from this
  // initial value, which is how the first cycle is found.
  /* verilator lint_off PROCASSINIT */
  logic started = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started)
      assume (!rst_n);
      else assume (rst_n);
  end

  // The trace starts from zeroed memory, the state after a sweep, which
  // saves the sweep's cycles of depth. The checker starts tracking in the
  // first cycle out of reset.
  logic ready;

  always_ff @(posedge clk) begin
    if (!rst_n) ready <= 1'b0;
    else ready <= 1'b1;
  end

  mq_union_find #(
      .D_MAX(D_MAX)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .ld_valid     (ld_valid),
      .ld_addr      (ld_addr),
      .sf_valid     (2'b00),
      .sf_ready     (sf_ready),
      .sf_addr      ('0),
      .sf_tag       ('0),
      .sfr_valid    (sfr_valid),
      .sfr_tag      (sfr_tag),
      .sfr_root     (sfr_root),
      .sfr_grow     (sfr_grow),
      .un_valid     (un_driven),
      .un_ready     (un_ready),
      .un_a         (un_a),
      .un_b         (un_b),
      .un_boundary  (un_boundary),
      .jn_valid     (jn_valid),
      .jn_ready     (jn_ready),
      .jn_addr      (jn_addr),
      .cd_valid     (cd_valid),
      .cd_delta     (cd_delta),
      .cd_wake      (cd_wake),
      .uf_idle      (uf_idle),
      .ra_valid     (1'b0),
      .ra_write     (1'b0),
      .ra_addr      ('0),
      .ra_wdata     ('0),
      .ra_rvalid    (ra_rvalid),
      .ra_rdata     (ra_rdata),
      .uf_init_start(1'b0),
      .uf_init_done (uf_init_done)
  );

  wire unused = ^{uf_init_done, sf_ready, sfr_valid, sfr_tag, sfr_root, sfr_grow, jn_addr, cd_delta, cd_wake, ra_rvalid, ra_rdata};

  mq_uf_forest_checker #(
      .D_MAX  (D_MAX),
      .STAMP_W(5)
  ) forest_checker (
      .clk           (clk),
      .rst_n         (rst_n),
      .uf_init_done  (rst_n && !ready),
      .uf_idle       (uf_idle),
      .bank_wr_en    (dut.bank_wr_en),
      .bank_wr_raw   (dut.bank_wr_raw),
      .bank_wr_vertex(dut.bank_wr_vertex),
      .bank_wr_data  (dut.bank_wr_data)
  );

  // Defects are loaded before the first union, each detector once
  logic [MQ_VERTS-1:0] loaded;
  logic unions_begun;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loaded       <= '0;
      unions_begun <= 1'b0;
    end else begin
      if (ld_valid) loaded[ld_addr] <= 1'b1;
      if (|un_driven) unions_begun <= 1'b1;
    end
  end

  // Held requests
  logic [1:0] un_wait;
  logic [2*VA-1:0] un_a_last;
  logic [2*VA-1:0] un_b_last;
  logic [1:0] un_boundary_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      un_wait <= '0;
    end else begin
      un_wait <= un_driven & ~un_ready;
    end
    un_a_last        <= un_a;
    un_b_last        <= un_b;
    un_boundary_last <= un_boundary;
  end

  // Growth engine contract, from the reset cycle on
  always_comb begin
    assume (!(ld_valid && (!ready || unions_begun || loaded[ld_addr] || int'(ld_addr) >= MQ_VERTS)));
    for (int port = 0; port < 2; port++) begin
      assume (!(un_driven[port] && (!ready || ld_valid)));
      assume (!un_driven[port] || (int'(un_a[port*VA+:VA]) < MQ_VERTS && loaded[un_a[port*VA+:VA]]));
      assume (!un_driven[port] || (int'(un_b[port*VA+:VA]) < MQ_VERTS && un_b[port*VA+:VA] != un_a[port*VA+:VA]));
      assume (!un_wait[port] || (un_driven[port] && un_a[port*VA+:VA] == un_a_last[port*VA+:VA] &&
                                   un_b[port*VA+:VA] == un_b_last[port*VA+:VA] &&
                                   un_boundary[port] == un_boundary_last[port]));
    end
  end

  // Reachability
  logic linked;
  logic joined;
  logic followed;
  logic unite;
  logic [1:0] ports_taken;
  logic [1:0] unions_taken;
  logic [1:0] links_made;

  assign unite = forest_checker.link[0] || forest_checker.link[1] || forest_checker.attach[0] || forest_checker.attach[1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      linked <= 1'b0;
      joined <= 1'b0;
      followed <= 1'b0;
      ports_taken <= 2'b00;
      unions_taken <= 2'd0;
      links_made <= 2'd0;
    end else begin
      if (forest_checker.link[0] || forest_checker.link[1]) linked <= 1'b1;
      if (forest_checker.attach[0] || forest_checker.attach[1]) joined <= 1'b1;
      if (linked && unite) followed <= 1'b1;
      ports_taken <= ports_taken | (un_driven & un_ready);
      if (|(un_driven & un_ready) && unions_taken != 2'd3) unions_taken <= unions_taken + 2'd1;
      if ((forest_checker.link[0] || forest_checker.link[1]) && links_made != 2'd3)
        links_made <= links_made + 2'd1;
    end
  end

  always_comb begin
    if (started && rst_n) begin
      cover (forest_checker.roots_checked && linked);
      cover (forest_checker.roots_checked && joined);
      if (PORTS_USED == 1) cover (forest_checker.roots_checked && followed);
      // One union from each port, each linking two roots, then the check at idle
      if (PORTS_USED == 2) begin
        cover (ports_taken == 2'b11 && unions_taken == 2'd2 && links_made == 2'd2);
        cover (forest_checker.roots_checked && ports_taken == 2'b11 && unions_taken == 2'd2 && links_made == 2'd2);
      end
    end
  end

endmodule
