// Start points of the peeler. In the common case we read the load's defect
// list in order and queue each listed address. After a touched-list overflow
// the list is incomplete, so we read every detector address of the window's
// layers in order on the neighbourhood port instead, in the cycles the search
// engine leaves free, and queue the defects. A read is only issued while the
// candidate FIFO has room for every read still in flight.
module mq_peeler_scan (
    clk,
    rst_n,
    cfg_two_patches,
    job_measured,
    top_layer,
    start,
    list_overflow,
    list_count,
    engine_nb,
    scan_hold,
    scan_issue,
    scan_addr,
    scan_idle,
    nb_rvalid,
    nb_defect,
    nb_back_engine,
    dl_valid,
    dl_index,
    dl_rvalid,
    dl_addr,
    cand_valid,
    cand_ready,
    cand_addr
);

  parameter D_MAX = 17;
  parameter LSX = 0;
  parameter TOUCH_INDEX_W = 10;
  `include "mq_defs.vh"

  localparam CAND_DEPTH = 4;
  localparam CAND_COUNT_W = 3;

  input wire clk;
  input wire rst_n;
  input wire cfg_two_patches;
  input wire job_measured;
  input wire [MQ_LAYER_W-1:0] top_layer;
  input wire start;
  input wire list_overflow;
  input wire [TOUCH_INDEX_W:0] list_count;
  input wire engine_nb;
  input wire scan_hold;
  output wire scan_issue;
  output wire [MQ_VADDR_W-1:0] scan_addr;
  output wire scan_idle;
  input wire nb_rvalid;
  input wire nb_defect;
  output wire nb_back_engine;
  output wire dl_valid;
  output wire [TOUCH_INDEX_W-1:0] dl_index;
  input wire dl_rvalid;
  input wire [MQ_VADDR_W-1:0] dl_addr;
  output wire cand_valid;
  input wire cand_ready;
  output wire [MQ_VADDR_W-1:0] cand_addr;

  // Read tags, one stage per cycle of latency, the peeler's request
  // register included
  localparam NB_LATENCY = 4;

  reg [NB_LATENCY-1:0] nb_tag_valid_reg;
  reg [NB_LATENCY-1:0] nb_tag_scan_reg;
  reg [MQ_VADDR_W-1:0] nb_tag_addr_reg[0:NB_LATENCY-1];
  reg [1:0] dl_tag_reg;

  wire nb_back = nb_tag_valid_reg[NB_LATENCY-1] && nb_rvalid;
  wire nb_back_scan = nb_back && nb_tag_scan_reg[NB_LATENCY-1];
  wire dl_back = dl_tag_reg[1] && dl_rvalid;

  assign nb_back_engine = nb_back && !nb_tag_scan_reg[NB_LATENCY-1];

  // Position in the list or the window
  reg list_active_reg;
  reg [TOUCH_INDEX_W:0] list_index_reg;
  reg scan_active_reg;
  reg [MQ_VADDR_W-1:0] scan_addr_reg;
  localparam OFFSET_W = $clog2(MQ_VPL);
  reg [OFFSET_W-1:0] scan_offset_reg;
  localparam [MQ_ROW_W-1:0] LAST_ROW = MQ_ROWS[MQ_ROW_W-1:0] - 1'b1;
  localparam [MQ_ROW_W-1:0] LAST_PATCH_ROW = MQ_PATCH_ROWS[MQ_ROW_W-1:0] - 1'b1;
  localparam [MQ_SLOT_W-1:0] LAST_SLOT = MQ_SLOTS[MQ_SLOT_W-1:0] - 1'b1;
  localparam [MQ_SLOT_W-1:0] LAST_PATCH_SLOT = MQ_PATCH_SLOTS[MQ_SLOT_W-1:0] - 1'b1;
  wire [MQ_VADDR_W-1:0] patch_last = mq_vaddr_stride(1'b0, top_layer, LAST_PATCH_ROW, LAST_PATCH_SLOT);

  // Two-patch graphs fill more of a layer, M rows of MQ_SLOTS and O rows up
  // to MQ_ROWS.
  wire [MQ_VADDR_W-1:0] measured_last = mq_vaddr_stride(1'b1, top_layer, LAST_PATCH_ROW, LAST_SLOT);
  wire [MQ_VADDR_W-1:0] other_last = mq_vaddr_stride(1'b0, top_layer, LAST_ROW, LAST_PATCH_SLOT);
  wire [MQ_VADDR_W-1:0] scan_last = ((LSX != 0) && cfg_two_patches) ? (job_measured ? measured_last : other_last) :
      patch_last;

  // A graph fills the low offsets of each layer, and the offsets above its
  // last row name no detector: an O layer leaves MQ_VPL - MQ_ROWS *
  // MQ_PATCH_SLOTS of them and a one-patch layer of the lsx build more. The
  // scan jumps from a layer's last detector to the next layer's first. The
  // mem build's one-patch graph fills its layers, so it always steps by one.
  localparam PATCH_LAYER_LAST = MQ_PATCH_ROWS * MQ_PATCH_SLOTS - 1;
  localparam MEASURED_LAYER_LAST = MQ_PATCH_ROWS * MQ_SLOTS - 1;
  localparam OTHER_LAYER_LAST = MQ_ROWS * MQ_PATCH_SLOTS - 1;
  wire [OFFSET_W-1:0] layer_last = ((LSX != 0) && cfg_two_patches) ?
      (job_measured ? MEASURED_LAYER_LAST[OFFSET_W-1:0] : OTHER_LAYER_LAST[OFFSET_W-1:0]) :
      PATCH_LAYER_LAST[OFFSET_W-1:0];
  wire layer_end = (scan_offset_reg == layer_last);
  wire [MQ_VADDR_W-1:0] scan_step = layer_end ?
      MQ_VPL[MQ_VADDR_W-1:0] - {{(MQ_VADDR_W - OFFSET_W) {1'b0}}, layer_last} : {{(MQ_VADDR_W - 1) {1'b0}}, 1'b1};

  // Candidates
  wire cand_in_ready;
  wire [CAND_COUNT_W-1:0] cand_count;
  wire [CAND_COUNT_W-1:0] scan_in_flight = {2'b00, nb_tag_valid_reg[0] && nb_tag_scan_reg[0]} +
      {2'b00, nb_tag_valid_reg[1] && nb_tag_scan_reg[1]} + {2'b00, nb_tag_valid_reg[2] && nb_tag_scan_reg[2]} +
      {2'b00, nb_tag_valid_reg[3] && nb_tag_scan_reg[3]};
  wire [CAND_COUNT_W-1:0] list_in_flight = {2'b00, dl_tag_reg[0]} + {2'b00, dl_tag_reg[1]};
  wire room = (cand_count + scan_in_flight + list_in_flight) < CAND_DEPTH;
  wire cand_push = (nb_back_scan && nb_defect) || dl_back;

  assign scan_issue = scan_active_reg && !engine_nb && !scan_hold && room && cand_in_ready;
  assign scan_idle = !scan_active_reg && !list_active_reg && (scan_in_flight == 0) && (list_in_flight == 0);
  assign scan_addr = scan_addr_reg;
  assign dl_valid = list_active_reg && room;
  assign dl_index = list_index_reg[TOUCH_INDEX_W-1:0];

  mq_fifo #(
      .DEPTH(CAND_DEPTH),
      .WIDTH(MQ_VADDR_W)
  ) cand_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(cand_push),
      .s_ready(cand_in_ready),
      .s_data (dl_back ? dl_addr : nb_tag_addr_reg[NB_LATENCY-1]),
      .m_valid(cand_valid),
      .m_ready(cand_ready),
      .m_data (cand_addr),
      .count  (cand_count)
  );

  // Defect list walk
  always @(posedge clk) begin
    if (!rst_n) begin
      list_active_reg <= 1'b0;
    end else if (start) begin
      list_active_reg <= !list_overflow && (list_count != 0);
    end else if (dl_valid && (list_index_reg == list_count - 1'b1)) begin
      list_active_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (start) list_index_reg <= {(TOUCH_INDEX_W + 1) {1'b0}};
    else if (dl_valid) list_index_reg <= list_index_reg + 1'b1;
  end

  // Overflow scan. It runs over every detector address of the window's layers
  // at D_MAX, and the rows and slots beyond a smaller distance read as zero,
  // like any detector without a defect.
  always @(posedge clk) begin
    if (!rst_n) begin
      scan_active_reg <= 1'b0;
    end else if (start) begin
      scan_active_reg <= list_overflow;
    end else if (scan_issue && (scan_addr_reg == scan_last)) begin
      scan_active_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      scan_addr_reg   <= {MQ_VADDR_W{1'b0}};
      scan_offset_reg <= {OFFSET_W{1'b0}};
    end else if (scan_issue) begin
      scan_addr_reg   <= scan_addr_reg + scan_step;
      scan_offset_reg <= layer_end ? {OFFSET_W{1'b0}} : scan_offset_reg + 1'b1;
    end
  end

  // Tag pipelines
  always @(posedge clk) begin
    if (!rst_n) begin
      nb_tag_valid_reg <= {NB_LATENCY{1'b0}};
      dl_tag_reg <= 2'b00;
    end else begin
      nb_tag_valid_reg <= {nb_tag_valid_reg[NB_LATENCY-2:0], engine_nb || scan_issue};
      dl_tag_reg <= {dl_tag_reg[0], dl_valid};
    end
  end

  always @(posedge clk) begin
    nb_tag_scan_reg <= {nb_tag_scan_reg[NB_LATENCY-2:0], !engine_nb};
    nb_tag_addr_reg[0] <= scan_addr_reg;
    nb_tag_addr_reg[1] <= nb_tag_addr_reg[0];
    nb_tag_addr_reg[2] <= nb_tag_addr_reg[1];
    nb_tag_addr_reg[3] <= nb_tag_addr_reg[2];
  end

endmodule
