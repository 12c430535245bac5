// Shadow forest of the union-find words: no cycle, root sizes and parities
module mq_uf_forest_checker (
    clk,
    rst_n,
    uf_init_done,
    uf_idle,
    bank_wr_en,
    bank_wr_raw,
    bank_wr_vertex,
    bank_wr_data
);

  parameter D_MAX = 17;
  parameter LSX = 0;
  parameter STAMP_W = 32;
  `include "mq_defs.vh"

  localparam VA = MQ_VADDR_W;
  localparam SIZE_W = MQ_UF_SIZE_W;
  localparam [MQ_UF_W-1:0] DEFECT_WORD = {3'b001, {(SIZE_W - 1) {1'b0}}, 1'b1};

  input logic clk;
  input logic rst_n;
  input logic uf_init_done;
  input logic uf_idle;
  input logic [1:0] bank_wr_en;
  input logic [1:0] bank_wr_raw;
  input logic [2*VA-1:0] bank_wr_vertex;
  input logic [2*MQ_UF_W-1:0] bank_wr_data;

  // Shadow per vertex. The member count and the defect parity are kept for
  // every vertex but only mean something at a root. A child's stamp is the
  // order in which it stopped being a root, so stamps grow towards the root.
  logic [MQ_UF_W-1:0] word[MQ_VERTS];
  logic peeled[MQ_VERTS];
  logic [VA-1:0] root_of[MQ_VERTS];
  logic [SIZE_W-1:0] members[MQ_VERTS];
  logic odd[MQ_VERTS];
  logic [STAMP_W-1:0] stamp[MQ_VERTS];
  logic [STAMP_W-1:0] stamp_next;
  logic tracking;

  // Writes of this cycle
  logic [VA-1:0] vertex[2];
  logic [MQ_UF_W-1:0] data[2];
  logic [VA-1:0] parent[2];
  logic [VA-1:0] target[2];
  logic old_free[2];
  logic old_root[2];
  logic old_child[2];
  logic new_root[2];
  logic new_child[2];
  logic clear[2];
  logic mark[2];
  logic create[2];
  logic attach[2];
  logic link[2];
  logic move[2];
  logic parent_free[2];
  logic parent_root[2];
  logic same_tree[2];
  logic upward[2];
  logic reload[2];

  function automatic logic is_root(input logic [MQ_UF_W-1:0] value);
    is_root = !value[MQ_UF_CHILD_BIT] && value != '0;
  endfunction

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      vertex[b] = bank_wr_vertex[b*VA+:VA];
      data[b] = bank_wr_data[b*MQ_UF_W+:MQ_UF_W];
      parent[b] = data[b][VA-1:0];
      target[b] = root_of[parent[b]];
      old_free[b] = peeled[vertex[b]] || word[vertex[b]] == '0;
      old_root[b] = !peeled[vertex[b]] && is_root(word[vertex[b]]);
      old_child[b] = !peeled[vertex[b]] && word[vertex[b]][MQ_UF_CHILD_BIT];
      new_root[b] = is_root(data[b]);
      new_child[b] = data[b][MQ_UF_CHILD_BIT];
      parent_free[b] = peeled[parent[b]] || word[parent[b]] == '0;
      parent_root[b] = !peeled[parent[b]] && is_root(word[parent[b]]);
      same_tree[b] = root_of[parent[b]] == root_of[vertex[b]];
      upward[b] = parent_root[b] || stamp[parent[b]] > stamp[vertex[b]];

      clear[b] = bank_wr_en[b] && data[b] == '0;
      mark[b] = bank_wr_en[b] && bank_wr_raw[b] && data[b] != '0;
      create[b] = bank_wr_en[b] && !bank_wr_raw[b] && new_root[b] && old_free[b];
      attach[b] = bank_wr_en[b] && !bank_wr_raw[b] && new_child[b] && old_free[b];
      link[b] = bank_wr_en[b] && !bank_wr_raw[b] && new_child[b] && old_root[b];
      move[b] = bank_wr_en[b] && !bank_wr_raw[b] && new_child[b] && old_child[b];
      reload[b] = bank_wr_en[b] && !bank_wr_raw[b] && data[b] == DEFECT_WORD && !old_free[b];
    end
  end

  // Shadow update
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking   <= 1'b0;
      stamp_next <= '0;
      for (int v = 0; v < MQ_VERTS; v++) begin
        word[v]    <= '0;
        peeled[v]  <= 1'b0;
        root_of[v] <= VA'(v);
        members[v] <= '0;
        odd[v]     <= 1'b0;
        stamp[v]   <= '0;
      end
    end else begin
      // A load over a vertex in use leaves the forest undefined until the
      // next sweep. Only the unit testbench does that.
      if (uf_init_done) tracking <= 1'b1;
      else if (reload[0] || reload[1]) tracking <= 1'b0;
      stamp_next <= stamp_next + STAMP_W'(link[0] || attach[0]) + STAMP_W'(link[1] || attach[1]);

      // trees joined under another root
      if (link[0] || link[1]) begin
        for (int v = 0; v < MQ_VERTS; v++) begin
          if (link[0] && root_of[v] == vertex[0]) root_of[v] <= target[0];
          else if (link[1] && root_of[v] == vertex[1]) root_of[v] <= target[1];
        end
      end

      // Counts at the receiving roots. When both banks feed one root in the
      // same cycle, each write adds both shares so either one is right.
      for (int b = 0; b < 2; b++) begin
        if (attach[b] || link[b]) begin
          members[target[b]] <= members[target[b]] + (attach[b] ? SIZE_W'(1) : members[vertex[b]]) +
              ((attach[1-b] || link[1-b]) && target[1-b] == target[b] ?
               (attach[1-b] ? SIZE_W'(1) : members[vertex[1-b]]) : SIZE_W'(0));
          odd[target[b]] <= odd[target[b]] ^ (link[b] && odd[vertex[b]]) ^
              (link[1-b] && target[1-b] == target[b] && odd[vertex[1-b]]);
        end
      end

      // the written vertex itself
      for (int b = 0; b < 2; b++) begin
        if (bank_wr_en[b]) begin
          word[vertex[b]]   <= data[b];
          peeled[vertex[b]] <= mark[b];
        end
        if (clear[b] || create[b]) begin
          root_of[vertex[b]] <= vertex[b];
          members[vertex[b]] <= SIZE_W'(create[b]);
          odd[vertex[b]]     <= create[b] && data[b][MQ_UF_PARITY_BIT];
          stamp[vertex[b]]   <= '0;
        end
        if (attach[b]) root_of[vertex[b]] <= target[b];
        if (attach[b] || link[b]) stamp[vertex[b]] <= stamp_next + STAMP_W'(b);
      end
    end
  end

  // Root words against their members, each time the unit goes idle
  function automatic logic sums_differ(input [VA-1:0] v);
    sums_differ = word[v][SIZE_W-1:0] != members[v] || word[v][MQ_UF_PARITY_BIT] != odd[v] ||
        root_of[v] != v;
  endfunction

  logic idle_last;
  logic roots_checked;
  logic roots_match;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle_last     <= 1'b0;
      roots_checked <= 1'b0;
      roots_match   <= 1'b1;
    end else begin
      idle_last     <= uf_idle;
      roots_checked <= 1'b0;
      if (tracking && uf_idle && !idle_last) begin
        roots_checked <= 1'b1;
        roots_match   <= 1'b1;
        for (int v = 0; v < MQ_VERTS; v++) begin
          if (!peeled[v] && is_root(word[v]) && sums_differ(VA'(v))) roots_match <= 1'b0;
        end
      end
    end
  end

  a_forest_root_sums :
  assert property (@(posedge clk) disable iff (!rst_n) !roots_checked || roots_match);

  // Every link and halving write
  for (genvar b = 0; b < 2; b++) begin : g_write
    wire lane_write = tracking && bank_wr_en[b] && !bank_wr_raw[b];

    a_forest_child_stays :
    assert property (@(posedge clk) disable iff (!rst_n) !(lane_write && old_child[b] && !clear[b] && !reload[b]) || new_child[b]);

    a_forest_parent_in_window :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(lane_write && new_child[b]) || (int'(parent[b]) < MQ_VERTS && !parent_free[b]));

    a_forest_link_to_root :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(tracking && (attach[b] || link[b])) || (parent_root[b] && target[b] == parent[b]));

    a_forest_no_cycle :
    assert property (@(posedge clk) disable iff (!rst_n) !(tracking && link[b]) || target[b] != vertex[b]);

    a_forest_halving_up :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(tracking && move[b]) || (same_tree[b] && upward[b]));
  end

  // Two links in one cycle never share a root.
  a_forest_links_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(tracking && (attach[0] || link[0]) && (attach[1] || link[1])) ||
      (vertex[0] != target[1] && vertex[1] != target[0]));

endmodule
