// AGC TIMEOUT IN FRAMES
// The AGC cannot settle on an unreachable target, so the state restarts at
// its timeout, 64 * TO_AGC frames of 128 / NSYM cycles after its entry.
int agc_timeouts[2] = '{1, 3};

task automatic test_agc_timeout();
  longint entered;
  longint left;
  int frame;
  frame = ERX_AGC_FRAME / NSYM;
  setup_auto();
  write_reg(ERX_REG_CFG_AGC, (ERX_RST_CFG_AGC & 32'hff0f_00ff) | 32'hff << 8);
  foreach (agc_timeouts[i]) begin
    write_reg(ERX_REG_TIMEOUT0, ERX_RST_TIMEOUT0 & 32'h0000_ffff | 32'(agc_timeouts[i]) << 16);
    command(ERX_CMD_RESTART);
    wait_state(ERX_ST_SIGNAL, 100, left);
    wait_state(ERX_ST_AGC, 2000, entered);
    check(entered >= 0, "no AGC state after the restart");
    if (entered < 0) return;
    wait_state(ERX_ST_SIGNAL, 64 * agc_timeouts[i] * frame + 100, left);
    check(left >= 0, $sformatf("no restart from AGC with TO_AGC %0d", agc_timeouts[i]));
    if (left < 0) return;
    check(left - entered == longint'(64 * agc_timeouts[i] * frame),
          $sformatf("AGC lasted %0d cycles with TO_AGC %0d, expected %0d", left - entered, agc_timeouts[i],
                    64 * agc_timeouts[i] * frame));
  end
endtask

// AGC RUN FROM ITS ENTRY
// Every entry to AGC, from loss of signal or a restart, must judge 32 new
// frame comparisons before CDR_COARSE.
task automatic agc_comparisons(string how, output int comparisons);
  longint entered;
  comparisons = 0;
  wait_state(ERX_ST_AGC, 3000, entered);
  check(entered >= 0, $sformatf("no AGC state after %s", how));
  if (entered < 0) return;
  while (dut.trc_seq_state == ERX_ST_AGC) begin
    if (dut.adp_agc_eval) comparisons++;
    @(negedge clk);
  end
endtask

task automatic test_agc_entry();
  longint reached;
  int comparisons;
  setup_auto();
  wait_state(ERX_ST_CDR_COARSE, 40000, reached);
  check(reached >= 0, "no CDR_COARSE after enable");
  if (reached < 0) return;

  // loss of signal in CDR_COARSE
  wait_cycles(100);
  signal_scale = 0.0;
  wait_state(ERX_ST_LOS_HOLD, 200, reached);
  check(reached >= 0, "no LOS_HOLD after the signal was lost");
  wait_cycles(100);
  signal_scale = 1.0;
  agc_comparisons("loss of signal", comparisons);
  check(comparisons >= ERX_AGC_SETTLE, $sformatf("AGC left after %0d comparisons on return from LOS_HOLD",
                                                  comparisons));
  check(dut.trc_seq_state == ERX_ST_CDR_COARSE, $sformatf("state %0d after AGC", dut.trc_seq_state));

  // restart in CDR_COARSE
  wait_cycles(100);
  command(ERX_CMD_RESTART);
  agc_comparisons("a restart", comparisons);
  check(comparisons >= ERX_AGC_SETTLE, $sformatf("AGC left after %0d comparisons after a restart", comparisons));

  // loss of signal in AGC after part of a settled run
  command(ERX_CMD_RESTART);
  wait_state(ERX_ST_AGC, 3000, reached);
  check(reached >= 0, "no AGC state after the second restart");
  if (reached < 0) return;
  comparisons = 0;
  while (comparisons < ERX_AGC_SETTLE / 2 && dut.trc_seq_state == ERX_ST_AGC) begin
    if (dut.adp_agc_eval) comparisons++;
    @(negedge clk);
  end
  signal_scale = 0.0;
  wait_state(ERX_ST_LOS_HOLD, 200, reached);
  check(reached >= 0, "no LOS_HOLD after the signal was lost in AGC");
  wait_cycles(50);
  signal_scale = 1.0;
  agc_comparisons("loss of signal in AGC", comparisons);
  check(comparisons >= ERX_AGC_SETTLE, $sformatf("AGC left after %0d comparisons on return to AGC", comparisons));
endtask

// AGC_TARGET WRITTEN LATE IN A BLOCK
// After a restart the gain is already settled, so the first block of 32
// comparisons in AGC would pass. AGC_TARGET is raised so that only the last
// one or two comparisons of that block see it, and the block must still be
// judged against the raised target and fail.
int agc_late_raises[2] = '{60, 30};
int agc_late_counts[2] = '{1, 2};  // comparisons of the block made with the raised target

task automatic write_unwaited(bit [11:0] address, bit [31:0] data);
  bit slverr;
  apb.write(address, data, slverr, 4'hf, 3'd0);
  check(!slverr, $sformatf("write %h: PSLVERR", address));
endtask

task automatic test_agc_target_write();
  bit [31:0] settled;
  bit [31:0] probe;
  bit [31:0] raised;
  longint reached;
  longint start;
  longint first;
  longint write_at;
  int latency;
  int frame;
  int comparisons;
  int late;
  frame = ERX_AGC_FRAME / NSYM;
  setup_auto();
  wait_state(ERX_ST_CDR_COARSE, 40000, reached);
  check(reached >= 0, "no CDR_COARSE after enable");
  if (reached < 0) return;
  read_reg(ERX_REG_CFG_AGC, settled);

  // Measure the write latency on AGC_TOL, which only the AGC state reads.
  probe = settled ^ 32'h1 << 20;
  start = cycle;
  latency = -1;
  fork
    write_unwaited(ERX_REG_CFG_AGC, probe);
    begin
      while (dut.csr_agc_cfg != probe[29:0]) @(negedge clk);
      latency = int'(cycle - start);
    end
  join
  write_reg(ERX_REG_CFG_AGC, settled);

  foreach (agc_late_raises[i]) begin
    raised = settled & ~(32'hff << 8) | 32'(int'(settled[15:8]) + agc_late_raises[i]) << 8;
    command(ERX_CMD_RESTART);
    wait_state(ERX_ST_AGC, 3000, reached);
    check(reached >= 0, "no AGC state after the restart");
    if (reached < 0) return;

    // time the write from the first comparison, one per frame
    first = -1;
    write_at = -1;
    comparisons = 0;
    late = 0;
    while (comparisons < ERX_AGC_SETTLE && dut.trc_seq_state == ERX_ST_AGC) begin
      if (dut.adp_agc_eval) begin
        if (first < 0) begin
          first = cycle;
          write_at = first + longint'((ERX_AGC_SETTLE - agc_late_counts[i]) * frame - latency);
        end
        comparisons++;
        if (dut.csr_agc_cfg[15:8] == raised[15:8]) late++;
      end
      if (cycle == write_at) begin
        fork
          write_unwaited(ERX_REG_CFG_AGC, raised);
        join_none
      end
      @(negedge clk);
    end
    check(comparisons == ERX_AGC_SETTLE, $sformatf("AGC left after %0d comparisons", comparisons));
    check(late == agc_late_counts[i], $sformatf("%0d comparisons with AGC_TARGET %0d, expected %0d", late,
                                                raised[15:8], agc_late_counts[i]));
    wait_cycles(2);
    check(dut.trc_seq_state == ERX_ST_AGC, $sformatf(
          "AGC left on a block that saw AGC_TARGET %0d in its last %0d comparisons", raised[15:8], late));

    // the old target again, and the next whole block passes
    write_reg(ERX_REG_CFG_AGC, settled);
    wait_state(ERX_ST_CDR_COARSE, 4 * ERX_AGC_SETTLE * frame, reached);
    check(reached >= 0, "no CDR_COARSE after AGC_TARGET was restored");
  end
endtask

// ONE AGC_MAG PER FRAME
// AGC_MAG is written at random points of the frames while the AGC runs. At
// every comparison all blocks of its frame must have been counted with one
// value, the one of the cycle of each ADC word.
int agc_mag_at[$];
int agc_mag_frames;
int agc_mag_mixed;
bit agc_mag_stop;

task automatic watch_agc_mag();
  int frame;
  int last;
  frame = ERX_AGC_FRAME / NSYM;
  agc_mag_at.delete();
  while (!agc_mag_stop) begin
    @(negedge clk);
    agc_mag_at.push_back(int'(dut.csr_agc_cfg[5:0]));
    last = agc_mag_at.size() - 1 - ERX_LAT_SLICER;
    if (dut.adp_agc_eval && dut.seq_agc_run && last - frame + 1 >= 0) begin
      agc_mag_frames++;
      for (int word = last - frame + 1; word < last; word++) begin
        if (agc_mag_at[word] != agc_mag_at[last]) begin
          agc_mag_mixed++;
          error($sformatf("AGC frame ending with word %0d counted with AGC_MAG %0d and %0d", last,
                          agc_mag_at[word], agc_mag_at[last]));
          break;
        end
      end
    end
  end
endtask

task automatic test_agc_mag();
  int frame;
  int writes;
  frame = ERX_AGC_FRAME / NSYM;
  setup_fixed(1);
  wait_cycles(500);
  write_reg(ERX_REG_MANUAL, 32'h1 << ERX_MAN_CDR_RUN | 32'h1 << ERX_MAN_CDR_INTEGRATE | 32'h1 << ERX_MAN_AGC_RUN |
            32'h1 << ERX_MAN_MLSE_DEC);
  agc_mag_frames = 0;
  agc_mag_mixed = 0;
  agc_mag_stop = 0;
  fork
    watch_agc_mag();
  join_none
  writes = 0;
  for (int i = 0; i < 40; i++) begin
    wait_cycles(random.below(2 * frame + 8));
    write_reg(ERX_REG_CFG_AGC, (ERX_RST_CFG_AGC & 32'hffff_0000) | 32'(fixed_agc_target) << 8 |
              32'(near(fixed_agc_mag, 3, 1, 63)));
    writes++;
  end
  wait_cycles(4 * frame + 20);
  agc_mag_stop = 1;
  @(negedge clk);
  $display("%0d AGC_MAG writes, %0d frame comparisons", writes, agc_mag_frames);
  check(agc_mag_frames >= 20, $sformatf("only %0d AGC comparisons", agc_mag_frames));
  check(agc_mag_mixed == 0, $sformatf("%0d frames mixed two AGC_MAG values", agc_mag_mixed));
endtask

// LONG RUN UNDER A DC OFFSET
// A DC offset on every ADC slice puts the samples of a run of +1 around zero,
// so they show both signs while the decisions stay at one level. The levels
// and thresholds follow the offset before the run, with the taps fixed and
// the AGC stopped. The outer levels clip in the ADC under this offset, so
// the data is not checked. Over the body of the run alpha and the levels
// must hold.
task automatic test_runs_offset();
  bit [24*16-1:0] bank_first;
  bit [24*16-1:0] bank_last;
  real sum;
  real level_sample;
  real offset;
  longint count;
  int positive;
  int negative;
  int other_levels;
  setup_fixed(1);
  wait_cycles(2000);
  write_reg(ERX_REG_CFG_MU, ERX_RST_CFG_MU & 32'hffff_0000 | 32'h0000_4540);
  write_reg(ERX_REG_MANUAL, 32'h1 << ERX_MAN_CDR_RUN | 32'h1 << ERX_MAN_CDR_INTEGRATE | 32'h1 << ERX_MAN_ALPHA_EN |
            32'h1 << ERX_MAN_LEVEL_EN | 32'h1 << ERX_MAN_THR_EN | 32'h1 << ERX_MAN_MLSE_DEC);
  wait_cycles(500);

  // sample level of the run without offset
  channel.set_source(SOURCE_LEVEL, 2);
  wait_cycles(100);
  sum = 0.0;
  count = 0;
  for (int i = 0; i < 200; i++) begin
    @(negedge clk);
    for (int slice = 0; slice < NSYM; slice++) sum += real'($signed(adc_data[7*slice+:7]));
    count += NSYM;
  end
  level_sample = sum / real'(count);
  channel.set_source(SOURCE_PRBS);
  $display("ADC sample on a run of +1: %.2f", level_sample);

  // offset ramped in, a quarter LSB every 25 cycles
  offset = 0.0;
  while (offset > -level_sample) begin
    foreach (adc.offset[slice]) adc.offset[slice] = offset;
    wait_cycles(25);
    offset -= 0.25;
  end
  foreach (adc.offset[slice]) adc.offset[slice] = -level_sample;
  wait_cycles(1500);

  // the run
  channel.set_source(SOURCE_LEVEL, 2);
  wait_cycles(RUN_EDGE);
  bank_first = dut.trc_bank;
  positive = 0;
  negative = 0;
  other_levels = 0;
  for (int i = RUN_EDGE; i < RUN_CYCLES; i++) begin
    @(negedge clk);
    for (int slice = 0; slice < NSYM; slice++) begin
      if ($signed(adc_data[7*slice+:7]) > 0) positive++;
      if ($signed(adc_data[7*slice+:7]) < 0) negative++;
      if (i > RUN_EDGE + 30 && dut.trc_mlse_d[2*slice+:2] != 2'd2) other_levels++;
    end
  end
  bank_last = dut.trc_bank;
  channel.set_source(SOURCE_PRBS);
  $display("run of +1: %0d positive and %0d negative samples, %0d decisions off the level", positive, negative,
           other_levels);
  check(positive > 0 && negative > 0, "the run's samples do not show both signs");
  check(other_levels == 0, $sformatf("%0d decisions of the run not at +1", other_levels));
  for (int k = ERX_K_ALPHA; k < 24; k++)
    check(bank_last[16*k+:16] == bank_first[16*k+:16], $sformatf("coefficient %0d moved from %h to %h in the run",
                                                                   k, bank_first[16*k+:16], bank_last[16*k+:16]));
  foreach (adc.offset[slice]) adc.offset[slice] = 0.0;
endtask

// NO CLIP EVENTS FROM OVERRIDDEN OR DISCARDED UPDATES
// Two taps are bounded to their preset, so almost every update clips them.
// From the LOAD edge to the end of its discard window no clip may be flagged.
int clip_in_window;
int clip_outside;
int clip_loads;
bit clip_watch_stop;

task automatic watch_clips();
  bit epoch_before;
  int since;
  since = 1000;
  epoch_before = dut.trc_bank_epoch;
  while (!clip_watch_stop) begin
    @(negedge clk);
    if (dut.trc_bank_epoch != epoch_before) begin
      clip_loads++;
      since = 0;
    end else begin
      since++;
    end
    if (dut.adp_clip_count != 0) begin
      if (since <= ERX_DISCARD) begin
        clip_in_window++;
        error($sformatf("%0d clip events %0d cycles after a LOAD", dut.adp_clip_count, since));
      end else begin
        clip_outside++;
      end
    end
    epoch_before = dut.trc_bank_epoch;
  end
endtask

task automatic test_load_clip();
  int gaps[4] = '{3, 12, 27, 60};
  bit [31:0] data;
  setup_manual_adapt();
  for (int k = fixed_main_cursor; k <= fixed_main_cursor + 1; k++)
    write_reg(ERX_REG_BOUND0 + 12'(4 * k), (32'(fixed_coef[k]) & 32'h3ff) << 16 | 32'(fixed_coef[k]) & 32'h3ff);
  wait_cycles(500);
  clip_in_window = 0;
  clip_outside = 0;
  clip_loads = 0;
  clip_watch_stop = 0;
  fork
    watch_clips();
  join_none
  foreach (gaps[g]) begin
    wait_cycles(150);
    command(ERX_CMD_LOAD);
    wait_cycles(gaps[g]);
    command(ERX_CMD_LOAD);
  end
  wait_cycles(150);
  clip_watch_stop = 1;
  @(negedge clk);
  command(ERX_CMD_CNT_SNAP);
  wait_cycles(2);
  read_reg(ERX_REG_CNT_COEF_CLIP, data);
  $display("%0d LOADs, %0d cycles with clip events outside the windows, counter %0d", clip_loads, clip_outside,
           data);
  check(clip_loads == 8, $sformatf("%0d LOADs seen, 8 requested", clip_loads));
  check(clip_outside > 0, "no clip event between the LOADs, the bounds do not bind");
  check(clip_in_window == 0, $sformatf("%0d cycles with clip events inside discard windows", clip_in_window));
  // the trace must still record the read, which the model checks
  wait_cycles(4);
endtask
