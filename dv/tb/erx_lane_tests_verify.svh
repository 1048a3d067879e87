// SEQUENCER WATCH
// Records every state change and the integral of every cycle, and checks in
// every cycle what a frozen CDR and a held AGC and bank must keep.
typedef struct {
  longint cycle;
  int from;
  int to;
} state_change_t;

state_change_t state_changes[$];
longint epoch_toggles[$];
int integral_at[longint];
bit sequencer_watch_on;
int frozen_mismatches;

function automatic int signed_integral(bit [21:0] value);
  return int'($signed(value));
endfunction

function automatic bit frozen_state(int state);
  return state == ERX_ST_IDLE || state == ERX_ST_SIGNAL || state == ERX_ST_AGC || state == ERX_ST_LOS_HOLD;
endfunction

// states whose table row holds every coefficient group, outside manual mode
function automatic bit holding_state(int state);
  return frozen_state(state) || state == ERX_ST_CDR_COARSE;
endfunction

function automatic void frozen_error(string message);
  frozen_mismatches++;
  if (frozen_mismatches <= 10) error(message);
endfunction

// A frozen CDR has P = 0 and a holding integral, so the phase moves by
// exactly I >>> 8 a cycle. The pair of cycles that starts a stay in
// SIGNAL_DETECT is left out, because the integral is cleared there.
task automatic sequencer_watch();
  int state;
  int state_before;
  int entered;
  bit [16:0] phase_before;
  bit [21:0] integral_before;
  bit [15:0] agc_before;
  bit [24*16-1:0] bank_before;
  bit epoch_before;
  int expected_phase;
  state_before = -1;
  entered = 0;
  while (sequencer_watch_on) begin
    @(negedge clk);
    state = int'(dut.trc_seq_state);
    integral_at[cycle] = signed_integral(dut.trc_cdr_int);
    if (state_before >= 0 && dut.trc_bank_epoch != epoch_before) epoch_toggles.push_back(cycle);
    if (state != state_before && state_before >= 0) begin
      state_changes.push_back('{cycle, state_before, state});
      entered = 0;
    end else if (state_before >= 0) entered++;

    if (state == state_before && frozen_state(state) && !(state == ERX_ST_SIGNAL && entered == 1)) begin
      expected_phase = (int'(phase_before) + (signed_integral(integral_before) >>> 8)) & 32'h1ffff;
      if (dut.trc_cdr_int != integral_before)
        frozen_error($sformatf("integral moved from %0d to %0d in frozen state %0d",
                               signed_integral(integral_before), signed_integral(dut.trc_cdr_int), state));
      if (int'(dut.trc_cdr_phase) != expected_phase)
        frozen_error($sformatf("phase %0d in frozen state %0d, expected %0d (integral %0d)", dut.trc_cdr_phase, state,
                               expected_phase, signed_integral(integral_before)));
    end

    // LOS_HOLD keeps the bank from its entry edge on, and the AGC holds in
    // every state but AGC and the three that follow it
    if (holding_state(state) && holding_state(state_before) && dut.trc_bank != bank_before &&
        dut.trc_bank_epoch == epoch_before)
      frozen_error($sformatf("bank written without a LOAD in holding state %0d", state));
    if (state == ERX_ST_FFE_SLICER && state_before == ERX_ST_FFE_SLICER && dut.trc_bank_epoch == epoch_before &&
        dut.trc_bank[16*ERX_K_ALPHA+:16] != bank_before[16*ERX_K_ALPHA+:16])
      frozen_error("alpha moved in FFE_SLICER");
    if (state == state_before && (frozen_state(state) && state != ERX_ST_AGC || state == ERX_ST_TRACK) &&
        dut.trc_agc != agc_before)
      frozen_error($sformatf("AGC integrator moved from %0d to %0d in state %0d", agc_before, dut.trc_agc, state));
    if (state != ERX_ST_TRACK && state_before != ERX_ST_TRACK && rx_lock !== 1'b0)
      frozen_error($sformatf("rx_lock asserted in state %0d", state));

    state_before = state;
    phase_before = dut.trc_cdr_phase;
    integral_before = dut.trc_cdr_int;
    agc_before = dut.trc_agc;
    bank_before = dut.trc_bank;
    epoch_before = dut.trc_bank_epoch;
  end
endtask

task automatic sequencer_watch_start();
  frozen_mismatches = 0;
  sequencer_watch_on = 1;
  fork
    sequencer_watch();
  join_none
endtask

// the last change into a state, at or after a cycle
function automatic int change_into(int state, longint after, output state_change_t change);
  for (int i = state_changes.size() - 1; i >= 0; i--)
    if (state_changes[i].to == state && state_changes[i].cycle >= after) begin
      change = state_changes[i];
      return 1;
    end
  return 0;
endfunction

function automatic int integral_of(longint at);
  if (!integral_at.exists(at)) return 32'h7fff_ffff;
  return integral_at[at];
endfunction

// STATUS state, lock (only in TRACK), LOS and retry count. A los of -1
// leaves the LOS bit unchecked.
task automatic expect_status(int state, int los, int retries, string where);
  bit [31:0] status;
  read_reg(ERX_REG_STATUS, status);
  check(status[2:0] == 3'(state), $sformatf("%s: STATUS.STATE %0d, expected %0d", where, status[2:0], state));
  check(status[ERX_STATUS_LOCK] == (status[2:0] == ERX_ST_TRACK),
        $sformatf("%s: STATUS.LOCK %0d in state %0d", where, status[ERX_STATUS_LOCK], status[2:0]));
  if (los >= 0)
    check(status[ERX_STATUS_LOS] == los, $sformatf("%s: STATUS.LOS %0d, expected %0d", where, status[ERX_STATUS_LOS],
                                                   los));
  check(int'(status[23:16]) == retries, $sformatf("%s: retry count %0d, expected %0d", where, status[23:16], retries));
endtask

task automatic retry_count(output int retries);
  bit [31:0] status;
  read_reg(ERX_REG_STATUS, status);
  retries = int'(status[23:16]);
endtask

// Waits for the epoch to toggle within a few cycles of a transition.
task automatic expect_load(bit epoch_before, string where);
  for (int i = 0; i < 4 && dut.trc_bank_epoch == epoch_before; i++) @(negedge clk);
  check(dut.trc_bank_epoch != epoch_before, $sformatf("%s: no automatic LOAD", where));
endtask

// LOSS OF SIGNAL
// The signal goes at the current cycle. LOS_HOLD must follow straight from
// the state the lane is in, once LOS_BLOCKS words without signal have
// reached the sequencer, with lock dropped, the LOS bit and interrupt set,
// no LOAD and no retry.
task automatic lose_signal(int from_state, int retries, output longint entry);
  state_change_t change;
  bit [31:0] data;
  longint cut;
  bit epoch;
  int blocks;
  read_reg(ERX_REG_CFG_LOS, data);
  blocks = int'(data[23:16]);
  write_reg(ERX_REG_IRQ_RAW, 32'h1ff);
  check(int'(dut.trc_seq_state) == from_state, $sformatf("state %0d when the signal goes, expected %0d",
                                                         dut.trc_seq_state, from_state));
  epoch = dut.trc_bank_epoch;
  signal_scale = 0.0;
  cut = cycle;
  wait_state(ERX_ST_LOS_HOLD, 300, entry);
  check(entry >= 0, $sformatf("no LOS_HOLD after the signal was lost in state %0d", from_state));
  if (entry < 0) return;
  check(change_into(ERX_ST_LOS_HOLD, cut, change) && change.from == from_state,
        $sformatf("LOS_HOLD entered from state %0d, expected %0d", change.from, from_state));
  check(entry - cut >= blocks && entry - cut <= blocks + 6,
        $sformatf("LOS_HOLD %0d cycles after the signal went, LOS_BLOCKS %0d", entry - cut, blocks));
  check(dut.trc_bank_epoch == epoch, "LOAD on entry to LOS_HOLD");
  expect_status(ERX_ST_LOS_HOLD, 1, retries, "LOS_HOLD");
  read_reg(ERX_REG_IRQ_RAW, data);
  check(data[ERX_IRQ_LOS], "no LOS interrupt");
  check(!data[ERX_IRQ_LOCK] && !data[ERX_IRQ_LOL] && !data[ERX_IRQ_RETRY_LIMIT],
        $sformatf("IRQ_RAW %h after loss of signal", data));
  check(irq === 1'b1, "irq low with LOS raised and enabled");
endtask

// The signal comes back after a short loss. LOS_HOLD goes to AGC with an
// automatic LOAD, keeps the integral and counts no retry.
task automatic regain_signal(int retries, output longint entry);
  state_change_t change;
  longint back;
  bit epoch;
  int integral;
  epoch = dut.trc_bank_epoch;
  integral = signed_integral(dut.trc_cdr_int);
  signal_scale = 1.0;
  back = cycle;
  wait_state(ERX_ST_AGC, 300, entry);
  check(entry >= 0, "no return to AGC when the signal came back");
  if (entry < 0) return;
  check(change_into(ERX_ST_AGC, back, change) && change.from == ERX_ST_LOS_HOLD,
        $sformatf("AGC entered from state %0d, expected LOS_HOLD", change.from));
  expect_load(epoch, "LOS_HOLD to AGC");
  check(signed_integral(dut.trc_cdr_int) == integral, $sformatf("integral %0d after LOS_HOLD, held %0d",
                                                                signed_integral(dut.trc_cdr_int), integral));
  expect_status(ERX_ST_AGC, 0, retries, "AGC after LOS_HOLD");
endtask

// The signal stays away. LOS_HOLD times out after exactly TO_LOS_HOLD · 64
// cycles and restarts with a LOAD, a cleared integral and one retry, and the
// lane then waits in SIGNAL_DETECT.
task automatic los_hold_timeout(longint entry, int retries);
  bit [31:0] data;
  longint restarted;
  bit epoch;
  int limit;
  read_reg(ERX_REG_TIMEOUT2, data);
  limit = 64 * (data[31:16] == 0 ? 1 : int'(data[31:16]));
  epoch = dut.trc_bank_epoch;
  wait_state(ERX_ST_SIGNAL, limit + 100, restarted);
  check(restarted == entry + limit, $sformatf("LOS_HOLD left at cycle %0d, timeout due at %0d", restarted,
                                              entry + limit));
  if (restarted < 0) return;
  expect_load(epoch, "LOS_HOLD timeout");
  @(negedge clk);
  check(dut.trc_cdr_int == 0, $sformatf("integral %0d after the restart", signed_integral(dut.trc_cdr_int)));
  expect_status(ERX_ST_SIGNAL, 1, retries + 1, "SIGNAL_DETECT after the LOS_HOLD timeout");
  wait_cycles(300);
  check(dut.trc_seq_state == ERX_ST_SIGNAL, $sformatf("state %0d without signal after the restart",
                                                      dut.trc_seq_state));
endtask

// AGC must judge the returned signal over a full settle run of 32 frames of
// 128 samples before CDR_COARSE.
task automatic agc_settles_again(longint agc_entry, output longint coarse_entry);
  wait_state(ERX_ST_CDR_COARSE, 40000 * 16 / NSYM, coarse_entry);
  check(coarse_entry >= 0, $sformatf("no CDR_COARSE after AGC, state %0d", dut.trc_seq_state));
  if (coarse_entry < 0) return;
  check(coarse_entry - agc_entry >= 32 * 128 / NSYM,
        $sformatf("AGC left after %0d cycles, 32 frames take %0d", coarse_entry - agc_entry, 32 * 128 / NSYM));
endtask

task automatic lock_and_settle(string where);
  longint locked;
  wait_lock(30000, locked);
  check(locked >= 0, $sformatf("no lock %s, state %0d", where, dut.trc_seq_state));
  if (locked >= 0) settle_and_check(200, 500);
endtask

// CTRL.ENABLE cleared and set again: IDLE at the next edge, then
// SIGNAL_DETECT with a LOAD and a cleared integral, and no retry.
task automatic leave_through_idle(int retries);
  longint written;
  state_change_t change;
  write_edge(ERX_REG_CTRL, 32'h1 << ERX_CTRL_PIN_EN, written);
  wait_cycles(2);
  check(change_into(ERX_ST_IDLE, written, change) && change.cycle == written + 1,
        $sformatf("IDLE entered in cycle %0d, CTRL.ENABLE cleared at edge %0d", change.cycle, written));
  expect_status(ERX_ST_IDLE, -1, retries, "IDLE");
  write_edge(ERX_REG_CTRL, 32'h1 << ERX_CTRL_ENABLE | 32'h1 << ERX_CTRL_PIN_EN, written);
  wait_cycles(3);
  check(change_into(ERX_ST_SIGNAL, written, change) && change.cycle == written + 1,
        $sformatf("SIGNAL_DETECT entered in cycle %0d, CTRL.ENABLE set at edge %0d", change.cycle, written));
  check(toggled_at(written + 2), "no LOAD in the cycle after leaving IDLE");
  check(integral_of(written + 2) == 0, $sformatf("integral %0d after leaving IDLE", integral_of(written + 2)));
  expect_status(ERX_ST_SIGNAL, 1, retries, "SIGNAL_DETECT after IDLE");
endtask

// Every window fails with ERR_THRESHOLD = 0, so TRACK must restart at the
// end of the second whole window after the write, with the LOL interrupt.
task automatic lose_lock(int retries);
  bit [31:0] lock;
  longint written;
  longint restarted;
  int window;
  read_reg(ERX_REG_CFG_LOCK, lock);
  window = 1 << (int'(lock[3:0]) + 6);
  write_reg(ERX_REG_IRQ_RAW, 32'h1ff);
  write_edge(ERX_REG_CFG_LOCK, lock & 32'hffff_0000 | 32'h2 << 12 | lock[3:0], written);
  wait_state(ERX_ST_SIGNAL, 3 * window, restarted);
  check(restarted >= 0, "no loss of lock with every window failing");
  if (restarted < 0) return;
  check(restarted - written > window && restarted - written <= 2 * window + 40,
        $sformatf("loss of lock %0d cycles after the first failing window could start, windows of %0d cycles",
                  restarted - written, window));
  wait_cycles(4);
  expect_status(int'(dut.trc_seq_state), -1, retries + 1, "after loss of lock");
  expect_reg(ERX_REG_IRQ_RAW, 32'h1 << ERX_IRQ_LOL, 32'h1 << ERX_IRQ_LOL | 32'h1 << ERX_IRQ_LOS);
  write_reg(ERX_REG_CFG_LOCK, lock);
endtask

task automatic test_los_agc();
  bit [31:0] data;
  longint reached;
  longint entry;
  longint agc_entry;
  longint coarse_entry;
  sequencer_watch_start();
  setup_auto();

  // short loss, 20 cycles into AGC
  wait_state(ERX_ST_AGC, 5000, reached);
  check(reached >= 0, "AGC not reached");
  if (reached < 0) return;
  wait_cycles(20);
  lose_signal(ERX_ST_AGC, 0, entry);
  if (entry < 0) return;
  wait_cycles(200);
  regain_signal(0, agc_entry);
  if (agc_entry < 0) return;
  agc_settles_again(agc_entry, coarse_entry);
  lock_and_settle("after a short loss of signal in AGC");
  expect_status(ERX_ST_TRACK, 0, 0, "TRACK after the short loss");

  // long loss from AGC after a restart
  command(ERX_CMD_RESTART);
  wait_state(ERX_ST_AGC, 5000, reached);
  check(reached >= 0, "AGC not reached after the restart");
  if (reached < 0) return;
  wait_cycles(20);
  lose_signal(ERX_ST_AGC, 1, entry);
  if (entry < 0) return;
  los_hold_timeout(entry, 1);
  signal_scale = 1.0;
  lock_and_settle("after a long loss of signal in AGC");
  expect_status(ERX_ST_TRACK, 0, 2, "TRACK after the long loss");

  // CTRL.ENABLE clear wins in LOS_HOLD, and the way out of IDLE is no retry
  lose_signal(ERX_ST_TRACK, 2, entry);
  if (entry < 0) return;
  leave_through_idle(2);
  signal_scale = 1.0;
  lock_and_settle("after leaving LOS_HOLD through IDLE");
  expect_status(ERX_ST_TRACK, 0, 2, "TRACK after IDLE");

  // CFG_FFE is taken in IDLE only, so a new main cursor leaves TRACK alone
  read_reg(ERX_REG_CFG_FFE, data);
  write_reg(ERX_REG_CFG_FFE, data & 32'hffff_fff8 | 32'(fixed_main_cursor + 1));
  settle_and_check(100, 500);
  write_reg(ERX_REG_CFG_FFE, data);

  // loss of lock after LOL_COUNT = 2 failing windows
  lose_lock(2);
  check(frozen_mismatches == 0, $sformatf("%0d frozen-state mismatches", frozen_mismatches));
endtask

// ACQUISITION THAT NEVER CONFIRMS
// ERR_THRESHOLD 0 counts nearly every symbol as an error, and with ACQ_SMOOTH 0
// the slip detector sees bursts in the noisy count, so every confirm fails on
// a burst. CDR_COARSE then measures again with no LOAD and no retry until
// TO_CDR_COARSE restarts the lane. ACQ_REPEAT 0 keeps the steps in rounds of
// Measure, Centre, Pull in and Confirm, and the second measurement is found
// by its step in the trace. The loop is open through every measure step, so
// the integral holds there. With the reset CFG_ACQ and CFG_LOCK back the next
// entry must lock.
task automatic test_acq_restart();
  acq_steps_t steps;
  bit [31:0] acq;
  bit [31:0] lock;
  bit [31:0] timeouts;
  longint entry;
  longint restarted;
  state_change_t change;
  bit epoch;
  int round;
  int timeout;
  int held;
  int confirms;
  longint second;
  sequencer_watch_start();
  setup_auto();
  read_reg(ERX_REG_CFG_ACQ, acq);
  write_reg(ERX_REG_CFG_ACQ, acq & 32'h0000_8fff | 32'h1000_0000);
  read_reg(ERX_REG_CFG_LOCK, lock);
  write_reg(ERX_REG_CFG_LOCK, lock & 32'hffff_f00f);
  read_acq(steps);
  round = steps.measure + CENTRE_SPAN + steps.pull + steps.confirm;
  read_reg(ERX_REG_TIMEOUT1, timeouts);
  timeout = (5 * round / 2 + 63) / 64;
  write_reg(ERX_REG_TIMEOUT1, (timeouts & 32'hffff_0000) | 32'(timeout));
  write_reg(ERX_REG_RETRY_LIMIT, 1);
  write_reg(ERX_REG_IRQ_RAW, 32'h1ff);

  wait_state(ERX_ST_CDR_COARSE, 20000, entry);
  check(entry >= 0, "CDR_COARSE not reached");
  if (entry < 0) return;
  epoch = dut.trc_bank_epoch;
  confirms = 0;
  second = -1;
  while (second < 0 && cycle < entry + 2 * round && dut.trc_seq_state == ERX_ST_CDR_COARSE) begin
    @(negedge clk);
    if (dut.trc_acq_step == 2'd3) confirms = 1;
    else if (confirms != 0 && dut.trc_acq_step == 2'd0) second = cycle;
  end
  check(second >= 0, "no second measurement in CDR_COARSE");
  if (second < 0) return;
  wait_cycles(steps.measure);
  expect_status(ERX_ST_CDR_COARSE, 0, 0, "CDR_COARSE after the second measurement");
  expect_reg(ERX_REG_IRQ_RAW, 0, 32'h1 << ERX_IRQ_RETRY_LIMIT);
  check(dut.trc_bank_epoch == epoch, "LOAD in CDR_COARSE");
  held = integral_of(second + 8);
  for (longint c = second + 8; c < second + steps.measure - 8; c++)
    if (integral_of(c) != held) begin
      error($sformatf("integral moved from %0d to %0d in cycle %0d of the second measure step", held, integral_of(c),
                      c - second));
      break;
    end

  wait_state(ERX_ST_SIGNAL, 64 * timeout + 100, restarted);
  check(restarted == entry + 64 * timeout, $sformatf("CDR_COARSE left at cycle %0d, timeout due at %0d", restarted,
                                                     entry + 64 * timeout));
  if (restarted < 0) return;
  check(change_into(ERX_ST_SIGNAL, entry, change) && change.from == ERX_ST_CDR_COARSE && change.cycle == restarted,
        "CDR_COARSE left for another state before the timeout");
  write_reg(ERX_REG_CFG_ACQ, acq);
  write_reg(ERX_REG_CFG_LOCK, lock);
  write_reg(ERX_REG_TIMEOUT1, timeouts);
  expect_load(epoch, "CDR_COARSE timeout");
  @(negedge clk);
  check(dut.trc_cdr_int == 0, $sformatf("integral %0d after the restart", signed_integral(dut.trc_cdr_int)));
  check(change_into(ERX_ST_AGC, restarted, change) && change.cycle == restarted + 1,
        "SIGNAL_DETECT did not end at its first edge with the signal present");
  expect_status(ERX_ST_AGC, 0, 1, "AGC after the CDR_COARSE timeout");
  expect_reg(ERX_REG_IRQ_RAW, 32'h1 << ERX_IRQ_RETRY_LIMIT, 32'h1 << ERX_IRQ_RETRY_LIMIT);

  lock_and_settle("after the acquisition timed out");
  expect_status(ERX_ST_TRACK, 0, 1, "TRACK after the timeout");
  check(frozen_mismatches == 0, $sformatf("%0d frozen-state mismatches", frozen_mismatches));
endtask

// SEQUENCER RULES WITHOUT SIGNAL
task automatic write_edge(bit [11:0] address, bit [31:0] data, output longint completed);
  write_reg(address, data);
  @(negedge clk);
  completed = cycle;
endtask

// Exactly count invalid ADC words. The flag changes between two falling
// edges, where the stimulus samples it, so no race decides the count.
task automatic invalid_words(int count);
  @(posedge clk);
  quiet = 1;
  repeat (count) @(negedge clk);
  @(posedge clk);
  quiet = 0;
endtask

task automatic valid_words(int count);
  @(posedge clk);
  quiet = 0;
  repeat (count) @(negedge clk);
  @(posedge clk);
  quiet = 1;
endtask

function automatic int toggles_between(longint first, longint last);
  int count;
  count = 0;
  foreach (epoch_toggles[i]) if (epoch_toggles[i] >= first && epoch_toggles[i] <= last) count++;
  return count;
endfunction

function automatic bit toggled_at(longint at);
  foreach (epoch_toggles[i]) if (epoch_toggles[i] == at) return 1;
  return 0;
endfunction

function automatic int changes_between(longint first, longint last);
  int count;
  count = 0;
  foreach (state_changes[i]) if (state_changes[i].cycle >= first && state_changes[i].cycle <= last) count++;
  return count;
endfunction

// Timeouts, restarts, the retry counter and its interrupt, CTRL.ENABLE and
// CTRL.MANUAL, all with the ADC words invalid, then signal detection.
task automatic test_seq_rules();
  longint written;
  longint entered;
  longint reached;
  longint returned;
  bit [31:0] data;
  bit [31:0] timeout0;
  bit epoch;
  int retries;
  int blocks;
  state_change_t change;
  sequencer_watch_start();
  timeout0 = ERX_RST_TIMEOUT0;
  write_reg(ERX_REG_CFG_LOS, (ERX_RST_CFG_LOS & 32'hffff_00ff) | 32'(scaled(16, 2)) << 8);
  write_reg(ERX_REG_IRQ_RAW, 32'h1ff);
  write_reg(ERX_REG_IRQ_ENABLE, 32'h1ff);

  // LOS_BLOCKS - 1 words without signal are no loss, LOS_BLOCKS words are
  read_reg(ERX_REG_CFG_LOS, data);
  blocks = int'(data[23:16]);
  wait_cycles(40);
  for (int length = blocks - 1; length <= blocks; length++) begin
    write_reg(ERX_REG_IRQ_RAW, 32'h1ff);
    invalid_words(length);
    wait_cycles(40);
    expect_reg(ERX_REG_IRQ_RAW, length >= blocks ? 32'h1 << ERX_IRQ_LOS : 0, 32'h1 << ERX_IRQ_LOS);
  end

  // the run counts up to LOS_BLOCKS = 255 before it saturates
  write_reg(ERX_REG_CFG_LOS, data | 32'hff << 16);
  for (int length = 254; length <= 255; length++) begin
    write_reg(ERX_REG_IRQ_RAW, 32'h1ff);
    invalid_words(length);
    wait_cycles(40);
    expect_reg(ERX_REG_IRQ_RAW, length >= 255 ? 32'h1 << ERX_IRQ_LOS : 0, 32'h1 << ERX_IRQ_LOS);
  end
  write_reg(ERX_REG_CFG_LOS, data);
  write_reg(ERX_REG_IRQ_RAW, 32'h1ff);

  // loss of signal in IDLE sets LOS and its interrupt, and the state stays
  quiet_begin();
  expect_status(ERX_ST_IDLE, 1, 0, "IDLE without signal");
  expect_reg(ERX_REG_IRQ_RAW, 32'h1 << ERX_IRQ_LOS, 32'h1 << ERX_IRQ_LOS);

  // CMD.RESTART does nothing in IDLE
  epoch = dut.trc_bank_epoch;
  command(ERX_CMD_RESTART);
  wait_cycles(20);
  check(dut.trc_bank_epoch == epoch, "LOAD after CMD.RESTART in IDLE");
  expect_status(ERX_ST_IDLE, 1, 0, "IDLE after CMD.RESTART");

  // TO_SIGNAL_DETECT = 0 acts as 1: a restart every 64 cycles, each with a
  // LOAD and a retry, and the interrupt when the count reaches RETRY_LIMIT
  write_reg(ERX_REG_TIMEOUT0, timeout0 & 32'hffff_0000);
  write_reg(ERX_REG_RETRY_LIMIT, 3);
  write_reg(ERX_REG_IRQ_RAW, 32'h1ff);
  write_edge(ERX_REG_CTRL, 32'h1 << ERX_CTRL_ENABLE, written);
  wait_cycles(2);
  check(change_into(ERX_ST_SIGNAL, written, change) && change.cycle == written + 1 && change.from == ERX_ST_IDLE,
        $sformatf("SIGNAL_DETECT entered in cycle %0d, CTRL.ENABLE written at edge %0d", change.cycle, written));
  check(toggled_at(written + 2), "no LOAD in the cycle after leaving IDLE");
  while (cycle < written + 2 + 2 * 64 + 20) @(negedge clk);
  expect_status(ERX_ST_SIGNAL, 1, 2, "after two timeouts");
  expect_reg(ERX_REG_IRQ_RAW, 0, 32'h1 << ERX_IRQ_RETRY_LIMIT);
  while (cycle < written + 2 + 3 * 64 + 20) @(negedge clk);
  expect_status(ERX_ST_SIGNAL, 1, 3, "after three timeouts");
  expect_reg(ERX_REG_IRQ_RAW, 32'h1 << ERX_IRQ_RETRY_LIMIT, 32'h1 << ERX_IRQ_RETRY_LIMIT);
  for (int k = 1; k <= 3; k++)
    check(toggled_at(written + 2 + 64 * k), $sformatf("no LOAD %0d cycles after leaving IDLE", 64 * k));
  check(toggles_between(written, written + 2 + 3 * 64) == 4,
        $sformatf("%0d LOADs in three timeouts", toggles_between(written, written + 2 + 3 * 64)));
  check(changes_between(written + 2, cycle) == 0, "state left SIGNAL_DETECT without signal");

  // a timeout lowered below the running timer acts at the next edge
  write_reg(ERX_REG_TIMEOUT0, timeout0 & 32'hffff_0000 | 32'd64);
  wait_cycles(1000);
  retry_count(retries);
  write_edge(ERX_REG_TIMEOUT0, timeout0 & 32'hffff_0000 | 32'd1, written);
  wait_cycles(4);
  check(toggled_at(written + 2) && toggles_between(written - 900, written + 1) == 0,
        "a timeout lowered below the timer did not restart at the next edge");
  expect_status(ERX_ST_SIGNAL, 1, retries + 1, "after the lowered timeout");

  // CTRL.ENABLE clear goes to IDLE at once and keeps the count, and
  // CTRL.MANUAL keeps the sequencer in IDLE
  write_reg(ERX_REG_TIMEOUT0, timeout0 & 32'hffff_0000 | 32'd64);
  retry_count(retries);
  write_edge(ERX_REG_CTRL, 0, written);
  wait_cycles(2);
  check(change_into(ERX_ST_IDLE, written, change) && change.cycle == written + 1,
        $sformatf("IDLE entered in cycle %0d, CTRL.ENABLE cleared at edge %0d", change.cycle, written));
  expect_status(ERX_ST_IDLE, 1, retries, "IDLE after CTRL.ENABLE clear");
  write_edge(ERX_REG_CTRL, 32'h1 << ERX_CTRL_ENABLE | 32'h1 << ERX_CTRL_MANUAL, written);
  wait_cycles(300);
  check(changes_between(written, cycle) == 0 && toggles_between(written, cycle) == 0,
        "sequencer left IDLE in manual mode");
  expect_status(ERX_ST_IDLE, 1, retries, "manual mode");

  // the count saturates at 255 and fires RETRY_LIMIT = 255 once
  write_reg(ERX_REG_TIMEOUT0, timeout0 & 32'hffff_0000);
  write_reg(ERX_REG_RETRY_LIMIT, 255);
  write_reg(ERX_REG_IRQ_RAW, 32'h1ff);
  write_reg(ERX_REG_CTRL, 32'h1 << ERX_CTRL_ENABLE);
  wait_cycles((255 - retries) * 64 + 100);
  expect_status(ERX_ST_SIGNAL, 1, 255, "after 255 restarts");
  expect_reg(ERX_REG_IRQ_RAW, 32'h1 << ERX_IRQ_RETRY_LIMIT, 32'h1 << ERX_IRQ_RETRY_LIMIT);
  write_reg(ERX_REG_IRQ_RAW, 32'h1 << ERX_IRQ_RETRY_LIMIT);
  written = cycle;
  wait_cycles(4 * 64);
  check(toggles_between(written, cycle) >= 3, "restarts stopped at the saturated count");
  expect_status(ERX_ST_SIGNAL, 1, 255, "saturated count");
  expect_reg(ERX_REG_IRQ_RAW, 0, 32'h1 << ERX_IRQ_RETRY_LIMIT);

  // a soft reset clears the count, and RETRY_LIMIT = 0 never fires
  write_reg(ERX_REG_RETRY_LIMIT, 0);
  write_reg(ERX_REG_CTRL, 32'h1 << ERX_CTRL_SOFT_RESET);
  wait_cycles(3);
  release_soft_reset(0);
  expect_status(ERX_ST_IDLE, -1, 0, "after the soft reset");
  wait_cycles(40);
  write_reg(ERX_REG_IRQ_RAW, 32'h1ff);
  write_reg(ERX_REG_CTRL, 32'h1 << ERX_CTRL_ENABLE);
  wait_cycles(5 * 64 + 20);
  expect_status(ERX_ST_SIGNAL, 1, 5, "five restarts after the soft reset");
  expect_reg(ERX_REG_IRQ_RAW, 0, 32'h1 << ERX_IRQ_RETRY_LIMIT);

  // signal detection after SD_BLOCKS words with signal, and not before
  write_reg(ERX_REG_TIMEOUT0, timeout0);
  read_reg(ERX_REG_CFG_LOS, data);
  blocks = int'(data[31:24]);
  wait_cycles(10);
  written = cycle;
  valid_words(blocks - 1);
  wait_cycles(40);
  check(changes_between(written, cycle) == 0, $sformatf("SIGNAL_DETECT left after %0d words with signal", blocks - 1));
  quiet_end();
  returned = cycle;
  wait_state(ERX_ST_AGC, 400, reached);
  check(reached >= 0, "no AGC after the signal came");
  check(reached - returned >= blocks && reached - returned <= blocks + 6,
        $sformatf("AGC %0d cycles after the signal came, SD_BLOCKS %0d", reached - returned, blocks));
  expect_status(ERX_ST_AGC, 0, 5, "AGC");

  // CMD.RESTART ends LOS_HOLD like a timeout
  quiet = 1;
  wait_state(ERX_ST_LOS_HOLD, 100, reached);
  check(reached >= 0, "no LOS_HOLD when the words went invalid in AGC");
  epoch = dut.trc_bank_epoch;
  write_edge(ERX_REG_CMD, 32'h1 << ERX_CMD_RESTART, written);
  wait_cycles(4);
  check(change_into(ERX_ST_SIGNAL, written, change) && change.cycle == written + 1 &&
        change.from == ERX_ST_LOS_HOLD, "CMD.RESTART in LOS_HOLD did not restart at the next edge");
  check(toggled_at(written + 2), "no LOAD after CMD.RESTART in LOS_HOLD");
  expect_status(ERX_ST_SIGNAL, 1, 6, "after CMD.RESTART in LOS_HOLD");
  write_reg(ERX_REG_CTRL, 0);
  quiet = 0;
  check(frozen_mismatches == 0, $sformatf("%0d frozen-state mismatches", frozen_mismatches));
endtask

// RESTART AND LOAD IN ONE WRITE
// The restart happens and its automatic LOAD loses to the software LOAD, so
// the active bank holds the shadow bank under edit, not the committed one.
task automatic test_restart_load();
  longint reached;
  longint written;
  bit [31:0] data;
  int main_tap;
  state_change_t change;
  sequencer_watch_start();
  setup_auto();
  wait_state(ERX_ST_AGC, 5000, reached);
  check(reached >= 0, "AGC not reached");
  if (reached < 0) return;
  read_reg(ERX_REG_SHADOW0 + 12'(4 * fixed_main_cursor), data);
  main_tap = int'($signed(data[9:0]));
  write_reg(ERX_REG_CTRL, 32'h1 << ERX_CTRL_ENABLE | 32'h1 << ERX_CTRL_PIN_EN | 32'h1 << ERX_CTRL_SHADOW_EDIT);
  write_reg(ERX_REG_SHADOW0 + 12'(4 * fixed_main_cursor), 32'(main_tap + 40));
  write_edge(ERX_REG_CMD, 32'h1 << ERX_CMD_RESTART | 32'h1 << ERX_CMD_LOAD, written);
  wait_cycles(10);
  check(change_into(ERX_ST_SIGNAL, written, change) && change.cycle == written + 1,
        $sformatf("no restart at edge %0d after CMD.RESTART with LOAD", written + 1));
  expect_status(int'(dut.trc_seq_state), 0, 1, "after CMD.RESTART with LOAD");
  $display("LOADs after the command: %0d, at cycles %0d and %0d", toggles_between(written, cycle),
           toggles_between(written, cycle) > 0 ? epoch_toggles[epoch_toggles.size() - toggles_between(written, cycle)] : -1,
           epoch_toggles[$]);
  check(bank_field(fixed_main_cursor) == loaded_field(fixed_main_cursor, main_tap + 40),
        $sformatf("main tap %h after RESTART with LOAD, the software LOAD gives %h, the committed bank %h",
                  bank_field(fixed_main_cursor), loaded_field(fixed_main_cursor, main_tap + 40),
                  loaded_field(fixed_main_cursor, main_tap)));

  // committed presets back, and the lane locks from them
  write_reg(ERX_REG_SHADOW0 + 12'(4 * fixed_main_cursor), 32'(main_tap));
  write_reg(ERX_REG_CTRL, 32'h1 << ERX_CTRL_ENABLE | 32'h1 << ERX_CTRL_PIN_EN);
  command(ERX_CMD_RESTART);
  lock_and_settle("after the restarts");
endtask

// COEFFICIENT BOUNDS, FREEZE AND HOLD
// Threshold T_1 adapts on every valid block, so every rule shows within a
// few dozen cycles of the write that sets it up.
function automatic int coefficient(int k);
  if (k == ERX_K_ALPHA) return int'(bank_field(k)) >>> fraction_bits(k);
  return int'($signed(bank_field(k))) >>> fraction_bits(k);
endfunction

// A read right behind the command would still return the old snapshot.
task automatic clip_count(output bit [31:0] count);
  command(ERX_CMD_CNT_SNAP);
  wait_cycles(2);
  read_reg(ERX_REG_CNT_COEF_CLIP, count);
endtask

task automatic test_bounds();
  int k;
  bit pulled;
  bit [31:0] clips_before;
  bit [31:0] after;
  k = ERX_K_THR0 + 1;
  setup_fixed(0);
  wait_cycles(300);
  quiet_begin();
  write_reg(ERX_REG_MANUAL, 32'h1 << ERX_MAN_CDR_RUN | 32'h1 << ERX_MAN_MLSE_DEC | 32'h1 << ERX_MAN_THR_EN);
  quiet_end();
  wait_cycles(200);

  // a bound change pulls the coefficient in at the next update, and counts a clip
  clip_count(clips_before);
  write_reg(ERX_REG_BOUND0 + 12'(4 * k), 32'd20 << 16 | 32'd10);
  wait_cycles(60);
  check(coefficient(k) == 10, $sformatf("T1 is %0d inside bounds 10..20 above its target", coefficient(k)));
  clip_count(after);
  check(after > clips_before, "no coefficient clip counted while T1 was held at its bound");

  // LO above HI gives HI
  write_reg(ERX_REG_BOUND0 + 12'(4 * k), 32'd5 << 16 | 32'd30);
  wait_cycles(60);
  check(coefficient(k) == 5, $sformatf("T1 is %0d with LO 30 above HI 5", coefficient(k)));

  // a frozen coefficient stays outside new bounds until it is released
  write_reg(ERX_REG_FREEZE, 32'h1 << k);
  write_reg(ERX_REG_BOUND0 + 12'(4 * k), 32'd50 << 16 | 32'd40);
  wait_cycles(60);
  check(coefficient(k) == 5, $sformatf("frozen T1 moved to %0d", coefficient(k)));
  write_reg(ERX_REG_FREEZE, 0);
  wait_cycles(60);
  check(coefficient(k) == 40, $sformatf("T1 is %0d after the release, bounds 40..50", coefficient(k)));

  // CTRL.ADAPT_HOLD stops it as well
  write_reg(ERX_REG_CTRL, 32'h1 << ERX_CTRL_MANUAL | 32'h1 << ERX_CTRL_ADAPT_HOLD);
  write_reg(ERX_REG_BOUND0 + 12'(4 * k), 32'd70 << 16 | 32'd60);
  wait_cycles(60);
  check(coefficient(k) == 40, $sformatf("T1 moved to %0d under ADAPT_HOLD", coefficient(k)));
  write_reg(ERX_REG_CTRL, 32'h1 << ERX_CTRL_MANUAL);
  wait_cycles(60);
  check(coefficient(k) == 60, $sformatf("T1 is %0d after the hold, bounds 60..70", coefficient(k)));

  // a LOAD outside the bounds is pulled in by the first update after it,
  // from where T1 walks down towards its midpoint
  write_reg(ERX_REG_SHADOW0 + 12'(4 * k), 32'd100);
  command(ERX_CMD_LOAD);
  for (int i = 0; i < 4 && coefficient(k) != 100; i++) @(negedge clk);
  check(coefficient(k) == 100, $sformatf("T1 is %0d after a LOAD of 100", coefficient(k)));
  pulled = 0;
  for (int i = 0; i < 60; i++) begin
    @(negedge clk);
    if (coefficient(k) != 100 && !pulled) begin
      pulled = 1;
      check(coefficient(k) == 70, $sformatf("T1 went from a LOAD of 100 to %0d, bounds 60..70", coefficient(k)));
    end
  end
  check(pulled, "T1 stayed at the LOAD of 100 outside bounds 60..70");

  // the bounds of alpha act as at most 48
  write_reg(ERX_REG_BOUND0 + 4 * ERX_K_ALPHA, 32'd63 << 16 | 32'd50);
  quiet_begin();
  write_reg(ERX_REG_MANUAL, 32'h1 << ERX_MAN_CDR_RUN | 32'h1 << ERX_MAN_MLSE_DEC | 32'h1 << ERX_MAN_THR_EN |
            32'h1 << ERX_MAN_ALPHA_EN);
  quiet_end();
  wait_cycles(100);
  check(coefficient(ERX_K_ALPHA) == 48, $sformatf("alpha is %0d with bounds 50..63", coefficient(ERX_K_ALPHA)));
  write_reg(ERX_REG_BOUND0 + 4 * ERX_K_ALPHA, 32'h0030_0000);
  write_reg(ERX_REG_MANUAL, 32'h1 << ERX_MAN_CDR_RUN | 32'h1 << ERX_MAN_MLSE_DEC);
  write_reg(ERX_REG_BOUND0 + 12'(4 * k), 32'h00ff_0300);
  write_reg(ERX_REG_SHADOW0 + 12'(4 * k), 32'(fixed_coef[k]));
  command(ERX_CMD_LOAD);
  wait_cycles(100);
endtask

// MAIN-CURSOR CODES OUTSIDE 2..5
// The fixed set is placed at the position the code acts as, so the lane
// equalizes only if the code is limited to 2..5.
task automatic test_cursor_code();
  int code;
  int cursor;
  int shift;
  int moved[24];
  if (!$value$plusargs("cursor_code=%d", code)) code = 7;
  cursor = code < 2 ? 2 : (code > 5 ? 5 : code);
  if (cursor > NSYM) cursor = NSYM;
  shift = cursor - fixed_main_cursor;
  moved = fixed_coef;
  for (int k = 0; k < ERX_TAPS; k++) moved[k] = (k - shift >= 0 && k - shift < ERX_TAPS) ? fixed_coef[k-shift] : 0;
  fixed_coef = moved;
  fixed_main_cursor = cursor;
  setup_fixed(0);
  quiet_begin();
  write_reg(ERX_REG_CFG_FFE, 32'(code) | 32'(fixed_unit) << 8);
  quiet_end();
  expect_reg(ERX_REG_CFG_FFE, 32'(code) | 32'(fixed_unit) << 8);
  settle_and_check(1200, 1000);
endtask

// FFE_SLICER AND MLSE TIMEOUTS
// With ERR_MAX and ERR_THRESHOLD at 0 no window passes, so each state must
// restart exactly TIMEOUT · 64 · 2^scale cycles after its entry, scale being X
// of the MLSE window in MLSE and 0 elsewhere.
task automatic stage_timeout(int state, int timeout, int scale, int retries);
  longint entry;
  longint restarted;
  bit [31:0] err_max;
  bit [31:0] lock;
  state_change_t change;
  bit epoch;
  read_reg(ERX_REG_ERR_MAX, err_max);
  read_reg(ERX_REG_CFG_LOCK, lock);
  wait_state(state, 30000, entry);
  check(entry >= 0, $sformatf("state %0d not reached", state));
  if (entry < 0) return;
  write_reg(ERX_REG_ERR_MAX, 0);
  write_reg(ERX_REG_CFG_LOCK, lock & 32'hffff_f00f);
  epoch = dut.trc_bank_epoch;
  wait_state(ERX_ST_SIGNAL, (64 * timeout << scale) + 100, restarted);
  check(restarted == entry + (64 * timeout << scale), $sformatf("state %0d left in cycle %0d, timeout due in %0d",
                                                               state, restarted, entry + (64 * timeout << scale)));
  check(change_into(ERX_ST_SIGNAL, entry, change) && change.from == state, "state left before its timeout");
  expect_load(epoch, "timeout");
  @(negedge clk);
  check(dut.trc_cdr_int == 0, $sformatf("integral %0d after the timeout", signed_integral(dut.trc_cdr_int)));
  expect_status(int'(dut.trc_seq_state), 0, retries + 1, "after the timeout");
  write_reg(ERX_REG_ERR_MAX, err_max);
  write_reg(ERX_REG_CFG_LOCK, lock);
endtask

task automatic test_stage_timeouts();
  bit [31:0] timeouts1;
  bit [31:0] timeouts2;
  bit [31:0] ffe;
  int scale;
  sequencer_watch_start();
  setup_auto();
  read_reg(ERX_REG_CFG_FFE, ffe);
  scale = ffe[17:16] > 1 ? int'(ffe[17:16]) - 1 : 0;
  read_reg(ERX_REG_TIMEOUT1, timeouts1);
  write_reg(ERX_REG_TIMEOUT1, timeouts1 & 32'h0000_ffff | 32'd12 << 16);
  read_reg(ERX_REG_TIMEOUT2, timeouts2);
  write_reg(ERX_REG_TIMEOUT2, timeouts2 & 32'hffff_0000 | 32'd12);
  stage_timeout(ERX_ST_FFE_SLICER, 12, 0, 0);
  stage_timeout(ERX_ST_MLSE, 12, scale, 1);

  // MLSE waits for alpha to settle, which takes longer than 768 cycles
  write_reg(ERX_REG_TIMEOUT1, timeouts1);
  write_reg(ERX_REG_TIMEOUT2, timeouts2);
  lock_and_settle("after the timeouts");
  check(frozen_mismatches == 0, $sformatf("%0d frozen-state mismatches", frozen_mismatches));
endtask

task automatic run_test_verify(string name, output bit found);
  found = 1;
  case (name)
    "los_agc": test_los_agc();
    "acq_restart": test_acq_restart();
    "seq_rules": test_seq_rules();
    "restart_load": test_restart_load();
    "bounds": test_bounds();
    "cursor_code": test_cursor_code();
    "stage_timeouts": test_stage_timeouts();
    default: found = 0;
  endcase
endtask
