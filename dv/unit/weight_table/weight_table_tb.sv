// Weight table testbench top for the lsx build, driven from weight_table_tb.cpp
module weight_table_tb (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        cfg_two_patches,
    input  logic        cfg_merge_xx,
    input  logic [ 5:0] cfg_distance,
    input  logic        wrd_valid,
    input  logic        wrd_type,
    input  logic [ 4:0] wrd_row,
    input  logic [ 3:0] wrd_slot,
    input  logic [ 1:0] wrd_class,
    input  logic [ 1:0] wrd_class_up,
    output logic        wrd_rvalid,
    output logic [39:0] wrd_weights,
    input  logic        wt_req_valid,
    output logic        wt_req_ready,
    input  logic        wt_req_write,
    input  logic [14:0] wt_req_addr,
    input  logic [ 3:0] wt_req_data,
    output logic        wt_rsp_valid,
    output logic [ 3:0] wt_rsp_data,
    output logic        wt_init_busy,
    output logic        wt_gap
);

  mq_weight_table #(
      .D_MAX(11),
      .LSX  (1)
  ) weight_table (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_two_patches(cfg_two_patches),
      .cfg_merge_xx   (cfg_merge_xx),
      .cfg_distance   (cfg_distance),
      .wrd_valid      (wrd_valid),
      .wrd_type       (wrd_type),
      .wrd_row        (wrd_row),
      .wrd_slot       (wrd_slot),
      .wrd_class      (wrd_class),
      .wrd_class_up   (wrd_class_up),
      .wrd_rvalid     (wrd_rvalid),
      .wrd_weights    (wrd_weights),
      .wt_req_valid   (wt_req_valid),
      .wt_req_ready   (wt_req_ready),
      .wt_req_write   (wt_req_write),
      .wt_req_addr    (wt_req_addr),
      .wt_req_data    (wt_req_data),
      .wt_rsp_valid   (wt_rsp_valid),
      .wt_rsp_data    (wt_rsp_data),
      .wt_init_busy   (wt_init_busy),
      .wt_gap         (wt_gap)
  );

endmodule
