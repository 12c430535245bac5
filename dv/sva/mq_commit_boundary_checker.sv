// Boundary of each job's committed correction against its defects
module mq_commit_boundary_checker (
    clk,
    rst_n,
    cfg_distance,
    cfg_two_patches,
    job_type,
    job_measured,
    job_merge_layer,
    job_split_layer,
    job_layers,
    job_top_open,
    job_bottom_open,
    job_commit_layers,
    load_start,
    ld_valid,
    ld_addr,
    peel_done,
    ce_valid,
    ce_ready,
    ce_layer,
    ce_row,
    ce_slot,
    ce_dir,
    fl_valid,
    fl_ready,
    fl_type,
    fl_round,
    fl_qubit,
    htg_valid,
    htg_ready,
    htg_layer,
    htg_row,
    htg_slot,
    hcm_valid
);

  parameter D_MAX = 17;
  parameter LSX = 0;
  `include "mq_defs.vh"

  localparam FLIPS = MQ_LAYERS * MQ_QUBITS;

  input logic clk;
  input logic rst_n;
  input logic [MQ_D_W-1:0] cfg_distance;
  input logic cfg_two_patches;
  input logic job_type;
  input logic job_measured;
  input logic [MQ_MLAYER_W-1:0] job_merge_layer;
  input logic [MQ_MLAYER_W-1:0] job_split_layer;
  input logic [MQ_LAYER_W-1:0] job_layers;
  input logic job_top_open;
  input logic job_bottom_open;
  input logic [MQ_LAYER_W-1:0] job_commit_layers;
  input logic load_start;
  input logic ld_valid;
  input logic [MQ_VADDR_W-1:0] ld_addr;
  input logic peel_done;
  input logic ce_valid;
  input logic ce_ready;
  input logic [MQ_LAYER_W-1:0] ce_layer;
  input logic [MQ_ROW_W-1:0] ce_row;
  input logic [MQ_SLOT_W-1:0] ce_slot;
  input logic [MQ_DIR_W-1:0] ce_dir;
  input logic fl_valid;
  input logic fl_ready;
  input logic fl_type;
  input logic [MQ_LAYER_W-1:0] fl_round;
  input logic [MQ_QADDR_W-1:0] fl_qubit;
  input logic htg_valid;
  input logic htg_ready;
  input logic [MQ_LAYER_W-1:0] htg_layer;
  input logic [MQ_ROW_W-1:0] htg_row;
  input logic [MQ_SLOT_W-1:0] htg_slot;
  input logic hcm_valid;

  localparam FLIP_W = $clog2(FLIPS);

  function automatic [MQ_VADDR_W-1:0] address(input [MQ_LAYER_W-1:0] layer,
                                              input [MQ_ROW_W-1:0] row, input [MQ_SLOT_W-1:0] slot);
    address = MQ_VADDR_W'(int'(layer) * MQ_VPL + int'(row) * (job_measured ? MQ_SLOTS : MQ_PATCH_SLOTS) +
                          int'(slot));
  endfunction

  function automatic [FLIP_W-1:0] flip_index(input [MQ_LAYER_W-1:0] round,
                                             input [MQ_QADDR_W-1:0] qubit);
    flip_index = FLIP_W'(int'(round) * MQ_QUBITS + int'(qubit));
  endfunction

  // Edge taken from the peeler, its far end and whether it is committed.
  // Both builds take the two-patch rules, which reduce to the one-patch rules
  // while every layer is split.
  wire edge_taken = ce_valid && ce_ready;
  wire [MQ_NBR_MODES_W-1:0] far_modes;
  wire far_exists = far_modes[MQ_NBR_MODES_W-1];
  wire far_boundary = far_modes[MQ_NBR_MODES_W-2];
  wire [1:0] far_step = far_modes[MQ_SLOT_W+MQ_ROW_W+:2];
  wire [MQ_ROW_W-1:0] far_row = far_modes[MQ_SLOT_W+:MQ_ROW_W];
  wire [MQ_SLOT_W-1:0] far_slot = far_modes[MQ_SLOT_W-1:0];
  wire [MQ_QADDR_W-1:0] square = MQ_QADDR_W'(int'(cfg_distance) * int'(cfg_distance));
  wire [MQ_LAYER_W-1:0] far_layer = far_step == MQ_STEP_DOWN ? ce_layer - 1'b1 :
      far_step == MQ_STEP_UP ? ce_layer + 1'b1 : ce_layer;
  wire [MQ_LAYER_W-1:0] lower_layer = far_step == MQ_STEP_DOWN ? far_layer : ce_layer;
  wire committed = lower_layer < job_commit_layers;
  wire data_edge = ce_dir <= MQ_DIR_SE || (ce_dir >= MQ_DIR_DNW && ce_dir <= MQ_DIR_USE);
  wire [MQ_QADDR_W-1:0] edge_qubit;
  wire [MQ_VADDR_W-1:0] near_vertex = address(ce_layer, ce_row, ce_slot);
  wire [MQ_VADDR_W-1:0] far_vertex = address(far_layer, far_row, far_slot);
  wire [MQ_VADDR_W-1:0] toggle_vertex = address(htg_layer, htg_row, htg_slot);
  wire [FLIP_W-1:0] edge_flip = flip_index(lower_layer, edge_qubit);
  wire [FLIP_W-1:0] frame_flip = flip_index(fl_round, fl_qubit);

  assign far_modes = mq_neighbour_modes(
      cfg_distance, job_layers, job_top_open, job_bottom_open, job_measured,
      mq_layer_modes(ce_layer, job_merge_layer, job_split_layer), ce_layer, ce_row, ce_slot, ce_dir
  );
  assign edge_qubit =
      mq_data_qubit_role(cfg_distance, square, cfg_two_patches, job_type, job_measured, ce_row, ce_slot, ce_dir);

  // Parities per detector and per flip of the job
  logic defect[MQ_VERTS];
  logic whole[MQ_VERTS];
  logic kept[MQ_VERTS];
  logic toggled[MQ_VERTS];
  logic flip_due[FLIPS];
  logic flip_sent[FLIPS];
  logic peeled;

  always_ff @(posedge clk) begin
    if (!rst_n || load_start) begin
      peeled <= 1'b0;
      for (int v = 0; v < MQ_VERTS; v++) begin
        defect[v]  <= 1'b0;
        whole[v]   <= 1'b0;
        kept[v]    <= 1'b0;
        toggled[v] <= 1'b0;
      end
      for (int f = 0; f < FLIPS; f++) begin
        flip_due[f]  <= 1'b0;
        flip_sent[f] <= 1'b0;
      end
    end else begin
      if (peel_done) peeled <= 1'b1;
      if (ld_valid) defect[ld_addr] <= 1'b1;

      if (edge_taken && far_exists) begin
        whole[near_vertex] <= !whole[near_vertex];
        if (committed) kept[near_vertex] <= !kept[near_vertex];
        if (!far_boundary) begin
          whole[far_vertex] <= !whole[far_vertex];
          if (committed) kept[far_vertex] <= !kept[far_vertex];
        end
        if (committed && data_edge) flip_due[edge_flip] <= !flip_due[edge_flip];
      end

      if (htg_valid && htg_ready) toggled[toggle_vertex] <= !toggled[toggle_vertex];
      if (fl_valid && fl_ready) flip_sent[frame_flip] <= !flip_sent[frame_flip];
    end
  end

  // Comparison at the commit pulse, when the filter has drained. A job ended
  // by the watchdog commits without a peel, so it is left out.
  logic checked;
  logic peel_match;
  logic commit_match;
  logic carry_match;
  logic flips_match;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      checked      <= 1'b0;
      peel_match   <= 1'b1;
      commit_match <= 1'b1;
      carry_match  <= 1'b1;
      flips_match  <= 1'b1;
    end else begin
      checked <= 1'b0;
      if (hcm_valid && peeled) begin
        checked      <= 1'b1;
        peel_match   <= 1'b1;
        commit_match <= 1'b1;
        carry_match  <= 1'b1;
        flips_match  <= 1'b1;
        for (int v = 0; v < MQ_VERTS; v++) begin
          if (v < int'(job_layers) * MQ_VPL && whole[v] != defect[v]) peel_match <= 1'b0;
          if (v < int'(job_commit_layers) * MQ_VPL && kept[v] != defect[v]) commit_match <= 1'b0;
          if (v >= int'(job_commit_layers) * MQ_VPL && v < (int'(job_commit_layers) + 1) * MQ_VPL &&
              v < int'(job_layers) * MQ_VPL && kept[v] != toggled[v])
            carry_match <= 1'b0;
        end
        for (int f = 0; f < FLIPS; f++) begin
          if (flip_due[f] != flip_sent[f]) flips_match <= 1'b0;
        end
      end
    end
  end

  a_edge_exists :
  assert property (@(posedge clk) disable iff (!rst_n) !edge_taken || (far_exists && ce_layer < job_layers));

  a_frame_type :
  assert property (@(posedge clk) disable iff (!rst_n) !fl_valid || fl_type == job_type);

  a_toggle_on_line :
  assert property (@(posedge clk) disable iff (!rst_n) !htg_valid || htg_layer == job_commit_layers);

  a_peel_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) !checked || peel_match);

  a_commit_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) !checked || commit_match);

  a_commit_carry :
  assert property (@(posedge clk) disable iff (!rst_n) !checked || carry_match);

  a_commit_flips :
  assert property (@(posedge clk) disable iff (!rst_n) !checked || flips_match);

endmodule
