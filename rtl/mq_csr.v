// APB4 register block. We decode the address and check every write in the
// setup phase and register the result, so the access phase only combines
// those flops with the live BUSY level and answers without a wait state.
// WEIGHT_DATA accesses are the exception: they go to the weight table and
// hold PREADY low until its answer is back.
module mq_csr #(
    parameter D_MAX = 17,
    parameter LSX   = 0
) (
    clk,
    rst_n,
    s_apb_psel,
    s_apb_penable,
    s_apb_pwrite,
    s_apb_paddr,
    s_apb_pwdata,
    s_apb_pstrb,
    s_apb_pprot,
    s_apb_prdata,
    s_apb_pready,
    s_apb_pslverr,
    cfg_distance,
    cfg_rounds,
    cfg_basis,
    cfg_backlog_limit,
    cfg_watchdog,
    cfg_merge_xx,
    cfg_two_patches,
    soft_reset_req,
    soft_reset_write,
    soft_reset_done,
    apb_write_active,
    wt_req_valid,
    wt_req_ready,
    wt_req_write,
    wt_req_addr,
    wt_req_data,
    wt_rsp_valid,
    wt_rsp_data,
    wt_init_busy,
    st_busy,
    st_hist_full,
    st_backlog_high,
    st_init_busy,
    st_aborting,
    ev_round,
    ev_defects,
    ev_defects_count,
    ev_window,
    ev_window_cycles,
    ev_window_cycles_value,
    ev_error,
    ev_fallback,
    ev_abort,
    ev_backlog,
    ev_logical_sent,
    ev_error_sent,
    frame_read,
    frame_group,
    frame_data,
    irq
);

  `include "mq_defs.vh"

  localparam WT_ADDR_W = 15;
  localparam DEFECT_COUNT_W = $clog2(MQ_SLOTS + 1);
  localparam FRAME_GROUPS = (MQ_QUBITS + 15) / 16;
  localparam GROUP_W = 5;

  input wire clk;
  input wire rst_n;
  input wire s_apb_psel;
  input wire s_apb_penable;
  input wire s_apb_pwrite;
  input wire [11:0] s_apb_paddr;
  input wire [31:0] s_apb_pwdata;
  input wire [3:0] s_apb_pstrb;
  input wire [2:0] s_apb_pprot;
  output wire [31:0] s_apb_prdata;
  output wire s_apb_pready;
  output wire s_apb_pslverr;
  output wire [MQ_D_W-1:0] cfg_distance;
  output wire [MQ_ROUND_W-1:0] cfg_rounds;
  output wire cfg_basis;
  output wire [MQ_D_W-1:0] cfg_backlog_limit;
  output wire [MQ_CYCLE_W-1:0] cfg_watchdog;
  output wire cfg_merge_xx;
  output wire cfg_two_patches;
  output wire soft_reset_req;
  output wire soft_reset_write;
  input wire soft_reset_done;
  output wire apb_write_active;
  output wire wt_req_valid;
  input wire wt_req_ready;
  output wire wt_req_write;
  output wire [WT_ADDR_W-1:0] wt_req_addr;
  output wire [MQ_WEIGHT_W-1:0] wt_req_data;
  input wire wt_rsp_valid;
  input wire [MQ_WEIGHT_W-1:0] wt_rsp_data;
  input wire wt_init_busy;
  input wire st_busy;
  input wire st_hist_full;
  input wire st_backlog_high;
  input wire st_init_busy;
  input wire st_aborting;
  input wire ev_round;
  input wire ev_defects;
  input wire [DEFECT_COUNT_W-1:0] ev_defects_count;
  input wire ev_window;
  input wire ev_window_cycles;
  input wire [31:0] ev_window_cycles_value;
  input wire ev_error;
  input wire ev_fallback;
  input wire ev_abort;
  input wire ev_backlog;
  input wire ev_logical_sent;
  input wire ev_error_sent;
  output wire frame_read;
  output wire [4:0] frame_group;
  input wire [31:0] frame_data;
  output wire irq;

  // register word indices (byte address bits 11:2)
  localparam [9:0] REG_ID = 10'h000;
  localparam [9:0] REG_BUILD = 10'h001;
  localparam [9:0] REG_CTRL = 10'h002;
  localparam [9:0] REG_STATUS = 10'h003;
  localparam [9:0] REG_IRQ_ENABLE = 10'h004;
  localparam [9:0] REG_IRQ_STATUS = 10'h005;
  localparam [9:0] REG_DISTANCE = 10'h008;
  localparam [9:0] REG_ROUNDS = 10'h009;
  localparam [9:0] REG_BASIS = 10'h00A;
  localparam [9:0] REG_BACKLOG_LIMIT = 10'h00B;
  localparam [9:0] REG_MERGE_CFG = 10'h00C;
  localparam [9:0] REG_WATCHDOG = 10'h00D;
  localparam [9:0] REG_WEIGHT_ADDR = 10'h010;
  localparam [9:0] REG_WEIGHT_DATA = 10'h011;
  localparam [9:0] REG_FRAME_SELECT = 10'h012;
  localparam [9:0] REG_FRAME_DATA = 10'h013;
  localparam [9:0] REG_CNT_ROUNDS = 10'h020;
  localparam [9:0] REG_CNT_DEFECTS = 10'h021;
  localparam [9:0] REG_CNT_WINDOWS = 10'h022;
  localparam [9:0] REG_MAX_WINDOW_CYCLES = 10'h023;
  localparam [9:0] REG_CNT_ERRORS = 10'h024;
  localparam [9:0] REG_CNT_FALLBACK = 10'h025;
  localparam [9:0] REG_CNT_ABORTS = 10'h026;

  // reset values and limits
  localparam [31:0] ID_VALUE = 32'h4D51_0100;
  localparam [MQ_D_W-1:0] DISTANCE_RESET = 6'd3;
  localparam [MQ_ROUND_W-1:0] ROUNDS_RESET = 16'd6;
  localparam [MQ_D_W-1:0] BACKLOG_LIMIT_RESET = 6'd3;
  localparam [MQ_CYCLE_W-1:0] WATCHDOG_RESET = 24'h04_0000;
  localparam [MQ_CYCLE_W-1:0] WATCHDOG_MIN = 24'd1024;
  localparam [MQ_D_W-1:0] DISTANCE_MAX = D_MAX[MQ_D_W-1:0];
  localparam [7:0] BUILD_D_MAX = D_MAX[7:0];
  localparam BUILD_LSX = (LSX != 0) ? 1'b1 : 1'b0;
  localparam [31:0] COUNT_MAX = 32'hFFFF_FFFF;
  localparam [GROUP_W-1:0] GROUP_LIMIT = FRAME_GROUPS[GROUP_W-1:0];

  // WEIGHT_ADDR fields
  localparam [1:0] WEIGHT_KIND_SPACE = 2'd0;
  localparam [1:0] WEIGHT_KIND_TIME = 2'd1;
  localparam [1:0] WEIGHT_KIND_DIAG = 2'd2;
  localparam [1:0] WEIGHT_CLASS_BAD = 2'd3;

  // weight access states
  localparam [1:0] WEIGHT_IDLE = 2'd0;
  localparam [1:0] WEIGHT_REQUEST = 2'd1;
  localparam [1:0] WEIGHT_WAIT = 2'd2;
  localparam [1:0] WEIGHT_DONE = 2'd3;

  // IRQ_STATUS bits
  localparam IRQ_BACKLOG = 0;
  localparam IRQ_DONE = 1;
  localparam IRQ_ERROR = 2;
  localparam IRQ_SOFT_RESET_DONE = 3;
  localparam IRQ_W = 4;

  reg  [    MQ_D_W-1:0] distance_reg;
  reg  [MQ_ROUND_W-1:0] rounds_reg;
  reg                   basis_reg;
  reg  [    MQ_D_W-1:0] backlog_limit_reg;
  reg                   merge_xx_reg;
  reg  [MQ_CYCLE_W-1:0] watchdog_reg;
  reg  [ WT_ADDR_W-1:0] weight_addr_reg;
  reg  [   GROUP_W-1:0] frame_select_reg;
  reg                   soft_reset_reg;
  reg  [     IRQ_W-1:0] irq_enable_reg;
  reg  [     IRQ_W-1:0] irq_status_reg;
  reg  [          31:0] cnt_rounds_reg;
  reg  [          31:0] cnt_defects_reg;
  reg  [          31:0] cnt_windows_reg;
  reg  [          31:0] max_window_cycles_reg;
  reg  [          31:0] cnt_errors_reg;
  reg  [          31:0] cnt_fallback_reg;
  reg  [          31:0] cnt_aborts_reg;

  // decoded access, captured in the setup phase
  reg  [           9:0] access_index_reg;
  reg                   access_write_reg;
  reg                   access_error_reg;
  reg                   access_config_reg;
  reg                   access_weight_reg;
  reg  [          31:0] prdata_reg;
  reg  [           1:0] weight_state_reg;

  reg  [           9:0] setup_index;
  reg                   setup_known;
  reg                   setup_read_only;
  reg                   setup_config;
  reg                   setup_range_error;
  reg  [          31:0] read_data;

  wire                  setup_phase = s_apb_psel && !s_apb_penable;
  wire                  access_phase = s_apb_psel && s_apb_penable;

  // Address decode and write checks
  wire [    MQ_D_W-1:0] write_distance = s_apb_pwdata[MQ_D_W-1:0];
  wire [MQ_ROUND_W-1:0] write_rounds = s_apb_pwdata[MQ_ROUND_W-1:0];
  wire [    MQ_D_W-1:0] write_backlog_limit = s_apb_pwdata[MQ_D_W-1:0];
  wire [MQ_CYCLE_W-1:0] write_watchdog = s_apb_pwdata[MQ_CYCLE_W-1:0];
  wire [    MQ_D_W-1:0] last_slot = (distance_reg - 6'd3) >> 1;

  wire                  two_patches;

  // An address is checked when WEIGHT_ADDR is written and again at every
  // WEIGHT_DATA access, because DISTANCE or MERGE_CFG may have changed in
  // between.
  function automatic weight_addr_bad;
    input [13:0] f_addr;
    reg [4:0] f_low;
    reg [4:0] f_high;
    begin
      f_low = f_addr[4:0];
      f_high = f_addr[9:5];
      weight_addr_bad = (f_addr[13:12] == WEIGHT_CLASS_BAD);
      case (f_addr[11:10])
        WEIGHT_KIND_SPACE, WEIGHT_KIND_DIAG: begin
          if ({1'b0, f_high} >= distance_reg) weight_addr_bad = 1'b1;
          if ({1'b0, f_low} >= distance_reg) weight_addr_bad = 1'b1;
        end
        WEIGHT_KIND_TIME: begin
          if ({1'b0, f_high} > distance_reg) weight_addr_bad = 1'b1;
          if ({1'b0, f_low} > last_slot) weight_addr_bad = 1'b1;
        end
        default: weight_addr_bad = 1'b1;
      endcase
    end
  endfunction

  // Two-patch ranges by role. The measured type is X for an XX merge.
  function automatic role_addr_bad;
    input [WT_ADDR_W-1:0] f_addr;
    reg [4:0] f_low;
    reg [4:0] f_high;
    reg f_measured;
    reg [MQ_D_W:0] f_twice;
    begin
      f_low = f_addr[4:0];
      f_high = f_addr[9:5];
      f_twice = {distance_reg, 1'b0};
      f_measured = f_addr[14] ^ merge_xx_reg;
      role_addr_bad = (f_addr[13:12] == WEIGHT_CLASS_BAD);
      case (f_addr[11:10])
        WEIGHT_KIND_SPACE, WEIGHT_KIND_DIAG: begin
          if (f_measured) begin
            if ({1'b0, f_high} >= distance_reg) role_addr_bad = 1'b1;
            if ({2'b0, f_low} > f_twice) role_addr_bad = 1'b1;
          end else begin
            if ({2'b0, f_high} > f_twice) role_addr_bad = 1'b1;
            if ({1'b0, f_low} >= distance_reg) role_addr_bad = 1'b1;
          end
        end
        WEIGHT_KIND_TIME: begin
          if (f_measured) begin
            if ({1'b0, f_high} > distance_reg) role_addr_bad = 1'b1;
            if ({1'b0, f_low} >= distance_reg) role_addr_bad = 1'b1;
          end else begin
            if ({2'b0, f_high} > f_twice + 7'd1) role_addr_bad = 1'b1;
            if ({1'b0, f_low} > last_slot) role_addr_bad = 1'b1;
          end
        end
        default: role_addr_bad = 1'b1;
      endcase
    end
  endfunction

  // One range check serves both accesses of the setup phase: the written
  // value of a WEIGHT_ADDR write and the stored address of a WEIGHT_DATA access.
  wire [WT_ADDR_W-1:0] checked_weight_addr = (setup_index == REG_WEIGHT_ADDR) ?
      s_apb_pwdata[WT_ADDR_W-1:0] : weight_addr_reg;
  wire checked_weight_addr_bad;
  wire [31:0] setup_read_data;

  always @(*) begin
    setup_index       = s_apb_paddr[11:2];
    setup_known       = 1'b1;
    setup_read_only   = 1'b0;
    setup_config      = 1'b0;
    setup_range_error = 1'b0;
    case (setup_index)
      REG_ID, REG_BUILD, REG_STATUS, REG_FRAME_DATA, REG_CNT_ROUNDS, REG_CNT_DEFECTS, REG_CNT_WINDOWS,
      REG_MAX_WINDOW_CYCLES, REG_CNT_ERRORS, REG_CNT_FALLBACK, REG_CNT_ABORTS:
      setup_read_only = 1'b1;
      REG_CTRL, REG_IRQ_ENABLE, REG_IRQ_STATUS: ;
      REG_DISTANCE: begin
        setup_config = 1'b1;
        setup_range_error = !write_distance[0] || (write_distance < 6'd3) ||
            (write_distance > DISTANCE_MAX) || (write_distance < backlog_limit_reg);
      end
      REG_ROUNDS: begin
        setup_config = 1'b1;
        setup_range_error = (write_rounds == 0);
      end
      REG_BASIS: setup_config = 1'b1;
      REG_BACKLOG_LIMIT: begin
        setup_config = 1'b1;
        setup_range_error = (write_backlog_limit == 0) || (write_backlog_limit > distance_reg);
      end
      REG_MERGE_CFG: begin
        setup_config = 1'b1;
        setup_range_error = !BUILD_LSX;
      end
      REG_WATCHDOG: begin
        setup_config = 1'b1;
        setup_range_error = (write_watchdog < WATCHDOG_MIN);
      end
      REG_WEIGHT_ADDR: begin
        setup_config = 1'b1;
        setup_range_error = checked_weight_addr_bad;
      end
      REG_WEIGHT_DATA: setup_config = 1'b1;
      REG_FRAME_SELECT: setup_range_error = (s_apb_pwdata[GROUP_W-1:0] >= GROUP_LIMIT);
      default: setup_known = 1'b0;
    endcase
  end

  // Read multiplexer, by group of eight words and then by word
  reg [31:0] control_word;
  reg [31:0] config_word;
  reg [31:0] access_word;
  reg [31:0] counter_word;

  always @(*) begin
    control_word = 32'd0;
    case (setup_index[2:0])
      3'd0: control_word = ID_VALUE;
      3'd1: control_word[8:0] = {BUILD_LSX, BUILD_D_MAX};
      3'd2: control_word[0] = soft_reset_reg;
      3'd3:
      control_word[5:0] = {
        soft_reset_reg, st_aborting, st_init_busy || wt_init_busy, st_backlog_high, st_hist_full, st_busy
      };
      3'd4: control_word[IRQ_W-1:0] = irq_enable_reg;
      3'd5: control_word[IRQ_W-1:0] = irq_status_reg;
      default: ;
    endcase

    config_word = 32'd0;
    case (setup_index[2:0])
      3'd0: config_word[MQ_D_W-1:0] = distance_reg;
      3'd1: config_word[MQ_ROUND_W-1:0] = rounds_reg;
      3'd2: config_word[0] = basis_reg;
      3'd3: config_word[MQ_D_W-1:0] = backlog_limit_reg;
      3'd4: config_word[0] = merge_xx_reg;
      3'd5: config_word[MQ_CYCLE_W-1:0] = watchdog_reg;
      default: ;
    endcase

    access_word = 32'd0;
    case (setup_index[2:0])
      3'd0: access_word[WT_ADDR_W-1:0] = weight_addr_reg;
      3'd2: access_word[GROUP_W-1:0] = frame_select_reg;
      default: ;
    endcase

    counter_word = 32'd0;
    case (setup_index[2:0])
      3'd0: counter_word = cnt_rounds_reg;
      3'd1: counter_word = cnt_defects_reg;
      3'd2: counter_word = cnt_windows_reg;
      3'd3: counter_word = max_window_cycles_reg;
      3'd4: counter_word = cnt_errors_reg;
      3'd5: counter_word = cnt_fallback_reg;
      3'd6: counter_word = cnt_aborts_reg;
      default: ;
    endcase

    case (setup_index[9:3])
      7'h00:   read_data = control_word;
      7'h01:   read_data = config_word;
      7'h02:   read_data = access_word;
      7'h04:   read_data = counter_word;
      default: read_data = 32'd0;
    endcase
  end

  // Setup-phase capture
  always @(posedge clk) begin
    if (!rst_n) begin
      access_index_reg  <= 10'd0;
      access_write_reg  <= 1'b0;
      access_error_reg  <= 1'b0;
      access_config_reg <= 1'b0;
      access_weight_reg <= 1'b0;
    end else begin
      if (setup_phase) begin
        access_index_reg <= setup_index;
        access_write_reg <= s_apb_pwrite;
        access_error_reg <= !setup_known ||
            (s_apb_pwrite && (setup_read_only || setup_range_error || (s_apb_pstrb != 4'b1111))) ||
            ((setup_index == REG_WEIGHT_DATA) && checked_weight_addr_bad);
        access_config_reg <= s_apb_pwrite && setup_config;
        access_weight_reg <= setup_known && (setup_index == REG_WEIGHT_DATA) &&
            !(s_apb_pwrite && (s_apb_pstrb != 4'b1111));
      end
    end
  end

  // no reset, PRDATA is sampled only in an access phase
  always @(posedge clk) begin
    if (setup_phase) prdata_reg <= setup_read_data;
    else if (weight_state_reg == WEIGHT_WAIT && wt_rsp_valid) prdata_reg <= {{(32 - MQ_WEIGHT_W) {1'b0}}, wt_rsp_data};
  end

  // A configuration write is refused by the BUSY level of its access phase,
  // because a FIRST header may have been taken in the setup cycle.
  wire access_refused = access_error_reg || (access_config_reg && st_busy);
  wire weight_access = access_phase && access_weight_reg && !access_refused;
  wire access_done = access_phase && (!weight_access || (weight_state_reg == WEIGHT_DONE));
  wire write_commit = access_done && access_write_reg && !access_refused;

  // Weight table access
  always @(posedge clk) begin
    if (!rst_n) begin
      weight_state_reg <= WEIGHT_IDLE;
    end else begin
      case (weight_state_reg)
        WEIGHT_IDLE: if (weight_access) weight_state_reg <= WEIGHT_REQUEST;
        WEIGHT_REQUEST: if (wt_req_valid && wt_req_ready) weight_state_reg <= WEIGHT_WAIT;
        WEIGHT_WAIT: if (wt_rsp_valid) weight_state_reg <= WEIGHT_DONE;
        default: weight_state_reg <= WEIGHT_IDLE;
      endcase
    end
  end

  assign wt_req_valid = (weight_state_reg == WEIGHT_REQUEST) && !wt_init_busy;
  assign wt_req_write = access_write_reg;
  assign wt_req_addr  = weight_addr_reg;
  assign wt_req_data  = s_apb_pwdata[MQ_WEIGHT_W-1:0];

  // Configuration and control registers
  wire write_ctrl = write_commit && (access_index_reg == REG_CTRL);

  always @(posedge clk) begin
    if (!rst_n) begin
      distance_reg      <= DISTANCE_RESET;
      rounds_reg        <= ROUNDS_RESET;
      basis_reg         <= 1'b0;
      backlog_limit_reg <= BACKLOG_LIMIT_RESET;
      merge_xx_reg      <= 1'b0;
      watchdog_reg      <= WATCHDOG_RESET;
      weight_addr_reg   <= {WT_ADDR_W{1'b0}};
      frame_select_reg  <= {GROUP_W{1'b0}};
      irq_enable_reg    <= {IRQ_W{1'b0}};
      soft_reset_reg    <= 1'b0;
    end else begin
      if (write_commit) begin
        case (access_index_reg)
          REG_DISTANCE: distance_reg <= write_distance;
          REG_ROUNDS: rounds_reg <= write_rounds;
          REG_BASIS: basis_reg <= s_apb_pwdata[0];
          REG_BACKLOG_LIMIT: backlog_limit_reg <= write_backlog_limit;
          REG_MERGE_CFG: merge_xx_reg <= s_apb_pwdata[0];
          REG_WATCHDOG: watchdog_reg <= write_watchdog;
          REG_WEIGHT_ADDR: weight_addr_reg <= s_apb_pwdata[WT_ADDR_W-1:0];
          REG_FRAME_SELECT: frame_select_reg <= s_apb_pwdata[GROUP_W-1:0];
          REG_IRQ_ENABLE: irq_enable_reg <= s_apb_pwdata[IRQ_W-1:0];
          default: ;
        endcase
      end
      if (soft_reset_done) soft_reset_reg <= 1'b0;
      else if (write_ctrl && s_apb_pwdata[0]) soft_reset_reg <= 1'b1;
    end
  end

  // TWO_PATCHES exists only in the lsx build. The mem build keeps the
  // one-patch ranges and read data as they were.
  generate
    if (LSX != 0) begin : g_two_patches
      reg two_patches_reg;

      always @(posedge clk) begin
        if (!rst_n) two_patches_reg <= 1'b0;
        else if (write_commit && (access_index_reg == REG_MERGE_CFG)) two_patches_reg <= s_apb_pwdata[1];
      end

      assign two_patches = two_patches_reg;
      assign checked_weight_addr_bad = two_patches_reg ? role_addr_bad(
          checked_weight_addr
      ) : weight_addr_bad(
          checked_weight_addr[13:0]
      );
      assign setup_read_data = (setup_index == REG_MERGE_CFG) ? {30'd0, two_patches_reg, merge_xx_reg} : read_data;
    end else begin : g_one_patch
      assign two_patches = 1'b0;
      assign checked_weight_addr_bad = weight_addr_bad(checked_weight_addr[13:0]);
      wire unused_weight_type = checked_weight_addr[14];
      assign setup_read_data = read_data;
    end
  endgenerate

  // Interrupt status, the setting event wins over a write-1
  reg [IRQ_W-1:0] irq_set;

  always @(*) begin
    irq_set                      = {IRQ_W{1'b0}};
    irq_set[IRQ_BACKLOG]         = ev_backlog;
    irq_set[IRQ_DONE]            = ev_logical_sent;
    irq_set[IRQ_ERROR]           = ev_error_sent;
    irq_set[IRQ_SOFT_RESET_DONE] = soft_reset_done;
  end

  wire [IRQ_W-1:0] irq_clear = (write_commit && (access_index_reg == REG_IRQ_STATUS)) ?
      s_apb_pwdata[IRQ_W-1:0] : {IRQ_W{1'b0}};

  // A soft reset returns the status bits to their reset value before it
  // reports its own completion.
  wire [IRQ_W-1:0] irq_keep = soft_reset_done ? {IRQ_W{1'b0}} : irq_status_reg;

  always @(posedge clk) begin
    if (!rst_n) irq_status_reg <= {IRQ_W{1'b0}};
    else irq_status_reg <= (irq_keep & ~irq_clear) | irq_set;
  end

  assign irq = |(irq_status_reg & irq_enable_reg);

  // Counters
  wire clear_counters = write_ctrl && s_apb_pwdata[1];

  // The counters add and compare through ripple chains. The flow maps every
  // adder and comparator to a parallel-prefix tree, which a counter with the
  // whole cycle to settle does not need.
  function [32:0] ripple_sum;
    input [31:0] f_count;
    input [31:0] f_step;
    reg f_carry;
    integer f_bit;
    begin
      f_carry = 1'b0;
      for (f_bit = 0; f_bit < 32; f_bit = f_bit + 1) begin
        ripple_sum[f_bit] = f_count[f_bit] ^ f_step[f_bit] ^ f_carry;
        f_carry = (f_count[f_bit] & f_step[f_bit]) | (f_carry & (f_count[f_bit] ^ f_step[f_bit]));
      end
      ripple_sum[32] = f_carry;
    end
  endfunction

  function ripple_greater;
    input [31:0] f_left;
    input [31:0] f_right;
    integer f_bit;
    begin
      ripple_greater = 1'b0;
      for (f_bit = 0; f_bit < 32; f_bit = f_bit + 1) begin
        ripple_greater = (f_left[f_bit] & !f_right[f_bit]) | (ripple_greater & !(f_left[f_bit] ^ f_right[f_bit]));
      end
    end
  endfunction

  function [31:0] saturating_add;
    input [31:0] f_count;
    input [31:0] f_step;
    input f_clear;
    reg [32:0] f_sum;
    begin
      if (f_clear) begin
        saturating_add = f_step;
      end else begin
        f_sum = ripple_sum(f_count, f_step);
        saturating_add = f_sum[32] ? COUNT_MAX : f_sum[31:0];
      end
    end
  endfunction

  // A one-event counter stops at all ones by not counting.
  function [31:0] count_event;
    input [31:0] f_count;
    input f_event;
    input f_clear;
    // the carry out is always 0 here
    /* verilator lint_off UNUSEDSIGNAL */
    reg [32:0] f_sum;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      f_sum = ripple_sum(f_count, {31'd0, f_event && !(&f_count)});
      count_event = f_clear ? {31'd0, f_event} : f_sum[31:0];
    end
  endfunction

  // rst_n and CLEAR_COUNTERS share one clear, in which the cycle's own event
  // still counts.
  wire counters_clear = !rst_n || clear_counters;
  wire [31:0] defects_step = (ev_defects && rst_n) ? {{(32 - DEFECT_COUNT_W) {1'b0}}, ev_defects_count} : 32'd0;
  wire window_cycles_seen = ev_window_cycles && rst_n;

  always @(posedge clk) begin
    cnt_rounds_reg   <= count_event(cnt_rounds_reg, ev_round && rst_n, counters_clear);
    cnt_defects_reg  <= saturating_add(cnt_defects_reg, defects_step, counters_clear);
    cnt_windows_reg  <= count_event(cnt_windows_reg, ev_window && rst_n, counters_clear);
    cnt_errors_reg   <= count_event(cnt_errors_reg, ev_error && rst_n, counters_clear);
    cnt_fallback_reg <= count_event(cnt_fallback_reg, ev_fallback && rst_n, counters_clear);
    cnt_aborts_reg   <= count_event(cnt_aborts_reg, ev_abort && rst_n, counters_clear);
    if (counters_clear) begin
      max_window_cycles_reg <= window_cycles_seen ? ev_window_cycles_value : 32'd0;
    end else if (window_cycles_seen && ripple_greater(ev_window_cycles_value, max_window_cycles_reg)) begin
      max_window_cycles_reg <= ev_window_cycles_value;
    end
  end

  // APB response
  assign s_apb_pready      = rst_n && (!weight_access || (weight_state_reg == WEIGHT_DONE));
  assign s_apb_pslverr     = access_phase && access_refused;
  assign s_apb_prdata      = prdata_reg | frame_data;
  assign apb_write_active  = s_apb_psel && s_apb_pwrite;

  // configuration outputs
  assign cfg_distance      = distance_reg;
  assign cfg_rounds        = rounds_reg;
  assign cfg_basis         = basis_reg;
  assign cfg_backlog_limit = backlog_limit_reg;
  assign cfg_watchdog      = watchdog_reg;
  assign cfg_merge_xx      = merge_xx_reg;
  assign cfg_two_patches   = two_patches;
  assign soft_reset_req    = soft_reset_reg;
  assign soft_reset_write  = write_ctrl && s_apb_pwdata[0];

  // FRAME_DATA is read from the frame RAM in the setup phase and arrives
  // in the access phase, so it is not captured here.
  assign frame_read        = setup_phase && !s_apb_pwrite && (setup_index == REG_FRAME_DATA);
  assign frame_group       = frame_select_reg;

  wire unused_inputs = ^{s_apb_pprot, s_apb_paddr[1:0], s_apb_pwdata[31:24]};

endmodule
