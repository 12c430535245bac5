// Union-find unit of the growth engine. The vertex words sit in two banks by
// address parity, four words to a 64-bit row, and one union lane, two status
// find engines, the load port, the raw ports and the init sweep share their
// read and write ports. Load, raw and sweep accesses have fixed timing and
// always win, and the lane and status engines take turns on what is left. The
// two union ports take turns into the one lane.
module mq_union_find (
    clk,
    rst_n,
    ld_valid,
    ld_addr,
    sf_valid,
    sf_ready,
    sf_addr,
    sf_tag,
    sfr_valid,
    sfr_tag,
    sfr_root,
    sfr_grow,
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
    ra_wdata,
    ra_rvalid,
    ra_rdata,
    uf_init_start,
    uf_init_done
);

  parameter D_MAX = 17;
  parameter LSX = 0;
  `include "mq_defs.vh"

  localparam TAG_W = 10;
  localparam PORTS = 2;
  localparam BANKS = 2;
  localparam READERS = 3;
  localparam UNION_SLOTS = 2;
  localparam BANK_DEPTH = MQ_VERTS / 2;
  localparam BANK_W = $clog2(BANK_DEPTH);
  localparam JOIN_DEPTH = 2;
  localparam JOIN_COUNT_W = 2;
  localparam ROW_WORDS = 4;
  localparam SELECT_W = 2;
  localparam ROW_W = ROW_WORDS * MQ_UF_W;
  localparam ROW_DEPTH = (BANK_DEPTH + ROW_WORDS - 1) / ROW_WORDS;
  localparam ROW_ADDR_W = BANK_W - SELECT_W;
  localparam [BANK_W-1:0] LAST_WORD = BANK_DEPTH[BANK_W-1:0] - 1'b1;
  localparam [MQ_UF_W-1:0] FREE_WORD = {MQ_UF_W{1'b0}};
  localparam [MQ_UF_W-1:0] DEFECT_WORD = {3'b001, {(MQ_UF_SIZE_W - 1) {1'b0}}, 1'b1};

  input wire clk;
  input wire rst_n;

  // load
  input wire ld_valid;
  input wire [MQ_VADDR_W-1:0] ld_addr;

  // status find, one port per bank
  input wire [BANKS-1:0] sf_valid;
  output wire [BANKS-1:0] sf_ready;
  input wire [BANKS*MQ_VADDR_W-1:0] sf_addr;
  input wire [BANKS*TAG_W-1:0] sf_tag;
  output wire [BANKS-1:0] sfr_valid;
  output wire [BANKS*TAG_W-1:0] sfr_tag;
  output wire [BANKS*MQ_VADDR_W-1:0] sfr_root;
  output wire [BANKS-1:0] sfr_grow;

  // union lanes
  input wire [PORTS-1:0] un_valid;
  output wire [PORTS-1:0] un_ready;
  input wire [PORTS*MQ_VADDR_W-1:0] un_a;
  input wire [PORTS*MQ_VADDR_W-1:0] un_b;
  input wire [PORTS-1:0] un_boundary;

  // join and cluster delta events
  output wire jn_valid;
  input wire jn_ready;
  output wire [MQ_VADDR_W-1:0] jn_addr;
  output wire cd_valid;
  output wire [1:0] cd_delta;
  output wire cd_wake;
  output wire uf_idle;

  // raw access, one port per bank
  input wire [BANKS-1:0] ra_valid;
  input wire [BANKS-1:0] ra_write;
  input wire [BANKS*MQ_VADDR_W-1:0] ra_addr;
  input wire [BANKS*MQ_UF_W-1:0] ra_wdata;
  output wire [BANKS-1:0] ra_rvalid;
  output wire [BANKS*MQ_UF_W-1:0] ra_rdata;

  // sweep
  input wire uf_init_start;
  output wire uf_init_done;

  integer index;

  // Banks
  reg [BANKS-1:0] bank_rd_en;
  reg [BANKS*BANK_W-1:0] bank_rd_addr;
  reg [BANKS-1:0] bank_wr_en;
  reg [BANKS*MQ_UF_W-1:0] bank_wr_data;
  reg [MQ_UF_W-1:0] bank_word_reg[0:BANKS-1];

  reg [BANKS*MQ_VADDR_W-1:0] bank_wr_vertex;

  // Only the bound checker reads these.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [BANKS-1:0] bank_wr_raw;
  wire [BANKS-1:0] lane_wr_link;
  /* verilator lint_on UNUSEDSIGNAL */

  // Four words share a row of the bank, written through the mask and picked
  // from the row by the select registered with the read.
  reg [SELECT_W-1:0] read_select_reg[0:BANKS-1];
  reg [ROW_W-1:0] bank_wr_mask[0:BANKS-1];
  wire [ROW_W-1:0] bank_row[0:BANKS-1];
  integer word;

  always @(*) begin
    for (index = 0; index < BANKS; index = index + 1) begin
      for (word = 0; word < ROW_WORDS; word = word + 1) begin
        bank_wr_mask[index][word*MQ_UF_W+:MQ_UF_W] = {MQ_UF_W{bank_wr_vertex[index*MQ_VADDR_W+1+:SELECT_W] == word[SELECT_W-1:0]}};
      end
    end
  end

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      mq_ram_1r1w_mask #(
          .DEPTH (ROW_DEPTH),
          .WIDTH (ROW_W),
          .ADDR_W(ROW_ADDR_W)
      ) words (
          .clk    (clk),
          .wr_en  (bank_wr_en[bank]),
          .wr_addr(bank_wr_vertex[bank*MQ_VADDR_W+1+SELECT_W+:ROW_ADDR_W]),
          .wr_data({ROW_WORDS{bank_wr_data[bank*MQ_UF_W+:MQ_UF_W]}}),
          .wr_mask(bank_wr_mask[bank]),
          .rd_en  (bank_rd_en[bank]),
          .rd_addr(bank_rd_addr[bank*BANK_W+SELECT_W+:ROW_ADDR_W]),
          .rd_data(bank_row[bank])
      );

      always @(posedge clk) begin
        if (bank_rd_en[bank]) read_select_reg[bank] <= bank_rd_addr[bank*BANK_W+:SELECT_W];
        bank_word_reg[bank] <= bank_row[bank][read_select_reg[bank]*MQ_UF_W+:MQ_UF_W];
      end
    end
  endgenerate

  wire [2*MQ_UF_W-1:0] bank_word = {bank_word_reg[1], bank_word_reg[0]};

  // Lane read data. A read returns the word as it was before the writes of
  // its own cycle and the next, so we forward those two writes here, and the
  // lanes see every write up to the cycle before their data arrives. The
  // write of the issue cycle is compared a cycle later from registers, to
  // keep both arbiters off the compare.
  reg [BANK_W-1:0] read1_addr_reg[0:BANKS-1];
  reg [BANKS-1:0] write1_valid_reg;
  reg [BANK_W-1:0] write1_addr_reg[0:BANKS-1];
  reg [BANKS-1:0] forward2_valid_reg;
  reg [MQ_UF_W-1:0] forward1_data_reg[0:BANKS-1];
  reg [MQ_UF_W-1:0] forward2_data_reg[0:BANKS-1];
  reg [BANKS-1:0] write_hits_issue;
  reg [BANKS-1:0] write_hits_flight;
  reg [2*MQ_UF_W-1:0] lane_word;

  // The lanes snoop the registered write.
  wire [BANKS*MQ_VADDR_W-1:0] write1_vertex = {write1_addr_reg[1], 1'b1, write1_addr_reg[0], 1'b0};
  wire [BANKS*MQ_UF_W-1:0] write1_data = {forward1_data_reg[1], forward1_data_reg[0]};

  always @(*) begin
    for (index = 0; index < BANKS; index = index + 1) begin
      write_hits_issue[index] = write1_valid_reg[index] && (write1_addr_reg[index] == read1_addr_reg[index]);
      write_hits_flight[index] = bank_wr_en[index] && (bank_wr_vertex[index*MQ_VADDR_W+1+:BANK_W] == read1_addr_reg[index]);
      lane_word[index*MQ_UF_W+:MQ_UF_W] = forward2_valid_reg[index] ? forward2_data_reg[index] : bank_word_reg[index];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      write1_valid_reg   <= {BANKS{1'b0}};
      forward2_valid_reg <= {BANKS{1'b0}};
    end else begin
      write1_valid_reg   <= bank_wr_en;
      forward2_valid_reg <= write_hits_flight | write_hits_issue;
    end
  end

  always @(posedge clk) begin
    for (index = 0; index < BANKS; index = index + 1) begin
      read1_addr_reg[index] <= bank_rd_addr[index*BANK_W+:BANK_W];
      write1_addr_reg[index] <= bank_wr_vertex[index*MQ_VADDR_W+1+:BANK_W];
      forward1_data_reg[index] <= bank_wr_data[index*MQ_UF_W+:MQ_UF_W];
      forward2_data_reg[index] <= write_hits_flight[index] ? bank_wr_data[index*MQ_UF_W+:MQ_UF_W] : forward1_data_reg[index];
    end
  end

  // Init sweep
  reg init_busy_reg;
  reg init_done_reg;
  reg [BANK_W-1:0] init_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_busy_reg <= 1'b0;
      init_done_reg <= 1'b0;
      init_addr_reg <= {BANK_W{1'b0}};
    end else begin
      init_done_reg <= 1'b0;
      if (init_busy_reg) begin
        init_addr_reg <= init_addr_reg + 1'b1;
        if (init_addr_reg == LAST_WORD) begin
          init_busy_reg <= 1'b0;
          init_done_reg <= 1'b1;
        end
      end else if (uf_init_start) begin
        init_busy_reg <= 1'b1;
        init_addr_reg <= {BANK_W{1'b0}};
      end
    end
  end

  assign uf_init_done = init_done_reg;

  // Raw ports
  wire [BANKS-1:0] raw_read = ra_valid & ~ra_write;
  wire [BANKS-1:0] raw_write = ra_valid & ra_write;
  reg  [BANKS-1:0] raw_read1_reg;
  reg  [BANKS-1:0] raw_read2_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      raw_read1_reg <= {BANKS{1'b0}};
      raw_read2_reg <= {BANKS{1'b0}};
    end else begin
      raw_read1_reg <= raw_read;
      raw_read2_reg <= raw_read1_reg;
    end
  end

  assign ra_rvalid = raw_read2_reg;
  assign ra_rdata  = bank_word;

  // Union ports. The ports take turns when both wait, so a union of one port
  // waits behind at most one union of the other.
  reg  union_turn_reg;
  wire lane_ready;
  wire union_pick = un_valid[1] && (!un_valid[0] || union_turn_reg);
  wire union_take = (|un_valid) && lane_ready;

  assign un_ready = {PORTS{lane_ready}} & {union_pick, !union_pick};

  always @(posedge clk) begin
    if (!rst_n) union_turn_reg <= 1'b0;
    else if (union_take) union_turn_reg <= !union_pick;
  end

  // Lane, one read and one write request per bank
  wire [BANKS-1:0] lane_rd_request;
  wire [BANKS*MQ_VADDR_W-1:0] lane_rd_addr;
  reg [BANKS-1:0] lane_rd_grant;
  wire [BANKS-1:0] lane_wr_request;
  wire [BANKS*MQ_VADDR_W-1:0] lane_wr_addr;
  wire [BANKS*MQ_UF_W-1:0] lane_wr_data;
  reg [BANKS-1:0] lane_wr_grant;
  wire ev_request;
  wire ev_join;
  wire [MQ_VADDR_W-1:0] ev_join_addr;
  wire [1:0] ev_delta;
  wire ev_wake;
  wire ev_grant;
  wire lane_busy;

  // Status engines, one read request each
  wire [BANKS-1:0] status_rd_request;
  wire [BANKS*MQ_VADDR_W-1:0] status_rd_addr;
  reg [BANKS-1:0] status_rd_grant;

  // Read arbitration per bank, reader 0 is the lane and 1 and 2 the status
  // engines. Raw reads go first, then the first reader from the turn
  // pointer on, which is the lowest request at or above the pointer or else
  // the lowest request. The one-hot pick selects the address by AND-OR.
  reg [READERS-1:0] reader_request;
  reg [READERS-1:0] reader_upper;
  reg [READERS-1:0] reader_pick;
  reg [READERS*MQ_VADDR_W-1:0] reader_addr;
  reg [BANK_W-1:0] picked_addr;
  reg [1:0] read_turn_reg[0:BANKS-1];
  reg [1:0] read_turn_next[0:BANKS-1];
  integer reader;

  function [READERS-1:0] lowest_reader;
    input [READERS-1:0] requests;
    integer position;
    begin
      lowest_reader = {READERS{1'b0}};
      for (position = READERS - 1; position >= 0; position = position - 1) begin
        if (requests[position]) lowest_reader = {{(READERS - 1) {1'b0}}, 1'b1} << position;
      end
    end
  endfunction

  always @(*) begin
    lane_rd_grant   = {BANKS{1'b0}};
    status_rd_grant = {BANKS{1'b0}};
    for (index = 0; index < BANKS; index = index + 1) begin
      reader_request[0] = lane_rd_request[index];
      reader_request[1] = status_rd_request[0] && (status_rd_addr[0] == index[0]);
      reader_request[2] = status_rd_request[1] && (status_rd_addr[MQ_VADDR_W] == index[0]);
      reader_request = reader_request & {READERS{!init_busy_reg && !raw_read[index]}};
      reader_addr[0+:MQ_VADDR_W] = lane_rd_addr[index*MQ_VADDR_W+:MQ_VADDR_W];
      reader_addr[MQ_VADDR_W+:2*MQ_VADDR_W] = status_rd_addr;

      for (reader = 0; reader < READERS; reader = reader + 1) begin
        reader_upper[reader] = reader_request[reader] && (reader[1:0] >= read_turn_reg[index]);
      end
      reader_pick = (|reader_upper) ? lowest_reader(reader_upper) : lowest_reader(reader_request);

      picked_addr = {BANK_W{1'b0}};
      read_turn_next[index] = read_turn_reg[index];
      for (reader = 0; reader < READERS; reader = reader + 1) begin
        picked_addr = picked_addr | (reader_addr[reader*MQ_VADDR_W+1+:BANK_W] & {BANK_W{reader_pick[reader]}});
        if (reader_pick[reader]) read_turn_next[index] = reader[1:0] + 1'b1;
      end

      bank_rd_en[index] = raw_read[index] || (|reader_pick);
      bank_rd_addr[index*BANK_W+:BANK_W] = raw_read[index] ? ra_addr[index*MQ_VADDR_W+1+:BANK_W] : picked_addr;
      lane_rd_grant[index] = reader_pick[0];
      status_rd_grant = status_rd_grant | reader_pick[2:1];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      read_turn_reg[0] <= 2'd0;
      read_turn_reg[1] <= 2'd0;
    end else begin
      read_turn_reg[0] <= read_turn_next[0];
      read_turn_reg[1] <= read_turn_next[1];
    end
  end

  // Write arbitration: sweep, load, raw, then the lane
  always @(*) begin
    lane_wr_grant = {BANKS{1'b0}};
    for (index = 0; index < BANKS; index = index + 1) begin
      bank_wr_en[index] = 1'b0;
      bank_wr_data[index*MQ_UF_W+:MQ_UF_W] = FREE_WORD;
      bank_wr_vertex[index*MQ_VADDR_W+:MQ_VADDR_W] = {MQ_VADDR_W{1'b0}};
      bank_wr_raw[index] = 1'b0;
      if (init_busy_reg) begin
        bank_wr_en[index] = 1'b1;
        bank_wr_vertex[index*MQ_VADDR_W+:MQ_VADDR_W] = {init_addr_reg, index[0]};
      end else if (ld_valid && (ld_addr[0] == index[0])) begin
        bank_wr_en[index] = 1'b1;
        bank_wr_data[index*MQ_UF_W+:MQ_UF_W] = DEFECT_WORD;
        bank_wr_vertex[index*MQ_VADDR_W+:MQ_VADDR_W] = ld_addr;
      end else if (raw_write[index]) begin
        bank_wr_en[index] = 1'b1;
        bank_wr_data[index*MQ_UF_W+:MQ_UF_W] = ra_wdata[index*MQ_UF_W+:MQ_UF_W];
        bank_wr_vertex[index*MQ_VADDR_W+:MQ_VADDR_W] = ra_addr[index*MQ_VADDR_W+:MQ_VADDR_W];
        bank_wr_raw[index] = 1'b1;
      end else if (lane_wr_request[index]) begin
        bank_wr_en[index] = 1'b1;
        bank_wr_data[index*MQ_UF_W+:MQ_UF_W] = lane_wr_data[index*MQ_UF_W+:MQ_UF_W];
        bank_wr_vertex[index*MQ_VADDR_W+:MQ_VADDR_W] = lane_wr_addr[index*MQ_VADDR_W+:MQ_VADDR_W];
        lane_wr_grant[index] = 1'b1;
      end
    end
  end

  mq_uf_lane #(
      .D_MAX(D_MAX),
      .LSX  (LSX),
      .SLOTS(UNION_SLOTS)
  ) union_lane (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_valid     (|un_valid),
      .s_ready     (lane_ready),
      .s_a         (un_a[union_pick*MQ_VADDR_W+:MQ_VADDR_W]),
      .s_b         (un_b[union_pick*MQ_VADDR_W+:MQ_VADDR_W]),
      .s_boundary  (un_boundary[union_pick]),
      .rd_request  (lane_rd_request),
      .rd_addr     (lane_rd_addr),
      .rd_grant    (lane_rd_grant),
      .bank_word   (lane_word),
      .wr_request  (lane_wr_request),
      .wr_link     (lane_wr_link),
      .wr_addr     (lane_wr_addr),
      .wr_data     (lane_wr_data),
      .wr_grant    (lane_wr_grant),
      .snoop_valid (write1_valid_reg),
      .snoop_addr  (write1_vertex),
      .snoop_data  (write1_data),
      .ev_request  (ev_request),
      .ev_join     (ev_join),
      .ev_join_addr(ev_join_addr),
      .ev_delta    (ev_delta),
      .ev_wake     (ev_wake),
      .ev_grant    (ev_grant),
      .busy        (lane_busy)
  );

  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_status
      mq_uf_status #(
          .D_MAX(D_MAX),
          .LSX  (LSX)
      ) status_find (
          .clk       (clk),
          .rst_n     (rst_n),
          .s_valid   (sf_valid[bank]),
          .s_ready   (sf_ready[bank]),
          .s_addr    (sf_addr[bank*MQ_VADDR_W+:MQ_VADDR_W]),
          .s_tag     (sf_tag[bank*TAG_W+:TAG_W]),
          .m_valid   (sfr_valid[bank]),
          .m_tag     (sfr_tag[bank*TAG_W+:TAG_W]),
          .m_root    (sfr_root[bank*MQ_VADDR_W+:MQ_VADDR_W]),
          .m_grow    (sfr_grow[bank]),
          .rd_request(status_rd_request[bank]),
          .rd_addr   (status_rd_addr[bank*MQ_VADDR_W+:MQ_VADDR_W]),
          .rd_grant  (status_rd_grant[bank]),
          .bank_word (bank_word)
      );
    end
  endgenerate

  // Events
  reg cd_valid_reg;
  reg [1:0] cd_delta_reg;
  reg cd_wake_reg;
  wire join_ready;
  wire [JOIN_COUNT_W-1:0] join_count;

  assign ev_grant = ev_request && (!ev_join || join_ready);

  always @(posedge clk) begin
    if (!rst_n) cd_valid_reg <= 1'b0;
    else cd_valid_reg <= ev_grant && !ev_join;
  end

  always @(posedge clk) begin
    cd_delta_reg <= ev_delta;
    cd_wake_reg  <= ev_wake;
  end

  mq_fifo #(
      .DEPTH(JOIN_DEPTH),
      .WIDTH(MQ_VADDR_W)
  ) join_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(ev_grant && ev_join),
      .s_ready(join_ready),
      .s_data (ev_join_addr),
      .m_valid(jn_valid),
      .m_ready(jn_ready),
      .m_data (jn_addr),
      .count  (join_count)
  );

  assign cd_valid = cd_valid_reg;
  assign cd_delta = cd_delta_reg;
  assign cd_wake  = cd_wake_reg;
  assign uf_idle  = !lane_busy && (join_count == {JOIN_COUNT_W{1'b0}}) && !cd_valid_reg;

endmodule
