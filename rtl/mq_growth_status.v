// Status finds of the growth engine. Each streamed entry is sent to the
// union-find bank of its root with one of eight search tags, and each tag's
// register holds the entry and then its answer. The engine takes the answers
// one per cycle in the order of the per-bank tag queues, bank 0 first, to sort
// the entries into growing and dormant ones.
module mq_growth_status (
    clk,
    rst_n,
    find_enable,
    stream_valid,
    stream_addr,
    stream_root,
    find_take,
    sf_valid,
    sf_ready,
    sf_addr,
    sf_tag,
    sfr_valid,
    sfr_tag,
    sfr_root,
    sfr_grow,
    result_pop,
    result_any,
    result_bank,
    result_addr,
    result_root,
    result_grow,
    idle
);

  parameter D_MAX = 17;
  parameter LSX = 0;
  `include "mq_defs.vh"

  localparam BANKS = 2;
  localparam TAG_W = 10;
  localparam SEARCHES = 8;
  localparam SEARCH_W = 3;

  input wire clk;
  input wire rst_n;
  input wire find_enable;
  input wire stream_valid;
  input wire [MQ_VADDR_W-1:0] stream_addr;
  input wire [MQ_VADDR_W-1:0] stream_root;
  output wire find_take;

  output wire [BANKS-1:0] sf_valid;
  input wire [BANKS-1:0] sf_ready;
  output wire [BANKS*MQ_VADDR_W-1:0] sf_addr;
  output wire [BANKS*TAG_W-1:0] sf_tag;
  input wire [BANKS-1:0] sfr_valid;
  input wire [BANKS*TAG_W-1:0] sfr_tag;
  input wire [BANKS*MQ_VADDR_W-1:0] sfr_root;
  input wire [BANKS-1:0] sfr_grow;

  input wire [BANKS-1:0] result_pop;
  output wire result_any;
  output wire result_bank;
  output wire [MQ_VADDR_W-1:0] result_addr;
  output wire [MQ_VADDR_W-1:0] result_root;
  output wire result_grow;
  output wire idle;

  // Free search tags
  reg [SEARCHES-1:0] search_busy_reg;
  reg [MQ_VADDR_W-1:0] search_addr_reg[0:SEARCHES-1];
  reg [SEARCH_W-1:0] search_free;
  reg search_have_free;
  integer search;

  always @(*) begin
    search_free = {SEARCH_W{1'b0}};
    search_have_free = 1'b0;
    for (search = SEARCHES - 1; search >= 0; search = search - 1) begin
      if (!search_busy_reg[search]) begin
        search_free = search[SEARCH_W-1:0];
        search_have_free = 1'b1;
      end
    end
  end

  // A find that waits for sf_ready keeps its tag, even if a lower one frees.
  reg find_hold_reg;
  reg [SEARCH_W-1:0] find_tag_reg;
  wire find_offer = find_enable && stream_valid && (search_have_free || find_hold_reg);
  wire find_bank = stream_root[0];
  wire [SEARCH_W-1:0] find_tag = find_hold_reg ? find_tag_reg : search_free;

  assign find_take = find_offer && sf_ready[find_bank];

  always @(posedge clk) begin
    if (!rst_n) begin
      find_hold_reg <= 1'b0;
    end else begin
      find_hold_reg <= find_offer && !find_take;
    end
  end

  always @(posedge clk) begin
    find_tag_reg <= find_tag;
  end

  assign sf_valid = {find_offer && find_bank, find_offer && !find_bank};
  assign sf_addr  = {stream_root, stream_root};
  assign sf_tag   = {{(TAG_W - SEARCH_W) {1'b0}}, find_tag, {(TAG_W - SEARCH_W) {1'b0}}, find_tag};

  // Answers wait in the registers of their tags, and each bank queues its tags.
  reg [MQ_VADDR_W-1:0] search_root_reg[0:SEARCHES-1];
  reg [SEARCHES-1:0] search_grow_reg;
  wire [BANKS-1:0] result_valid;
  wire [BANKS*SEARCH_W-1:0] result_tags;
  wire [BANKS-1:0] result_space;
  genvar bank_index;

  generate
    for (bank_index = 0; bank_index < BANKS; bank_index = bank_index + 1) begin : g_result
      wire [SEARCH_W:0] result_count;
      wire unused_tag = |sfr_tag[bank_index*TAG_W+SEARCH_W+:TAG_W-SEARCH_W];
      mq_fifo #(
          .DEPTH(SEARCHES),
          .WIDTH(SEARCH_W)
      ) result_fifo (
          .clk(clk),
          .rst_n(rst_n),
          .s_valid(sfr_valid[bank_index]),
          .s_ready(result_space[bank_index]),
          .s_data(sfr_tag[bank_index*TAG_W+:SEARCH_W]),
          .m_valid(result_valid[bank_index]),
          .m_ready(result_pop[bank_index]),
          .m_data(result_tags[bank_index*SEARCH_W+:SEARCH_W]),
          .count(result_count)
      );
      wire unused_count = |result_count;
    end
  endgenerate

  wire unused_result_space = |result_space;
  wire [SEARCH_W-1:0] answer_tag_0 = sfr_tag[SEARCH_W-1:0];
  wire [SEARCH_W-1:0] answer_tag_1 = sfr_tag[TAG_W+:SEARCH_W];
  wire [SEARCH_W-1:0] result_tag = result_tags[result_bank*SEARCH_W+:SEARCH_W];
  wire result_free = |(result_pop & result_valid);

  // A tag stays busy until its answer is taken.
  always @(posedge clk) begin
    if (!rst_n) begin
      search_busy_reg <= {SEARCHES{1'b0}};
    end else begin
      for (search = 0; search < SEARCHES; search = search + 1) begin
        if (find_take && (find_tag == search[SEARCH_W-1:0])) search_busy_reg[search] <= 1'b1;
        if (result_free && (result_tag == search[SEARCH_W-1:0])) search_busy_reg[search] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (find_take) search_addr_reg[find_tag] <= stream_addr;
    for (search = 0; search < SEARCHES; search = search + 1) begin
      if (sfr_valid[0] && (answer_tag_0 == search[SEARCH_W-1:0])) begin
        search_root_reg[search] <= sfr_root[MQ_VADDR_W-1:0];
        search_grow_reg[search] <= sfr_grow[0];
      end else if (sfr_valid[1] && (answer_tag_1 == search[SEARCH_W-1:0])) begin
        search_root_reg[search] <= sfr_root[MQ_VADDR_W+:MQ_VADDR_W];
        search_grow_reg[search] <= sfr_grow[1];
      end
    end
  end

  // Head of the first non-empty queue
  assign result_bank = !result_valid[0];
  assign result_any = |result_valid;
  assign result_addr = search_addr_reg[result_tag];
  assign result_root = search_root_reg[result_tag];
  assign result_grow = search_grow_reg[result_tag];
  assign idle = (search_busy_reg == {SEARCHES{1'b0}}) && !result_any;

endmodule
