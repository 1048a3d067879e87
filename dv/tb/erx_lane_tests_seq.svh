// LOS_BLOCKS LOWERED BELOW THE RUN
// Valid all-zero words carry no signal, so the run without signal grows by one
// word a cycle while CTRL.ENABLE is clear. A LOS_BLOCKS written below the run
// at edge e sets the registered LOS flag at edge e + 1, with the LOS event in
// cycle e + 1. So IRQ_RAW.LOS must be set at edge e + 2, the edge at which an
// active state would enter LOS_HOLD, and irq must rise in cycle e + 2.
localparam int SILENT_RUN = 60;  // words without signal before the limit drops

function automatic bit [31:0] silence_config(int blocks);
  return 32'd8 | 32'd1 << 8 | 32'(blocks) << 16 | 32'd4 << 24;
endfunction

task automatic silence_start();
  constant_enable = 1;
  constant_value  = 0;
endtask

task automatic lower_los_blocks(longint run_start, string where);
  bit [31:0] data;
  longint written;
  longint raised;
  write_reg(ERX_REG_IRQ_ENABLE, 32'h1 << ERX_IRQ_LOS);
  write_reg(ERX_REG_IRQ_RAW, 32'h1ff);
  while (cycle < run_start + SILENT_RUN) @(negedge clk);
  read_reg(ERX_REG_STATUS, data);
  check(!data[ERX_STATUS_LOS], $sformatf("%s: STATUS.LOS set below LOS_BLOCKS 200", where));
  check(data[2:0] == ERX_ST_IDLE, $sformatf("%s: state %0d with CTRL.ENABLE clear", where, data[2:0]));
  read_reg(ERX_REG_IRQ_RAW, data);
  check(!data[ERX_IRQ_LOS], $sformatf("%s: IRQ_RAW.LOS set below LOS_BLOCKS 200", where));
  check(irq === 1'b0, $sformatf("%s: irq high before LOS_BLOCKS was lowered", where));

  write_edge(ERX_REG_CFG_LOS, silence_config(10), written);
  raised = -1;
  for (int i = 0; i < 40 && raised < 0; i++) begin
    if (irq === 1'b1) raised = cycle;
    else @(negedge clk);
  end
  if (raised < 0)
    error($sformatf("%s: no LOS interrupt within 40 cycles of LOS_BLOCKS 10 written at edge %0d", where, written));
  else
    check(raised == written + 2, $sformatf(
          "%s: irq rose in cycle %0d, LOS_BLOCKS 10 written at edge %0d", where, raised, written));
  read_reg(ERX_REG_STATUS, data);
  check(data[ERX_STATUS_LOS], $sformatf("%s: STATUS.LOS clear after LOS_BLOCKS 10", where));
  check(data[2:0] == ERX_ST_IDLE, $sformatf("%s: state %0d with CTRL.ENABLE clear", where, data[2:0]));
  read_reg(ERX_REG_IRQ_RAW, data);
  check(data[ERX_IRQ_LOS], $sformatf("%s: IRQ_RAW.LOS clear after LOS_BLOCKS 10", where));
  check(irq === 1'b1, $sformatf("%s: irq low with IRQ_RAW.LOS enabled", where));
endtask

task automatic test_los_lowered();
  silence_start();
  write_reg(ERX_REG_CFG_LOS, silence_config(200));
  lower_los_blocks(release_edge + 2, "CTRL.ENABLE clear");
endtask

// The same after each reset alone. The resets clear the run, and the first
// access after rst_n raises LOS_BLOCKS again before the run reaches the reset
// value. The soft reset leaves CFG_LOS and IRQ_RAW alone.
task automatic test_los_lowered_rst_n();
  erx_tb_apb_request request;
  silence_start();
  write_reg(ERX_REG_CFG_LOS, silence_config(200));
  wait_cycles(30);

  reset_request = 1;
  wait_cycles(2 + random.below(3));
  request = apb.post(1, ERX_REG_CFG_LOS, silence_config(200));
  reset_request = 0;
  apb.wait_done(request);
  check(!request.slverr, "first access after rst_n completed with PSLVERR");
  expect_reg(ERX_REG_CFG_LOS, silence_config(200));
  expect_reg(ERX_REG_IRQ_ENABLE, 0);
  lower_los_blocks(release_edge + 2, "after rst_n");
endtask

task automatic test_los_lowered_soft();
  erx_tb_apb_request request;
  longint released;
  silence_start();
  write_reg(ERX_REG_CFG_LOS, silence_config(200));
  wait_cycles(30);

  write_reg(ERX_REG_CTRL, 32'h1 << ERX_CTRL_SOFT_RESET);
  wait_cycles(5 + random.below(10));
  write_reg(ERX_REG_IRQ_RAW, 32'h1ff);

  // release at edge f, then a datapath read set up in cycle f + 2
  apb.idle_cycles = 0;
  write_edge(ERX_REG_CTRL, 0, released);
  repeat (2) @(posedge clk);
  request = apb.post(0, ERX_REG_STATUS);
  apb.wait_done(request);
  check(!request.slverr, "first STATUS read after the soft reset completed with PSLVERR");
  check(!request.rdata[ERX_STATUS_LOS] && request.rdata[2:0] == ERX_ST_IDLE, $sformatf(
        "first STATUS read after the soft reset %h, expected IDLE without LOS", request.rdata));
  lower_los_blocks(released + 3, "after the soft reset");
endtask

// CTRL.MANUAL SET OUTSIDE IDLE
// The sequencer copies CTRL.MANUAL and MANUAL at every edge, so for a write
// completing at edge e the controls of cycle e still follow the state, and
// from edge e + 1 they come from MANUAL while the state is IDLE. The write
// falls in LOS_HOLD, in the Measure step or in the Pull-in step of
// CDR_COARSE, chosen by +manual_at (0, 1 or 2).
task automatic test_manual_entry();
  int place;
  int step;
  longint reached;
  longint written;
  bit [31:0] manual;
  if (!$value$plusargs("manual_at=%d", place)) place = 0;
  setup_auto();
  manual = 32'h1 << ERX_MAN_CDR_RUN | 32'h1 << ERX_MAN_MLSE_DEC;
  write_reg(ERX_REG_MANUAL, manual);
  wait_state(ERX_ST_CDR_COARSE, 20000, reached);
  check(reached >= 0, $sformatf("CDR_COARSE not reached, state %0d", dut.trc_seq_state));
  if (reached < 0) return;

  if (place == 0) begin
    signal_scale = 0.0;
    wait_state(ERX_ST_LOS_HOLD, 400, reached);
    check(reached >= 0, $sformatf("no LOS_HOLD after the signal went, state %0d", dut.trc_seq_state));
    if (reached < 0) return;
  end else begin
    step = place == 1 ? 0 : 2;
    while (cycle < reached + 8000 && dut.trc_seq_state == ERX_ST_CDR_COARSE && dut.trc_acq_step != 2'(step)) begin
      @(negedge clk);
    end
    check(dut.trc_seq_state == ERX_ST_CDR_COARSE && dut.trc_acq_step == 2'(step), $sformatf(
          "step %0d of CDR_COARSE not reached, state %0d step %0d", step, dut.trc_seq_state, dut.trc_acq_step));
    if (dut.trc_acq_step != 2'(step)) return;
  end
  wait_cycles(10);

  write_edge(ERX_REG_CTRL, 32'h1 << ERX_CTRL_ENABLE | 32'h1 << ERX_CTRL_MANUAL, written);
  $display("CTRL.MANUAL set at edge %0d in state %0d step %0d", written, dut.trc_seq_state, dut.trc_acq_step);
  $display("CTRL.MANUAL set at edge %0d in state %0d step %0d", written, dut.trc_seq_state, dut.trc_acq_step);
  if (place == 0)
    check(dut.trc_seq_state == ERX_ST_LOS_HOLD, $sformatf(
          "CTRL written at edge %0d in state %0d, not LOS_HOLD", written, dut.trc_seq_state));
  else
    check(dut.trc_seq_state == ERX_ST_CDR_COARSE && dut.trc_acq_step == 2'(step), $sformatf(
          "CTRL written at edge %0d in state %0d step %0d", written, dut.trc_seq_state, dut.trc_acq_step));
  @(negedge clk);
  check(dut.trc_seq_state == ERX_ST_IDLE, $sformatf(
        "state %0d in cycle %0d, CTRL.MANUAL set at edge %0d", dut.trc_seq_state, cycle, written));
  for (int i = 0; i < 300; i++) begin
    @(negedge clk);
    if (dut.trc_seq_state != ERX_ST_IDLE || rx_lock !== 1'b0) begin
      error($sformatf("state %0d, rx_lock %b in manual mode", dut.trc_seq_state, rx_lock));
      break;
    end
  end
  expect_reg(ERX_REG_STATUS, 32'(ERX_ST_IDLE), 32'h1f);
  signal_scale = 1.0;
endtask

// LOCK ON WINDOWS WITHOUT DATA
// Ten cycles into FFE_SLICER the transmitter sends one level for DATA_RUN
// cycles, then PRBS31 again. The bit words that take ADC words of the run are
// left out of the clean-lock judgement through disturb_hold and the margin of
// near_mark, and every later word is judged while rx_lock is high. The lane
// must lock within the acquisition budget once data return.
localparam int DATA_RUN = 1300;

task automatic test_data_run();
  longint reached;
  longint returned;
  longint locked;
  longint locked_in_run;
  longint enabled;
  setup_auto();
  enabled = cycle;
  wait_state(ERX_ST_FFE_SLICER, 30000, reached);
  check(reached >= 0, $sformatf("FFE_SLICER not reached, state %0d", dut.trc_seq_state));
  if (reached < 0) return;
  $display("FFE_SLICER entered %0d cycles after enable", reached - enabled);
  wait_cycles(10);

  // The source and the exclusion change together between two falling
  // edges, where the stimulus draws the next word.
  @(posedge clk);
  channel.set_source(SOURCE_LEVEL, 1);
  disturb_hold  = 1;
  locked_in_run = -1;
  for (int i = 0; i < DATA_RUN; i++) begin
    @(negedge clk);
    if (locked_in_run < 0 && rx_lock === 1'b1) locked_in_run = cycle;
  end
  @(posedge clk);
  channel.set_source(SOURCE_PRBS);
  disturb_hold = 0;
  @(negedge clk);
  returned = cycle;
  if (locked_in_run >= 0)
    $display("rx_lock rose %0d cycles into the run of level 1", locked_in_run - (returned - DATA_RUN));

  wait_lock(30000, locked);
  check(locked >= 0, $sformatf("no lock within 30000 cycles after data returned, state %0d", dut.trc_seq_state));
  if (locked < 0) return;
  $display("locked %0d cycles after data returned", locked - returned);
  settle_and_check(200, 2000);
endtask

// LOCK_WIN LOWERED ON A WINDOW SHORT OF DATA
// Twenty cycles into MLSE the transmitter sends one level. LOCK_WIN 0 is
// written at least 63 cycles into the window, which ends the window in the
// cycle of the write. Its flags were formed against the L / 8 of the old
// LOCK_WIN, so the window must not pass, and MLSE must hold with rx_lock low
// through every later window of the run. Data then return with the old
// LOCK_WIN and the lane must lock.
localparam int LOWERED_START = 20;  // cycles of MLSE before the run of one level
localparam int LOWERED_RUN = 600;  // cycles of the run after the write

task automatic test_lock_win_lowered_quiet();
  longint reached;
  longint written;
  longint locked;
  bit [31:0] lock_config;
  setup_auto();
  read_reg(ERX_REG_CFG_LOCK, lock_config);
  check(lock_config[3:0] != 4'd0, "LOCK_WIN 0 leaves nothing to lower");
  wait_state(ERX_ST_MLSE, 30000, reached);
  check(reached >= 0, $sformatf("MLSE not reached, state %0d", dut.trc_seq_state));
  if (reached < 0) return;

  // one level from cycle reached + LOWERED_START
  while (cycle < reached + LOWERED_START) @(negedge clk);
  @(posedge clk);
  channel.set_source(SOURCE_LEVEL, 1);
  disturb_hold = 1;
  while (cycle < reached + 64) @(negedge clk);
  write_edge(ERX_REG_CFG_LOCK, lock_config & ~32'hf, written);
  $display("LOCK_WIN 0 written at edge %0d, %0d cycles into MLSE", written, written - reached);
  check(written - reached >= 63, $sformatf("LOCK_WIN 0 written at edge %0d, before the window end", written));

  // the window ends in cycle written and is judged at edge written + 1
  for (int i = 0; i < LOWERED_RUN; i++) begin
    @(negedge clk);
    if (dut.trc_seq_state != ERX_ST_MLSE || rx_lock !== 1'b0) begin
      error($sformatf(
            "state %0d, rx_lock %b in cycle %0d, LOCK_WIN 0 at edge %0d", dut.trc_seq_state, rx_lock, cycle, written));
      break;
    end
  end

  // data return
  write_reg(ERX_REG_CFG_LOCK, lock_config);
  @(posedge clk);
  channel.set_source(SOURCE_PRBS);
  disturb_hold = 0;
  wait_lock(30000, locked);
  check(locked >= 0, $sformatf("no lock within 30000 cycles after data returned, state %0d", dut.trc_seq_state));
  if (locked < 0) return;
  settle_and_check(200, 2000);
endtask

// LOS_BLOCKS AND SD_BLOCKS OF 0
// Both limits of 0 act as 1, so one word without signal is a loss and one
// word with signal is detected. On a clean signal the lane must lock with no
// LOS event. After the signal goes it must wait in LOS_HOLD, because empty
// words are not signal, and return once the signal comes back.
task automatic test_los_blocks_zero();
  longint enabled;
  longint locked;
  longint lost;
  longint reached;
  bit [31:0] data;
  setup_auto();
  enabled = cycle;
  read_reg(ERX_REG_CFG_LOS, data);
  write_reg(ERX_REG_IRQ_RAW, 32'h1ff);
  write_reg(ERX_REG_CFG_LOS, data & 32'h0000_ffff);
  wait_lock(30000, locked);
  check(locked >= 0, $sformatf("no lock at LOS_BLOCKS 0, SD_BLOCKS 0, state %0d", dut.trc_seq_state));
  if (locked < 0) return;
  $display("locked after %0d cycles", locked - enabled);
  read_reg(ERX_REG_IRQ_RAW, data);
  check(!data[ERX_IRQ_LOS], $sformatf("LOS event on a clean signal, IRQ_RAW %h", data));
  check(data[ERX_IRQ_LOCK], $sformatf("no LOCK event, IRQ_RAW %h", data));
  read_reg(ERX_REG_STATUS, data);
  check(!data[ERX_STATUS_LOS] && data[ERX_STATUS_LOCK], $sformatf("STATUS %h in lock", data));
  settle_and_check(200, 1000);

  // signal lost for 300 cycles, within the LOS_HOLD timeout
  signal_scale = 0.0;
  wait_state(ERX_ST_LOS_HOLD, 200, lost);
  check(lost >= 0, "no LOS_HOLD after the signal was lost");
  if (lost < 0) return;
  for (int i = 0; i < 300; i++) begin
    @(negedge clk);
    if (dut.trc_seq_state != ERX_ST_LOS_HOLD) begin
      error($sformatf("state %0d in cycle %0d without signal, LOS_HOLD from %0d", dut.trc_seq_state, cycle, lost));
      break;
    end
  end
  read_reg(ERX_REG_IRQ_RAW, data);
  check(data[ERX_IRQ_LOS], $sformatf("no LOS event after the signal was lost, IRQ_RAW %h", data));
  signal_scale = 1.0;
  wait_state(ERX_ST_AGC, 300, reached);
  check(reached >= 0, "no return to AGC when the signal came back");
  wait_lock(30000, locked);
  check(locked >= 0, "no lock after the loss of signal");
  if (locked < 0) return;
  settle_and_check(200, 500);
endtask

// RETRY_LIMIT LOWERED BELOW THE COUNT
// With the ADC words invalid, SIGNAL_DETECT times out every 64 cycles and
// counts a retry. A RETRY_LIMIT written at or below the count at edge e sets
// the registered REACH flag at edge e + 1, with the RETRY_LIMIT event in
// cycle e + 1, so irq must rise in cycle e + 2.
task automatic test_retry_lowered();
  bit [31:0] data;
  longint written;
  longint raised;
  quiet_begin();
  write_reg(ERX_REG_IRQ_ENABLE, 32'h1 << ERX_IRQ_RETRY_LIMIT);
  write_reg(ERX_REG_RETRY_LIMIT, 200);
  write_reg(ERX_REG_TIMEOUT0, ERX_RST_TIMEOUT0 & 32'hffff_0000 | 32'd1);
  write_reg(ERX_REG_IRQ_RAW, 32'h1ff);
  write_reg(ERX_REG_CTRL, 32'h1 << ERX_CTRL_ENABLE);
  wait_cycles(4 * 64 + 20);
  read_reg(ERX_REG_STATUS, data);
  check(data[23:16] >= 4, $sformatf("%0d retries after four timeouts", data[23:16]));
  check(irq === 1'b0, "irq high below RETRY_LIMIT 200");

  write_edge(ERX_REG_RETRY_LIMIT, 32'(data[23:16]), written);
  raised = -1;
  for (int i = 0; i < 40 && raised < 0; i++) begin
    if (irq === 1'b1) raised = cycle;
    else @(negedge clk);
  end
  if (raised < 0) error($sformatf("no RETRY_LIMIT interrupt within 40 cycles of RETRY_LIMIT %0d written at edge %0d",
                                  data[23:16], written));
  else
    check(raised == written + 2, $sformatf(
          "irq rose in cycle %0d, RETRY_LIMIT %0d written at edge %0d", raised, data[23:16], written));
  expect_reg(ERX_REG_IRQ_RAW, 32'h1 << ERX_IRQ_RETRY_LIMIT, 32'h1 << ERX_IRQ_RETRY_LIMIT);
  write_reg(ERX_REG_CTRL, 0);
  write_reg(ERX_REG_TIMEOUT0, ERX_RST_TIMEOUT0);
  quiet_end();
endtask

// CTR_SLEW WRITTEN AS A CENTRE STEP BEGINS
// A Centre step whose first edge is u takes CTR_SLEW from cycle u - 2. With
// ACQ_REPEAT 0 the first Measure step lasts W = 2^(ACQ_WIN + 8) edges from
// CDR_COARSE entry e0, so u = e0 + W + 1, and the slew phase of cycle u is
// the step's slew S. A CTR_SLEW of 0 written at edge u - 2 (+slew_lead=2)
// gives S = 1, and written at edge u - 1 (+slew_lead=1) it leaves S as it
// was. The write is aimed by the latency of a write of the unchanged value.
task automatic test_centre_slew_write();
  int lead;
  int window;
  int latency;
  int slew_before;
  int expected;
  longint reached;
  longint target;
  longint start;
  longint written;
  bit [31:0] acq;
  bit [31:0] centre;
  if (!$value$plusargs("slew_lead=%d", lead)) lead = 2;
  setup_auto();
  read_reg(ERX_REG_CFG_ACQ, acq);
  check(acq[ERX_ACQ_REPEAT_LSB+:ERX_ACQ_REPEAT_W] == 0, $sformatf("CFG_ACQ %h repeats the Measure step", acq));
  window = 1 << (int'(acq[2:0]) + 8);
  read_reg(ERX_REG_CFG_CENTRE, centre);
  slew_before = 1 << (centre[ERX_CTR_SLEW_LSB+:2] == 3 ? 2 : int'(centre[ERX_CTR_SLEW_LSB+:2]));
  wait_state(ERX_ST_CDR_COARSE, 20000, reached);
  check(reached >= 0, $sformatf("CDR_COARSE not reached, state %0d", dut.trc_seq_state));
  if (reached < 0) return;

  apb.idle_cycles = 0;
  start = cycle;
  write_edge(ERX_REG_CFG_CENTRE, centre, written);
  latency = int'(written - start);
  target = reached + window + 1 - lead;
  check(cycle < target - latency, $sformatf("cycle %0d too late to write at edge %0d", cycle, target));
  while (cycle < target - latency) @(negedge clk);
  write_edge(ERX_REG_CFG_CENTRE, centre & ~(32'h3 << ERX_CTR_SLEW_LSB), written);
  check(written == target, $sformatf("CTR_SLEW 0 written at edge %0d, aimed at %0d", written, target));
  $display("CTR_SLEW 0 written at edge %0d, %0d edges before the Centre step", written, reached + window + 1 - written);

  while (cycle < reached + window + 1) @(negedge clk);
  expected = written <= reached + window - 1 ? 1 : slew_before;
  check(dut.trc_seq_state == ERX_ST_CDR_COARSE && dut.trc_acq_step == 2'd1, $sformatf(
        "state %0d step %0d in cycle %0d, Centre expected from edge %0d", dut.trc_seq_state, dut.trc_acq_step, cycle,
        reached + window + 1));
  check(int'(dut.trc_ctr_phase) == expected, $sformatf(
        "slew phase %0d in the first Centre cycle, expected S = %0d", dut.trc_ctr_phase, expected));
  @(negedge clk);
  check(int'(dut.trc_ctr_phase) == 2 * expected, $sformatf(
        "slew phase %0d in the second Centre cycle, expected %0d", dut.trc_ctr_phase, 2 * expected));
  lock_and_settle("after the Centre step");
endtask

task automatic run_test_seq(string name, output bit found);
  found = 1;
  case (name)
    "los_lowered": test_los_lowered();
    "los_lowered_rst_n": test_los_lowered_rst_n();
    "los_lowered_soft": test_los_lowered_soft();
    "manual_entry": test_manual_entry();
    "data_run": test_data_run();
    "lock_win_lowered_quiet": test_lock_win_lowered_quiet();
    "los_blocks_zero": test_los_blocks_zero();
    "retry_lowered": test_retry_lowered();
    "centre_slew_write": test_centre_slew_write();
    default: found = 0;
  endcase
endtask
