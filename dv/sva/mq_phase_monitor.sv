// Job phase and commit monitor for the testbench's performance figures
module mq_phase_monitor #(
    parameter int D_MAX = 17,
    parameter int LSX = 0
) (
    clk,
    rst_n,
    load_start,
    load_done,
    grow_start,
    grow_done,
    grow_abandon,
    peel_start,
    peel_done,
    clear_start,
    clear_done,
    job_type,
    hcm_valid,
    hcm_type,
    hcm_layers,
    htg_valid,
    htg_ready
);

  `include "mq_defs.vh"

  // event codes, mirrored in the harness
  localparam int EVENT_LOAD_START = 0;
  localparam int EVENT_LOAD_DONE = 1;
  localparam int EVENT_GROW_START = 2;
  localparam int EVENT_GROW_DONE = 3;
  localparam int EVENT_PEEL_START = 4;
  localparam int EVENT_PEEL_DONE = 5;
  localparam int EVENT_CLEAR_START = 6;
  localparam int EVENT_CLEAR_DONE = 7;
  localparam int EVENT_ABANDON = 8;
  localparam int EVENT_COMMIT = 9;
  localparam int EVENT_TOGGLE_WAIT = 10;

  input logic clk;
  input logic rst_n;
  input logic load_start;
  input logic load_done;
  input logic grow_start;
  input logic grow_done;
  input logic grow_abandon;
  input logic peel_start;
  input logic peel_done;
  input logic clear_start;
  input logic clear_done;
  input logic job_type;
  input logic hcm_valid;
  input logic hcm_type;
  input logic [MQ_LAYER_W-1:0] hcm_layers;
  input logic htg_valid;
  input logic htg_ready;

  import "DPI-C" function void mq_phase_event(
    input int code,
    input int job,
    input int value
  );

  logic abandon_last;

  // grow_abandon may be held until grow_done, so only its rising edge counts
  always_ff @(posedge clk) begin
    abandon_last <= rst_n && grow_abandon;
    if (rst_n) begin
      if (load_start) mq_phase_event(EVENT_LOAD_START, int'(job_type), 0);
      if (load_done) mq_phase_event(EVENT_LOAD_DONE, int'(job_type), 0);
      if (grow_start) mq_phase_event(EVENT_GROW_START, int'(job_type), 0);
      if (grow_done) mq_phase_event(EVENT_GROW_DONE, int'(job_type), 0);
      if (peel_start) mq_phase_event(EVENT_PEEL_START, int'(job_type), 0);
      if (peel_done) mq_phase_event(EVENT_PEEL_DONE, int'(job_type), 0);
      if (clear_start) mq_phase_event(EVENT_CLEAR_START, int'(job_type), 0);
      if (clear_done) mq_phase_event(EVENT_CLEAR_DONE, int'(job_type), 0);
      if (grow_abandon && !abandon_last) mq_phase_event(EVENT_ABANDON, int'(job_type), 0);
      if (hcm_valid) mq_phase_event(EVENT_COMMIT, int'(hcm_type), int'(hcm_layers));
      if (htg_valid && !htg_ready) mq_phase_event(EVENT_TOGGLE_WAIT, 0, 0);
    end
  end

endmodule
