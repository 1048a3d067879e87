// CENTRE STEP OF CDR_COARSE
// The slew is seen at the top as the phase step less the integral's share:
// in CDR_COARSE with the loop open every edge of the Centre step moves the
// code by exactly (I >>> 8) + S · 2^10, I being the integral of the cycle
// before. A run of CENTRE_MIN_RUN such edges marks one Centre step.
localparam int CENTRE_MIN_RUN = 8;
// Largest distance of the pull-in's start from the phase that the confirm
// holds, in UI, modulo one UI. Bins are 8 codes wide and a one-count
// residual drifts the centre by up to 11 codes, so 24 codes is the limit.
localparam real CENTRE_BAND = 0.1875;

typedef struct {
  longint first;  // first slewing edge
  longint last;  // last slewing edge
} centre_run_t;

centre_run_t centre_runs[$];
longint coarse_exits[$];
bit centre_watch_on;
int centre_slew;  // S in codes per cycle, from CFG_CENTRE

task automatic centre_watch();
  int state_before;
  bit [16:0] phase_before;
  bit [21:0] integral_before;
  int step;
  int extra;
  longint run_first;
  int run_length;
  state_before = -1;
  run_length = 0;
  while (centre_watch_on) begin
    @(negedge clk);
    step = int'(dut.trc_cdr_phase) - int'(phase_before);
    if (step >= 65536) step -= 131072;
    if (step < -65536) step += 131072;
    extra = step - (signed_integral(integral_before) >>> 8);
    if (state_before == ERX_ST_CDR_COARSE && int'(dut.trc_seq_state) == ERX_ST_CDR_COARSE &&
        extra == centre_slew * 1024) begin
      if (run_length == 0) run_first = cycle;
      run_length++;
    end else begin
      if (run_length >= CENTRE_MIN_RUN) centre_runs.push_back('{run_first, cycle - 1});
      run_length = 0;
    end
    if (state_before == ERX_ST_CDR_COARSE && int'(dut.trc_seq_state) == ERX_ST_FFE_SLICER)
      coarse_exits.push_back(cycle);
    state_before = int'(dut.trc_seq_state);
    phase_before = dut.trc_cdr_phase;
    integral_before = dut.trc_cdr_int;
  end
endtask

task automatic centre_watch_start();
  bit [31:0] value;
  read_reg(ERX_REG_CFG_CENTRE, value);
  centre_slew = 1 << (value[ERX_CTR_SLEW_LSB+:ERX_CTR_SLEW_W] == 3 ? 2 : int'(value[ERX_CTR_SLEW_LSB+:ERX_CTR_SLEW_W]));
  centre_runs.delete();
  coarse_exits.delete();
  centre_watch_on = 1;
  fork
    centre_watch();
  join_none
endtask

// the last n edges before this cycle slewed, as centre_watch judges them
function automatic bit centre_slewing(int n);
  int step;
  int extra;
  if (cycle - n - 1 < 0 || n + 2 >= RING) return 0;
  for (longint e = cycle - n; e < cycle; e++) begin
    step = int'(phase_ring[e%RING]) - int'(phase_ring[(e-1)%RING]);
    if (step >= 65536) step -= 131072;
    if (step < -65536) step += 131072;
    extra = step - (signed_integral(integral_ring[(e-1)%RING]) >>> 8);
    if (extra != centre_slew * 1024) return 0;
  end
  return 1;
endfunction

// sampling phase of the words that carry the code of cycle c
function automatic real sampled_phase(longint c);
  longint word;
  word = c + 1 + lext;
  if (word >= phase_error.size()) word = phase_error.size() - 1;
  return phase_error[word];
endfunction

function automatic real ui_distance(real a, real b);
  real d;
  d = a - b;
  return d - $floor(d + 0.5);
endfunction

// The last Centre step before the CDR_COARSE exit must stop within
// CENTRE_BAND of the phase that the passed confirm holds at the exit.
task automatic check_centre_stop(string where);
  longint exit_cycle;
  real start;
  real held;
  int last;
  check(coarse_exits.size() > 0, $sformatf("%s: CDR_COARSE never left for FFE_SLICER", where));
  check(centre_runs.size() > 0, $sformatf("%s: no Centre step seen", where));
  if (coarse_exits.size() == 0 || centre_runs.size() == 0) return;
  exit_cycle = coarse_exits[0];
  last = -1;
  foreach (centre_runs[i]) if (centre_runs[i].last < exit_cycle) last = i;
  check(last >= 0, $sformatf("%s: no Centre step before the CDR_COARSE exit", where));
  if (last < 0) return;
  start = sampled_phase(centre_runs[last].last + 1);
  held = sampled_phase(exit_cycle);
  $display("%s: %0d Centre steps, the last from cycle %0d to %0d, pull-in starts %.3f UI from the confirmed phase",
           where, centre_runs.size(), centre_runs[last].first, centre_runs[last].last, ui_distance(start, held));
  trace.meta("centre_steps", $sformatf("%0d", centre_runs.size()));
  trace.meta("centre_stop_ui", $sformatf("%.3f", ui_distance(start, held)));
  check(ui_distance(start, held) <= CENTRE_BAND && ui_distance(start, held) >= -CENTRE_BAND,
        $sformatf("%s: the Centre step stopped %.3f UI from the phase that the confirm held, limit %.3f", where,
                  ui_distance(start, held), CENTRE_BAND));
endtask

// One acquisition from the test's plusargs. The CDR must lock within 8,000
// cycles of CDR_COARSE entry with no retry, the Centre step must stop near
// the lock point, and the data must be clean in lock.
task automatic centre_acquire(string where);
  longint enabled;
  longint locked;
  longint entry;
  longint cdr_locked;
  bit [31:0] status;
  entry = -1;
  fork
    begin
      wait (dut.trc_seq_state == ERX_ST_CDR_COARSE);
      entry = cycle;
    end
  join_none
  setup_auto();
  centre_watch_start();
  enabled = cycle;
  wait_lock(30000, locked);
  check(locked >= 0, $sformatf("%s: no lock within 30000 cycles, state %0d", where, dut.trc_seq_state));
  if (locked < 0) return;
  settle_and_check(200, 2000);
  read_reg(ERX_REG_STATUS, status);
  check(int'(status[23:16]) == 0, $sformatf("%s: %0d retries", where, status[23:16]));
  cdr_locked = lock_cycle(entry, 0.2, 2000);
  trace.meta("cdr_lock_cycles", $sformatf("%0d", cdr_locked < 0 ? -1 : cdr_locked - entry));
  if (cdr_locked < 0) error($sformatf("%s: no CDR lock after CDR_COARSE entry", where));
  else check(cdr_locked - entry <= 8000, $sformatf("%s: CDR lock %0d cycles after CDR_COARSE entry, target 8000",
                                                   where, cdr_locked - entry));
  check_centre_stop(where);
endtask

// FALSE POINT
// A start that the acquisition without the Centre step settled on a false
// zero of the detector curve (the plusargs give it). The Centre step must
// move the phase to the eye centre before the loop closes, so the first
// confirm passes and no second Centre step or measurement is needed.
task automatic test_acq_false_point();
  centre_acquire("false point");
  check(centre_runs.size() == 1, $sformatf("%0d Centre steps, a start at the eye centre needs one",
                                           centre_runs.size()));
endtask

// L_EXT
// One acquisition at the outside latency of the plusargs, which setup_auto
// writes into CFG_CENTRE.L_EXT.
task automatic test_acq_lext();
  bit [31:0] value;
  centre_acquire($sformatf("L_ext %0d", lext));
  read_reg(ERX_REG_CFG_CENTRE, value);
  check(int'(value[ERX_CTR_LEXT_LSB+:ERX_CTR_LEXT_W]) == lext,
        $sformatf("CFG_CENTRE.L_EXT %0d, outside latency %0d", value[ERX_CTR_LEXT_LSB+:ERX_CTR_LEXT_W], lext));
endtask

// CONFIRM AFTER A REPEATED MEASUREMENT
// At 0 ppm from a start near the eye closure, with ACQ_REPEAT = 1 so that a
// noise count measures again. The confirm reference is the Centre step's
// lowest smoothed bin, not Measure's lowest count at one phase, so a confirm
// passes only near the eye centre and the lane locks with clean data and no
// retry. The adapting FFE may still move the lock point after CDR_COARSE
// (about 0.28 UI on the 8 dB channel in the model), so the distance from the
// confirmed phase to the phase in lock is reported and not judged.
task automatic test_acq_confirm_repeat();
  real held;
  real settled;
  centre_acquire("confirm after a repeat");
  if (coarse_exits.size() == 0) return;
  held = sampled_phase(coarse_exits[0]);
  settled = sampled_phase(cycle - 100);
  $display("confirmed phase %.3f UI from the phase in lock", ui_distance(held, settled));
  trace.meta("confirm_to_lock_ui", $sformatf("%.3f", ui_distance(held, settled)));
endtask

// LOSS OF SIGNAL IN MID-CENTRE
// The signal goes a few edges into the first Centre step. LOS_HOLD must
// follow with the CDR frozen, so the slew stops at once and the phase moves
// by I >>> 8 only (the sequencer watch checks every cycle). After a short
// loss the lane returns through AGC to CDR_COARSE, which starts with a
// measurement from a base of 0 because CDR_COARSE was never left for
// FFE_SLICER, and locks. A long loss times LOS_HOLD out and restarts.
task automatic test_acq_los_centre();
  longint reached;
  longint entry;
  longint agc_entry;
  longint coarse_entry;
  longint cut;
  bit cleared;
  int count;
  sequencer_watch_start();
  setup_auto();
  centre_watch_start();

  for (int round = 0; round < 2; round++) begin
    wait_state(ERX_ST_CDR_COARSE, 20000, reached);
    check(reached >= 0, "CDR_COARSE not reached");
    if (reached < 0) return;
    count = centre_runs.size();
    while (centre_runs.size() == count && dut.trc_seq_state == ERX_ST_CDR_COARSE && cycle < reached + 20000) begin
      @(negedge clk);
      // a Centre step in progress shows CENTRE_MIN_RUN slewing edges in a row
      if (centre_slewing(CENTRE_MIN_RUN)) break;
    end
    check(centre_slewing(CENTRE_MIN_RUN), "no Centre step in progress to cut");
    if (!centre_slewing(CENTRE_MIN_RUN)) return;
    cut = cycle;
    lose_signal(ERX_ST_CDR_COARSE, round, entry);
    if (entry < 0) return;
    check(centre_runs.size() > count && centre_runs[$].last < entry + 2,
          $sformatf("slew still running at cycle %0d, LOS_HOLD entered at %0d",
                    centre_runs.size() > count ? centre_runs[$].last : -1, entry));
    if (round == 0) begin
      wait_cycles(200);
      regain_signal(0, agc_entry);
      if (agc_entry < 0) return;
      agc_settles_again(agc_entry, coarse_entry);
      if (coarse_entry < 0) return;
      wait_cycles(4);
      cleared = 0;
      for (int c = 1; c <= 4; c++) if (integral_of(coarse_entry + c) == 0) cleared = 1;
      check(cleared, $sformatf("base %0d, not 0, after loss of signal in a first Centre step",
                               integral_of(coarse_entry + 4)));
      // a measurement of W edges comes first, with no slew
      count = centre_runs.size();
      wait_cycles(200);
      check(centre_runs.size() == count && !centre_slewing(1), "slew at the start of CDR_COARSE after the loss");
      lock_and_settle("after a short loss of signal in the Centre step");
      expect_status(ERX_ST_TRACK, 0, 0, "TRACK after the short loss");
      command(ERX_CMD_RESTART);
    end else begin
      los_hold_timeout(entry, 1);
      signal_scale = 1.0;
      lock_and_settle("after a long loss of signal in the Centre step");
      expect_status(ERX_ST_TRACK, 0, 2, "TRACK after the long loss");
    end
  end
  check(frozen_mismatches == 0, $sformatf("%0d frozen-state mismatches", frozen_mismatches));
endtask
