// COMMON STEPS

function automatic bit [15:0] bank_field(int k);
  bit [24*16-1:0] bank;
  bank = dut.trc_bank;
  return bank[16*k+:16];
endfunction

function automatic int fraction_bits(int k);
  if (k < ERX_K_THR0) return ERX_TAP_FRAC;
  if (k == ERX_K_ALPHA) return ERX_ALPHA_FRAC;
  return ERX_LVL_FRAC;
endfunction

// coefficient as it sits in the accumulator after a LOAD
function automatic bit [15:0] loaded_field(int k, int value);
  return 16'(value << fraction_bits(k));
endfunction

task automatic wait_state(int state, int limit, output longint reached);
  reached = -1;
  for (int i = 0; i < limit; i++) begin
    @(negedge clk);
    if (dut.trc_seq_state == 3'(state)) begin
      reached = cycle;
      return;
    end
  end
endtask

task automatic wait_lock(int limit, output longint reached);
  reached = -1;
  for (int i = 0; i < limit; i++) begin
    @(negedge clk);
    if (rx_lock === 1'b1) begin
      reached = cycle;
      return;
    end
  end
endtask

// Counts per block scale with NSYM. The reset values suit NSYM = 128.
function automatic int scaled(int value, int minimum);
  int result;
  result = value * NSYM / 128;
  return result < minimum ? minimum : result;
endfunction

// Acquisition below NSYM = 128, where a block holds fewer symbols, so the
// burst threshold ACQ_SPAN is lower and the error count is smoothed longer
localparam int SMALL_ACQ = 'h0001_5332;
localparam int PRESET_ALPHA = 16;

// Taps of the fixed set of one channel, scaled to this channel's main tap. The
// shape is the channel's own unless +preset_shape names another one.
task automatic preset_taps(ref int presets[24]);
  string shape_name;
  int fd;
  string line;
  string key;
  int index;
  real value;
  int shape[16];
  int shape_cursor;
  int main_tap;
  int offset;
  if (!$value$plusargs("preset_shape=%s", shape_name)) shape_name = pulse_name;
  fd = $fopen({cases_dir, "/fixed_", shape_name, ".txt"}, "r");
  if (fd == 0) $fatal(1, "cannot open fixed coefficient set %s", shape_name);
  shape_cursor = 0;
  while (!$feof(fd)) begin
    line = "";
    void'($fgets(line, fd));
    if (line.len() == 0 || line[0] == "#") continue;
    if ($sscanf(line, "%s %d %f", key, index, value) != 3) continue;
    if (key == "main_cursor") shape_cursor = int'(value);
    else if (key == "coef" && index < 16) shape[index] = int'(value);
  end
  $fclose(fd);
  foreach (presets[k]) presets[k] = 0;
  main_tap = int'(128.0 * real'(fixed_unit) / fixed_gain + 0.5);
  offset = shape_cursor - fixed_main_cursor;
  for (int j = 0; j < 16; j++)
    if (j + offset >= 0 && j + offset < 16)
      presets[j] = int'($floor(real'(shape[j+offset]) * real'(main_tap) / real'(shape[fixed_main_cursor+offset]) + 0.5));
  presets[fixed_main_cursor] = main_tap;
  presets[ERX_K_ALPHA] = PRESET_ALPHA;
endtask

