// RESTART WITH THE PIN AT THE BEST PHASE
// PIN_TARGET is written in one step to the float model's best-phase c(m-1) on
// a locked lane, then the lane is restarted. The automatic LOAD returns
// c(m-1) to its preset, about 86 tap steps from PIN_TARGET on the 14 dB
// channel, and PIN_TARGET keeps its value. The lane must lock again without
// a retry, hold its phase and frequency, and bring c(m-1) back to PIN_TARGET.
localparam int PIN_SETTLE_LIMIT = 16000;
localparam int PIN_SETTLE_BAND = 3;

function automatic int pin_tap();
  return int'($signed(bank_field(fixed_main_cursor - 1))) >>> ERX_TAP_FRAC;
endfunction

task automatic wait_pin_settled(int limit, output longint settled);
  settled = -1;
  for (int i = 0; i < limit; i++) begin
    @(negedge clk);
    if (pin_tap() >= fixed_pin_target - PIN_SETTLE_BAND && pin_tap() <= fixed_pin_target + PIN_SETTLE_BAND) begin
      settled = cycle;
      return;
    end
  end
endtask

task automatic test_pin_restart();
  longint enabled;
  longint locked;
  longint settled;
  longint restarted;
  longint relocked;
  longint coarse_exit;
  int integral_locked;
  int integral_relocked;
  int clamps;
  bit [31:0] status;
  bit [31:0] pin_config;
  bit [31:0] data;

  acquire(30000, enabled, locked);
  if (locked < 0) return;
  read_reg(ERX_REG_CFG_PIN, pin_config);
  write_reg(ERX_REG_CFG_PIN, pin_config & 32'hffff_fc00 | 32'(fixed_pin_target) & 32'h3ff);
  wait_pin_settled(PIN_SETTLE_LIMIT, settled);
  check(settled >= 0, $sformatf("c(m-1) at %0d after %0d cycles, PIN_TARGET %0d", pin_tap(), PIN_SETTLE_LIMIT,
                                fixed_pin_target));
  if (settled < 0) return;
  $display("c(m-1) reached PIN_TARGET %0d after %0d cycles", fixed_pin_target, settled - locked);
  settle_and_check(500, 1000);
  integral_locked = int'($signed(dut.trc_cdr_int));
  read_reg(ERX_REG_STATUS, status);

  // restart with PIN_TARGET left at the best phase
  command(ERX_CMD_RESTART);
  restarted = cycle;
  wait_state(ERX_ST_FFE_SLICER, 30000, coarse_exit);
  check(coarse_exit >= 0, $sformatf("no FFE_SLICER after the restart, state %0d", dut.trc_seq_state));
  if (coarse_exit < 0) return;
  command(ERX_CMD_CNT_CLR);
  wait_lock(30000, relocked);
  check(relocked >= 0, $sformatf("no lock within 30000 cycles of the restart, state %0d", dut.trc_seq_state));
  if (relocked < 0) return;
  $display("locked again %0d cycles after the restart", relocked - restarted);
  command(ERX_CMD_CNT_SNAP);
  read_reg(ERX_REG_CNT_CDR_CLAMP, data);
  clamps = int'(data);
  check(clamps == 0, $sformatf("%0d CDR step clamps from FFE_SLICER to lock", clamps));
  read_reg(ERX_REG_STATUS, data);
  check(data[23:16] == status[23:16] + 1, $sformatf("retry count %0d after the restart, %0d before",
                                                    data[23:16], status[23:16]));

  // phase, frequency and c(m-1) after the restart
  wait_pin_settled(PIN_SETTLE_LIMIT, settled);
  check(settled >= 0, $sformatf("c(m-1) at %0d %0d cycles after the relock, PIN_TARGET %0d", pin_tap(),
                                PIN_SETTLE_LIMIT, fixed_pin_target));
  if (settled < 0) return;
  $display("c(m-1) back at PIN_TARGET %0d cycles after the relock", settled - relocked);
  check(phase_range(coarse_exit, cycle) < 1.0, $sformatf("sampling phase moved %.3f UI from FFE_SLICER on",
                                                          phase_range(coarse_exit, cycle)));
  settle_and_check(500, 1000);
  integral_relocked = int'($signed(dut.trc_cdr_int));
  check(integral_relocked - integral_locked <= 2048 && integral_locked - integral_relocked <= 2048,
        $sformatf("integral %0d after the restart, %0d before", integral_relocked, integral_locked));
  trace.meta("pin_relock_cycles", $sformatf("%0d", relocked - restarted));
endtask

// VOTE DELAY IN MANUAL MODE
// With GAIN_TRACK set, α moves on nearly every adapted block until 16,384
// edges have passed, and from then on ALPHA_SLOW_TRK lets it move on one
// block in 64 only. The reset CFG_MU sets all three vote bits.
localparam int VOTE_DELAY_EDGES = 16384;
localparam int VOTE_BLOCKS = 64;
localparam int VOTE_WATCH = 6000;

task automatic test_vote_delay();
  longint tracking;
  longint last_change;
  bit [15:0] alpha_before;
  int fast_before;
  int fast_after;
  int changes_after;

  check(ERX_RST_CFG_MU[ERX_MU_ALPHA_SLOW_TRK] == 1'b1, "reset CFG_MU without ALPHA_SLOW_TRK");
  setup_manual_adapt();
  tracking = cycle;

  // Before V saturates
  fast_before = 0;
  last_change = -VOTE_BLOCKS;
  alpha_before = bank_field(ERX_K_ALPHA);
  while (cycle < tracking + VOTE_DELAY_EDGES - 2 * VOTE_BLOCKS) begin
    @(negedge clk);
    if (bank_field(ERX_K_ALPHA) != alpha_before) begin
      if (cycle - last_change < VOTE_BLOCKS) fast_before++;
      last_change = cycle;
    end
    alpha_before = bank_field(ERX_K_ALPHA);
  end

  // After V saturates
  wait_cycles(4 * VOTE_BLOCKS);
  fast_after = 0;
  changes_after = 0;
  last_change = -VOTE_BLOCKS;
  alpha_before = bank_field(ERX_K_ALPHA);
  repeat (VOTE_WATCH) begin
    @(negedge clk);
    if (bank_field(ERX_K_ALPHA) != alpha_before) begin
      changes_after++;
      if (cycle - last_change < VOTE_BLOCKS) fast_after++;
      last_change = cycle;
    end
    alpha_before = bank_field(ERX_K_ALPHA);
  end

  check(fast_before > 0, "alpha never moved twice within 64 cycles before the vote delay ended");
  check(fast_after == 0, $sformatf("alpha moved %0d times within 64 cycles of its last move after the vote delay",
                                   fast_after));
  $display("vote_delay: %0d close alpha moves before, %0d moves after the delay, none close", fast_before,
           changes_after);
endtask
