// Bound checker of the acquisition sequencer.

module erx_seq_sva #(
    parameter int NSYM = 128
) (
    input logic        clk,
    input logic        rst_n,
    input logic        soft_rst,
    input logic        csr_load,
    input logic        csr_restart,
    input logic [ 5:0] csr_ctrl,
    input logic [ 9:0] csr_manual,
    input logic [95:0] csr_timeouts,
    input logic [ 1:0] csr_decimation,
    input logic [15:0] csr_err_max,
    input logic [31:0] csr_pv_max,
    input logic [ 2:0] seq_state,
    input logic [ 1:0] seq_decimation,
    input logic        seq_lock,
    input logic        seq_load,
    input logic        seq_int_load,
    input logic [21:0] seq_int_value,
    input logic [ 7:0] seq_retry_count,
    input logic        seq_restart,
    input logic        seq_hold,
    input logic        seq_cdr_run,
    input logic        seq_cdr_integrate,
    input logic        seq_lock_event,
    // frequency acquisition and slip detector
    input logic        acq_open,
    input logic        acq_load,
    input logic        acq_pass,
    input logic        acq_confirm,
    input logic        acq_last,
    input logic [ 2:0] seq_slew,
    input logic [ 1:0] seq_acq_step,
    input logic [ 6:0] seq_ctr_phase,
    input logic [ 6:0] seq_ctr_pick,
    input logic        slip_run,
    input logic [15:0] slip_a,
    input logic [15:0] slip_lo,
    input logic [15:0] slip_hi,
    input logic        slip_b,
    // lock window
    input logic        win_end,
    input logic        win_pass,
    input logic        win_fail,
    input logic        win_burst,
    input logic signed [49:0] win_net,
    input logic [ 3:0] lock_win,
    input logic        cdr_z_valid,
    input logic [ 7:0] cdr_trans,
    input logic [ 3:0] fail_run,
    // loop criteria
    input logic        adp_err_valid,
    input logic [ 7:0] adp_err_count,
    input logic signed [26:0] cdr_step,
    // alpha criterion
    input logic        win_run,
    input logic        win_restart,
    input logic        win_alpha_ok,
    input logic [ 3:0] alpha_settle,
    input logic [15:0] adp_alpha
);

  /* verilator lint_off UNUSEDPARAM */  // shared includes, only some constants are used here
  `include "erx_params.vh"
  `include "erx_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int AgcFrameShift = $clog2(ERX_AGC_FRAME / NSYM);
  localparam int MlseShiftMax = (1 << ERX_DEC_W) - 2;
  localparam int TimerW = ERX_TIMEOUT_W + ERX_TIMEOUT_UNIT +
      ((AgcFrameShift > MlseShiftMax) ? AgcFrameShift : MlseShiftMax) + 1;
  localparam int WindowW = 15 + ERX_WIN_BASE + MlseShiftMax + 1;  // L up to 2^23
  localparam int QuietTransitions = (NSYM >= 8) ? NSYM / 8 : 1;

  // MLSE SCALE
  logic [1:0] mlse_shift;

  assign mlse_shift = (seq_decimation == 2'd0) ? 2'd0 : seq_decimation - 2'd1;

  // STATE ENTRY AND TIME IN STATE
  // A restart from SIGNAL_DETECT re-enters the same state, and every restart loads the bank.
  logic [              2:0] state_prev_q;
  logic                     entry_now;
  logic [       TimerW-1:0] elapsed_q;
  logic [       TimerW-1:0] elapsed_now;
  logic                     timed_now;
  logic [ERX_TIMEOUT_W-1:0] timeout_field;
  logic [       TimerW-1:0] timeout_cycles;

  assign entry_now   = (seq_state != state_prev_q) || (seq_int_load && (seq_state == ERX_ST_SIGNAL));
  assign elapsed_now = entry_now ? '0 : elapsed_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_prev_q <= ERX_ST_IDLE;
      elapsed_q    <= '0;
    end else if (soft_rst) begin
      state_prev_q <= ERX_ST_IDLE;
      elapsed_q    <= '0;
    end else begin
      state_prev_q <= seq_state;
      elapsed_q    <= elapsed_now;
    end
  end

  always_comb begin
    timed_now = 1'b1;
    case (seq_state)
      ERX_ST_SIGNAL:     timeout_field = csr_timeouts[15:0];
      ERX_ST_AGC:        timeout_field = csr_timeouts[31:16];
      ERX_ST_CDR_COARSE: timeout_field = csr_timeouts[47:32];
      ERX_ST_FFE_SLICER: timeout_field = csr_timeouts[63:48];
      ERX_ST_MLSE:       timeout_field = csr_timeouts[79:64];
      ERX_ST_LOS_HOLD:   timeout_field = csr_timeouts[95:80];
      default: begin
        timed_now     = 1'b0;
        timeout_field = '0;
      end
    endcase
    // AGC counts its timeout in frames of 128 / NSYM cycles, MLSE in units of 2^X cycles.
    timeout_cycles = TimerW'(timeout_field == 0 ? 1 : timeout_field) << ERX_TIMEOUT_UNIT;
    if (seq_state == ERX_ST_AGC) timeout_cycles = timeout_cycles << AgcFrameShift;
    if (seq_state == ERX_ST_MLSE) timeout_cycles = timeout_cycles << mlse_shift;
  end

  // The reset disables the assertions as well as resetting the checker state.
  /* verilator lint_off SYNCASYNCNET */

  // Nothing is checked before the first reset, because the state is unknown until then.
  logic reset_seen_q;

  initial reset_seen_q = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen_q <= 1'b1;

  // PROGRESS WITHIN THE TIMEOUTS
  // The state must be left at the edge that ends its last allowed cycle.
  a_timeout_progress :
  assert property (@(posedge clk) disable iff (!rst_n || soft_rst || !reset_seen_q)
      timed_now && (elapsed_now >= timeout_cycles - 1'b1) |=> entry_now);

  // Before that edge only CMD.RESTART restarts a state with a timeout.
  a_timeout_not_early :
  assert property (@(posedge clk) disable iff (!rst_n || soft_rst || !reset_seen_q)
      timed_now && (elapsed_now < timeout_cycles - 1'b1) && !csr_restart |=> !seq_int_load ||
      (seq_state != ERX_ST_SIGNAL) || soft_rst);

  // LOCK
  a_lock_only_in_track :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) seq_lock == (seq_state == ERX_ST_TRACK));

  a_lock_event_on_entry :
  assert property (@(posedge clk) disable iff (!rst_n || soft_rst || !reset_seen_q)
      seq_lock_event == (seq_lock && (state_prev_q != ERX_ST_TRACK)));

  a_manual_idle :
  assert property (@(posedge clk) disable iff (!rst_n || soft_rst || !reset_seen_q)
      csr_ctrl[ERX_CTRL_MANUAL] |=> (seq_state == ERX_ST_IDLE) && !seq_lock);

  // STATIC CONFIGURATION
  // The window length and the MLSE timeout take X from this copy, so a DECIMATION written
  // outside IDLE must not reach them.
  a_decimation_loaded_in_idle :
  assert property (@(posedge clk) disable iff (!rst_n || soft_rst || !reset_seen_q)
      (seq_state == ERX_ST_IDLE) |=> (seq_decimation == $past(csr_decimation)));

  a_decimation_held :
  assert property (@(posedge clk) disable iff (!rst_n || soft_rst || !reset_seen_q)
      (seq_state != ERX_ST_IDLE) |=> $stable(seq_decimation));

  // ONE AUTOMATIC LOAD PER RESTART, NONE BESIDE A SOFTWARE LOAD
  a_restart_load :
  assert property (@(posedge clk) disable iff (!rst_n || soft_rst || !reset_seen_q)
      seq_restart |=> (seq_load == !$past(csr_load)) && (seq_state == ERX_ST_SIGNAL) && seq_int_load && (seq_int_value == '0));

  a_load_has_cause :
  assert property (@(posedge clk) disable iff (!rst_n || soft_rst || !reset_seen_q) seq_load |-> $past(
      seq_restart
  ) || ((state_prev_q == ERX_ST_IDLE) && (seq_state == ERX_ST_SIGNAL)) ||
      ((state_prev_q == ERX_ST_LOS_HOLD) && (seq_state == ERX_ST_AGC)));

  a_reacquire_load :
  assert property (@(posedge clk) disable iff (!rst_n || soft_rst || !reset_seen_q)
      (state_prev_q == ERX_ST_LOS_HOLD) && (seq_state == ERX_ST_AGC) |-> (seq_load == !$past(csr_load)));

  a_enable_load :
  assert property (@(posedge clk) disable iff (!rst_n || soft_rst || !reset_seen_q)
      (state_prev_q == ERX_ST_IDLE) && (seq_state == ERX_ST_SIGNAL) |-> (seq_load == !$past(csr_load)) && seq_int_load);

  // RETRY COUNT
  a_retry_step :
  assert property (@(posedge clk) disable iff (!rst_n || soft_rst || !reset_seen_q)
      seq_restart |=> seq_retry_count == (($past(
      seq_retry_count
  ) == 8'hFF) ? 8'hFF : $past(
      seq_retry_count
  ) + 8'd1));

  a_retry_hold :
  assert property (@(posedge clk) disable iff (!rst_n || soft_rst || !reset_seen_q) !seq_restart |=> $stable(
      seq_retry_count
  ));

  // MANUAL CONTROLS
  // CTRL.MANUAL and MANUAL reach the controls one edge after they are written, at the edge
  // where the state reaches IDLE, so the state rules below hold in every cycle.
  a_manual_controls :
  assert property (@(posedge clk) disable iff (!rst_n || soft_rst || !reset_seen_q)
      $past(csr_ctrl[ERX_CTRL_MANUAL]) |-> !seq_hold &&
      (seq_cdr_run == $past(csr_manual[ERX_MAN_CDR_RUN])) &&
      (seq_cdr_integrate == $past(csr_manual[ERX_MAN_CDR_INTEGRATE])));

  a_manual_in_idle :
  assert property (@(posedge clk) disable iff (!rst_n || soft_rst || !reset_seen_q)
      $past(csr_ctrl[ERX_CTRL_MANUAL]) |-> (seq_state == ERX_ST_IDLE));

  // LOSS OF SIGNAL HOLD
  a_los_hold_frozen :
  assert property (@(posedge clk) disable iff (!rst_n || soft_rst || !reset_seen_q)
      (seq_state == ERX_ST_LOS_HOLD) |->
      seq_hold && !seq_cdr_run && !seq_cdr_integrate && !seq_lock);

  // FREQUENCY ACQUISITION
  // The loop is open while the offset is measured and the phase centred, and closed for
  // the pull-in and confirm.
  a_measure_open :
  assert property (@(posedge clk) disable iff (!rst_n || soft_rst || !reset_seen_q)
      (seq_state == ERX_ST_CDR_COARSE) && acq_open |->
      !seq_cdr_run && !seq_cdr_integrate);

  a_pull_in_closed :
  assert property (@(posedge clk) disable iff (!rst_n || soft_rst || !reset_seen_q)
      (seq_state == ERX_ST_CDR_COARSE) && !acq_open |->
      seq_cdr_run && seq_cdr_integrate);

  // CENTRE STEP
  // The slew is 1, 2 or 4 codes in the Centre step and 0 everywhere else, and the slew
  // phase moves by exactly the slew, so the pick, a multiple of 4, is always reached.
  a_slew_in_centre :
  assert property (@(posedge clk) disable iff (!rst_n || soft_rst || !reset_seen_q)
      (seq_slew != 3'd0) |-> (seq_state == ERX_ST_CDR_COARSE) && (seq_acq_step == 2'd1) &&
      !$past(csr_ctrl[ERX_CTRL_MANUAL]));

  a_slew_value :
  assert property (@(posedge clk) disable iff (!rst_n || soft_rst || !reset_seen_q)
      (seq_slew == 3'd0) || (seq_slew == 3'd1) || (seq_slew == 3'd2) || (seq_slew == 3'd4));

  a_centre_slews :
  assert property (@(posedge clk) disable iff (!rst_n || soft_rst || !reset_seen_q)
      (seq_state == ERX_ST_CDR_COARSE) && (seq_acq_step == 2'd1) |-> (seq_slew != 3'd0));

  a_slew_phase_step :
  assert property (@(posedge clk) disable iff (!rst_n || soft_rst || !reset_seen_q)
      (seq_slew != 3'd0) && (seq_state == ERX_ST_CDR_COARSE) && (seq_acq_step == 2'd1) &&
      !$past(seq_acq_step == 2'd1 && seq_state == ERX_ST_CDR_COARSE) |=>
      (seq_ctr_phase == 7'($past(seq_slew))) || soft_rst);

  a_pick_aligned :
  assert property (@(posedge clk) disable iff (!rst_n || soft_rst || !reset_seen_q)
      seq_ctr_pick[1:0] == 2'b00);

  // Within CDR_COARSE the integral is loaded only after the last edge of a measurement.
  a_load_after_measure :
  assert property (@(posedge clk) disable iff (!rst_n || soft_rst || !reset_seen_q)
      seq_int_load && (seq_state == ERX_ST_CDR_COARSE) && (state_prev_q == ERX_ST_CDR_COARSE) |->
      $past(acq_load));

  a_measure_loads :
  assert property (@(posedge clk) disable iff (!rst_n || soft_rst || !reset_seen_q)
      acq_load && (seq_state == ERX_ST_CDR_COARSE) |=> seq_int_load || !rst_n || soft_rst ||
      (seq_state != ERX_ST_CDR_COARSE));

  a_load_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || soft_rst || !reset_seen_q)
      seq_int_load |-> ($signed(seq_int_value) <= ERX_INT_MAX) && ($signed(seq_int_value) >= -ERX_INT_MAX));

  a_pass_ends_confirm :
  assert property (@(posedge clk) disable iff (!rst_n || soft_rst || !reset_seen_q)
      acq_pass |-> acq_confirm && acq_last && (seq_state == ERX_ST_CDR_COARSE));

  // SLIP DETECTOR
  a_slip_range :
  assert property (@(posedge clk) disable iff (!rst_n || soft_rst || !reset_seen_q) slip_lo <= slip_hi);

  a_slip_hold :
  assert property (@(posedge clk) disable iff (!rst_n || soft_rst || !reset_seen_q)
      !slip_run |=> $stable(slip_a) && $stable(slip_lo) && $stable(slip_hi) && $stable(slip_b) || soft_rst);

  // LOCK WINDOW
  // The checker counts the window and its quiet edges itself. Every state change restarts
  // the count, and the window ends in the cycle whose count has reached L - 1 of the current
  // LOCK_WIN, so a LOCK_WIN lowered below the count ends it at once.
  logic               windowed;
  logic [WindowW-1:0] window_count_q;
  logic [WindowW-1:0] window_count;
  logic [        4:0] window_shift;
  logic [WindowW-1:0] window_cycles;  // L
  logic               window_last;
  logic [WindowW-1:0] quiet_q;
  logic [WindowW-1:0] quiet;
  logic               quiet_edge;
  logic               quiet_over;

  assign windowed = (seq_state == ERX_ST_FFE_SLICER) || (seq_state == ERX_ST_MLSE) || (seq_state == ERX_ST_TRACK);
  assign window_count = entry_now ? '0 : window_count_q;
  assign window_shift = {1'b0, lock_win} + 5'(ERX_WIN_BASE) + ((seq_state == ERX_ST_MLSE) ? {3'b0, mlse_shift} : 5'd0);
  assign window_cycles = WindowW'(1) << window_shift;
  assign window_last = windowed && (window_count >= window_cycles - 1'b1);
  assign quiet = entry_now ? '0 : quiet_q;
  assign quiet_edge = !cdr_z_valid || (cdr_trans < 8'(QuietTransitions));
  assign quiet_over = quiet >= (window_cycles >> 3);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_count_q <= '0;
      quiet_q        <= '0;
    end else if (soft_rst || !windowed || window_last) begin
      window_count_q <= '0;
      quiet_q        <= '0;
    end else begin
      window_count_q <= window_count + 1'b1;
      quiet_q        <= quiet + WindowW'(quiet_edge);
    end
  end

  a_window_length :
  assert property (@(posedge clk) disable iff (!rst_n || soft_rst || !reset_seen_q)
      windowed |-> (win_end == window_last));

  a_window_burst_fails :
  assert property (@(posedge clk) disable iff (!rst_n || soft_rst || !reset_seen_q)
      win_end && win_burst |-> !win_pass);

  a_window_runaway_fails :
  assert property (@(posedge clk) disable iff (!rst_n || soft_rst || !reset_seen_q)
      win_end && ((win_net > 50'(ERX_NET_MAX)) || (win_net < -50'(ERX_NET_MAX))) |-> !win_pass);

  // The quiet count is judged against L / 8 of the LOCK_WIN that ends the window, whatever
  // LOCK_WIN the flags were formed with.
  a_window_quiet_refused :
  assert property (@(posedge clk) disable iff (!rst_n || soft_rst || !reset_seen_q)
      win_end && quiet_over |-> !win_pass);

  a_window_cut_no_pass :
  assert property (@(posedge clk) disable iff (!rst_n || soft_rst || !reset_seen_q)
      win_end && (lock_win != $past(lock_win)) |-> !win_pass);

  a_window_pass_or_fail :
  assert property (@(posedge clk) disable iff (!rst_n || soft_rst || !reset_seen_q) !(win_pass && win_fail));

  a_refused_window_keeps_run :
  assert property (@(posedge clk) disable iff (!rst_n || soft_rst || !reset_seen_q)
      win_end && !win_pass && !win_fail && (seq_state == ERX_ST_TRACK) |=>
      $stable(fail_run) || soft_rst || (seq_state != ERX_ST_TRACK));

  // LOOP CRITERIA
  // The checker sums the judged edges itself, each with the input of the cycle before its
  // edge, in widths that never wrap. A window whose error or variance sum reaches 2^16 or
  // 2^32 must fail, which a wrapping sum in the unit would miss. The burst flag of a judged
  // edge is B just after it.
  localparam int ErrorSumW = 8 + WindowW;
  localparam int VarianceSumW = 16 + WindowW;
  localparam int NetSumW = 27 + WindowW;

  logic                      judged;
  logic [              26:0] step_magnitude;
  logic [               7:0] step_term;
  logic [              15:0] step_square;
  logic [     ErrorSumW-1:0] error_sum_q;
  logic [     ErrorSumW-1:0] error_sum;
  logic [  VarianceSumW-1:0] variance_sum_q;
  logic [  VarianceSumW-1:0] variance_sum;
  logic signed [NetSumW-1:0] net_sum_q;
  logic signed [NetSumW-1:0] net_sum;
  logic [              33:0] variance_scaled;
  logic [              31:0] variance_max;  // min(PV_MAX * 2^X, 2^32 - 1) in MLSE
  logic                      burst_q;
  logic                      burst_seen;
  logic                      loops_missed;

  assign judged = windowed && !window_last;
  assign step_magnitude = cdr_step[26] ? 27'(-cdr_step) : 27'(cdr_step);
  assign step_term = ((step_magnitude >> ERX_PV_SHIFT) > 27'd255) ? 8'd255 : 8'(step_magnitude >> ERX_PV_SHIFT);
  assign error_sum = (entry_now ? '0 : error_sum_q) + ErrorSumW'(adp_err_valid ? adp_err_count : 8'd0);
  assign step_square = step_term * step_term;
  assign variance_sum = (entry_now ? '0 : variance_sum_q) + VarianceSumW'(step_square);
  assign net_sum = (entry_now ? '0 : net_sum_q) + NetSumW'(cdr_step);
  assign variance_scaled = 34'(csr_pv_max) << ((seq_state == ERX_ST_MLSE) ? mlse_shift : 2'd0);
  assign variance_max = (variance_scaled > 34'hFFFF_FFFF) ? 32'hFFFF_FFFF : variance_scaled[31:0];
  assign burst_seen = (entry_now ? 1'b0 : burst_q) || ((window_count != '0) && slip_b);

  assign loops_missed = (error_sum >= ErrorSumW'(1 << 16)) || (error_sum > ErrorSumW'(csr_err_max)) ||
      (variance_sum >= VarianceSumW'(64'd1 << 32)) || (variance_sum > VarianceSumW'(variance_max)) ||
      (net_sum > NetSumW'(ERX_NET_MAX)) || (net_sum < -NetSumW'(ERX_NET_MAX));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_sum_q    <= '0;
      variance_sum_q <= '0;
      net_sum_q      <= '0;
      burst_q        <= 1'b0;
    end else if (soft_rst || !judged) begin
      error_sum_q    <= '0;
      variance_sum_q <= '0;
      net_sum_q      <= '0;
      burst_q        <= 1'b0;
    end else begin
      error_sum_q    <= error_sum;
      variance_sum_q <= variance_sum;
      net_sum_q      <= net_sum;
      burst_q        <= burst_seen;
    end
  end

  // The last judged edge is the one that starts the cycle of win_end.
  a_window_miss_fails :
  assert property (@(posedge clk) disable iff (!rst_n || soft_rst || !reset_seen_q)
      win_end && ($past(loops_missed) || burst_seen) |-> win_fail);

  a_window_fail_has_cause :
  assert property (@(posedge clk) disable iff (!rst_n || soft_rst || !reset_seen_q)
      win_end && win_fail |-> $past(loops_missed) || burst_seen);

  // ALPHA CRITERION
  // The rule again from the checker's own copies of alpha and ALPHA_SETTLE, with an
  // absolute value, against the window's result at every judged edge of MLSE.
  logic [15:0] ref_alpha_q;  // AI
  logic [ 3:0] ref_settle_q;  // SI
  logic [15:0] ref_start_q;  // AS
  logic [WindowW-1:0] ref_count_q;
  logic        ref_judged;
  logic [15:0] ref_start;
  logic [15:0] ref_net;
  logic        ref_ok;

  assign ref_judged = win_run && !win_restart && !win_end;

  always_comb begin
    ref_start = (ref_count_q == '0) ? ref_alpha_q : ref_start_q;
    ref_net   = (ref_alpha_q > ref_start) ? ref_alpha_q - ref_start : ref_start - ref_alpha_q;
    ref_ok    = (ref_settle_q == '0) || (ref_net <= (16'(ref_settle_q) << 6));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_alpha_q  <= '0;
      ref_settle_q <= ERX_RST_CFG_LOCK[19:16];
    end else begin
      ref_alpha_q  <= adp_alpha;
      ref_settle_q <= alpha_settle;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || soft_rst) begin
      ref_start_q <= '0;
      ref_count_q <= '0;
    end else if (ref_judged) begin
      ref_start_q <= ref_start;
      ref_count_q <= ref_count_q + 1'b1;
    end else begin
      ref_count_q <= '0;
    end
  end

  a_window_alpha_rule :
  assert property (@(posedge clk) disable iff (!rst_n || soft_rst || !reset_seen_q)
      ref_judged && (seq_state == ERX_ST_MLSE) |-> (win_alpha_ok == ref_ok));

  a_window_alpha_pass :
  assert property (@(posedge clk) disable iff (!rst_n || soft_rst || !reset_seen_q)
      win_end && win_pass && (seq_state == ERX_ST_MLSE) |-> $past(ref_ok));

  // A window judged with one LOCK_WIN throughout is refused only for its quiet count or, in
  // MLSE, for alpha at its last judged edge.
  a_window_refusal_cause :
  assert property (@(posedge clk) disable iff (!rst_n || soft_rst || !reset_seen_q)
      win_end && !win_pass && !win_fail && (lock_win == $past(lock_win)) |->
      quiet_over || ((seq_state == ERX_ST_MLSE) && !$past(ref_ok)));

  /* verilator lint_on SYNCASYNCNET */

endmodule
