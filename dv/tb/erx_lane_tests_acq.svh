// MEASURED FREQUENCY ACQUISITION
typedef struct {
  int measure;
  int pull;
  int confirm;
} acq_steps_t;

// step lengths of CDR_COARSE in edges
task automatic read_acq(output acq_steps_t steps);
  bit [31:0] value;
  read_reg(ERX_REG_CFG_ACQ, value);
  steps.measure = 1 << (int'(value[ERX_ACQ_WIN_LSB+:ERX_ACQ_WIN_W]) + 8);
  steps.pull = 1 << (int'(value[ERX_ACQ_PULL_LSB+:ERX_ACQ_PULL_W]) + 6);
  steps.confirm = 1 << (int'(value[ERX_ACQ_CONFIRM_LSB+:ERX_ACQ_CONFIRM_W]) + 6);
endtask

// Loss of signal in one step of the first measurement, counted from CDR_COARSE entry: 0
// Measure, 1 Pull in, 2 Confirm. The Centre step before the pull-in takes up to CENTRE_SPAN
// edges.
localparam int CENTRE_SPAN = 90;

function automatic int step_middle(acq_steps_t steps, int step);
  if (step == 0) return steps.measure / 2;
  if (step == 1) return steps.measure + CENTRE_SPAN + steps.pull / 2;
  return steps.measure + CENTRE_SPAN + steps.pull + steps.confirm / 2;
endfunction

function automatic int acq_step_of(int step);
  case (step)
    0: return 0;
    1: return 2;
    default: return 3;
  endcase
endfunction

// LOSS OF SIGNAL IN ONE STEP OF CDR_COARSE
// A short loss returns through AGC with the integral held. CDR_COARSE has
// not yet been left for FFE_SLICER, so the next entry measures from a base
// of 0. A long loss in the same step after a restart times out LOS_HOLD.
task automatic test_los_acq();
  acq_steps_t steps;
  longint reached;
  longint entry;
  longint agc_entry;
  longint coarse_entry;
  int step;
  int held;
  int last_step;
  bit cleared;
  if (!$value$plusargs("los_step=%d", step)) step = 0;
  sequencer_watch_start();
  setup_auto();
  read_acq(steps);
  fork
    forever begin
      @(negedge clk);
      if (dut.trc_seq_state == ERX_ST_CDR_COARSE) last_step = int'(dut.trc_acq_step);
    end
  join_none

  wait_state(ERX_ST_CDR_COARSE, 20000, reached);
  check(reached >= 0, "CDR_COARSE not reached");
  if (reached < 0) return;
  wait_cycles(step_middle(steps, step));
  lose_signal(ERX_ST_CDR_COARSE, 0, entry);
  if (entry < 0) return;
  check(last_step == acq_step_of(step), $sformatf("loss of signal in step %0d of CDR_COARSE, expected %0d",
                                                  last_step, acq_step_of(step)));
  held = signed_integral(dut.trc_cdr_int);
  wait_cycles(200);
  regain_signal(0, agc_entry);
  if (agc_entry < 0) return;
  agc_settles_again(agc_entry, coarse_entry);
  if (coarse_entry < 0) return;
  wait_cycles(4);
  check(integral_of(coarse_entry) == held, $sformatf("integral %0d on CDR_COARSE entry, held %0d",
                                                     integral_of(coarse_entry), held));
  cleared = 0;
  for (int c = 1; c <= 4; c++) if (integral_of(coarse_entry + c) == 0) cleared = 1;
  check(cleared, $sformatf("base %0d, not 0, after loss of signal in a first CDR_COARSE",
                           integral_of(coarse_entry + 4)));
  lock_and_settle("after a short loss of signal in CDR_COARSE");
  expect_status(ERX_ST_TRACK, 0, 0, "TRACK after the short loss");

  command(ERX_CMD_RESTART);
  wait_state(ERX_ST_CDR_COARSE, 20000, reached);
  check(reached >= 0, "CDR_COARSE not reached after the restart");
  if (reached < 0) return;
  wait_cycles(step_middle(steps, step));
  lose_signal(ERX_ST_CDR_COARSE, 1, entry);
  if (entry < 0) return;
  los_hold_timeout(entry, 1);
  signal_scale = 1.0;
  lock_and_settle("after a long loss of signal in CDR_COARSE");
  expect_status(ERX_ST_TRACK, 0, 2, "TRACK after the long loss");
  check(frozen_mismatches == 0, $sformatf("%0d frozen-state mismatches", frozen_mismatches));
endtask

// SLOW SLIP AFTER LOCK
// The ADC's frequency steps by +slip_ppm on a locked lane, past what the
// tracking loop holds, so the sampling phase drifts through the eye
// closure. Lock must drop within LOL_COUNT windows of the first errored
// symbol. The words from the step to the loss of lock are left out of the
// clean-lock rule, because the test corrupts them on purpose.
task automatic test_slip();
  bit [31:0] lock;
  longint enabled;
  longint locked;
  longint stepped;
  longint first_error;
  longint dropped;
  longint errors_before;
  real slip_ppm;
  int window;
  int windows;
  if (!$value$plusargs("slip_ppm=%f", slip_ppm)) slip_ppm = 150.0;
  acquire(30000, enabled, locked);
  if (locked < 0) return;
  settle_and_check(200, 1000);
  read_reg(ERX_REG_CFG_LOCK, lock);
  window = 1 << (int'(lock[3:0]) + 6);
  windows = lock[15:12] == 0 ? 1 : int'(lock[15:12]);

  disturb_hold = 1;
  adc.ppm = ppm + slip_ppm;
  stepped = cycle;
  errors_before = sink.symbol_errors;
  first_error = -1;
  dropped = -1;
  for (int i = 0; i < 40 * window && dropped < 0; i++) begin
    @(negedge clk);
    if (first_error < 0 && (sink.symbol_errors != errors_before || !sink.aligned)) first_error = cycle;
    if (rx_lock !== 1'b1) dropped = cycle;
  end
  $display("slip of %.0f ppm: first error %0d cycles after the step, lock dropped %0d cycles after it", slip_ppm,
           first_error < 0 ? -1 : first_error - stepped, dropped < 0 || first_error < 0 ? -1 : dropped - first_error);
  check(first_error >= 0, "no symbol error after the frequency step, the loop did not slip");
  check(dropped >= 0, $sformatf("lock held for %0d windows after the frequency step", 40));
  if (first_error >= 0 && dropped >= 0)
    check(dropped - first_error <= longint'(windows + 1) * window + 40, $sformatf(
          "lock dropped %0d cycles after the first errored symbol, LOL_COUNT %0d windows of %0d cycles",
          dropped - first_error, windows, window));
  wait_cycles(LAT_OUT + 40);
  disturb_hold = 0;
endtask

// JITTER IN TRACK
// 0.2 UIpp of 1 MHz jitter (from the plusargs) through TRACK at each
// LOCK_WIN from 3 to 6, three windows or one jitter period each, whichever
// is longer. Lock must never drop and the data must stay clean.
task automatic test_sj_track();
  bit [31:0] lock;
  longint enabled;
  longint locked;
  longint dropped;
  int period;
  int hold;
  acquire(30000, enabled, locked);
  if (locked < 0) return;
  sink.clear_counts();
  period = int'(SYMBOL_RATE / adc.jitter_frequency / real'(NSYM));
  read_reg(ERX_REG_CFG_LOCK, lock);
  dropped = -1;
  for (int lock_win = 3; lock_win <= 6; lock_win++) begin
    write_reg(ERX_REG_CFG_LOCK, lock & 32'hffff_fff0 | 32'(lock_win));
    hold = 3 * (1 << (lock_win + 6));
    if (hold < period) hold = period;
    for (int i = 0; i < hold && dropped < 0; i++) begin
      @(negedge clk);
      if (rx_lock !== 1'b1) dropped = cycle;
    end
    check(dropped < 0, $sformatf("lock dropped with LOCK_WIN %0d, %0d cycles after lock", lock_win, dropped - locked));
    if (dropped >= 0) return;
  end
  check_sink_clean(longint'(period) * NSYM);
endtask
