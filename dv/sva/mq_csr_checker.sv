// Bound checker for mq_csr
module mq_csr_checker #(
    parameter int D_MAX = 17,
    parameter int LSX = 0
) (
    clk,
    rst_n,
    s_apb_psel,
    s_apb_penable,
    s_apb_pwrite,
    s_apb_paddr,
    s_apb_pready,
    s_apb_pslverr,
    cfg_distance,
    cfg_rounds,
    cfg_basis,
    cfg_backlog_limit,
    cfg_watchdog,
    cfg_merge_xx,
    soft_reset_req,
    soft_reset_done,
    wt_req_valid,
    wt_req_ready,
    wt_rsp_valid,
    wt_init_busy,
    st_busy,
    irq,
    irq_status_reg,
    irq_enable_reg,
    irq_set,
    clear_counters,
    cnt_rounds_reg,
    cnt_defects_reg,
    cnt_windows_reg,
    cnt_errors_reg,
    cnt_fallback_reg,
    cnt_aborts_reg
);

  `include "mq_defs.vh"

  localparam int CONFIG_W = MQ_D_W + MQ_ROUND_W + 1 + MQ_D_W + MQ_CYCLE_W + 1;
  localparam logic [9:0] WEIGHT_DATA_INDEX = 10'h011;

  input logic clk;
  input logic rst_n;
  input logic s_apb_psel;
  input logic s_apb_penable;
  input logic s_apb_pwrite;
  input logic [11:0] s_apb_paddr;
  input logic s_apb_pready;
  input logic s_apb_pslverr;
  input logic [MQ_D_W-1:0] cfg_distance;
  input logic [MQ_ROUND_W-1:0] cfg_rounds;
  input logic cfg_basis;
  input logic [MQ_D_W-1:0] cfg_backlog_limit;
  input logic [MQ_CYCLE_W-1:0] cfg_watchdog;
  input logic cfg_merge_xx;
  input logic soft_reset_req;
  input logic soft_reset_done;
  input logic wt_req_valid;
  input logic wt_req_ready;
  input logic wt_rsp_valid;
  input logic wt_init_busy;
  input logic st_busy;
  input logic irq;
  input logic [3:0] irq_status_reg;
  input logic [3:0] irq_enable_reg;
  input logic [3:0] irq_set;
  input logic clear_counters;
  input logic [31:0] cnt_rounds_reg;
  input logic [31:0] cnt_defects_reg;
  input logic [31:0] cnt_windows_reg;
  input logic [31:0] cnt_errors_reg;
  input logic [31:0] cnt_fallback_reg;
  input logic [31:0] cnt_aborts_reg;

  logic [CONFIG_W-1:0] config_now;
  logic [CONFIG_W-1:0] config_last;
  logic write_done_last;
  logic busy_last;
  logic soft_reset_req_last;
  logic soft_reset_done_last;
  logic clear_last;
  logic [3:0] set_last;
  logic [5:0][31:0] counts_last;
  logic [5:0][31:0] counts_now;
  logic started;

  assign config_now = {cfg_distance, cfg_rounds, cfg_basis, cfg_backlog_limit, cfg_watchdog, cfg_merge_xx};
  assign counts_now[0] = cnt_rounds_reg;
  assign counts_now[1] = cnt_defects_reg;
  assign counts_now[2] = cnt_windows_reg;
  assign counts_now[3] = cnt_errors_reg;
  assign counts_now[4] = cnt_fallback_reg;
  assign counts_now[5] = cnt_aborts_reg;

  wire access = s_apb_psel && s_apb_penable;
  wire write_done = access && s_apb_pready && s_apb_pwrite && !s_apb_pslverr;

  always_ff @(posedge clk) begin
    started              <= rst_n;
    config_last          <= config_now;
    write_done_last      <= write_done;
    busy_last            <= st_busy;
    soft_reset_req_last  <= soft_reset_req;
    soft_reset_done_last <= soft_reset_done;
    clear_last           <= clear_counters;
    set_last             <= irq_set;
    counts_last          <= counts_now;
  end

  // APB response
  a_no_ready_in_reset :
  assert property (@(posedge clk) rst_n || !s_apb_pready);

  a_no_wait_states :
  assert property (@(posedge clk) disable iff (!rst_n)
      !access || s_apb_pready || (s_apb_paddr[11:2] == WEIGHT_DATA_INDEX));

  a_error_only_on_completion :
  assert property (@(posedge clk) disable iff (!rst_n) !s_apb_pslverr || (access && s_apb_pready));

  // Configuration moves only by an accepted write, and never while busy
  a_config_by_write :
  assert property (@(posedge clk) disable iff (!rst_n || !started) (config_now == config_last) || write_done_last);

  a_config_not_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n || !started) (config_now == config_last) || !busy_last);

  // Weight table access
  a_no_weight_request_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) !wt_req_valid || !wt_init_busy);

  a_no_response_without_access :
  assert property (@(posedge clk) disable iff (!rst_n) !wt_rsp_valid || access);

  // Soft reset level
  a_soft_reset_ends_on_done :
  assert property (@(posedge clk) disable iff (!rst_n || !started)
      !(soft_reset_req_last && !soft_reset_req) || soft_reset_done_last);

  // Interrupts
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status_reg & irq_enable_reg));

  a_irq_set_wins :
  assert property (@(posedge clk) disable iff (!rst_n || !started) (irq_status_reg & set_last) == set_last);

  // Counters only climb, or restart on CLEAR_COUNTERS
  a_counters_climb :
  assert property (@(posedge clk) disable iff (!rst_n || !started || clear_last)
      counts_now[0] >= counts_last[0] && counts_now[1] >= counts_last[1] && counts_now[2] >= counts_last[2] &&
      counts_now[3] >= counts_last[3] && counts_now[4] >= counts_last[4] && counts_now[5] >= counts_last[5]);

  wire unused_ports = ^{wt_req_ready, s_apb_paddr[1:0]};

endmodule
