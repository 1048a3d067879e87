// Lock window of the sequencer with its error and phase-variance sums.

`default_nettype none

module erx_seq_window (
    clk,
    rst_n,
    soft_rst,
    win_run,
    win_restart,
    win_lock_win,
    win_err_max,
    win_pv_max,
    adp_err_valid,
    adp_err_count,
    cdr_step,
    win_end,
    win_pass
);

  /* verilator lint_off UNUSEDPARAM */  // shared include, only some constants are used here
  `include "erx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LOCK_WIN_W = 4;
  localparam integer CNT_W = ERX_WIN_BASE + (1 << LOCK_WIN_W) - 1;  // longest window 2^21
  localparam integer ERR_CNT_W = 8;
  localparam integer ERR_MAX_W = 16;
  localparam integer ERR_SUM_W = ERR_MAX_W + 1;  // top bit is a sticky overflow
  localparam integer PV_MAX_W = 32;
  localparam integer PV_SUM_W = PV_MAX_W + 1;  // top bit is a sticky overflow
  localparam integer PV_MAG_W = 8;
  localparam integer PV_TERM_W = 2 * PV_MAG_W;
  localparam integer PV_TOTAL_W = PV_SUM_W + 1;
  localparam integer PV_SLACK_W = PV_SUM_W + 2;
  localparam integer PV_LOW_W = PV_MAG_W + ERX_PV_SHIFT;
  localparam [PV_MAG_W-1:0] PV_MAG_MAX = {PV_MAG_W{1'b1}};
  localparam [PV_TERM_W-1:0] PV_TERM_MAX = PV_MAG_MAX * PV_MAG_MAX;
  localparam integer WIN_LOG_W = LOCK_WIN_W + 1;
  localparam [WIN_LOG_W-1:0] WIN_BASE_V = ERX_WIN_BASE[WIN_LOG_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire soft_rst;
  input wire win_run;  // state judged by windows
  input wire win_restart;  // a new window starts at the next edge
  input wire [LOCK_WIN_W-1:0] win_lock_win;
  input wire [ERR_MAX_W-1:0] win_err_max;
  input wire [PV_MAX_W-1:0] win_pv_max;
  input wire adp_err_valid;
  input wire [ERR_CNT_W-1:0] adp_err_count;
  input wire [ERX_Z_W-1:0] cdr_step;
  output wire win_end;  // last cycle of a window
  output wire win_pass;  // both criteria, this cycle included

  reg  [     CNT_W-1:0] win_count_q;
  reg  [ ERR_SUM_W-1:0] win_err_sum_q;
  reg  [  PV_SUM_W-1:0] win_pv_sum_q;
  reg  [ PV_TERM_W-1:0] win_pv_term_q;
  reg  [PV_TOTAL_W-1:0] win_pv_total_q;  // sum plus registered term

  wire [ WIN_LOG_W-1:0] win_log;
  wire [     CNT_W-1:0] win_mask;
  wire                  win_clear;
  wire [ ERR_SUM_W-1:0] win_err_add;
  wire [ ERR_SUM_W-1:0] win_err_total;
  wire                  win_step_neg;
  wire [  PV_MAG_W-1:0] win_pos_mag;
  wire                  win_pos_sat;
  wire                  win_neg_round;
  wire [  PV_MAG_W-1:0] win_neg_base;
  wire [    PV_MAG_W:0] win_neg_sum;
  wire [  PV_MAG_W-1:0] win_neg_mag;
  wire                  win_neg_sat;
  wire                  win_mag_sat;
  wire [  PV_MAG_W-1:0] win_pv_mag;
  wire [ PV_TERM_W-1:0] win_pv_term;
  wire [PV_TOTAL_W-1:0] win_pv_base;
  wire [PV_SLACK_W-1:0] win_pv_slack;
  wire [ PV_TERM_W-1:0] win_slack_low;
  wire                  win_slack_high;
  wire                  win_fit_pos;
  wire [ PV_TERM_W-1:0] win_neg_base_square;
  wire [   PV_TERM_W:0] win_neg_next_square;
  wire                  win_fit_base;
  wire                  win_fit_next;
  wire                  win_fit_neg;
  wire                  win_fit_max;
  wire                  win_fit;
  wire                  win_pass_err;
  wire                  win_pass_cdr;

  // WINDOW COUNTER
  assign win_log   = {1'b0, win_lock_win} + WIN_BASE_V;
  assign win_mask  = ~({CNT_W{1'b1}} << win_log);
  // A window ends when the count is at least its length less one, so a shorter LOCK_WIN
  // written mid-window ends it at once.
  assign win_end   = win_run & ((|(win_count_q & ~win_mask)) | (&(win_count_q | ~win_mask)));
  assign win_clear = ~win_run | win_restart | win_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_count_q <= {CNT_W{1'b0}};
    end else if (soft_rst || win_clear) begin
      win_count_q <= {CNT_W{1'b0}};
    end else begin
      win_count_q <= win_count_q + 1'b1;
    end
  end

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
  // The magnitude |cdr_step| >> PV_SHIFT, saturated, is formed for each sign from the low
  // bits alone: a negative step takes ~step + 1 on those bits, and it saturates when its
  // upper bits are not all ones or the increment carries out.
  assign win_step_neg  = cdr_step[ERX_Z_W-1];
  assign win_pos_mag   = cdr_step[PV_LOW_W-1:ERX_PV_SHIFT];
  assign win_pos_sat   = |cdr_step[ERX_Z_W-2:PV_LOW_W];
  assign win_neg_round = ~|cdr_step[ERX_PV_SHIFT-1:0];
  assign win_neg_base  = ~cdr_step[PV_LOW_W-1:ERX_PV_SHIFT];
  assign win_neg_sum   = {1'b0, win_neg_base} + {{PV_MAG_W{1'b0}}, win_neg_round};
  assign win_neg_mag   = win_neg_sum[PV_MAG_W-1:0];
  assign win_neg_sat   = ~&cdr_step[ERX_Z_W-2:PV_LOW_W] | win_neg_sum[PV_MAG_W];
  assign win_mag_sat   = win_step_neg ? win_neg_sat : win_pos_sat;
  assign win_pv_mag    = win_mag_sat ? PV_MAG_MAX : (win_step_neg ? win_neg_mag : win_pos_mag);
  assign win_pv_term   = win_pv_mag * win_pv_mag;

  // PHASE VARIANCE SUM
  // The term of each cycle is registered before it is added, so the sum lags by one cycle.
  // The last cycle of a window adds its own term and the registered one in the slack compare.
  // The total register holds sum plus registered term ahead of time, so the slack from
  // PV_MAX is a two-operand subtract on the path to the window clear.
  assign win_pv_base = win_pv_sum_q[PV_SUM_W-1] ? {1'b0, win_pv_sum_q} : win_pv_total_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_pv_term_q  <= {PV_TERM_W{1'b0}};
      win_pv_sum_q   <= {PV_SUM_W{1'b0}};
      win_pv_total_q <= {PV_TOTAL_W{1'b0}};
    end else if (soft_rst || win_clear) begin
      win_pv_term_q  <= {PV_TERM_W{1'b0}};
      win_pv_sum_q   <= {PV_SUM_W{1'b0}};
      win_pv_total_q <= {PV_TOTAL_W{1'b0}};
    end else begin
      win_pv_term_q  <= win_pv_term;
      win_pv_total_q <= win_pv_base + {{(PV_TOTAL_W - PV_TERM_W) {1'b0}}, win_pv_term};
      if (!win_pv_sum_q[PV_SUM_W-1]) begin
        win_pv_sum_q <= win_pv_sum_q + {{(PV_SUM_W - PV_TERM_W) {1'b0}}, win_pv_term_q};
      end
    end
  end

  assign win_pv_slack = {{(PV_SLACK_W - PV_MAX_W) {1'b0}}, win_pv_max}
                      - {{(PV_SLACK_W - PV_TOTAL_W) {1'b0}}, win_pv_total_q};

  // The slack is compared with the square of each candidate magnitude, and the sign, the
  // rounding increment and the saturation pick the result last. This keeps the magnitude
  // select and the increment out of the path from cdr_step through the square to the window
  // clear. (b + 1)^2 is formed as b^2 + 2b + 1.
  assign win_slack_low  = win_pv_slack[PV_TERM_W-1:0];
  assign win_slack_high = |win_pv_slack[PV_SLACK_W-2:PV_TERM_W];
  assign win_fit_pos    = win_slack_low >= win_pos_mag * win_pos_mag;
  assign win_neg_base_square = win_neg_base * win_neg_base;
  assign win_neg_next_square = {1'b0, win_neg_base_square} + {{(PV_TERM_W - PV_MAG_W) {1'b0}}, win_neg_base, 1'b1};
  assign win_fit_base   = win_slack_low >= win_neg_base_square;
  assign win_fit_next   = {1'b0, win_slack_low} >= win_neg_next_square;
  assign win_fit_neg    = win_neg_round ? win_fit_next : win_fit_base;
  assign win_fit_max    = win_slack_low >= PV_TERM_MAX;
  assign win_fit        = win_mag_sat ? win_fit_max : (win_step_neg ? win_fit_neg : win_fit_pos);
  assign win_pass_cdr   = ~win_pv_slack[PV_SLACK_W-1] & (win_slack_high | win_fit);

  // PASS RULE
  assign win_pass = win_pass_cdr & win_pass_err;

endmodule

`default_nettype wire