task automatic setup_auto();
  int presets[24];
  int pin_target;
  bit [31:0] monitor;
  bit [31:0] value;
  quiet_begin();
  if (!$value$plusargs("decimation=%d", value)) value = 0;
  write_reg(ERX_REG_CFG_FFE, 32'(fixed_main_cursor) | 32'(fixed_unit) << 8 | (value & 3) << 16);
  write_reg(ERX_REG_CFG_CDR, cdr_config());
  if (NSYM < 128) write_reg(ERX_REG_CFG_MU, mu_config());
  write_reg(ERX_REG_CFG_AGC, (ERX_RST_CFG_AGC & 32'hffff_0000) | 32'(fixed_agc_target) << 8 | 32'(fixed_agc_mag));
  if ($value$plusargs("cfg_agc=%h", value)) write_reg(ERX_REG_CFG_AGC, value);
  write_reg(ERX_REG_CFG_LOS, (ERX_RST_CFG_LOS & 32'hffff_00ff) | 32'(scaled(16, 2)) << 8);
  write_reg(ERX_REG_ERR_MAX, 32'(scaled(ERX_RST_ERR_MAX, 4)));
  if ($value$plusargs("pv_max=%d", value)) write_reg(ERX_REG_PV_MAX, value);
  if ($value$plusargs("err_max=%d", value)) write_reg(ERX_REG_ERR_MAX, value);
  if ($value$plusargs("cfg_cdr=%h", value)) write_reg(ERX_REG_CFG_CDR, value);
  if ($value$plusargs("cfg_mu=%h", value)) write_reg(ERX_REG_CFG_MU, value);
  if ($value$plusargs("freeze_setup=%h", value)) write_reg(ERX_REG_FREEZE, value);
  monitor = ERX_RST_CFG_MON | 32'h1 << 12 | 32'h1;
  if ($value$plusargs("snr_log2=%d", value)) monitor = monitor & ~(32'h1f << 4) | (value & 32'h1f) << 4;
  write_reg(ERX_REG_CFG_MON, monitor);
  // The main tap is sized so that a unit main cursor at the AGC's working gain
  // gives U. The other taps follow the channel's tap shape and alpha is one
  // preset, because the Mueller-Muller detector on the main tap alone has almost
  // no negative lobe on the 14 and 20 dB channels, so the loop cannot hold a lock.
  preset_taps(presets);
  write_reg(ERX_REG_CFG_LOCK, (ERX_RST_CFG_LOCK & 32'hffff_f00f) | 32'(3 * fixed_unit / 4) << 4);
  write_reg(ERX_REG_CFG_ACQ, NSYM == 128 ? ERX_RST_CFG_ACQ : SMALL_ACQ);
  if ($value$plusargs("cfg_acq=%h", value)) write_reg(ERX_REG_CFG_ACQ, value);
  write_reg(ERX_REG_CFG_CENTRE, ERX_RST_CFG_CENTRE & ~32'h7 | 32'(lext) & 32'h7);
  if ($value$plusargs("cfg_centre=%h", value)) write_reg(ERX_REG_CFG_CENTRE, value);
  if ($value$plusargs("lock_win=%d", value))
    write_reg(ERX_REG_CFG_LOCK, (ERX_RST_CFG_LOCK & 32'hffff_f000) | 32'(3 * fixed_unit / 4) << 4 | value & 15);
  for (int j = 0; j < 3; j++) presets[ERX_K_THR0+j] = (2 * j - 2) * fixed_unit;
  for (int i = 0; i < 4; i++) presets[ERX_K_LVL0+i] = (2 * i - 3) * fixed_unit;
  // The pin holds the first pre-cursor tap where the presets put it. A target
  // far from it would push the phase harder than the detector can hold.
  pin_target = presets[fixed_main_cursor-1];
  if ($value$plusargs("pin_target=%d", value)) pin_target = int'($signed(value));
  write_reg(ERX_REG_CFG_PIN, (ERX_RST_CFG_PIN & 32'hffff_fc00) | 32'(pin_target) & 32'h3ff);
  if ($value$plusargs("cfg_pin=%h", value)) write_reg(ERX_REG_CFG_PIN, value);
  write_reg(ERX_REG_CTRL, 32'h1 << ERX_CTRL_SHADOW_EDIT);
  for (int k = 0; k < 24; k++) write_reg(ERX_REG_SHADOW0 + 12'(4 * k), 32'(presets[k]));
  write_reg(ERX_REG_CTRL, 32'h0);
  write_reg(ERX_REG_IRQ_ENABLE, 32'h1ff);
  write_reg(ERX_REG_TIMEOUT2, ERX_RST_TIMEOUT2 & 32'h0000_ffff | 32'h0008_0000);
  // TO_AGC counts frames, so its reset value suits every NSYM.
  write_reg(ERX_REG_TIMEOUT0, ERX_RST_TIMEOUT0);
  write_reg(ERX_REG_CTRL, 32'h1 << ERX_CTRL_ENABLE | 32'h1 << ERX_CTRL_PIN_EN);
  quiet_end();
endtask

// first cycle after which the phase error stays in a band for a window
function automatic longint lock_cycle(longint first, real band, int window);
  real low;
  real high;
  longint start;
  start = first;
  while (start + window <= phase_error.size()) begin
    low = phase_error[start];
    high = low;
    for (longint c = start; c < start + window; c++) begin
      if (phase_error[c] < low) low = phase_error[c];
      if (phase_error[c] > high) high = phase_error[c];
      if (high - low > band) break;
    end
    if (high - low <= band) return start;
    start++;
  end
  return -1;
endfunction

function automatic real phase_range(longint first, longint last);
  real low;
  real high;
  if (last >= phase_error.size()) last = phase_error.size() - 1;
  low = phase_error[first];
  high = low;
  for (longint c = first; c <= last; c++) begin
    if (phase_error[c] < low) low = phase_error[c];
    if (phase_error[c] > high) high = phase_error[c];
  end
  return high - low;
endfunction

task automatic settle_and_check(int settle, int measure);
  longint cleared;
  longint first;
  wait_cycles(settle);
  sink.clear_counts();
  command(ERX_CMD_CNT_CLR);
  cleared = rx_valid_count;
  first = cycle;
  wait_cycles(measure);
  check_sink_clean(longint'(measure / 2) * NSYM);
  check(phase_range(first, cycle) < 0.15, $sformatf("sampling phase moved %.3f UI while locked",
                                                     phase_range(first, cycle)));
  check_prbs_clean(cleared);
endtask

// REGISTERS
task automatic test_regs();
  bit [31:0] data;
  bit [31:0] bounds;
  bit [11:0] unmapped[13];
  int presets[24];

  // identity and build
  expect_reg(ERX_REG_ID, ERX_ID_VALUE);
  expect_reg(ERX_REG_PARAM, 32'(NSYM) | 32'(SEG) << 8 | 32'(ERX_LEAD) << 16);

  // reset values
  expect_reg(ERX_REG_CTRL, 0);
  expect_reg(ERX_REG_CMD, 0);
  expect_reg(ERX_REG_STATUS, 0, 32'h0000_001f);
  expect_reg(ERX_REG_IRQ_ENABLE, 0);
  expect_reg(ERX_REG_IRQ_STATUS, 0);
  expect_reg(ERX_REG_CFG_FFE, ERX_RST_CFG_FFE);
  expect_reg(ERX_REG_CFG_CDR, ERX_RST_CFG_CDR);
  expect_reg(ERX_REG_CFG_PIN, ERX_RST_CFG_PIN);
  expect_reg(ERX_REG_CFG_MU, ERX_RST_CFG_MU);
  expect_reg(ERX_REG_CFG_AGC, ERX_RST_CFG_AGC);
  expect_reg(ERX_REG_CFG_LOS, ERX_RST_CFG_LOS);
  expect_reg(ERX_REG_CFG_LOCK, ERX_RST_CFG_LOCK);
  expect_reg(ERX_REG_ERR_MAX, ERX_RST_ERR_MAX);
  expect_reg(ERX_REG_PV_MAX, ERX_RST_PV_MAX);
  expect_reg(ERX_REG_CFG_ACQ, ERX_RST_CFG_ACQ);
  expect_reg(ERX_REG_CFG_CENTRE, ERX_RST_CFG_CENTRE);
  expect_reg(ERX_REG_TIMEOUT0, ERX_RST_TIMEOUT0);
  expect_reg(ERX_REG_TIMEOUT1, ERX_RST_TIMEOUT1);
  expect_reg(ERX_REG_TIMEOUT2, ERX_RST_TIMEOUT2);
  expect_reg(ERX_REG_RETRY_LIMIT, ERX_RST_RETRY_LIMIT);
  expect_reg(ERX_REG_MANUAL, 0);
  expect_reg(ERX_REG_FREEZE, 0);
  expect_reg(ERX_REG_CFG_MON, ERX_RST_CFG_MON);
  expect_reg(ERX_REG_HIST_CTRL, 0);
  expect_reg(ERX_REG_HIST_LEN, 0);
  expect_reg(ERX_REG_HIST_ADDR, 0);
  expect_reg(ERX_REG_CDR_PHASE, 0);
  expect_reg(ERX_REG_CDR_INT, 0);
  expect_reg(ERX_REG_AGC_STATUS, 32'h0020_8000);
  for (bit [11:0] address = ERX_REG_CNT_FFE_SAT; address <= ERX_REG_CNT_HIST_SAT; address += 4) expect_reg(address, 0);
  for (bit [11:0] address = ERX_REG_PRBS_BITS_LO; address <= ERX_REG_PRBS_ERRS_HI; address += 4) expect_reg(address, 0);

  // banks at reset
  foreach (presets[k]) presets[k] = 0;
  presets[3] = 128;
  presets[16] = -64;
  presets[18] = 64;
  presets[20] = -96;
  presets[21] = -32;
  presets[22] = 32;
  presets[23] = 96;
  for (int k = 0; k < 24; k++) begin
    expect_reg(ERX_REG_SHADOW0 + 12'(4 * k), 32'(presets[k]));
    expect_reg(ERX_REG_ACTIVE0 + 12'(4 * k), 32'(presets[k] <<< fraction_bits(k)));
    expect_reg(ERX_REG_SNAPSHOT0 + 12'(4 * k), 0);
    if (k < 16) bounds = 32'h01ff_0200;
    else if (k == ERX_K_ALPHA) bounds = 32'h0030_0000;
    else bounds = 32'h00ff_0300;
    expect_reg(ERX_REG_BOUND0 + 12'(4 * k), bounds);
  end

  // unmapped and read-only
  unmapped = '{12'h078, 12'h07C, 12'h094, 12'h09C, 12'h0BC, 12'h0D0, 12'h0FC, 12'h160, 12'h1FC, 12'h260, 12'h360,
               12'h3E0, 12'hFFC};
  foreach (unmapped[i]) begin
    read_reg(unmapped[i], data, 1);
    write_reg(unmapped[i], 32'hffff_ffff, 1);
  end
  write_reg(ERX_REG_ID, 32'h0, 1);
  expect_reg(ERX_REG_ID, ERX_ID_VALUE);
  write_reg(ERX_REG_STATUS, 32'hffff_ffff, 1);
  write_reg(ERX_REG_ACTIVE0, 32'h1234, 1);
  expect_reg(ERX_REG_ACTIVE0, 0);
  write_reg(ERX_REG_IRQ_STATUS, 32'h1ff, 1);

  // byte strobes
  write_reg(ERX_REG_HIST_LEN, 32'h1122_3344);
  write_reg(ERX_REG_HIST_LEN, 32'haabb_ccdd, 0, 4'b0101);
  expect_reg(ERX_REG_HIST_LEN, 32'h11bb_33dd);
  write_reg(ERX_REG_HIST_LEN, 32'h5566_7788, 0, 4'b0000);
  expect_reg(ERX_REG_HIST_LEN, 32'h11bb_33dd);
  write_reg(ERX_REG_HIST_LEN, 0);

  // field widths and sign extension
  write_reg(ERX_REG_SHADOW0, 32'h0000_03ff);
  expect_reg(ERX_REG_SHADOW0, 32'hffff_ffff);
  write_reg(ERX_REG_SHADOW0 + 4 * ERX_K_THR0, 32'h0000_00ff);
  expect_reg(ERX_REG_SHADOW0 + 4 * ERX_K_THR0, 32'h0000_00ff);
  write_reg(ERX_REG_SHADOW0 + 4 * ERX_K_THR0, 32'h0000_0100);
  expect_reg(ERX_REG_SHADOW0 + 4 * ERX_K_THR0, 32'hffff_ff00);
  write_reg(ERX_REG_SHADOW0 + 4 * ERX_K_ALPHA, 32'h0000_00ff);
  expect_reg(ERX_REG_SHADOW0 + 4 * ERX_K_ALPHA, 32'h0000_003f);
  write_reg(ERX_REG_IRQ_ENABLE, 32'hffff_ffff);
  expect_reg(ERX_REG_IRQ_ENABLE, 32'h0000_01ff);
  write_reg(ERX_REG_IRQ_ENABLE, 0);

  // back to back and with gaps
  for (int gap = 0; gap < 4; gap++) begin
    apb.idle_cycles = gap;
    for (int k = 0; k < 4; k++) write_reg(ERX_REG_SHADOW0 + 12'(4 * k), 32'(k * 7 + gap));
    for (int k = 0; k < 4; k++) expect_reg(ERX_REG_SHADOW0 + 12'(4 * k), 32'(k * 7 + gap));
  end
  apb.idle_cycles = 0;

  // LOAD copies the shadow bank
  write_reg(ERX_REG_SHADOW0 + 4 * ERX_K_THR0, 32'(presets[ERX_K_THR0]));
  write_reg(ERX_REG_SHADOW0 + 4 * ERX_K_ALPHA, 32'(presets[ERX_K_ALPHA]));
  // The read response is registered in the setup phase, so a read right
  // behind the command still returns the bank from before the LOAD.
  command(ERX_CMD_LOAD);
  expect_reg(ERX_REG_ACTIVE0, 0);
  for (int k = 0; k < 4; k++) expect_reg(ERX_REG_ACTIVE0 + 12'(4 * k), 32'((k * 7 + 3) << ERX_TAP_FRAC));
  expect_reg(ERX_REG_STATUS, 32'h1 << ERX_STATUS_EPOCH, 32'h1 << ERX_STATUS_EPOCH);
  wait_cycles(200);
endtask

// END TO END, FIXED COEFFICIENTS
task automatic test_e2e();
  setup_fixed(0);
  settle_and_check(1200, 1000);
endtask

// VALID GAPS
task automatic test_gaps();
  setup_fixed(0);
  wait_cycles(1000);
  valid_gaps = 1;
  gap_probability = 0.01;
  gap_longest = 3;
  settle_and_check(100, 1500);
  gap_probability = 0.05;
  gap_longest = 8;
  settle_and_check(100, 1000);
  valid_gaps = 0;
  settle_and_check(100, 300);
endtask

// RESETS IN MID-TRAFFIC
task automatic access_after_reset(bit [11:0] address, bit [31:0] expected);
  erx_tb_apb_request request;
  request = apb.post(0, address);
  apb.wait_done(request);
  check(!request.slverr, $sformatf("first access after reset to %h failed", address));
  check(request.rdata == expected, $sformatf("first access after reset read %h, expected %h", request.rdata, expected));
endtask

task automatic test_reset();
  bit [31:0] data;
  int code_before;
  erx_tb_apb_request first;
  erx_tb_apb_request second;
  setup_fixed(0);
  settle_and_check(1000, 400);

  // rst_n alone, with an access posted 0, 1 or 2 cycles after the release.
  // The earliest one has its setup phase inside the synchronized reset.
  for (int round = 0; round < 3; round++) begin
    wait_cycles(random.below(50));
    reset_request = 1;
    wait_cycles(1 + random.below(4));
    reset_request = 0;
    recenter_phase();
    wait_cycles(2 - round);
    access_after_reset(round == 1 ? ERX_REG_CFG_FFE : ERX_REG_ID, round == 1 ? ERX_RST_CFG_FFE : ERX_ID_VALUE);
    expect_reg(ERX_REG_CTRL, 0);
    expect_reg(ERX_REG_CFG_FFE, ERX_RST_CFG_FFE);
    check(pi_code == 0, $sformatf("phase code %0d after rst_n", pi_code));

    // no SNR measurement runs until SNR_EN is set again
    expect_reg(ERX_REG_IRQ_RAW, 0, 32'h1 << ERX_IRQ_SNR_DONE);
    expect_reg(ERX_REG_SNR, 0);
    setup_fixed(0);
    settle_and_check(1000, 300);
  end

  // soft reset alone
  for (int round = 0; round < 3; round++) begin
    wait_cycles(random.below(50));
    // the loop runs on for two edges before the soft reset reaches it
    write_reg(ERX_REG_CTRL, 32'h1 << ERX_CTRL_MANUAL | 32'h1 << ERX_CTRL_SOFT_RESET);
    repeat (3) @(negedge clk);
    code_before = pi_code;
    read_reg(ERX_REG_STATUS, data, 1);
    read_reg(ERX_REG_CDR_PHASE, data, 1);
    read_reg(ERX_REG_ACTIVE0 + 12, data, 1);
    write_reg(ERX_REG_CMD, 32'h1 << ERX_CMD_LOAD, 1);
    expect_reg(ERX_REG_CFG_FFE, 32'(fixed_main_cursor) | 32'(fixed_unit) << 8);
    expect_reg(ERX_REG_SHADOW0 + 12, 32'(fixed_coef[3]));
    wait_cycles(20 + random.below(30));
    check(pi_code == code_before, $sformatf("phase code moved from %0d to %0d in the soft reset", code_before, pi_code));
    check(rx_valid == 0, "bit bus valid during the soft reset");

    // Release at edge f, then a datapath read set up in cycle f + round. The
    // soft reset acts through edge f + 2, so the reads set up before cycle
    // f + 2 are refused, and the one set up in it is the first access after
    // the reset and answers with the values of that cycle.
    apb.idle_cycles = 0;
    write_reg(ERX_REG_CTRL, 32'h1 << ERX_CTRL_MANUAL);
    repeat (round) @(posedge clk);
    first = apb.post(0, ERX_REG_STATUS);
    second = apb.post(0, ERX_REG_ACTIVE0 + 12);
    apb.wait_done(second);
    check(first.slverr == (round < 2), $sformatf("read set up %0d cycles after the soft reset cleared: PSLVERR %0d",
                                                 round, first.slverr));
    if (!first.slverr) check(first.rdata[2:0] == 0, $sformatf("sequencer state %0d after the soft reset",
                                                               first.rdata[2:0]));
    check(!second.slverr && second.rdata == 32'(ERX_PRESET_MAIN_VAL << ERX_TAP_FRAC),
          $sformatf("main tap read %h (PSLVERR %0d) after the soft reset", second.rdata, second.slverr));
    command(ERX_CMD_LOAD);
    settle_and_check(1000, 300);
  end
endtask

// LOAD AND CAPTURE UNDER TRAFFIC
task automatic capture_and_check(bit with_load, int values[24]);
  bit [24*16-1:0] bank_before;
  bit [24*16-1:0] bank_after;
  bit epoch;
  bit [31:0] data;
  bit [31:0] command_word;
  command_word = 32'h1 << ERX_CMD_CAPTURE;
  if (with_load) command_word |= 32'h1 << ERX_CMD_LOAD;
  epoch = dut.trc_bank_epoch;
  write_reg(ERX_REG_CMD, command_word);

  // the write completed at the edge just passed, so this is its cycle
  @(negedge clk);
  bank_before = dut.trc_bank;
  @(negedge clk);
  bank_after = dut.trc_bank;
  if (with_load) begin
    check(dut.trc_bank_epoch != epoch, "epoch did not toggle on LOAD");
    for (int k = 0; k < 24; k++)
      check(bank_after[16*k+:16] == loaded_field(k, values[k]), $sformatf("LOAD: accumulator %0d is %h, expected %h", k,
                                                                      bank_after[16*k+:16], loaded_field(k, values[k])));
    for (int i = 0; i < ERX_DISCARD; i++) begin
      @(negedge clk);
      check(dut.trc_bank == bank_after, $sformatf("bank updated %0d edges after a LOAD", i + 2));
    end
  end
  for (int k = 0; k < 24; k++) begin
    read_reg(ERX_REG_SNAPSHOT0 + 12'(4 * k), data);
    check(data[15:0] == bank_before[16*k+:16], $sformatf("CAPTURE: snapshot %0d is %h, bank held %h", k, data[15:0],
                                                    bank_before[16*k+:16]));
  end
endtask

task automatic test_loadcap();
  int values[24];
  setup_fixed(0);
  wait_cycles(1000);

  // adapt every group so the bank changes under the commands
  quiet_begin();
  write_reg(ERX_REG_MANUAL, 32'h1 << ERX_MAN_CDR_RUN | 32'h1 << ERX_MAN_MLSE_DEC | 32'h1 << ERX_MAN_TAP_EN |
            32'h1 << ERX_MAN_ALPHA_EN | 32'h1 << ERX_MAN_LEVEL_EN | 32'h1 << ERX_MAN_THR_EN);
  quiet_end();
  wait_cycles(300);
  for (int round = 0; round < 4; round++) begin
    capture_and_check(0, fixed_coef);
    wait_cycles(random.below(40));
  end

  // LOAD of a changed bank, alone and together with CAPTURE
  for (int round = 0; round < 4; round++) begin
    values = fixed_coef;
    for (int k = 0; k < 16; k++) values[k] += random.below(9) - 4;
    values[ERX_K_ALPHA] = (round % 2 == 0) ? 38 : 0;
    write_shadow(values);
    write_reg(ERX_REG_CTRL, 32'h1 << ERX_CTRL_MANUAL);
    capture_and_check(1, values);
    wait_cycles(100 + random.below(100));
  end
  write_shadow(fixed_coef);
  write_reg(ERX_REG_CTRL, 32'h1 << ERX_CTRL_MANUAL);
  command(ERX_CMD_LOAD);
  wait_cycles(500);
endtask

// LATENCY
// Two runs from the same reset differ in one ADC sample of block b. The base
// word is constant, so the preset taps put each sample in its own y symbol
// and only that symbol can change. On the code path only the ADC words that
// slicer block b reads are valid, so the phase sits at zero until block b
// moves it.
localparam int LATENCY_AHEAD = 5;

task automatic latency_run(bit code_path, bit poke, int slice, output bit [6:0] code_trace[64],
                           output bit [2*NSYM:0] bit_trace[64]);
  longint start;
  longint block;
  reset_lane(4);
  start = cycle;
  if (code_path) write_reg(ERX_REG_CFG_CDR, ERX_RST_CFG_CDR & 32'hff00_fff0);
  write_reg(ERX_REG_CTRL, 32'h1 << ERX_CTRL_MANUAL);
  write_reg(ERX_REG_MANUAL, code_path ? 32'h1 << ERX_MAN_CDR_RUN : 32'h1 << ERX_MAN_MLSE_DEC);
  block = start + 200;
  poke_block = block;
  poke_slice = slice;
  poke_value = -64;
  poke_enable = poke;
  window_enable = code_path;
  window_first = block - WLO - HFFE;
  window_last = block + 1;
  while (cycle < block - LATENCY_AHEAD) @(negedge clk);
  for (int i = 0; i < 64; i++) begin
    code_trace[i] = pi_code;
    bit_trace[i] = {rx_valid, rx_valid ? rx_data : '0};
    @(negedge clk);
  end
  poke_enable = 0;
  window_enable = 0;
endtask

function automatic int first_difference(bit [2*NSYM:0] base[64], bit [2*NSYM:0] poked[64]);
  for (int i = 0; i < 64; i++) if (base[i] != poked[i]) return i - LATENCY_AHEAD + 1;
  return -1;
endfunction

task automatic test_latency();
  bit [6:0] base_code[64];
  bit [6:0] poke_code[64];
  bit [2*NSYM:0] base_bits[64];
  bit [2*NSYM:0] poke_bits[64];
  bit [2*NSYM:0] base_wide[64];
  bit [2*NSYM:0] poke_wide[64];
  int slices[4];
  int worst;
  int latency;
  open_loop = 1;
  constant_enable = 1;
  constant_value = 40;
  check_valid_rule = 0;

  // phase code
  latency_run(1, 0, NSYM - 1, base_code, base_bits);
  latency_run(1, 1, NSYM - 1, poke_code, poke_bits);
  foreach (base_code[i]) begin
    base_wide[i] = (2 * NSYM + 1)'(base_code[i]);
    poke_wide[i] = (2 * NSYM + 1)'(poke_code[i]);
  end
  latency = first_difference(base_wide, poke_wide);
  $display("latency ADC to phase code: %0d", latency);
  trace.meta("latency_code", $sformatf("%0d", latency));
  check(latency == LAT_CODE + 1, $sformatf("ADC to phase code latency %0d, specified %0d", latency, LAT_CODE + 1));
  check(latency > 0 && latency <= 12, $sformatf("ADC to phase code latency %0d, limit 12", latency));

  // bit bus, slices on both sides of the main cursor
  slices = '{0, fixed_main_cursor - 1, fixed_main_cursor, NSYM - 1};
  worst = 0;
  foreach (slices[s]) begin
    latency_run(0, 0, slices[s], base_code, base_bits);
    latency_run(0, 1, slices[s], poke_code, poke_bits);
    latency = first_difference(base_bits, poke_bits);
    $display("latency ADC to bits, slice %0d: %0d", slices[s], latency);
    check(latency > 0, $sformatf("a change in slice %0d never reached the bit bus", slices[s]));
    if (latency > worst) worst = latency;
  end
  trace.meta("latency_bits", $sformatf("%0d", worst));
  check(worst == LAT_OUT + 1, $sformatf("ADC to bits latency %0d, specified %0d", worst, LAT_OUT + 1));
  check(worst <= 40, $sformatf("ADC to bits latency %0d, limit 40", worst));
endtask

// AUTOMATIC ACQUISITION
task automatic acquire(int limit, output longint enabled, output longint locked);
  int lock_limit;
  if ($value$plusargs("lock_limit=%d", lock_limit)) limit = lock_limit;
  setup_auto();
  enabled = cycle;
  wait_lock(limit, locked);
  check(locked >= 0, $sformatf("no lock within %0d cycles, sequencer in state %0d", limit, dut.trc_seq_state));
  if (locked >= 0) $display("locked after %0d cycles", locked - enabled);
endtask

task automatic test_acq();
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
  acquire(30000, enabled, locked);
  if (locked < 0) return;
  settle_and_check(200, 2000);
  read_reg(ERX_REG_STATUS, status);
  check(status[2:0] == ERX_ST_TRACK && status[ERX_STATUS_LOCK], $sformatf("STATUS %h in lock", status));
  check(status[23:16] == 0, $sformatf("%0d retries during acquisition", status[23:16]));
  check(entry >= 0, "CDR_COARSE never entered");
  cdr_locked = lock_cycle(entry, 0.2, 2000);
  $display("CDR_COARSE entry after %0d cycles, CDR lock after %0d cycles from CDR_COARSE entry, %0d from enable",
           entry - enabled, cdr_locked < 0 ? -1 : cdr_locked - entry, cdr_locked < 0 ? -1 : cdr_locked - enabled);
  trace.meta("cdr_lock_cycles", $sformatf("%0d", cdr_locked < 0 ? -1 : cdr_locked - entry));
  trace.meta("cdr_lock_from_enable", $sformatf("%0d", cdr_locked < 0 ? -1 : cdr_locked - enabled));
  if (cdr_locked < 0) error("no CDR lock after CDR_COARSE entry");
  else check(cdr_locked - entry <= 8000, $sformatf("CDR lock took %0d cycles from CDR_COARSE entry, target 8000",
                                                   cdr_locked - entry));
endtask

// LONG RUNS OF ONE LEVEL
// Over the body of a run, from RUN_EDGE cycles after its start to its end,
// the taps, alpha, the levels, the AGC integrator and the CDR integral must
// not move, the thresholds must sit at the midpoints of their levels, and
// the phase must advance by exactly I >>> 8 a cycle.
localparam int RUN_CYCLES = 1200;
localparam int RUN_EDGE = 60;

task automatic run_of_level(int level, bit locked);
  bit [24*16-1:0] bank_first;
  bit [24*16-1:0] bank_last;
  bit [15:0] agc_first;
  bit [21:0] integral_first;
  bit [16:0] phase_first;
  int vga_before;
  int step;
  int resumed;
  real drift;
  longint first;
  longint body;

  vga_before = vga_code;
  channel.set_source(SOURCE_LEVEL, level);
  first = cycle;
  for (int i = 0; i < RUN_CYCLES; i++) begin
    @(negedge clk);
    if (i == RUN_EDGE) begin
      body = cycle;
      bank_first = dut.trc_bank;
      agc_first = dut.trc_agc;
      integral_first = dut.trc_cdr_int;
      phase_first = dut.trc_cdr_phase;
    end
    if (locked && rx_lock !== 1'b1) begin
      error($sformatf("lock dropped in a run of level %0d", level));
      break;
    end
  end
  bank_last = dut.trc_bank;

  // coefficients
  for (int k = 0; k < 24; k++) begin
    bit signed [15:0] value;
    bit signed [15:0] low;
    bit signed [15:0] high;
    value = bank_last[16*k+:16];
    if (k >= ERX_K_THR0 && k < ERX_K_ALPHA) begin
      low = bank_last[16*(k+4)+:16];
      high = bank_last[16*(k+5)+:16];
      check((value >>> ERX_LVL_FRAC) == (((low >>> ERX_LVL_FRAC) + (high >>> ERX_LVL_FRAC)) >>> 1),
            $sformatf("threshold %0d at %0d off its levels' midpoint after a run of level %0d", k - ERX_K_THR0,
                      value >>> ERX_LVL_FRAC, level));
    end else begin
      check(value == bank_first[16*k+:16], $sformatf("coefficient %0d moved from %h to %h in a run of level %0d", k,
                                                      bank_first[16*k+:16], value, level));
    end
  end

  // gain and phase
  // Frames that still hold data before the run may move the integrator across a code boundary.
  check(int'(vga_code) - vga_before <= 1 && vga_before - int'(vga_code) <= 1,
        $sformatf("VGA code walked from %0d to %0d in a run of level %0d", vga_before, vga_code, level));
  check(dut.trc_agc == agc_first, $sformatf("AGC integrator moved from %h to %h in a run of level %0d", agc_first,
                                            dut.trc_agc, level));
  check(dut.trc_cdr_int == integral_first, $sformatf("CDR integral moved from %h to %h in a run of level %0d",
                                                     integral_first, dut.trc_cdr_int, level));
  step = int'($signed(integral_first)) >>> 8;
  check(dut.trc_cdr_phase == 17'(longint'(phase_first) + (cycle - body) * step),
        $sformatf("phase %h after %0d cycles from %h, not at the learned %0d a cycle in a run of level %0d",
                  dut.trc_cdr_phase, cycle - body, phase_first, step, level));
  drift = phase_range(first, cycle);
  check(drift < 0.25, $sformatf("sampling phase drifted %.3f UI in a run of level %0d", drift, level));

  // data again
  channel.set_source(SOURCE_PRBS);
  resumed = -1;
  for (int i = 0; i < 200 && resumed < 0; i++) begin
    @(negedge clk);
    for (int k = 0; k < 24; k++)
      if (k < ERX_K_THR0 || k >= ERX_K_ALPHA)
        if (dut.trc_bank[16*k+:16] != bank_last[16*k+:16]) resumed = i;
  end
  check(resumed >= 0, $sformatf("no adaptation within 200 cycles after a run of level %0d", level));
  wait_cycles(200);
  sink.clear_counts();
  wait_cycles(300);
  check_sink_clean(200 * NSYM);
  if (locked) check(rx_lock === 1'b1, $sformatf("no lock after a run of level %0d", level));
endtask

task automatic test_runs();
  longint enabled;
  longint locked;
  acquire(30000, enabled, locked);
  if (locked < 0) return;
  wait_cycles(500);
  for (int level = 0; level < 4; level++) run_of_level(level, 1);
endtask

// The same runs on a lane adapting in manual mode, from the fixed coefficients.
task automatic setup_manual_adapt();
  setup_fixed(1);
  // The integral learns the offset at the acquisition gains first.
  wait_cycles(3000);
  write_reg(ERX_REG_CFG_AGC, (ERX_RST_CFG_AGC & 32'hffff_0000) | 32'(fixed_agc_target) << 8 | 32'(fixed_agc_mag));
  write_reg(ERX_REG_MANUAL, 32'h1 << ERX_MAN_CDR_RUN | 32'h1 << ERX_MAN_CDR_INTEGRATE | 32'h1 << ERX_MAN_GAIN_TRACK |
            32'h1 << ERX_MAN_AGC_RUN | 32'h1 << ERX_MAN_AGC_LEVEL_HOLD | 32'h1 << ERX_MAN_TAP_EN |
            32'h1 << ERX_MAN_ALPHA_EN | 32'h1 << ERX_MAN_LEVEL_EN | 32'h1 << ERX_MAN_THR_EN |
            32'h1 << ERX_MAN_MLSE_DEC);
endtask

task automatic test_runs_manual();
  setup_manual_adapt();
  wait_cycles(1500);
  sink.clear_counts();
  wait_cycles(300);
  check_sink_clean(200 * NSYM);
  for (int level = 0; level < 4; level++) run_of_level(level, 0);
endtask

// TWO LOADS WITHIN THE DISCARD WINDOW
// Every LOAD restarts the discard window, so after the second of two close
// LOADs the bank holds what that LOAD wrote for ERX_DISCARD edges.
int load_toggles[$];
int load_late_writes;
bit load_watch_stop;

task automatic watch_loads();
  bit [24*16-1:0] bank_before;
  bit epoch_before;
  int since;
  since = 1000;
  bank_before = dut.trc_bank;
  epoch_before = dut.trc_bank_epoch;
  while (!load_watch_stop) begin
    @(negedge clk);
    if (dut.trc_bank_epoch != epoch_before) begin
      load_toggles.push_back(int'(cycle));
      since = 0;
    end else begin
      since++;
      if (dut.trc_bank != bank_before) begin
        if (since <= ERX_DISCARD) begin
          load_late_writes++;
          error($sformatf("bank written %0d cycles after a LOAD, inside the discard window", since));
        end
      end
    end
    bank_before = dut.trc_bank;
    epoch_before = dut.trc_bank_epoch;
  end
endtask

task automatic write_pair(int values[24]);
  write_reg(ERX_REG_SHADOW0 + 12'(4 * (fixed_main_cursor + 1)), 32'(values[fixed_main_cursor + 1]));
  write_reg(ERX_REG_SHADOW0 + 4 * ERX_K_ALPHA, 32'(values[ERX_K_ALPHA]));
endtask

task automatic test_load2();
  int other[24];
  int gaps[3];
  setup_manual_adapt();
  wait_cycles(1000);
  load_toggles.delete();
  load_late_writes = 0;
  load_watch_stop = 0;
  fork
    watch_loads();
  join_none

  // Pairs of LOADs about 5, 13 and 20 cycles apart, alternating between two banks.
  other = fixed_coef;
  other[fixed_main_cursor + 1] += 3;
  other[ERX_K_ALPHA] += 2;
  gaps = '{0, 8, 15};
  foreach (gaps[g]) begin
    wait_cycles(300);
    if (g % 2) write_pair(fixed_coef);
    else write_pair(other);
    command(ERX_CMD_LOAD);
    wait_cycles(gaps[g]);
    command(ERX_CMD_LOAD);
  end
  wait_cycles(300);
  write_pair(fixed_coef);
  command(ERX_CMD_LOAD);
  wait_cycles(250);
  load_watch_stop = 1;
  @(negedge clk);

  check(load_toggles.size() == 7, $sformatf("%0d LOADs seen, 7 requested", load_toggles.size()));
  for (int i = 0; i + 1 < load_toggles.size() && i < 6; i += 2)
    check(load_toggles[i+1] - load_toggles[i] <= ERX_DISCARD,
          $sformatf("LOADs %0d cycles apart, not within the discard window", load_toggles[i+1] - load_toggles[i]));
  check(load_late_writes == 0, $sformatf("%0d bank writes inside a discard window", load_late_writes));
  sink.clear_counts();
  wait_cycles(300);
  check_sink_clean(200 * NSYM);
endtask

// LOSS OF SIGNAL
// The loss starts in state +los_state (TRACK by default), 100 cycles after
// its entry.
task automatic test_los();
  longint enabled;
  longint locked;
  longint lost;
  longint reached;
  bit epoch;
  bit [31:0] status;
  int from_state;
  int delay;
  if (!$value$plusargs("los_state=%d", from_state)) from_state = ERX_ST_TRACK;
  if (!$value$plusargs("los_wait=%d", delay)) delay = 100;
  if (from_state == ERX_ST_TRACK) begin
    acquire(30000, enabled, locked);
    if (locked < 0) return;
    wait_cycles(300);
  end else begin
    setup_auto();
    wait_state(from_state, 30000, reached);
    check(reached >= 0, $sformatf("state %0d not reached", from_state));
    if (reached < 0) return;
    wait_cycles(delay);
    check(dut.trc_seq_state == 3'(from_state), $sformatf("left state %0d before the loss", from_state));
  end

  // short loss, back before the LOS_HOLD timeout
  signal_scale = 0.0;
  wait_state(ERX_ST_LOS_HOLD, 200, lost);
  check(lost >= 0, "no LOS_HOLD after the signal was lost");
  check(rx_lock === 1'b0, "lock still asserted in LOS_HOLD");
  wait_cycles(200);
  epoch = dut.trc_bank_epoch;
  signal_scale = 1.0;
  wait_state(ERX_ST_AGC, 300, reached);
  check(reached >= 0, "no return to AGC when the signal came back");

  // the automatic LOAD is requested in the cycle after the transition
  for (int i = 0; i < 4 && dut.trc_bank_epoch == epoch; i++) @(negedge clk);
  check(dut.trc_bank_epoch != epoch, "no LOAD on the way back from LOS_HOLD");
  wait_lock(30000, locked);
  check(locked >= 0, "no lock after a short loss of signal");
  settle_and_check(200, 500);

  // long loss, past the LOS_HOLD timeout, from the same state after a restart
  if (from_state != ERX_ST_TRACK) begin
    command(ERX_CMD_RESTART);
    wait_state(from_state, 30000, reached);
    check(reached >= 0, $sformatf("state %0d not reached after the restart", from_state));
    if (reached < 0) return;
    wait_cycles(delay);
    check(dut.trc_seq_state == 3'(from_state), $sformatf("left state %0d before the loss", from_state));
  end
  read_reg(ERX_REG_STATUS, status);
  signal_scale = 0.0;
  wait_state(ERX_ST_LOS_HOLD, 200, lost);
  wait_state(ERX_ST_SIGNAL, 2000, reached);
  check(reached >= 0, "no restart after the LOS_HOLD timeout");
  wait_cycles(300);
  signal_scale = 1.0;
  wait_lock(30000, locked);
  check(locked >= 0, "no lock after a long loss of signal");
  expect_reg(ERX_REG_STATUS, status + (32'h1 << 16), 32'h00ff_0000);
  settle_and_check(200, 500);
endtask

// TRACK OUTLASTS EVERY TIMEOUT
task automatic test_track();
  longint enabled;
  longint locked;
  bit [31:0] status;
  acquire(30000, enabled, locked);
  if (locked < 0) return;
  read_reg(ERX_REG_STATUS, status);
  write_reg(ERX_REG_TIMEOUT0, 32'h0001_0001);
  write_reg(ERX_REG_TIMEOUT1, 32'h0001_0001);
  write_reg(ERX_REG_TIMEOUT2, 32'h0001_0001);
  for (int i = 0; i < 3000; i++) begin
    @(negedge clk);
    if (dut.trc_seq_state != ERX_ST_TRACK) begin
      error($sformatf("left TRACK for state %0d", dut.trc_seq_state));
      break;
    end
  end
  expect_reg(ERX_REG_STATUS, status, 32'h00ff_0017);
endtask

// AGC FROM A GAIN FAR OFF
// The channel is scaled so that the nominal amplitude needs VGA code
// final_code, and the integrator starts at start_code, 38 codes (9.5 dB) away.
task automatic agc_start(int start_code, int final_code);
  longint reached;
  bit [31:0] status;
  signal_scale = 10.0 ** (real'(32 - final_code) * 0.25 / 20.0);
  write_reg(ERX_REG_CFG_AGC, ERX_RST_CFG_AGC & 32'hc0ff_ffff | 32'(start_code) << 24);
  write_reg(ERX_REG_CTRL, 32'h1 << ERX_CTRL_SOFT_RESET);
  wait_cycles(5);
  write_reg(ERX_REG_CTRL, 32'h0);
  check(int'(vga_code) == start_code, $sformatf("VGA code %0d after the soft reset, AGC_INIT %0d", vga_code,
                                                start_code));
  setup_auto();
  wait_state(ERX_ST_CDR_COARSE, 40000 * 16 / NSYM, reached);
  check(reached >= 0, $sformatf("no CDR_COARSE, sequencer in state %0d, VGA code %0d", dut.trc_seq_state,
                                vga_code));
  if (reached < 0) return;
  $display("CDR_COARSE after %0d cycles, VGA code %0d", reached, vga_code);
  // The exit rule lets the mean count sit up to AGC_TOL / 4 from the target,
  // and the count also depends on the sampling phase, so the code is held to
  // a band of 4 codes (1 dB) either side.
  check(int'(vga_code) >= final_code - 4 && int'(vga_code) <= final_code + 4,
        $sformatf("VGA code %0d in CDR_COARSE, nominal amplitude at %0d", vga_code, final_code));
  read_reg(ERX_REG_STATUS, status);
  check(status[23:16] == 0, $sformatf("%0d retries before CDR_COARSE", status[23:16]));
  for (int i = 0; i < 400 * 128 / NSYM; i++) begin
    @(negedge clk);
    if (int'(vga_code) < final_code - 4 || int'(vga_code) > final_code + 4) begin
      error($sformatf("VGA code left the band at %0d after CDR_COARSE, nominal amplitude at %0d", vga_code,
                      final_code));
      break;
    end
  end
endtask

// VALID GAP IN TRACK
// A 20-cycle gap at the test's offset must neither slip the phase nor lose
// the bit alignment. Loss of signal is set beyond the gap, because 16 invalid
// words would otherwise end TRACK.
task automatic test_gap_track();
  longint enabled;
  longint locked;
  longint gap_start;
  bit [31:0] status;
  acquire(30000, enabled, locked);
  if (locked < 0) return;
  write_reg(ERX_REG_CFG_LOS, (ERX_RST_CFG_LOS & 32'hff00_00ff) | 32'(scaled(16, 2)) << 8 | 32'd64 << 16);
  wait_cycles(500);
  read_reg(ERX_REG_STATUS, status);
  gap_start = cycle;
  quiet = 1;
  wait_cycles(20);
  quiet = 0;
  wait_cycles(300);
  check(dut.trc_seq_state == ERX_ST_TRACK, $sformatf("left TRACK for state %0d after the gap", dut.trc_seq_state));
  check(sink.aligned, "PCS sink lost alignment over the gap");
  check(phase_range(gap_start - 200, cycle) < 0.25, $sformatf("sampling phase moved %.3f UI across the gap",
                                                              phase_range(gap_start - 200, cycle)));
  settle_and_check(0, 1000);
  expect_reg(ERX_REG_STATUS, status, 32'h00ff_0017);
endtask

// HISTOGRAM
task automatic expect_histogram_zero();
  for (int bin = 0; bin < 512; bin += 37) begin
    write_reg(ERX_REG_HIST_ADDR, 32'(bin));
    expect_reg(ERX_REG_HIST_DATA, 0);
  end
endtask

task automatic test_hist();
  bit [31:0] data;
  longint total;

  // read in the first cycles after rst_n waits for the sweep
  expect_histogram_zero();
  setup_fixed(0);
  wait_cycles(800);

  write_reg(ERX_REG_HIST_LEN, 1000);
  write_reg(ERX_REG_HIST_CTRL, 1);
  read_reg(ERX_REG_HIST_DATA, data, 1);
  wait_cycles(1100);
  expect_reg(ERX_REG_HIST_CTRL, 0);
  expect_reg(ERX_REG_IRQ_RAW, 32'h1 << ERX_IRQ_HIST_DONE, 32'h1 << ERX_IRQ_HIST_DONE);
  total = 0;
  for (int bin = 0; bin < 512; bin++) begin
    write_reg(ERX_REG_HIST_ADDR, 32'(bin));
    read_reg(ERX_REG_HIST_DATA, data);
    total += data[15:0];
  end
  check(total == 1000, $sformatf("histogram holds %0d samples, expected 1000", total));
  write_reg(ERX_REG_IRQ_RAW, 32'h1 << ERX_IRQ_HIST_DONE);
  expect_reg(ERX_REG_IRQ_RAW, 0, 32'h1 << ERX_IRQ_HIST_DONE);

  // clear, then soft reset, each followed by an immediate read
  command(ERX_CMD_HIST_CLEAR);
  expect_histogram_zero();
  write_reg(ERX_REG_HIST_CTRL, 1);
  wait_cycles(300);
  write_reg(ERX_REG_HIST_CTRL, 0);
  write_reg(ERX_REG_CTRL, 32'h1 << ERX_CTRL_MANUAL | 32'h1 << ERX_CTRL_SOFT_RESET);
  wait_cycles(5);
  write_reg(ERX_REG_CTRL, 32'h1 << ERX_CTRL_MANUAL);
  expect_histogram_zero();
endtask

// TARGETS
// Acquisition runs with the pin at the fixed set's peak value. With +pin=optimum
// the test then moves PIN_TARGET to the float model's best phase, as firmware
// would, one step per PIN_STEP_CYCLES so that the integral never winds up on a
// large pin error. The measurement itself is made offline from the trace.
localparam int PIN_STEP_CYCLES = 128;

task automatic ramp_pin(int target);
  bit [31:0] pin_config;
  int value;
  read_reg(ERX_REG_CFG_PIN, pin_config);
  value = int'($signed(pin_config[9:0]));
  while (value != target) begin
    value += (target > value) ? 1 : -1;
    write_reg(ERX_REG_CFG_PIN, pin_config & 32'hffff_fc00 | 32'(value) & 32'h3ff);
    wait_cycles(PIN_STEP_CYCLES);
  end
endtask

task automatic test_target(int total_cycles, int after_lock);
  longint enabled;
  longint locked;
  longint settled;
  string pin_choice;
  bit [31:0] data;
  int freeze_after;
  bit [31:0] freeze_mask;
  acquire(30000, enabled, locked);
  if (locked < 0) return;
  settled = locked;
  if ($value$plusargs("pin=%s", pin_choice) && pin_choice == "optimum") begin
    ramp_pin(fixed_pin_target);
    settled = cycle;
  end

  // coefficients frozen a set time after lock, as software would
  if ($value$plusargs("freeze_after=%d", freeze_after)) begin
    if (!$value$plusargs("freeze=%h", freeze_mask)) freeze_mask = 0;
    while (cycle < settled + freeze_after) @(negedge clk);
    write_reg(ERX_REG_FREEZE, freeze_mask);
  end
  while (cycle < enabled + total_cycles || cycle < settled + after_lock) @(negedge clk);
  read_reg(ERX_REG_SNR, data);
  $display("SNR register %0d/16 dB", $signed(data[11:0]));
  trace.meta("snr_register", $sformatf("%0d", $signed(data[11:0])));
  read_reg(ERX_REG_MSE, data);
  trace.meta("mse_register", $sformatf("%0d", data));
  trace.meta("enabled_cycle", $sformatf("%0d", enabled));
  trace.meta("locked_cycle", $sformatf("%0d", locked));
  trace.meta("settled_cycle", $sformatf("%0d", settled));
  trace.meta("main_cursor", $sformatf("%0d", fixed_main_cursor));
  trace.meta("target_u", $sformatf("%0d", fixed_unit));
  trace.meta("sink_delay", $sformatf("%0d", sink.delay));
  check(sink.aligned, "PCS sink not aligned at the end");
endtask

// ALPHA AT THE TOP OF ITS RANGE
// The 20 dB set with alpha raised to 48 and long outer-level runs, so the
// metrics of the outer paths nearly tie. The model comparison is the check.
task automatic test_alpha_top();
  fixed_coef[ERX_K_ALPHA] = ERX_ALPHA_MAX;
  setup_fixed(0);
  wait_cycles(600);
  for (int round = 0; round < 4; round++) begin
    channel.set_source(SOURCE_LEVEL, (round % 2 == 0) ? 3 : 0);
    wait_cycles(100 + random.below(100));
    channel.set_source(SOURCE_PRBS);
    wait_cycles(100 + random.below(100));
  end
  for (int level = 0; level < 4; level++) begin
    channel.set_source(SOURCE_LEVEL, level);
    wait_cycles(20 + random.below(20));
  end
  channel.set_source(SOURCE_RANDOM);
  wait_cycles(300);
endtask

// RESTART DURING A SHADOW EDIT, CAPTURE BEFORE A RESTART
task automatic test_restart_edit();
  longint reached;
  bit epoch;
  bit [31:0] snapshot[24];
  bit [31:0] data;
  int main_tap;
  bit [31:0] ctrl;
  setup_auto();
  ctrl = 32'h1 << ERX_CTRL_ENABLE | 32'h1 << ERX_CTRL_PIN_EN;
  wait_state(ERX_ST_FFE_SLICER, 20000, reached);
  check(reached >= 0, "no FFE_SLICER state to restart from");
  main_tap = int'(128.0 * real'(fixed_unit) / fixed_gain + 0.5);

  // the edit is left half done when the restart comes
  write_reg(ERX_REG_CTRL, ctrl | 32'h1 << ERX_CTRL_SHADOW_EDIT);
  write_reg(ERX_REG_SHADOW0 + 12'(4 * fixed_main_cursor), 32'(main_tap + 40));
  write_reg(ERX_REG_SHADOW0 + 4 * ERX_K_LVL0, 32'(-2 * fixed_unit));
  epoch = dut.trc_bank_epoch;
  command(ERX_CMD_RESTART);
  for (int i = 0; i < 8 && dut.trc_bank_epoch == epoch; i++) @(negedge clk);
  check(dut.trc_bank_epoch != epoch, "no automatic LOAD after RESTART");
  check(bank_field(fixed_main_cursor) == loaded_field(fixed_main_cursor, main_tap),
        $sformatf("restart during an edit loaded main tap %h, expected the committed %h", bank_field(fixed_main_cursor),
                  loaded_field(fixed_main_cursor, main_tap)));
  check(bank_field(ERX_K_LVL0) == loaded_field(ERX_K_LVL0, -3 * fixed_unit),
        $sformatf("restart during an edit loaded L0 %h", bank_field(ERX_K_LVL0)));

  // commit the edit back to the first presets
  write_reg(ERX_REG_SHADOW0 + 12'(4 * fixed_main_cursor), 32'(main_tap));
  write_reg(ERX_REG_SHADOW0 + 4 * ERX_K_LVL0, 32'(-3 * fixed_unit));
  write_reg(ERX_REG_CTRL, ctrl);

  // a snapshot survives a restart and leaves the presets alone
  wait_state(ERX_ST_FFE_SLICER, 20000, reached);
  wait_cycles(200);
  command(ERX_CMD_CAPTURE);
  wait_cycles(1);
  for (int k = 0; k < 24; k++) read_reg(ERX_REG_SNAPSHOT0 + 12'(4 * k), snapshot[k]);
  command(ERX_CMD_RESTART);
  wait_cycles(50);
  for (int k = 0; k < 24; k++) expect_reg(ERX_REG_SNAPSHOT0 + 12'(4 * k), snapshot[k]);
  expect_reg(ERX_REG_SHADOW0 + 12'(4 * fixed_main_cursor), 32'(main_tap));
  read_reg(ERX_REG_STATUS, data);
  check(data[23:16] >= 2, $sformatf("retry count %0d after two restarts", data[23:16]));
endtask

`include "erx_lane_tests_review.svh"
`include "erx_lane_tests_mon.svh"
`include "erx_lane_tests_reset.svh"
`include "erx_lane_tests_track.svh"
`include "erx_lane_tests_agc.svh"
`include "erx_lane_tests_acq.svh"
`include "erx_lane_tests_centre.svh"
`include "erx_lane_tests_verify.svh"
`include "erx_lane_tests_read.svh"
`include "erx_lane_tests_seq.svh"

// DISPATCH
task automatic run_test(string name);
  bit found;
  case (name)
    "regs": test_regs();
    "e2e": test_e2e();
    "gaps": test_gaps();
    "reset": test_reset();
    "loadcap": test_loadcap();
    "latency": test_latency();
    "acq": test_acq();
    "runs": test_runs();
    "runs_manual": test_runs_manual();
    "load2": test_load2();
    "los": test_los();
    "track": test_track();
    "agc_low": agc_start(16, 54);
    "agc_high": agc_start(48, 10);
    "agc_timeout": test_agc_timeout();
    "agc_entry": test_agc_entry();
    "agc_mag": test_agc_mag();
    "agc_target_write": test_agc_target_write();
    "runs_offset": test_runs_offset();
    "load_clip": test_load_clip();
    "gap_track": test_gap_track();
    "pin_restart": test_pin_restart();
    "vote_delay": test_vote_delay();
    "hist": test_hist();
    "alpha_top": test_alpha_top();
    "restart_edit": test_restart_edit();
    "cfg_traffic": test_cfg_traffic();
    "regs_rw": test_regs_rw();
    "collide": test_collide();
    "prbs": test_prbs();
    "snr_est": test_snr_est();
    "irq": test_irq();
    "irq_lock": test_irq_lock();
    "cnt_sat": test_cnt_sat();
    "reset_acq": test_reset_acq();
    "reset_start": test_reset_start();
    "hist_model": test_hist_model();
    "cursor": test_cursor();
    "decimation": test_decimation();
    "sweep_end": test_sweep_end();
    "read_timing": test_read_timing();
    "los_acq": test_los_acq();
    "acq_false_point": test_acq_false_point();
    "acq_lext": test_acq_lext();
    "acq_confirm_repeat": test_acq_confirm_repeat();
    "acq_los_centre": test_acq_los_centre();
    "slip": test_slip();
    "sj_track": test_sj_track();
    "target_snr": test_target(50000, 0);
    "target_ser": test_target(0, 16500);
    "target_jitter": test_target(0, 6000);
    default: begin
      run_test_verify(name, found);
      if (!found) run_test_seq(name, found);
      if (!found) error($sformatf("unknown test %s", name));
    end
  endcase
endtask
