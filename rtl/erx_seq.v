// Acquisition sequencer of the lane.

`default_nettype none

module erx_seq #(
    parameter integer NSYM = 128
) (
    clk,
    rst_n,
    soft_rst,
    csr_ctrl,
    csr_manual,
    csr_ffe_cfg,
    csr_lock_cfg,
    csr_err_max,
    csr_pv_max,
    csr_acq_cfg,
    csr_centre_cfg,
    csr_timeouts,
    csr_retry_limit,
    csr_los_cfg,
    csr_agc_cfg,
    csr_restart,
    csr_load,
    adp_signal,
    adp_agc_eval,
    adp_agc_count,
    adp_err_valid,
    adp_err_count,
    cdr_step,
    cdr_int,
    cdr_z_valid,
    cdr_pd,
    cdr_err,
    cdr_trans,
    adp_alpha,
    seq_state,
    seq_lock,
    seq_los,
    seq_retry_count,
    seq_main_cursor,
    seq_decimation,
    seq_target_u,
    seq_cdr_run,
    seq_cdr_integrate,
    seq_gain_track,
    seq_int_load,
    seq_int_value,
    seq_slew,
    seq_acq_step,
    seq_ctr_phase,
    seq_ctr_pick,
    seq_ctr_ref,
    seq_hold,
    seq_tap_en,
    seq_alpha_en,
    seq_level_en,
    seq_thr_en,
    seq_mlse_decisions,
    seq_agc_run,
    seq_agc_level_hold,
    seq_load,
    seq_lock_event,
    seq_lol_event,
    seq_los_event,
    seq_retry_event
);

  /* verilator lint_off UNUSEDPARAM */  // shared includes, only some constants are used here
  `include "erx_params.vh"
  `include "erx_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // REGISTER FIELDS
  localparam integer CTRL_W = 6;
  localparam integer FFE_CFG_W = 18;
  localparam integer FFE_TARGET_U_LSB = 8;
  localparam integer FFE_DECIMATION_LSB = 16;
  localparam integer LOCK_CFG_W = ERX_CFG_LOCK_W;
  localparam integer LOCK_WIN_LSB = 0;
  localparam integer LOCK_WIN_W = 4;
  localparam integer LOL_COUNT_LSB = 12;
  localparam integer LOL_COUNT_W = 4;
  localparam integer LOS_CFG_W = 32;
  localparam integer LOS_BLOCKS_LSB = 16;
  localparam integer SD_BLOCKS_LSB = 24;
  localparam integer AGC_CFG_W = 30;
  localparam integer AGC_MAG_LSB = 0;
  localparam integer AGC_TARGET_LSB = 8;
  localparam integer AGC_TOL_LSB = 20;
  localparam integer AGC_TOL_W = 4;
  localparam integer NUM_TIMEOUTS = 6;
  localparam integer TIMEOUTS_W = NUM_TIMEOUTS * ERX_TIMEOUT_W;
  localparam integer TO_SIGNAL = 0;
  localparam integer TO_AGC = 1;
  localparam integer TO_CDR_COARSE = 2;
  localparam integer TO_FFE_SLICER = 3;
  localparam integer TO_MLSE = 4;
  localparam integer TO_LOS_HOLD = 5;

  // COUNTER WIDTHS
  localparam integer COUNT_W = 8;  // retries, runs, AGC and error counts
  localparam integer LIMIT_W = ERX_TIMEOUT_W + ERX_TIMEOUT_UNIT;
  localparam integer AGC_FRAME_SHIFT = $clog2(ERX_AGC_FRAME / NSYM);  // cycles of an AGC frame
  localparam integer MLSE_SCALE_W = 2;
  localparam integer MLSE_SCALE_MAX = 2;  // timeout and window stretch at 1 in 64
  localparam integer TIMER_SPAN = (AGC_FRAME_SHIFT > MLSE_SCALE_MAX) ? AGC_FRAME_SHIFT : MLSE_SCALE_MAX;
  localparam integer TIMER_W = LIMIT_W + TIMER_SPAN;
  localparam integer UNITS_W = TIMER_W - ERX_TIMEOUT_UNIT;
  localparam integer SETTLE_W = 6;
  localparam integer AGC_BLOCK_SHIFT = $clog2(ERX_AGC_SETTLE);
  localparam integer AGC_SUM_W = COUNT_W + AGC_BLOCK_SHIFT;  // counts over a block
  localparam integer AGC_LIMIT_SHIFT = 3;  // block sum limit 8 x AGC_TOL
  localparam integer AGC_MAG_DELAY = 7;  // a new AGC_MAG reaches the comparisons 8 edges later
  localparam integer ERR_MAX_W = 16;
  localparam integer PV_MAX_W = 32;

  // STATIC CONFIGURATION LIMITS
  localparam integer MCUR_TOP = (NSYM < ERX_MCUR_MAX) ? NSYM : ERX_MCUR_MAX;
  localparam [ERX_MCUR_W-1:0] MCUR_LO = ERX_MCUR_MIN[ERX_MCUR_W-1:0];
  localparam [ERX_MCUR_W-1:0] MCUR_HI = MCUR_TOP[ERX_MCUR_W-1:0];
  localparam [ERX_TU_W-1:0] TARGET_U_HI = ERX_TU_MAX[ERX_TU_W-1:0];
  localparam [SETTLE_W-1:0] SETTLE_FULL_V = ERX_AGC_SETTLE[SETTLE_W-1:0];
  localparam [ERX_MAG_W-1:0] AGC_MAG_RESET = ERX_RST_CFG_AGC[AGC_MAG_LSB+:ERX_MAG_W];
  localparam [ERX_MCUR_W-1:0] MCUR_RESET = ERX_RST_CFG_FFE[ERX_MCUR_W-1:0];
  localparam [ERX_TU_W-1:0] TARGET_U_RESET = ERX_RST_CFG_FFE[FFE_TARGET_U_LSB+:ERX_TU_W];
  localparam [ERX_DEC_W-1:0] DECIMATION_RESET = ERX_RST_CFG_FFE[FFE_DECIMATION_LSB+:ERX_DEC_W];

  input wire clk;
  input wire rst_n;
  input wire soft_rst;
  /* verilator lint_off UNUSEDSIGNAL */  // whole registers, fields of other units are not used
  input wire [CTRL_W-1:0] csr_ctrl;
  input wire [ERX_MAN_W-1:0] csr_manual;
  input wire [FFE_CFG_W-1:0] csr_ffe_cfg;
  input wire [LOCK_CFG_W-1:0] csr_lock_cfg;
  input wire [ERR_MAX_W-1:0] csr_err_max;
  input wire [PV_MAX_W-1:0] csr_pv_max;
  input wire [ERX_CFG_ACQ_W-1:0] csr_acq_cfg;
  input wire [ERX_CFG_CENTRE_W-1:0] csr_centre_cfg;
  input wire [TIMEOUTS_W-1:0] csr_timeouts;
  input wire [COUNT_W-1:0] csr_retry_limit;
  input wire [LOS_CFG_W-1:0] csr_los_cfg;
  input wire [AGC_CFG_W-1:0] csr_agc_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire csr_restart;
  input wire csr_load;
  input wire adp_signal;
  input wire adp_agc_eval;
  input wire [COUNT_W-1:0] adp_agc_count;
  input wire adp_err_valid;
  input wire [COUNT_W-1:0] adp_err_count;
  input wire [ERX_Z_W-1:0] cdr_step;
  input wire [ERX_INT_W-1:0] cdr_int;
  input wire cdr_z_valid;
  input wire [ERX_PD_W-1:0] cdr_pd;
  input wire [COUNT_W-1:0] cdr_err;
  input wire [ERX_TRANS_W-1:0] cdr_trans;
  input wire [ERX_COEF_ACC_W-1:0] adp_alpha;
  output wire [ERX_STATE_W-1:0] seq_state;
  output wire seq_lock;
  output wire seq_los;
  output wire [COUNT_W-1:0] seq_retry_count;
  output wire [ERX_MCUR_W-1:0] seq_main_cursor;
  output wire [ERX_DEC_W-1:0] seq_decimation;
  output wire [ERX_TU_W-1:0] seq_target_u;
  output reg seq_cdr_run;
  output reg seq_cdr_integrate;
  output reg seq_gain_track;
  output wire seq_int_load;
  output wire [ERX_INT_W-1:0] seq_int_value;
  output wire [ERX_SLEW_W-1:0] seq_slew;
  output wire [ERX_ACQ_STEP_W-1:0] seq_acq_step;
  output wire [ERX_CODE_W-1:0] seq_ctr_phase;
  output wire [ERX_CODE_W-1:0] seq_ctr_pick;
  output wire [ERX_CTR_SMOOTH_W-1:0] seq_ctr_ref;
  output wire seq_hold;
  output reg seq_tap_en;
  output reg seq_alpha_en;
  output reg seq_level_en;
  output reg seq_thr_en;
  output reg seq_mlse_decisions;
  output reg seq_agc_run;
  output reg seq_agc_level_hold;
  output wire seq_load;
  output wire seq_lock_event;
  output wire seq_lol_event;
  output wire seq_los_event;
  output wire seq_retry_event;

  reg  [   ERX_STATE_W-1:0] seq_state_q;
  reg  [   ERX_STATE_W-1:0] seq_state_d;
  reg                       seq_lock_q;
  reg  [       COUNT_W-1:0] seq_retry_q;
  reg                       seq_load_q;
  reg                       seq_int_load_q;
  reg  [     ERX_INT_W-1:0] seq_int_value_q;
  reg                       seq_lock_event_q;
  reg                       seq_lol_event_q;
  reg                       seq_retry_reach_q;  // REACH

  // run counters and signal flags
  reg  [       COUNT_W-1:0] seq_signal_run_q;
  reg  [       COUNT_W-1:0] seq_silence_run_q;
  reg  [       COUNT_W-1:0] seq_signal_run_d;
  reg  [       COUNT_W-1:0] seq_silence_run_d;
  wire                      seq_signal;
  wire                      seq_los_d;
  reg                       seq_los_q;  // LOS

  // state timer, AGC settling and loss-of-lock runs
  reg  [       TIMER_W-1:0] seq_timer_q;  // edges since entry of a timed state
  reg  [ ERX_TIMEOUT_W-1:0] seq_timeout_sel;
  reg                       seq_timed;
  reg  [      SETTLE_W-1:0] seq_settle_q;
  reg  [     AGC_SUM_W-1:0] seq_agc_sum_q;
  reg  [     ERX_MAG_W-1:0] seq_agc_mag_q;  // AGC_MAG of the cycle before
  reg  [ AGC_MAG_DELAY-1:0] seq_agc_mag_new_q;
  reg  [   LOL_COUNT_W-1:0] seq_fail_run_q;

  // static configuration
  reg  [    ERX_MCUR_W-1:0] seq_main_cursor_q;
  reg  [     ERX_DEC_W-1:0] seq_decimation_q;
  reg  [      ERX_TU_W-1:0] seq_target_u_q;

  // transition strobes
  reg                       seq_restart;
  reg                       seq_lol;
  reg                       seq_auto_load;
  reg                       seq_int_clear;
  reg                       seq_coarse_done_q;  // CDR_COARSE passed since the integral was cleared
  wire                      seq_enter;
  wire                      seq_coarse_enter;

  wire                      seq_enable;
  wire                      seq_los_watch;
  reg  [       UNITS_W-1:0] seq_timer_units;
  wire                      seq_timeout;
  wire [     AGC_SUM_W-1:0] seq_agc_count_ext;
  wire [     AGC_SUM_W-1:0] seq_agc_expected;
  wire [       AGC_SUM_W:0] seq_agc_error;
  wire [       AGC_SUM_W:0] seq_agc_dist;
  wire [       AGC_SUM_W:0] seq_agc_limit;
  wire                      seq_agc_mag_change;
  wire                      seq_agc_reopen;
  wire                      seq_agc_step;
  wire                      seq_agc_full;
  wire                      seq_agc_settled;
  wire [     LOL_COUNT_W:0] seq_fail_run_inc;
  wire                      seq_lol_hit;
  wire [       COUNT_W-1:0] seq_retry_d;
  wire                      seq_retry_reach;
  wire                      seq_win_run;
  wire                      seq_win_alpha;
  wire                      seq_win_end;
  wire                      seq_win_pass;
  wire                      seq_win_fail;
  wire                      seq_slip_run;
  wire                      seq_slip_burst;
  wire                      seq_slip_fail_held;
  wire                      seq_slip_end;
  wire                      seq_slip_up;
  wire                      seq_slip_down;
  wire                      seq_acq_run;
  wire                      seq_acq_step_start;
  wire                      seq_acq_start;
  wire                      seq_acq_open;
  wire [    ERX_SLEW_W-1:0] seq_acq_slew;
  wire [ERX_ACQ_STEP_W-1:0] seq_acq_step_q;
  wire                      seq_acq_load;
  wire [     ERX_INT_W-1:0] seq_acq_value;
  wire                      seq_acq_pass;
  wire [     ERX_INT_W-1:0] seq_acq_base;
  wire [  MLSE_SCALE_W-1:0] seq_mlse_scale;
  wire [    ERX_MCUR_W-1:0] seq_cfg_main_cursor;
  wire [      ERX_TU_W-1:0] seq_cfg_target_u;

  assign seq_enable = csr_ctrl[ERX_CTRL_ENABLE];

  // SIGNAL RUNS
  // A limit of 0 acts as 1, so an empty run is never signal and never a loss of it.
  assign seq_signal = (|seq_signal_run_q) & (seq_signal_run_q >= csr_los_cfg[SD_BLOCKS_LSB+:COUNT_W]);

  always @* begin
    if (adp_signal) begin
      seq_signal_run_d  = seq_signal_run_q + {{(COUNT_W - 1) {1'b0}}, ~&seq_signal_run_q};
      seq_silence_run_d = {COUNT_W{1'b0}};
    end else begin
      seq_signal_run_d  = {COUNT_W{1'b0}};
      seq_silence_run_d = seq_silence_run_q + {{(COUNT_W - 1) {1'b0}}, ~&seq_silence_run_q};
    end
  end

  // LOSS OF SIGNAL
  // LOS takes the run that the coming edge leaves, so only a LOS_BLOCKS write is late.
  assign seq_los_d = (|seq_silence_run_d) & (seq_silence_run_d >= csr_los_cfg[LOS_BLOCKS_LSB+:COUNT_W]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_signal_run_q  <= {COUNT_W{1'b0}};
      seq_silence_run_q <= {COUNT_W{1'b0}};
      seq_los_q         <= 1'b0;
    end else if (soft_rst) begin
      seq_signal_run_q  <= {COUNT_W{1'b0}};
      seq_silence_run_q <= {COUNT_W{1'b0}};
      seq_los_q         <= 1'b0;
    end else begin
      seq_signal_run_q  <= seq_signal_run_d;
      seq_silence_run_q <= seq_silence_run_d;
      seq_los_q         <= seq_los_d;
    end
  end

  // TIMEOUTS
  always @* begin
    seq_timed = 1'b1;
    case (seq_state_q)
      ERX_ST_SIGNAL: seq_timeout_sel = csr_timeouts[TO_SIGNAL*ERX_TIMEOUT_W+:ERX_TIMEOUT_W];
      ERX_ST_AGC: seq_timeout_sel = csr_timeouts[TO_AGC*ERX_TIMEOUT_W+:ERX_TIMEOUT_W];
      ERX_ST_CDR_COARSE: seq_timeout_sel = csr_timeouts[TO_CDR_COARSE*ERX_TIMEOUT_W+:ERX_TIMEOUT_W];
      ERX_ST_FFE_SLICER: seq_timeout_sel = csr_timeouts[TO_FFE_SLICER*ERX_TIMEOUT_W+:ERX_TIMEOUT_W];
      ERX_ST_MLSE: seq_timeout_sel = csr_timeouts[TO_MLSE*ERX_TIMEOUT_W+:ERX_TIMEOUT_W];
      ERX_ST_LOS_HOLD: seq_timeout_sel = csr_timeouts[TO_LOS_HOLD*ERX_TIMEOUT_W+:ERX_TIMEOUT_W];
      default: begin
        seq_timed       = 1'b0;
        seq_timeout_sel = {ERX_TIMEOUT_W{1'b0}};
      end
    endcase
  end

  // MLSE STRETCH
  // X = max(DECIMATION - 1, 0) stretches the MLSE window and timeout. The copy of
  // DECIMATION changes only in IDLE, so X holds through every MLSE state.
  assign seq_mlse_scale = (seq_decimation_q == {ERX_DEC_W{1'b0}}) ? {MLSE_SCALE_W{1'b0}} :
      seq_decimation_q - 1'b1;

  // The timeout compares the timer in units of 64 * M with max(T, 1), M being 1, the AGC
  // frame or 2^X in MLSE, so the TIMEOUT fields reach only a compare. It is >= so that a
  // shorter timeout written mid-state still ends the state.
  always @* begin
    case (seq_state_q)
      ERX_ST_AGC: seq_timer_units = seq_timer_q[TIMER_W-1:ERX_TIMEOUT_UNIT] >> AGC_FRAME_SHIFT;
      ERX_ST_MLSE: seq_timer_units = seq_timer_q[TIMER_W-1:ERX_TIMEOUT_UNIT] >> seq_mlse_scale;
      default: seq_timer_units = seq_timer_q[TIMER_W-1:ERX_TIMEOUT_UNIT];
    endcase
  end

  assign seq_timeout = seq_timed & (|seq_timer_units) &
                       (seq_timer_units >= {{(UNITS_W - ERX_TIMEOUT_W) {1'b0}}, seq_timeout_sel});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_timer_q <= {TIMER_W{1'b0}};
    end else if (soft_rst) begin
      seq_timer_q <= {TIMER_W{1'b0}};
    end else if (seq_enter) begin
      seq_timer_q <= {{(TIMER_W - 1) {1'b0}}, 1'b1};
    end else if (!seq_timed) begin
      seq_timer_q <= {TIMER_W{1'b0}};
    end else begin
      seq_timer_q <= seq_timer_q + 1'b1;
    end
  end

  // AGC SETTLING
  assign seq_agc_count_ext = {{(AGC_SUM_W - COUNT_W) {1'b0}}, adp_agc_count};
  assign seq_agc_step = (seq_state_q == ERX_ST_AGC) & adp_agc_eval;

  // AGC_MAG of cycle c counts word c, which is first compared at edge c + 8. The
  // block restarts there so that it never holds counts made with two values.
  assign seq_agc_mag_change = csr_agc_cfg[AGC_MAG_LSB+:ERX_MAG_W] != seq_agc_mag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_agc_mag_q     <= AGC_MAG_RESET;
      seq_agc_mag_new_q <= {AGC_MAG_DELAY{1'b0}};
    end else begin
      seq_agc_mag_q     <= csr_agc_cfg[AGC_MAG_LSB+:ERX_MAG_W];
      seq_agc_mag_new_q <= {seq_agc_mag_new_q[AGC_MAG_DELAY-2:0], seq_agc_mag_change};
    end
  end

  // The exit judges the mean count of a block of 32 comparisons, because at a
  // large frequency offset the frozen phase slides through most of a UI in one
  // block and single counts swing by more than AGC_TOL. The mean must lie
  // within AGC_TOL / 4 to land the gain as close to its settled value as the
  // single counts did. The block holds counts and takes AGC_TARGET at the
  // judging edge, so a target written during a block applies to all of it.
  assign seq_agc_full = seq_settle_q >= SETTLE_FULL_V;
  assign seq_agc_reopen = seq_agc_full | seq_agc_mag_new_q[AGC_MAG_DELAY-1];
  assign seq_agc_expected = {csr_agc_cfg[AGC_TARGET_LSB+:COUNT_W], {AGC_BLOCK_SHIFT{1'b0}}};
  assign seq_agc_error = {1'b0, seq_agc_sum_q} - {1'b0, seq_agc_expected};
  assign seq_agc_dist = seq_agc_error[AGC_SUM_W] ? (~seq_agc_error + 1'b1) : seq_agc_error;
  assign seq_agc_limit = {{(AGC_SUM_W + 1 - AGC_TOL_W) {1'b0}}, csr_agc_cfg[AGC_TOL_LSB+:AGC_TOL_W]} << AGC_LIMIT_SHIFT;
  assign seq_agc_settled = seq_agc_full & (seq_agc_dist <= seq_agc_limit);

  // a failed block gives way to the next at once
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_settle_q  <= {SETTLE_W{1'b0}};
      seq_agc_sum_q <= {AGC_SUM_W{1'b0}};
    end else if (soft_rst || seq_enter) begin
      seq_settle_q  <= {SETTLE_W{1'b0}};
      seq_agc_sum_q <= {AGC_SUM_W{1'b0}};
    end else if (seq_agc_step) begin
      if (seq_agc_reopen) begin
        seq_settle_q  <= {{(SETTLE_W - 1) {1'b0}}, 1'b1};
        seq_agc_sum_q <= seq_agc_count_ext;
      end else begin
        seq_settle_q  <= seq_settle_q + 1'b1;
        seq_agc_sum_q <= seq_agc_sum_q + seq_agc_count_ext;
      end
    end else if (seq_agc_reopen) begin
      seq_settle_q  <= {SETTLE_W{1'b0}};
      seq_agc_sum_q <= {AGC_SUM_W{1'b0}};
    end
  end

  // LOCK WINDOWS
  assign seq_win_run = (seq_state_q == ERX_ST_FFE_SLICER) | (seq_state_q == ERX_ST_MLSE) |
                       (seq_state_q == ERX_ST_TRACK);
  assign seq_win_alpha = seq_state_q == ERX_ST_MLSE;

  erx_seq_window #(
      .NSYM(NSYM)
  ) u_window (
      .clk             (clk),
      .rst_n           (rst_n),
      .soft_rst        (soft_rst),
      .win_run         (seq_win_run),
      .win_restart     (seq_enter),
      .win_lock_win    (csr_lock_cfg[LOCK_WIN_LSB+:LOCK_WIN_W]),
      .win_scale       (seq_win_alpha ? seq_mlse_scale : {MLSE_SCALE_W{1'b0}}),
      .win_err_max     (csr_err_max),
      .win_pv_max      (csr_pv_max),
      .adp_err_valid   (adp_err_valid),
      .adp_err_count   (adp_err_count),
      .cdr_step        (cdr_step),
      .slip_burst      (seq_slip_burst),
      .cdr_z_valid     (cdr_z_valid),
      .cdr_trans       (cdr_trans),
      .win_alpha_check (seq_win_alpha),
      .win_alpha_settle(csr_lock_cfg[ERX_LOCK_ALPHA_SETTLE_LSB+:ERX_LOCK_ALPHA_SETTLE_W]),
      .adp_alpha       (adp_alpha),
      .win_end         (seq_win_end),
      .win_pass        (seq_win_pass),
      .win_fail        (seq_win_fail)
  );

  // SLIP DETECTOR
  assign seq_acq_run  = seq_state_q == ERX_ST_CDR_COARSE;
  assign seq_slip_run = seq_acq_run | seq_win_run;

  erx_seq_slip u_slip (
      .clk            (clk),
      .rst_n          (rst_n),
      .soft_rst       (soft_rst),
      .slip_run       (seq_slip_run),
      .slip_start     (seq_acq_start),
      .slip_step_start(seq_acq_step_start),
      .slip_smooth    (csr_acq_cfg[ERX_ACQ_SMOOTH_LSB+:ERX_ACQ_SMOOTH_W]),
      .slip_span      (csr_acq_cfg[ERX_ACQ_SPAN_LSB+:ERX_ACQ_SPAN_W]),
      .cdr_z_valid    (cdr_z_valid),
      .cdr_pd         (cdr_pd),
      .cdr_err        (cdr_err),
      .slip_burst     (seq_slip_burst),
      .slip_fail_held (seq_slip_fail_held),
      .slip_end       (seq_slip_end),
      .slip_up        (seq_slip_up),
      .slip_down      (seq_slip_down)
  );

  // LOSS OF LOCK
  // LOL_COUNT = 0 acts as 1, because the count is only judged at the end of a failing window.
  // A window that lacked data but failed no loop criterion leaves the run of failures as it is.
  assign seq_fail_run_inc = {1'b0, seq_fail_run_q} + 1'b1;
  assign seq_lol_hit = (seq_state_q == ERX_ST_TRACK) & seq_win_end & seq_win_fail &
                       (seq_fail_run_inc >= {1'b0, csr_lock_cfg[LOL_COUNT_LSB+:LOL_COUNT_W]});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_fail_run_q <= {LOL_COUNT_W{1'b0}};
    end else if (soft_rst || seq_enter) begin
      seq_fail_run_q <= {LOL_COUNT_W{1'b0}};
    end else if ((seq_state_q == ERX_ST_TRACK) && seq_win_end) begin
      if (seq_win_pass) begin
        seq_fail_run_q <= {LOL_COUNT_W{1'b0}};
      end else if (seq_win_fail && !seq_fail_run_inc[LOL_COUNT_W]) begin
        seq_fail_run_q <= seq_fail_run_inc[LOL_COUNT_W-1:0];
      end
    end
  end

  // FREQUENCY ACQUISITION
  erx_seq_acq u_acq (
      .clk           (clk),
      .rst_n         (rst_n),
      .soft_rst      (soft_rst),
      .acq_run       (seq_acq_run),
      .csr_acq_cfg   (csr_acq_cfg),
      .csr_centre_cfg(csr_centre_cfg),
      .cdr_int       (cdr_int),
      .cdr_z_valid   (cdr_z_valid),
      .cdr_err       (cdr_err),
      .slip_burst    (seq_slip_burst),
      .slip_fail_held(seq_slip_fail_held),
      .slip_end      (seq_slip_end),
      .slip_up       (seq_slip_up),
      .slip_down     (seq_slip_down),
      .acq_step_start(seq_acq_step_start),
      .acq_start     (seq_acq_start),
      .acq_open      (seq_acq_open),
      .acq_slew      (seq_acq_slew),
      .acq_load      (seq_acq_load),
      .acq_value     (seq_acq_value),
      .acq_pass      (seq_acq_pass),
      .acq_step      (seq_acq_step_q),
      .acq_ctr_phase (seq_ctr_phase),
      .acq_ctr_pick  (seq_ctr_pick),
      .acq_ctr_ref   (seq_ctr_ref)
  );

  // NEXT STATE
  assign seq_los_watch = (seq_state_q == ERX_ST_AGC) | seq_slip_run;

  always @* begin
    seq_state_d   = seq_state_q;
    seq_restart   = 1'b0;
    seq_lol       = 1'b0;
    seq_auto_load = 1'b0;
    seq_int_clear = 1'b0;

    if (!seq_enable || csr_ctrl[ERX_CTRL_MANUAL]) begin
      seq_state_d = ERX_ST_IDLE;
    end else if (seq_los_q && seq_los_watch) begin
      seq_state_d = ERX_ST_LOS_HOLD;
    end else if ((seq_state_q != ERX_ST_IDLE) && (seq_timeout || csr_restart)) begin
      seq_restart = 1'b1;
    end else begin
      case (seq_state_q)
        ERX_ST_IDLE: begin
          seq_state_d   = ERX_ST_SIGNAL;
          seq_auto_load = 1'b1;
          seq_int_clear = 1'b1;
        end
        ERX_ST_SIGNAL: begin
          if (seq_signal) seq_state_d = ERX_ST_AGC;
        end
        ERX_ST_AGC: begin
          if (seq_agc_settled) seq_state_d = ERX_ST_CDR_COARSE;
        end
        ERX_ST_CDR_COARSE: begin
          if (seq_acq_pass) seq_state_d = ERX_ST_FFE_SLICER;
        end
        ERX_ST_FFE_SLICER: begin
          if (seq_win_end && seq_win_pass) seq_state_d = ERX_ST_MLSE;
        end
        ERX_ST_MLSE: begin
          if (seq_win_end && seq_win_pass) seq_state_d = ERX_ST_TRACK;
        end
        ERX_ST_TRACK: begin
          if (seq_lol_hit) begin
            seq_restart = 1'b1;
            seq_lol     = 1'b1;
          end
        end
        default: begin  // LOS_HOLD
          if (seq_signal) begin
            seq_state_d   = ERX_ST_AGC;
            seq_auto_load = 1'b1;
          end
        end
      endcase
    end

    if (seq_restart) begin
      seq_state_d   = ERX_ST_SIGNAL;
      seq_auto_load = 1'b1;
      seq_int_clear = 1'b1;
    end
  end

  assign seq_enter = seq_restart | (seq_state_d != seq_state_q);
  assign seq_coarse_enter = (seq_state_d == ERX_ST_CDR_COARSE) & (seq_state_q != ERX_ST_CDR_COARSE);
  assign seq_acq_base = seq_coarse_done_q ? cdr_int : {ERX_INT_W{1'b0}};
  assign seq_retry_d = seq_retry_q + {{(COUNT_W - 1) {1'b0}}, seq_restart & ~&seq_retry_q};
  assign seq_retry_reach = (|csr_retry_limit) & (seq_retry_d >= csr_retry_limit);

  // STATE AND REQUESTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_state_q       <= ERX_ST_IDLE;
      seq_lock_q        <= 1'b0;
      seq_retry_q       <= {COUNT_W{1'b0}};
      seq_load_q        <= 1'b0;
      seq_int_load_q    <= 1'b0;
      seq_int_value_q   <= {ERX_INT_W{1'b0}};
      seq_lock_event_q  <= 1'b0;
      seq_lol_event_q   <= 1'b0;
      seq_retry_reach_q <= 1'b0;
    end else if (soft_rst) begin
      seq_state_q       <= ERX_ST_IDLE;
      seq_lock_q        <= 1'b0;
      seq_retry_q       <= {COUNT_W{1'b0}};
      seq_load_q        <= 1'b0;
      seq_int_load_q    <= 1'b0;
      seq_int_value_q   <= {ERX_INT_W{1'b0}};
      seq_lock_event_q  <= 1'b0;
      seq_lol_event_q   <= 1'b0;
      seq_retry_reach_q <= 1'b0;
    end else begin
      seq_state_q       <= seq_state_d;
      seq_lock_q        <= seq_state_d == ERX_ST_TRACK;
      seq_retry_q       <= seq_retry_d;
      seq_load_q        <= seq_auto_load & ~csr_load;  // software LOAD of the same cycle wins
      seq_int_load_q    <= seq_int_clear | seq_coarse_enter | (seq_acq_load & ~seq_enter);
      seq_lock_event_q  <= (seq_state_d == ERX_ST_TRACK) & (seq_state_q != ERX_ST_TRACK);
      seq_lol_event_q   <= seq_lol;
      seq_retry_reach_q <= seq_retry_reach;
      // The entry value is the base of the first measurement. The CDR is frozen in AGC, so
      // the integral of the last AGC cycle equals that of the first CDR_COARSE cycle.
      if (seq_int_clear) begin
        seq_int_value_q <= {ERX_INT_W{1'b0}};
      end else if (seq_coarse_enter) begin
        seq_int_value_q <= seq_acq_base;
      end else if (seq_acq_load && !seq_enter) begin
        seq_int_value_q <= seq_acq_value;
      end
    end
  end

  // MEASUREMENT BASE
  // The held integral is a valid base only once CDR_COARSE has passed. A loss of signal
  // after a load from a poor measurement would otherwise start the next one off centre.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_coarse_done_q <= 1'b0;
    end else if (soft_rst || seq_int_clear) begin
      seq_coarse_done_q <= 1'b0;
    end else if ((seq_state_q == ERX_ST_CDR_COARSE) && (seq_state_d == ERX_ST_FFE_SLICER)) begin
      seq_coarse_done_q <= 1'b1;
    end
  end

  // STATIC CONFIGURATION
  assign seq_cfg_main_cursor = (csr_ffe_cfg[ERX_MCUR_W-1:0] < MCUR_LO) ? MCUR_LO :
                               (csr_ffe_cfg[ERX_MCUR_W-1:0] > MCUR_HI) ? MCUR_HI :
                               csr_ffe_cfg[ERX_MCUR_W-1:0];
  assign seq_cfg_target_u = (csr_ffe_cfg[FFE_TARGET_U_LSB+:ERX_TU_W] > TARGET_U_HI) ? TARGET_U_HI :
                            csr_ffe_cfg[FFE_TARGET_U_LSB+:ERX_TU_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_main_cursor_q <= MCUR_RESET;
      seq_decimation_q  <= DECIMATION_RESET;
      seq_target_u_q    <= TARGET_U_RESET;
    end else if (soft_rst) begin
      seq_main_cursor_q <= MCUR_RESET;
      seq_decimation_q  <= DECIMATION_RESET;
      seq_target_u_q    <= TARGET_U_RESET;
    end else if (seq_state_q == ERX_ST_IDLE) begin
      seq_main_cursor_q <= seq_cfg_main_cursor;
      seq_decimation_q  <= csr_ffe_cfg[FFE_DECIMATION_LSB+:ERX_DEC_W];
      seq_target_u_q    <= seq_cfg_target_u;
    end
  end

  // MANUAL MODE COPIES
  // The controls read CTRL.MANUAL and MANUAL through these registers, so a register write
  // reaches the other units one edge late, at the edge where the state goes to IDLE.
  reg                 seq_manual_mode_q;  // CTRL.MANUAL of the cycle before
  reg [ERX_MAN_W-1:0] seq_manual_q;  // MANUAL of the cycle before

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_manual_mode_q <= 1'b0;
      seq_manual_q      <= {ERX_MAN_W{1'b0}};
    end else begin
      seq_manual_mode_q <= csr_ctrl[ERX_CTRL_MANUAL];
      seq_manual_q      <= csr_manual;
    end
  end

  // UNIT CONTROLS
  always @* begin
    seq_cdr_run        = 1'b0;
    seq_cdr_integrate  = 1'b0;
    seq_gain_track     = 1'b0;
    seq_agc_run        = 1'b0;
    seq_agc_level_hold = 1'b1;
    seq_tap_en         = 1'b0;
    seq_alpha_en       = 1'b0;
    seq_level_en       = 1'b0;
    seq_thr_en         = 1'b0;
    seq_mlse_decisions = 1'b0;
    if (seq_manual_mode_q) begin
      seq_cdr_run        = seq_manual_q[ERX_MAN_CDR_RUN];
      seq_cdr_integrate  = seq_manual_q[ERX_MAN_CDR_INTEGRATE];
      seq_gain_track     = seq_manual_q[ERX_MAN_GAIN_TRACK];
      seq_agc_run        = seq_manual_q[ERX_MAN_AGC_RUN];
      seq_agc_level_hold = seq_manual_q[ERX_MAN_AGC_LEVEL_HOLD];
      seq_tap_en         = seq_manual_q[ERX_MAN_TAP_EN];
      seq_alpha_en       = seq_manual_q[ERX_MAN_ALPHA_EN];
      seq_level_en       = seq_manual_q[ERX_MAN_LEVEL_EN];
      seq_thr_en         = seq_manual_q[ERX_MAN_THR_EN];
      seq_mlse_decisions = seq_manual_q[ERX_MAN_MLSE_DEC];
    end else begin
      case (seq_state_q)
        ERX_ST_AGC: begin
          seq_agc_run        = 1'b1;
          seq_agc_level_hold = 1'b0;
        end
        // The loop is open while the frequency is measured and the phase centred.
        ERX_ST_CDR_COARSE: begin
          seq_cdr_run       = ~seq_acq_open;
          seq_cdr_integrate = ~seq_acq_open;
          seq_agc_run       = 1'b1;
        end
        ERX_ST_FFE_SLICER: begin
          seq_cdr_run       = 1'b1;
          seq_cdr_integrate = 1'b1;
          seq_agc_run       = 1'b1;
          seq_tap_en        = 1'b1;
          seq_level_en      = 1'b1;
          seq_thr_en        = 1'b1;
        end
        ERX_ST_MLSE: begin
          seq_cdr_run        = 1'b1;
          seq_cdr_integrate  = 1'b1;
          seq_agc_run        = 1'b1;
          seq_tap_en         = 1'b1;
          seq_alpha_en       = 1'b1;
          seq_level_en       = 1'b1;
          seq_thr_en         = 1'b1;
          seq_mlse_decisions = 1'b1;
        end
        // The VGA holds in TRACK. Its 0.25 dB steps would otherwise dither the gain
        // that the taps and levels have to follow.
        ERX_ST_TRACK: begin
          seq_cdr_run        = 1'b1;
          seq_cdr_integrate  = 1'b1;
          seq_gain_track     = 1'b1;
          seq_tap_en         = 1'b1;
          seq_alpha_en       = 1'b1;
          seq_level_en       = 1'b1;
          seq_thr_en         = 1'b1;
          seq_mlse_decisions = 1'b1;
        end
        ERX_ST_LOS_HOLD: begin
          seq_mlse_decisions = 1'b1;
        end
        default: ;
      endcase
    end
  end

  // The hold is set in the states where no coefficient group adapts. Manual mode has no
  // hold of its own, its group enables decide.
  assign seq_hold = ~seq_manual_mode_q & ~(seq_tap_en | seq_alpha_en | seq_level_en | seq_thr_en);

  // EVENT FLAGS OF THE CYCLE BEFORE
  // The soft reset leaves seq_los_prev_q following LOS, so the reset itself never raises
  // the LOS event.
  reg seq_los_prev_q;
  reg seq_retry_prev_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_los_prev_q   <= 1'b0;
      seq_retry_prev_q <= 1'b0;
    end else if (soft_rst) begin
      seq_los_prev_q   <= seq_los_q;
      seq_retry_prev_q <= 1'b0;
    end else begin
      seq_los_prev_q   <= seq_los_q;
      seq_retry_prev_q <= seq_retry_reach_q;
    end
  end

  // OUTPUTS
  assign seq_state = seq_state_q;
  assign seq_lock = seq_lock_q;
  assign seq_los = seq_los_q;
  assign seq_retry_count = seq_retry_q;
  assign seq_main_cursor = seq_main_cursor_q;
  assign seq_decimation = seq_decimation_q;
  assign seq_target_u = seq_target_u_q;
  assign seq_int_load = seq_int_load_q;
  assign seq_int_value = seq_int_value_q;
  // Manual mode keeps the state in IDLE, so the slew is already 0 there.
  assign seq_slew = seq_acq_slew;
  assign seq_acq_step = seq_acq_run ? seq_acq_step_q : {ERX_ACQ_STEP_W{1'b0}};
  assign seq_load = seq_load_q;
  assign seq_lock_event = seq_lock_event_q;
  assign seq_lol_event = seq_lol_event_q;
  // Both events are the rise of their flag, so a limit lowered past the count also raises them.
  assign seq_los_event = seq_los_q & ~seq_los_prev_q;
  assign seq_retry_event = seq_retry_reach_q & ~seq_retry_prev_q;

endmodule

`default_nettype wire
