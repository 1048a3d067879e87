// Lock window of the sequencer with its error, phase-variance, net-step and data sums.

`default_nettype none

module erx_seq_window #(
    parameter integer NSYM = 128
) (
    clk,
    rst_n,
    soft_rst,
    win_run,
    win_restart,
    win_lock_win,
    win_scale,
    win_err_max,
    win_pv_max,
    adp_err_valid,
    adp_err_count,
    cdr_step,
    slip_burst,
    cdr_z_valid,
    cdr_trans,
    win_alpha_check,
    win_alpha_settle,
    adp_alpha,
    win_end,
    win_pass,
    win_fail
);

  /* verilator lint_off UNUSEDPARAM */  // shared includes, only some constants are used here
  `include "erx_params.vh"
  `include "erx_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LOCK_WIN_W = 4;
  localparam integer SCALE_W = 2;
  localparam integer SCALE_MAX = 2;  // X of the MLSE window at 1 in 64
  localparam integer CNT_W = ERX_WIN_BASE + (1 << LOCK_WIN_W) - 1 + SCALE_MAX;  // longest window 2^23
  localparam integer ERR_CNT_W = 8;
  localparam integer ERR_MAX_W = 16;
  localparam integer ERR_SUM_W = ERR_MAX_W + 1;  // top bit is a sticky overflow
  localparam integer PV_MAX_W = 32;
  localparam integer PV_SUM_W = PV_MAX_W + 1;  // top bit is a sticky overflow
  localparam integer PV_MAG_W = 8;
  localparam integer PV_TERM_W = 2 * PV_MAG_W;
  localparam integer PV_SLACK_W = PV_SUM_W + 2;
  localparam integer PV_LIMIT_W = PV_MAX_W + SCALE_MAX;
  localparam integer STEP_ABS_W = ERX_Z_W;
  localparam integer NET_W = ERX_Z_W + CNT_W;
  localparam integer WIN_LOG_W = LOCK_WIN_W + 1;
  localparam integer NET_LO_I = -ERX_NET_MAX;
  localparam [31:0] NET_HI_WORD = ERX_NET_MAX;
  localparam [31:0] NET_LO_WORD = NET_LO_I;
  localparam signed [NET_W-1:0] NET_HI = {{(NET_W - 32) {NET_HI_WORD[31]}}, NET_HI_WORD};
  localparam signed [NET_W-1:0] NET_LO = {{(NET_W - 32) {NET_LO_WORD[31]}}, NET_LO_WORD};
  localparam [WIN_LOG_W-1:0] WIN_BASE_V = ERX_WIN_BASE[WIN_LOG_W-1:0];
  localparam [WIN_LOG_W-1:0] QUIET_BASE_V = ERX_WIN_BASE[WIN_LOG_W-1:0] - 3;  // up to L/8 blocks may lack data
  localparam integer DATA_TRANS = (NSYM < 8) ? 1 : NSYM / 8;  // fewest transitions of a block with data
  localparam [ERX_TRANS_W-1:0] DATA_TRANS_V = DATA_TRANS[ERX_TRANS_W-1:0];
  localparam integer ALPHA_W = ERX_COEF_ACC_W;
  localparam integer SETTLE_W = ERX_LOCK_ALPHA_SETTLE_W;
  localparam integer SETTLE_SHIFT = 6;  // bound in 1/16 of an alpha step
  localparam [SETTLE_W-1:0] SETTLE_RESET = ERX_RST_CFG_LOCK[ERX_LOCK_ALPHA_SETTLE_LSB+:SETTLE_W];

  input wire clk;
  input wire rst_n;
  input wire soft_rst;
  input wire win_run;  // state judged by windows
  input wire win_restart;  // a new window starts at the next edge
  input wire [LOCK_WIN_W-1:0] win_lock_win;
  input wire [SCALE_W-1:0] win_scale;  // X, log2 of the window stretch, from registers
  input wire [ERR_MAX_W-1:0] win_err_max;
  input wire [PV_MAX_W-1:0] win_pv_max;
  input wire adp_err_valid;
  input wire [ERR_CNT_W-1:0] adp_err_count;
  input wire [ERX_Z_W-1:0] cdr_step;
  input wire slip_burst;
  input wire cdr_z_valid;
  input wire [ERX_TRANS_W-1:0] cdr_trans;
  input wire win_alpha_check;  // the window belongs to MLSE
  input wire [SETTLE_W-1:0] win_alpha_settle;
  input wire [ALPHA_W-1:0] adp_alpha;
  output wire win_end;  // last cycle of a window
  output wire win_pass;  // every criterion over the edges before the last
  output wire win_fail;  // a loop criterion failed, not only the data count

  reg         [     CNT_W-1:0] win_count_q;
  reg         [ ERR_SUM_W-1:0] win_err_sum_q;
  reg         [  PV_SUM_W-1:0] win_pv_sum_q;
  reg         [ PV_TERM_W-1:0] win_pv_term_q;
  reg signed  [     NET_W-1:0] win_net_q;
  reg                          win_burst_q;
  reg         [     CNT_W-1:0] win_quiet_q;
  reg                          win_pass_q;
  reg                          win_fail_q;
  reg         [LOCK_WIN_W-1:0] win_flag_lock_q;  // LOCK_WIN the flags were formed with

  wire        [ WIN_LOG_W-1:0] win_log;
  wire        [     CNT_W-1:0] win_mask;
  wire                         win_clear;
  wire        [ ERR_SUM_W-1:0] win_err_add;
  wire        [ ERR_SUM_W-1:0] win_err_total;
  wire        [STEP_ABS_W-1:0] win_step_abs;
  wire        [STEP_ABS_W-1:0] win_step_shift;
  wire        [  PV_MAG_W-1:0] win_pv_mag;
  wire        [ PV_TERM_W-1:0] win_pv_term;
  wire        [PV_LIMIT_W-1:0] win_pv_wide;
  wire        [  PV_MAX_W-1:0] win_pv_limit;
  wire        [PV_SLACK_W-1:0] win_pv_slack;
  wire signed [     NET_W-1:0] win_net_total;
  wire                         win_burst_total;
  wire                         win_pass_err;
  wire                         win_pass_cdr;
  wire                         win_pass_net;
  wire                         win_pass_loops;
  wire                         win_pass_alpha;
  wire                         win_cut;

  // WINDOW COUNTER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_count_q <= {CNT_W{1'b0}};
    end else if (soft_rst || win_clear) begin
      win_count_q <= {CNT_W{1'b0}};
    end else begin
      win_count_q <= win_count_q + 1'b1;
    end
  end

  // WINDOW END
  // The stretch 2^X is taken off the count rather than added to the LOCK_WIN decode, so the
  // input path stays a mask and an AND-OR. With k = LOCK_WIN + 6 the count reaches
  // 2^(k + X) - 1 when its upper part reaches 2^k - 1 with every one of its X low bits set.
  wire [SCALE_MAX-1:0] win_scale_mask;
  wire [    CNT_W-1:0] win_count_scaled;
  wire                 win_count_low;

  assign win_log = {1'b0, win_lock_win} + WIN_BASE_V;
  assign win_mask = ~({CNT_W{1'b1}} << win_log);
  assign win_scale_mask = ~({SCALE_MAX{1'b1}} << win_scale);
  assign win_count_scaled = win_count_q >> win_scale;
  assign win_count_low = &(win_count_q[SCALE_MAX-1:0] | ~win_scale_mask);
  // A window ends when the count is at least its length less one, so a shorter LOCK_WIN
  // written mid-window ends it at once.
  assign win_end = win_run & ((|(win_count_scaled & ~win_mask)) |
                              (&(win_count_scaled | ~win_mask) & win_count_low));
  assign win_clear = ~win_run | win_restart | win_end;

  // ERROR SUM
  assign win_err_add = adp_err_valid ? {{(ERR_SUM_W - ERR_CNT_W) {1'b0}}, adp_err_count} : {ERR_SUM_W{1'b0}};
  assign win_err_total = win_err_sum_q + win_err_add;
  assign win_pass_err = ~win_err_sum_q[ERR_SUM_W-1] & (win_err_total <= {1'b0, win_err_max});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_err_sum_q <= {ERR_SUM_W{1'b0}};
    end else if (soft_rst || win_clear) begin
      win_err_sum_q <= {ERR_SUM_W{1'b0}};
    end else if (!win_err_sum_q[ERR_SUM_W-1]) begin
      win_err_sum_q <= win_err_total;
    end
  end

  // PHASE VARIANCE TERM
  assign win_step_abs = cdr_step[ERX_Z_W-1] ? (~cdr_step + 1'b1) : cdr_step;
  assign win_step_shift = win_step_abs >> ERX_PV_SHIFT;
  assign win_pv_mag = (|win_step_shift[STEP_ABS_W-1:PV_MAG_W]) ? {PV_MAG_W{1'b1}} : win_step_shift[PV_MAG_W-1:0];
  assign win_pv_term = win_pv_mag * win_pv_mag;

  // PHASE VARIANCE SUM
  // The term of each cycle is registered before it is added, so the sum lags by one cycle.
  // The judgement of an edge adds its own term and the registered one in the slack compare.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_pv_term_q <= {PV_TERM_W{1'b0}};
      win_pv_sum_q  <= {PV_SUM_W{1'b0}};
    end else if (soft_rst || win_clear) begin
      win_pv_term_q <= {PV_TERM_W{1'b0}};
      win_pv_sum_q  <= {PV_SUM_W{1'b0}};
    end else begin
      win_pv_term_q <= win_pv_term;
      if (!win_pv_sum_q[PV_SUM_W-1]) begin
        win_pv_sum_q <= win_pv_sum_q + {{(PV_SUM_W - PV_TERM_W) {1'b0}}, win_pv_term_q};
      end
    end
  end

  // PV_MAX holds per 2^(LOCK_WIN + 6) cycles, so the stretched MLSE window takes it times 2^X.
  // The limit stops below 2^32, where the sum stops, so an overflowed sum never passes.
  assign win_pv_wide = {{SCALE_MAX{1'b0}}, win_pv_max} << win_scale;
  assign win_pv_limit = (|win_pv_wide[PV_LIMIT_W-1:PV_MAX_W]) ? {PV_MAX_W{1'b1}} : win_pv_wide[PV_MAX_W-1:0];
  assign win_pv_slack = {{(PV_SLACK_W - PV_MAX_W) {1'b0}}, win_pv_limit}
                      - {{(PV_SLACK_W - PV_SUM_W) {1'b0}}, win_pv_sum_q}
                      - {{(PV_SLACK_W - PV_TERM_W) {1'b0}}, win_pv_term_q};
  assign win_pass_cdr = ~win_pv_slack[PV_SLACK_W-1]
                      & (win_pv_slack[PV_SLACK_W-2:0] >= {{(PV_SLACK_W - 1 - PV_TERM_W) {1'b0}}, win_pv_term});

  // NET STEP AND BURSTS
  assign win_net_total = win_net_q + {{(NET_W - ERX_Z_W) {cdr_step[ERX_Z_W-1]}}, cdr_step};
  assign win_pass_net = (win_net_total <= NET_HI) & (win_net_total >= NET_LO);
  assign win_burst_total = win_burst_q | slip_burst;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_net_q   <= {NET_W{1'b0}};
      win_burst_q <= 1'b0;
    end else if (soft_rst || win_clear) begin
      win_net_q   <= {NET_W{1'b0}};
      win_burst_q <= 1'b0;
    end else begin
      win_net_q   <= win_net_total;
      win_burst_q <= win_burst_total;
    end
  end

  // DATA COUNT
  wire                 win_quiet_block;
  wire [    CNT_W-1:0] win_quiet_total;
  wire [WIN_LOG_W-1:0] win_quiet_log;
  wire [    CNT_W-1:0] win_quiet_mask;
  wire [    CNT_W-1:0] win_quiet_scaled;
  wire                 win_quiet_low;
  wire                 win_quiet_full;
  wire                 win_quiet_edge;
  wire                 win_pass_data;

  // A run of one level zeroes the detector sum, P and the adaptation, so every loop
  // criterion passes on it. Blocks with too few transitions are counted to refuse such
  // a window. With j = LOCK_WIN + 3 the count with this edge's block stays below 2^(j + X)
  // if the registered count is below 2^(j + X) - 1, or equals it and the block has data.
  assign win_quiet_block = ~cdr_z_valid | (cdr_trans < DATA_TRANS_V);
  assign win_quiet_total = win_quiet_q + {{(CNT_W - 1) {1'b0}}, win_quiet_block};
  assign win_quiet_log = {1'b0, win_lock_win} + QUIET_BASE_V;
  assign win_quiet_mask = ~({CNT_W{1'b1}} << win_quiet_log);
  assign win_quiet_scaled = win_quiet_q >> win_scale;
  assign win_quiet_low = &(win_quiet_q[SCALE_MAX-1:0] | ~win_scale_mask);
  assign win_quiet_full = |(win_quiet_scaled & ~win_quiet_mask);
  assign win_quiet_edge = ~win_quiet_full & (&(win_quiet_scaled | ~win_quiet_mask)) & win_quiet_low;
  assign win_pass_data = ~win_quiet_full & ~(win_quiet_edge & win_quiet_block);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_quiet_q <= {CNT_W{1'b0}};
    end else if (soft_rst || win_clear) begin
      win_quiet_q <= {CNT_W{1'b0}};
    end else begin
      win_quiet_q <= win_quiet_total;
    end
  end

  // ALPHA INPUTS
  // Alpha and ALPHA_SETTLE are registered at the boundary, so edge u judges the
  // accumulator and the bound of cycle u - 2 and no input port reaches the compare.
  reg [ ALPHA_W-1:0] win_alpha_q;  // AI
  reg [SETTLE_W-1:0] win_settle_q;  // SI

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_alpha_q  <= {ALPHA_W{1'b0}};
      win_settle_q <= SETTLE_RESET;
    end else begin
      win_alpha_q  <= adp_alpha;
      win_settle_q <= win_alpha_settle;
    end
  end

  // ALPHA BOUND
  reg  [ALPHA_W-1:0] win_alpha_start_q;  // AS
  wire               win_first;
  wire [  ALPHA_W:0] win_alpha_bound;
  wire               win_alpha_within;

  assign win_first = ~|win_count_q;
  assign win_alpha_bound = {
    {(ALPHA_W + 1 - SETTLE_W - SETTLE_SHIFT) {1'b0}}, win_settle_q, {SETTLE_SHIFT{1'b0}}
  };
  assign win_alpha_within = ({1'b0, win_alpha_q} <= {1'b0, win_alpha_start_q} + win_alpha_bound) &
                            ({1'b0, win_alpha_start_q} <= {1'b0, win_alpha_q} + win_alpha_bound);
  assign win_pass_alpha = ~win_alpha_check | win_first | ~|win_settle_q | win_alpha_within;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_alpha_start_q <= {ALPHA_W{1'b0}};
    end else if (soft_rst) begin
      win_alpha_start_q <= {ALPHA_W{1'b0}};
    end else if (win_first && !win_clear) begin
      win_alpha_start_q <= win_alpha_q;
    end
  end

  // PASS RULE
  // The window is judged on the edges before its last. The flags are registered at each of
  // them, and the last edge takes them from the register, so no sum or limit reaches the next
  // state or the window clear in the same cycle.
  assign win_pass_loops = win_pass_cdr & win_pass_err & win_pass_net & ~win_burst_total;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_pass_q      <= 1'b0;
      win_fail_q      <= 1'b0;
      win_flag_lock_q <= {LOCK_WIN_W{1'b0}};
    end else if (soft_rst || win_clear) begin
      win_pass_q      <= 1'b0;
      win_fail_q      <= 1'b0;
      win_flag_lock_q <= {LOCK_WIN_W{1'b0}};
    end else begin
      win_pass_q      <= win_pass_loops & win_pass_data & win_pass_alpha;
      win_fail_q      <= ~win_pass_loops;
      win_flag_lock_q <= win_lock_win;
    end
  end

  // A LOCK_WIN lowered to the count ends the window in the cycle of the write, with flags
  // formed against the old L / 8. Such a window never passes, and a loop failure still counts.
  assign win_cut  = win_lock_win != win_flag_lock_q;
  assign win_pass = win_pass_q & ~win_cut;
  assign win_fail = win_fail_q;

endmodule

`default_nettype wire
