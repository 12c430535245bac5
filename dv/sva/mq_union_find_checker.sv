// Bound checker for mq_union_find
module mq_union_find_checker (
    clk,
    rst_n,
    ld_valid,
    ld_addr,
    sf_valid,
    sf_ready,
    sf_addr,
    sf_tag,
    un_valid,
    un_ready,
    un_a,
    un_b,
    un_boundary,
    jn_valid,
    jn_ready,
    jn_addr,
    cd_valid,
    cd_delta,
    cd_wake,
    uf_idle,
    ra_valid,
    ra_write,
    ra_addr,
    init_busy,
    lane_busy,
    lane_wr_request,
    lane_wr_link,
    lane_wr_addr,
    lane_wr_data,
    lane_wr_grant,
    bank_wr_en,
    bank_wr_raw,
    bank_wr_vertex,
    bank_wr_data,
    bank_rd_en,
    bank_rd_addr,
    bank_word
);

  parameter D_MAX = 17;
  parameter LSX = 0;
  `include "mq_defs.vh"

  localparam TAG_W = 10;
  localparam VA = MQ_VADDR_W;
  localparam BANK_W = VA - 1;

  input logic clk;
  input logic rst_n;
  input logic ld_valid;
  input logic [VA-1:0] ld_addr;
  input logic [1:0] sf_valid;
  input logic [1:0] sf_ready;
  input logic [2*VA-1:0] sf_addr;
  input logic [2*TAG_W-1:0] sf_tag;
  input logic [1:0] un_valid;
  input logic [1:0] un_ready;
  input logic [2*VA-1:0] un_a;
  input logic [2*VA-1:0] un_b;
  input logic [1:0] un_boundary;
  input logic jn_valid;
  input logic jn_ready;
  input logic [VA-1:0] jn_addr;
  input logic cd_valid;
  input logic [1:0] cd_delta;
  input logic cd_wake;
  input logic uf_idle;
  input logic [1:0] ra_valid;
  input logic [1:0] ra_write;
  input logic [2*VA-1:0] ra_addr;
  input logic init_busy;
  input logic lane_busy;
  input logic [1:0] lane_wr_request;
  input logic [1:0] lane_wr_link;
  input logic [2*VA-1:0] lane_wr_addr;
  input logic [2*MQ_UF_W-1:0] lane_wr_data;
  input logic [1:0] lane_wr_grant;
  input logic [1:0] bank_wr_en;
  input logic [1:0] bank_wr_raw;
  input logic [2*VA-1:0] bank_wr_vertex;
  input logic [2*MQ_UF_W-1:0] bank_wr_data;
  input logic [1:0] bank_rd_en;
  input logic [2*BANK_W-1:0] bank_rd_addr;
  input logic [2*MQ_UF_W-1:0] bank_word;

  // Last cycle's handshakes
  logic [1:0] un_wait;
  logic [2*VA-1:0] un_a_last;
  logic [2*VA-1:0] un_b_last;
  logic [1:0] un_boundary_last;
  logic [1:0] sf_wait;
  logic [2*VA-1:0] sf_addr_last;
  logic [2*TAG_W-1:0] sf_tag_last;
  logic jn_wait;
  logic [VA-1:0] jn_addr_last;
  logic union_taken;
  logic union_both_last;
  logic [1:0] union_ready_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      un_wait <= 2'b00;
      sf_wait <= 2'b00;
      jn_wait <= 1'b0;
      union_taken <= 1'b0;
      union_both_last <= 1'b0;
      union_ready_last <= 2'b00;
    end else begin
      un_wait <= un_valid & ~un_ready;
      sf_wait <= sf_valid & ~sf_ready;
      jn_wait <= jn_valid && !jn_ready;
      union_taken <= |(un_valid & un_ready);
      if (|(un_valid & un_ready)) begin
        union_both_last  <= &un_valid;
        union_ready_last <= un_ready;
      end
    end
    un_a_last <= un_a;
    un_b_last <= un_b;
    un_boundary_last <= un_boundary;
    sf_addr_last <= sf_addr;
    sf_tag_last <= sf_tag;
    jn_addr_last <= jn_addr;
  end

  // Shadow of every word, with the words the raw port wrote marked
  logic [MQ_UF_W-1:0] shadow[MQ_VERTS];
  logic shadow_known[MQ_VERTS];
  logic shadow_raw[MQ_VERTS];
  logic [1:0] read1_valid;
  logic [1:0] read1_known;
  logic [1:0] read1_raw;
  logic [2*MQ_UF_W-1:0] read1_word;
  logic [1:0] read2_valid;
  logic [1:0] read2_known;
  logic [1:0] read2_raw;
  logic [2*MQ_UF_W-1:0] read2_word;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int vertex = 0; vertex < MQ_VERTS; vertex++) shadow_known[vertex] <= 1'b0;
    end else begin
      for (int index = 0; index < 2; index++) begin
        if (bank_wr_en[index]) begin
          shadow[bank_wr_vertex[index*VA+:VA]] <= bank_wr_data[index*MQ_UF_W+:MQ_UF_W];
          shadow_known[bank_wr_vertex[index*VA+:VA]] <= 1'b1;
          shadow_raw[bank_wr_vertex[index*VA+:VA]] <= bank_wr_raw[index];
        end
      end
    end
  end

  // The lane writes links and halving steps in either bank. A link never
  // lands on a child, and a root it rewrites keeps or grows its size. These
  // fail when the lane decides on a stale word.
  for (genvar bank = 0; bank < 2; bank++) begin : g_lane_write
    wire [VA-1:0] write_addr = lane_wr_addr[bank*VA+:VA];
    wire [MQ_UF_W-1:0] write_data = lane_wr_data[bank*MQ_UF_W+:MQ_UF_W];
    wire [MQ_UF_W-1:0] old_word = shadow[write_addr];
    wire link_write = lane_wr_grant[bank] && lane_wr_link[bank] && shadow_known[write_addr];

    a_link_over_root_or_free :
    assert property (@(posedge clk) disable iff (!rst_n) !link_write || !old_word[MQ_UF_CHILD_BIT]);

    a_link_root_size_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(link_write && !write_data[MQ_UF_CHILD_BIT] && old_word != '0)
        || write_data[MQ_UF_SIZE_W-1:0] >= old_word[MQ_UF_SIZE_W-1:0]);

    a_halve_over_child :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(lane_wr_grant[bank] && !lane_wr_link[bank] && shadow_known[write_addr])
        || (old_word[MQ_UF_CHILD_BIT] && write_data[MQ_UF_CHILD_BIT]));

    a_write_grant_requested :
    assert property (@(posedge clk) disable iff (!rst_n) !lane_wr_grant[bank] || lane_wr_request[bank]);

    a_write_request_bank :
    assert property (@(posedge clk) disable iff (!rst_n) !lane_wr_request[bank] || write_addr[0] == bank[0]);
  end

  genvar side;
  generate
    for (side = 0; side < 2; side = side + 1) begin : g_side
      wire [MQ_UF_W-1:0] word = bank_wr_data[side*MQ_UF_W+:MQ_UF_W];
      wire root_word = !word[MQ_UF_CHILD_BIT] && (word != '0);

      // Handshakes
      a_union_held :
      assert property (@(posedge clk) disable iff (!rst_n)
        !un_wait[side] || (un_valid[side] && un_a[side*VA+:VA] == un_a_last[side*VA+:VA]
          && un_b[side*VA+:VA] == un_b_last[side*VA+:VA] && un_boundary[side] == un_boundary_last[side]));

      a_status_held :
      assert property (@(posedge clk) disable iff (!rst_n)
        !sf_wait[side] || (sf_valid[side] && sf_addr[side*VA+:VA] == sf_addr_last[side*VA+:VA]
          && sf_tag[side*TAG_W+:TAG_W] == sf_tag_last[side*TAG_W+:TAG_W]));

      // Banks
      a_bank_parity :
      assert property (@(posedge clk) disable iff (!rst_n)
        !bank_wr_en[side] || bank_wr_vertex[side*VA] == side[0]);

      wire [VA-1:0] read_vertex = {bank_rd_addr[side*BANK_W+:BANK_W], side[0]};
      wire [MQ_UF_W-1:0] read_word = bank_word[side*MQ_UF_W+:MQ_UF_W];
      wire read_root = !read_word[MQ_UF_CHILD_BIT] && (read_word != '0);

      // Shadow memory. A read must return what the shadow held in its issue
      // cycle, because a read next to a write of the same word gets the old
      // word.
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          read1_valid[side] <= 1'b0;
          read2_valid[side] <= 1'b0;
        end else begin
          read1_valid[side] <= bank_rd_en[side];
          read2_valid[side] <= read1_valid[side];
        end
        read1_known[side] <= shadow_known[read_vertex];
        read1_raw[side] <= shadow_raw[read_vertex];
        read1_word[side*MQ_UF_W+:MQ_UF_W] <= shadow[read_vertex];
        read2_known[side] <= read1_known[side];
        read2_raw[side] <= read1_raw[side];
        read2_word[side*MQ_UF_W+:MQ_UF_W] <= read1_word[side*MQ_UF_W+:MQ_UF_W];
      end

      a_read_matches_shadow :
      assert property (@(posedge clk) disable iff (!rst_n)
        !(read2_valid[side] && read2_known[side]) || read_word == read2_word[side*MQ_UF_W+:MQ_UF_W]);

      a_written_root_size :
      assert property (@(posedge clk) disable iff (!rst_n)
        !(bank_wr_en[side] && !bank_wr_raw[side] && root_word) || word[MQ_UF_SIZE_W-1:0] != '0);

      a_read_root_size :
      assert property (@(posedge clk) disable iff (!rst_n)
        !(read2_valid[side] && read2_known[side] && !read2_raw[side] && read_root)
          || read_word[MQ_UF_SIZE_W-1:0] != '0);
    end
  endgenerate

  a_join_held :
  assert property (@(posedge clk) disable iff (!rst_n) !jn_wait || (jn_valid && jn_addr == jn_addr_last));

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {un_ready, sf_ready, jn_valid, cd_valid, uf_idle}
  ));

  // Port turns. While both ports wait, the lane takes them in turn, so a
  // port that streams unions on one root cannot hold back the other.
  a_union_turns :
  assert property (@(posedge clk) disable iff (!rst_n)
    !((&un_valid) && (|un_ready) && union_both_last) || un_ready != union_ready_last);

  // Idle
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !uf_idle || (!lane_busy && !jn_valid && !cd_valid));

  a_idle_after_union :
  assert property (@(posedge clk) disable iff (!rst_n) !union_taken || !uf_idle);

  // Events
  a_wake_keeps_count :
  assert property (@(posedge clk) disable iff (!rst_n) !(cd_valid && cd_wake) || cd_delta == 2'b00);

  // Use rules of the callers
  a_raw_while_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !(|ra_valid) || uf_idle);

  a_load_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) !ld_valid || int'(ld_addr) < MQ_VERTS);

  a_no_access_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) !(init_busy && (ld_valid || (|ra_valid))));

  for (genvar bank = 0; bank < 2; bank++) begin : g_raw
    wire [VA-1:0] raw_addr = ra_addr[bank*VA+:VA];

    a_raw_port_bank :
    assert property (@(posedge clk) disable iff (!rst_n) !ra_valid[bank] || raw_addr[0] == bank[0]);

    a_load_raw_apart :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(ld_valid && ra_valid[bank] && ra_write[bank] && ld_addr[0] == bank[0]));

    a_raw_in_window :
    assert property (@(posedge clk) disable iff (!rst_n) !ra_valid[bank] || int'(raw_addr) < MQ_VERTS);
  end

endmodule
