// COUNTER DEPOSITS
// The testbench forces monitor state near full through the hierarchy in the
// cycle after an edge and logs each value, so the model starts from the same
// count.
localparam int PRBS_UNIT_SHIFT = $clog2(2 * NSYM);
localparam longint PRBS_FULL = 64'hffff_ffff_ffff;

task automatic deposit_event(int index, bit [31:0] value);
  @(negedge clk);
  case (index)
    0: dut.u_mon.u_counters.g_event[0].u_counter.cnt_value = value;
    1: dut.u_mon.u_counters.g_event[1].u_counter.cnt_value = value;
    2: dut.u_mon.u_counters.g_event[2].u_counter.cnt_value = value;
    3: dut.u_mon.u_counters.g_event[3].u_counter.cnt_value = value;
    4: dut.u_mon.u_counters.g_event[4].u_counter.cnt_value = value;
    5: dut.u_mon.u_counters.g_event[5].u_counter.cnt_value = value;
    default: dut.u_mon.u_counters.g_event[6].u_counter.cnt_value = value;
  endcase
  trace.deposit(cycle, 0, index, longint'(value));
endtask

// The bit count is kept in blocks of 2·NSYM bits, so bits must be a multiple.
task automatic deposit_prbs(longint bits, longint errors);
  @(negedge clk);
  dut.u_mon.u_prbs.prbs_bit_units = bits >> PRBS_UNIT_SHIFT;
  dut.u_mon.u_prbs.prbs_errors = 48'(errors);
  trace.deposit(cycle, 1, 0, bits);
  trace.deposit(cycle, 2, 0, errors);
endtask

// The histogram checker shadows two bins from the first write after a sweep,
// so it is pointed at bins 0 and 1 with the preset count.
task automatic deposit_histogram(int value);
  @(negedge clk);
  for (int word = 0; word < 128; word++) dut.u_mon.u_hist.u_ram.ram_array[word] = {4{16'(value)}};
`ifdef ERX_SVA
  dut.u_mon.u_mon_sva.watch_valid = 1'b1;
  dut.u_mon.u_mon_sva.watch_bin = 9'd0;
  dut.u_mon.u_mon_sva.shadow_count[0] = 16'(value);
  dut.u_mon.u_mon_sva.shadow_count[1] = 16'(value);
`endif
  for (int bin = 0; bin < 512; bin++) trace.deposit(cycle, 3, bin, longint'(value));
endtask

// REGISTER MAP
function automatic bit rw_register(bit [11:0] address);
  if (address >= ERX_REG_CTRL && address <= ERX_REG_HIST_ADDR)
    return address != ERX_REG_CMD && address != ERX_REG_STATUS && address != ERX_REG_IRQ_RAW &&
        address != ERX_REG_IRQ_STATUS;
  return address == ERX_REG_CFG_CENTRE || (address >= ERX_REG_SHADOW0 && address < ERX_REG_SHADOW0 + 96) ||
      (address >= ERX_REG_BOUND0 && address < ERX_REG_BOUND0 + 96);
endfunction

function automatic bit ro_register(bit [11:0] address);
  if (address == ERX_REG_ID || address == ERX_REG_PARAM || address == ERX_REG_STATUS ||
      address == ERX_REG_IRQ_STATUS || address == ERX_REG_HIST_DATA)
    return 1;
  if (address >= ERX_REG_CDR_PHASE && address <= ERX_REG_MSE) return 1;
  if (address >= ERX_REG_CNT_FFE_SAT && address <= ERX_REG_CNT_HIST_SAT) return 1;
  if (address >= ERX_REG_PRBS_BITS_LO && address <= ERX_REG_PRBS_ERRS_HI) return 1;
  return (address >= ERX_REG_ACTIVE0 && address < ERX_REG_ACTIVE0 + 96) ||
      (address >= ERX_REG_SNAPSHOT0 && address < ERX_REG_SNAPSHOT0 + 96);
endfunction

function automatic bit datapath_register(bit [11:0] address);
  if (address == ERX_REG_CMD || address == ERX_REG_STATUS || address == ERX_REG_HIST_DATA) return 1;
  if (address >= ERX_REG_CDR_PHASE && address <= ERX_REG_MSE) return 1;
  if (address >= ERX_REG_CNT_FFE_SAT && address <= ERX_REG_CNT_HIST_SAT) return 1;
  if (address >= ERX_REG_PRBS_BITS_LO && address <= ERX_REG_PRBS_ERRS_HI) return 1;
  return ro_register(address) && address >= ERX_REG_ACTIVE0;
endfunction

function automatic bit [3:0] random_strobe();
  return 4'(random.below(16));
endfunction

task automatic read_any(bit [11:0] address, output bit [31:0] data, output bit slverr);
  apb.read(address, data, slverr, 3'(random.below(8)));
endtask

// EVERY REGISTER, READ AND WRITTEN
// Read data and PSLVERR of every transfer are compared with the model, so
// the checks here are the rules the interface document states directly.
task automatic test_regs_rw();
  bit [31:0] data;
  bit [31:0] status_before;
  bit slverr;
  bit [11:0] address;
  int count;
  quiet_begin();

  // every word of the map, back to back
  apb.idle_cycles = 0;
  for (int word = 0; word < 1024; word++) begin
    address = 12'(4 * word);
    read_any(address, data, slverr);
    if (rw_register(address) || ro_register(address) || address == ERX_REG_CMD || address == ERX_REG_IRQ_RAW)
      check(!slverr, $sformatf("read %h: PSLVERR on a mapped register", address));
    else check(slverr && data == 0, $sformatf("read %h: unmapped, PSLVERR %0d data %h", address, slverr, data));
  end

  // writes to everything that is not writable change nothing
  for (int word = 0; word < 1024; word++) begin
    address = 12'(4 * word);
    if (rw_register(address) || address == ERX_REG_CMD || address == ERX_REG_IRQ_RAW) continue;
    apb.idle_cycles = random.below(3);
    write_reg(address, 32'(random.next()), 1, random_strobe());
  end
  apb.idle_cycles = 0;
  for (int word = 0; word < 1024; word++) begin
    address = 12'(4 * word);
    if (rw_register(address) || ro_register(address)) read_reg(address, data);
  end

  // read and write fields with random byte strobes
  for (int round = 0; round < 3; round++) begin
    for (int word = 0; word < 1024; word++) begin
      address = 12'(4 * word);
      if (!rw_register(address)) continue;

      // The lane stays idle, so CTRL gets no ENABLE and no SOFT_RESET.
      data = 32'(random.next());
      if (address == ERX_REG_CTRL) data &= ~(32'h1 << ERX_CTRL_ENABLE | 32'h1 << ERX_CTRL_SOFT_RESET);
      apb.idle_cycles = random.below(2);
      write_reg(address, data, 0, round == 0 ? 4'hf : random_strobe());
      read_reg(address, data);
    end
  end
  apb.idle_cycles = 0;
  for (int word = 0; word < 1024; word++) begin
    address = 12'(4 * word);
    if (!rw_register(address)) continue;
    write_reg(address, address == ERX_REG_CTRL ? 32'h0000_003c : 32'hffff_ffff);
    read_reg(address, data);
    write_reg(address, 32'h0);
    read_reg(address, data);
  end

  // CMD reads as 0, and a command in a lane with PSTRB clear does nothing
  expect_reg(ERX_REG_CMD, 0);
  read_reg(ERX_REG_STATUS, status_before);
  write_reg(ERX_REG_CMD, 32'h1 << ERX_CMD_LOAD, 0, 4'b1110);
  wait_cycles(2);
  expect_reg(ERX_REG_STATUS, status_before, 32'h1 << ERX_STATUS_EPOCH);
  write_reg(ERX_REG_CMD, 32'h1 << ERX_CMD_LOAD, 0, 4'b0001);
  wait_cycles(2);
  expect_reg(ERX_REG_STATUS, ~status_before, 32'h1 << ERX_STATUS_EPOCH);

  // W1C with and without its strobe, on the LOS of the invalid ADC words
  read_reg(ERX_REG_IRQ_RAW, data);
  check(data[ERX_IRQ_LOS], $sformatf("IRQ_RAW %h: no LOS with the ADC words invalid", data));
  write_reg(ERX_REG_IRQ_RAW, 32'h1ff, 0, 4'b1110);
  expect_reg(ERX_REG_IRQ_RAW, data, 32'h1 << ERX_IRQ_LOS);
  write_reg(ERX_REG_IRQ_ENABLE, 32'h1 << ERX_IRQ_LOS);
  expect_reg(ERX_REG_IRQ_STATUS, 32'h1 << ERX_IRQ_LOS);
  @(negedge clk);
  check(irq === 1'b1, "irq low with LOS raised and enabled");
  write_reg(ERX_REG_IRQ_RAW, 32'h1 << ERX_IRQ_LOS, 0, 4'b0001);
  expect_reg(ERX_REG_IRQ_RAW, 0, 32'h1 << ERX_IRQ_LOS);
  @(negedge clk);
  check(irq === 1'b0, "irq high after the W1C");
  write_reg(ERX_REG_IRQ_ENABLE, 0);

  // HIST_DATA wait states while idle, every bin of a few words
  count = 0;
  for (int bin = 0; bin < 512; bin += 29) begin
    write_reg(ERX_REG_HIST_ADDR, 32'(bin));
    expect_reg(ERX_REG_HIST_DATA, 0);
    count++;
  end
  write_reg(ERX_REG_HIST_CTRL, 1);
  read_reg(ERX_REG_HIST_DATA, data, 1);
  write_reg(ERX_REG_HIST_CTRL, 0);
  wait_cycles(20);
endtask

// COLLISIONS
// A read right behind a command still sees the state from before it.
task automatic snapshot_counters();
  command(ERX_CMD_CNT_SNAP);
  wait_cycles(1);
endtask

task automatic snapshot_reads();
  bit [31:0] data;
  for (int k = 0; k < 24; k += 5) read_reg(ERX_REG_SNAPSHOT0 + 12'(4 * k), data);
endtask

task automatic counter_reads();
  bit [31:0] data;
  for (bit [11:0] address = ERX_REG_CNT_FFE_SAT; address <= ERX_REG_CNT_HIST_SAT; address += 4) read_reg(address, data);
  for (bit [11:0] address = ERX_REG_PRBS_BITS_LO; address <= ERX_REG_PRBS_ERRS_HI; address += 4)
    read_reg(address, data);
endtask

task automatic test_collide();
  bit [31:0] data;
  bit [31:0] mon;
  int values[24];
  bit [31:0] adapt;
  setup_fixed(0);
  wait_cycles(600);
  adapt = 32'h1 << ERX_MAN_CDR_RUN | 32'h1 << ERX_MAN_MLSE_DEC | 32'h1 << ERX_MAN_TAP_EN |
      32'h1 << ERX_MAN_ALPHA_EN | 32'h1 << ERX_MAN_LEVEL_EN | 32'h1 << ERX_MAN_THR_EN;
  quiet_begin();
  write_reg(ERX_REG_MANUAL, adapt);
  quiet_end();
  wait_cycles(150);

  // LOAD with CAPTURE, LOADs at update edges, two LOADs within 27 edges
  values = fixed_coef;
  values[fixed_main_cursor] += 3;
  write_shadow(values);
  write_reg(ERX_REG_CTRL, 32'h1 << ERX_CTRL_MANUAL);
  write_reg(ERX_REG_CMD, 32'h1 << ERX_CMD_LOAD | 32'h1 << ERX_CMD_CAPTURE);
  snapshot_reads();
  command(ERX_CMD_LOAD);
  command(ERX_CMD_LOAD);
  wait_cycles(9);
  command(ERX_CMD_LOAD);
  wait_cycles(60);

  // CAPTURE at an update edge
  for (int round = 0; round < 3; round++) begin
    command(ERX_CMD_CAPTURE);
    snapshot_reads();
    wait_cycles(random.below(10));
  end

  // counter snapshot and clear in one write
  snapshot_counters();
  counter_reads();
  write_reg(ERX_REG_CMD, 32'h1 << ERX_CMD_CNT_SNAP | 32'h1 << ERX_CMD_CNT_CLR);
  wait_cycles(1);
  counter_reads();
  wait_cycles(30);
  snapshot_counters();
  counter_reads();

  // resync keeps the counts
  command(ERX_CMD_PRBS_RESYNC);
  for (int i = 0; i < 4; i++) read_reg(ERX_REG_STATUS, data);
  wait_cycles(40);
  snapshot_counters();
  counter_reads();
  expect_reg(ERX_REG_STATUS, 32'h1 << ERX_STATUS_PRBS_SYNC, 32'h1 << ERX_STATUS_PRBS_SYNC);

  // clear while the histogram runs, and again during the sweep
  write_reg(ERX_REG_IRQ_RAW, 32'h1ff);
  write_reg(ERX_REG_HIST_LEN, 0);
  write_reg(ERX_REG_HIST_CTRL, 1);
  wait_cycles(40);
  command(ERX_CMD_HIST_CLEAR);
  wait_cycles(1);
  expect_reg(ERX_REG_HIST_CTRL, 0);
  expect_reg(ERX_REG_STATUS, 32'h1 << ERX_STATUS_HIST_BUSY, 32'h1 << ERX_STATUS_HIST_BUSY);
  wait_cycles(30);
  command(ERX_CMD_HIST_CLEAR);
  write_reg(ERX_REG_HIST_ADDR, 5);
  read_reg(ERX_REG_HIST_DATA, data);
  expect_reg(ERX_REG_STATUS, 0, 32'h1 << ERX_STATUS_HIST_BUSY);
  expect_reg(ERX_REG_IRQ_RAW, 0, 32'h1 << ERX_IRQ_HIST_DONE);

  // the lane's stop meets an APB write of HIST_CTRL at some offset
  for (int offset = 0; offset < 16; offset++) begin
    write_reg(ERX_REG_HIST_LEN, 16);
    write_reg(ERX_REG_HIST_CTRL, 1);
    wait_cycles(8 + offset);
    write_reg(ERX_REG_HIST_CTRL, 32'(offset % 2));
    read_reg(ERX_REG_HIST_CTRL, data);
    wait_cycles(20);
    write_reg(ERX_REG_HIST_CTRL, 0);
    write_reg(ERX_REG_IRQ_RAW, 32'h1 << ERX_IRQ_HIST_DONE);
  end

  // W1C meeting a new event: PRBS errors on every block of random data
  read_reg(ERX_REG_CFG_MON, mon);
  write_reg(ERX_REG_CFG_MON, mon | 32'hfff << ERX_MON_PRBS_THR_LSB);
  write_reg(ERX_REG_IRQ_ENABLE, 32'h1 << ERX_IRQ_PRBS_ERR);
  channel.set_source(SOURCE_RANDOM);
  wait_cycles(80);
  for (int i = 0; i < 24; i++) begin
    apb.idle_cycles = random.below(2);
    write_reg(ERX_REG_IRQ_RAW, 32'h1 << ERX_IRQ_PRBS_ERR);
    read_reg(ERX_REG_IRQ_RAW, data);
    check(data[ERX_IRQ_PRBS_ERR], "PRBS_ERR lost to a W1C while errors keep coming");
  end
  apb.idle_cycles = 0;
  channel.set_source(SOURCE_PRBS);
  write_reg(ERX_REG_CFG_MON, mon);
  wait_cycles(60);
  write_reg(ERX_REG_IRQ_RAW, 32'h1ff);
  write_reg(ERX_REG_IRQ_ENABLE, 0);

  // RESTART with LOAD, then LOADs and shadow writes against the automatic
  // LOADs of repeated signal-detect timeouts
  quiet_begin();
  write_reg(ERX_REG_TIMEOUT0, 32'h0001_0001);
  write_reg(ERX_REG_RETRY_LIMIT, 3);
  write_reg(ERX_REG_CTRL, 32'h1 << ERX_CTRL_ENABLE);
  wait_cycles(10);
  values[0] += 1;
  write_reg(ERX_REG_SHADOW0, 32'(values[0]));
  write_reg(ERX_REG_CMD, 32'h1 << ERX_CMD_RESTART | 32'h1 << ERX_CMD_LOAD);
  for (int i = 0; i < 80; i++) begin
    apb.idle_cycles = random.below(3);
    if (random.below(2) == 0) command(ERX_CMD_LOAD);
    else begin
      values[1] = (values[1] + 1) % 8;
      write_reg(ERX_REG_SHADOW0 + 4, 32'(values[1]));
    end
  end
  apb.idle_cycles = 0;
  write_reg(ERX_REG_CTRL, 32'h1 << ERX_CTRL_ENABLE | 32'h1 << ERX_CTRL_SHADOW_EDIT);
  for (int i = 0; i < 40; i++) begin
    values[2] = (values[2] + 1) % 8;
    write_reg(ERX_REG_SHADOW0 + 8, 32'(values[2]));
  end
  read_reg(ERX_REG_STATUS, data);
  check(data[23:16] >= 3, $sformatf("retry count %0d after repeated timeouts", data[23:16]));
  expect_reg(ERX_REG_IRQ_RAW, 32'h1 << ERX_IRQ_RETRY_LIMIT, 32'h1 << ERX_IRQ_RETRY_LIMIT);
  write_reg(ERX_REG_CTRL, 32'h1 << ERX_CTRL_MANUAL);
  quiet_end();
  wait_cycles(100);
endtask

// PRBS31 CHECKER
task automatic prbs_counts(output longint bits, output longint errors);
  bit [31:0] low;
  bit [31:0] high;
  snapshot_counters();
  read_reg(ERX_REG_PRBS_BITS_LO, low);
  read_reg(ERX_REG_PRBS_BITS_HI, high);
  bits = longint'({high[15:0], low});
  read_reg(ERX_REG_PRBS_ERRS_LO, low);
  read_reg(ERX_REG_PRBS_ERRS_HI, high);
  errors = longint'({high[15:0], low});
endtask

task automatic inject_flips(int count, int spacing);
  for (int i = 0; i < count; i++) begin
    channel.flips_pending = 1;
    wait_cycles(spacing);
  end
endtask

task automatic test_prbs();
  bit [31:0] data;
  bit [31:0] mon;
  longint bits;
  longint errors;
  longint previous;
  longint cleared;
  longint flips;
  setup_fixed(0);
  settle_and_check(1000, 400);

  // injected single-bit errors are counted exactly
  command(ERX_CMD_CNT_CLR);
  flips = channel.flips_done;
  inject_flips(5, 24);
  wait_cycles(60);
  prbs_counts(bits, errors);
  check(errors == channel.flips_done - flips, $sformatf("PRBS errors %0d, injected %0d", errors,
                                                        channel.flips_done - flips));
  expect_reg(ERX_REG_STATUS, 32'h1 << ERX_STATUS_PRBS_SYNC, 32'h1 << ERX_STATUS_PRBS_SYNC);
  check(sink.symbol_errors == 0, "PCS sink saw symbol errors with single-bit injection");

  // three errors in one window against a threshold of three: back to HUNT
  read_reg(ERX_REG_CFG_MON, mon);
  write_reg(ERX_REG_CFG_MON, (mon & 32'h0000_ffff) | 32'd3 << ERX_MON_PRBS_THR_LSB);
  write_reg(ERX_REG_IRQ_RAW, 32'h1ff);
  inject_flips(2, 2);
  wait_cycles(60);
  expect_reg(ERX_REG_IRQ_RAW, 0, 32'h1 << ERX_IRQ_PRBS_LOCK);
  channel.flips_pending = 3;
  wait_cycles(60);
  expect_reg(ERX_REG_IRQ_RAW, 32'h1 << ERX_IRQ_PRBS_LOCK | 32'h1 << ERX_IRQ_PRBS_ERR,
             32'h1 << ERX_IRQ_PRBS_LOCK | 32'h1 << ERX_IRQ_PRBS_ERR);
  expect_reg(ERX_REG_STATUS, 32'h1 << ERX_STATUS_PRBS_SYNC, 32'h1 << ERX_STATUS_PRBS_SYNC);
  write_reg(ERX_REG_CFG_MON, mon);

  // an all-zero stream gives a zero seed and no counts (S6)
  channel.set_source(SOURCE_LEVEL, 0);
  wait_cycles(60);
  command(ERX_CMD_PRBS_RESYNC);
  wait_cycles(60);
  read_reg(ERX_REG_STATUS, data);
  check(!data[ERX_STATUS_PRBS_SYNC] && data[ERX_STATUS_PRBS_ZERO], $sformatf("STATUS %h on an all-zero stream",
                                                                             data));
  prbs_counts(previous, errors);
  wait_cycles(50);
  prbs_counts(bits, errors);
  check(bits == previous, $sformatf("PRBS bits counted in HUNT on a zero seed (%0d to %0d)", previous, bits));
  channel.set_source(SOURCE_PRBS);
  wait_cycles(80);
  read_reg(ERX_REG_STATUS, data);
  check(data[ERX_STATUS_PRBS_SYNC] && !data[ERX_STATUS_PRBS_ZERO], $sformatf("STATUS %h after the PRBS came back",
                                                                             data));

  // counts preset below a 32-bit carry and near full, then run through
  // saturation; both stop together (R14)
  deposit_prbs(64'h0000_0002_ffff_ff00, 64'h0000_0000_ffff_fffe);
  inject_flips(3, 24);
  for (int i = 0; i < 4; i++) begin
    prbs_counts(bits, errors);
    check(bits % (2 * NSYM) == 0 && bits >= 64'h2_ffff_ff00, $sformatf("PRBS bit snapshot %h", bits));
    wait_cycles(3);
  end
  write_reg(ERX_REG_IRQ_RAW, 32'h1ff);
  deposit_prbs(PRBS_FULL + 1 - 40 * (2 * NSYM), PRBS_FULL + 1 - 64 * (2 * NSYM));
  for (int i = 0; i < 8; i++) begin
    prbs_counts(bits, errors);
    wait_cycles(2);
  end
  channel.flips_pending = 4;
  wait_cycles(80);
  prbs_counts(bits, errors);
  check(bits == PRBS_FULL + 1 - 2 * NSYM, $sformatf("PRBS bits %h after saturation", bits));
  check(errors <= PRBS_FULL, $sformatf("PRBS errors %h after saturation", errors));
  previous = errors;
  channel.flips_pending = 2;
  wait_cycles(60);
  prbs_counts(bits, errors);
  check(errors == previous, "PRBS errors counted after saturation");
  read_reg(ERX_REG_STATUS, data);
  check(data[ERX_STATUS_PRBS_SAT], $sformatf("STATUS %h: no PRBS saturation flag", data));
  expect_reg(ERX_REG_IRQ_RAW, 32'h1 << ERX_IRQ_CNT_SAT, 32'h1 << ERX_IRQ_CNT_SAT);

  // the clear restarts both counts and drops the flag
  command(ERX_CMD_CNT_CLR);
  cleared = rx_valid_count;
  wait_cycles(100);
  read_reg(ERX_REG_STATUS, data);
  check(!data[ERX_STATUS_PRBS_SAT], "PRBS saturation flag survived the clear");
  check_prbs_clean(cleared);
endtask

// SNR ESTIMATE
task automatic wait_irq_bit(int index, int limit, output longint reached);
  bit [31:0] data;
  reached = -1;
  for (int i = 0; i < limit; i += 16) begin
    read_reg(ERX_REG_IRQ_RAW, data);
    if (data[index]) begin
      reached = cycle;
      write_reg(ERX_REG_IRQ_RAW, 32'h1 << index);
      return;
    end
    wait_cycles(14);
  end
endtask

// The float figure is computed offline from the blocks between two
// SNR_DONE events, which hold one whole measurement.
task automatic test_snr_est();
  bit [31:0] data;
  longint first;
  longint last;
  setup_fixed(0);
  wait_cycles(800);
  write_reg(ERX_REG_IRQ_RAW, 32'h1 << ERX_IRQ_SNR_DONE);
  wait_irq_bit(ERX_IRQ_SNR_DONE, 6000, first);
  wait_irq_bit(ERX_IRQ_SNR_DONE, 6000, last);
  check(first >= 0 && last >= 0, "no SNR measurement finished");
  read_reg(ERX_REG_SNR, data);
  $display("SNR register %0d/16 dB", $signed(data[11:0]));
  trace.meta("snr_register", $sformatf("%0d", $signed(data[11:0])));
  read_reg(ERX_REG_MSE, data);
  trace.meta("mse_register", $sformatf("%0d", data));
  trace.meta("snr_first", $sformatf("%0d", first));
  trace.meta("snr_last", $sformatf("%0d", last));
  trace.meta("main_cursor", $sformatf("%0d", fixed_main_cursor));
  trace.meta("target_u", $sformatf("%0d", fixed_unit));
  check_sink_clean(1000 * NSYM);
endtask

// INTERRUPTS
// Each source alone in IRQ_ENABLE: raised, seen on irq, masked, cleared.
task automatic irq_round(int index, string name);
  bit [31:0] data;
  read_reg(ERX_REG_IRQ_RAW, data);
  check(data[index], $sformatf("%s not raised", name));
  write_reg(ERX_REG_IRQ_ENABLE, 32'h1 << index);
  @(negedge clk);
  check(irq === 1'b1, $sformatf("irq low with %s raised and enabled", name));
  write_reg(ERX_REG_IRQ_ENABLE, ~(32'h1 << index));
  expect_reg(ERX_REG_IRQ_STATUS, 0, 32'h1 << index);
  write_reg(ERX_REG_IRQ_ENABLE, 32'h1 << index);
  write_reg(ERX_REG_IRQ_RAW, 32'h1 << index);
  read_reg(ERX_REG_IRQ_RAW, data);
  write_reg(ERX_REG_IRQ_ENABLE, 0);
endtask

// W1Cs of one bit every 2 or 3 cycles, so that some fall at the edge of an
// event of that bit
task automatic w1c_storm(int index, int length);
  longint stop;
  stop = cycle + length;
  while (cycle < stop) begin
    apb.idle_cycles = random.below(2);
    write_reg(ERX_REG_IRQ_RAW, 32'h1 << index);
  end
  apb.idle_cycles = 0;
endtask

task automatic test_irq();
  bit [31:0] data;
  bit [31:0] mon;
  longint reached;
  quiet_begin();
  write_reg(ERX_REG_IRQ_ENABLE, 0);

  // loss of signal and retry limit with the ADC words invalid
  wait_cycles(40);
  irq_round(ERX_IRQ_LOS, "LOS");
  write_reg(ERX_REG_TIMEOUT0, 32'h0001_0001);
  write_reg(ERX_REG_RETRY_LIMIT, 1);
  write_reg(ERX_REG_CTRL, 32'h1 << ERX_CTRL_ENABLE);
  wait_cycles(200);
  irq_round(ERX_IRQ_RETRY_LIMIT, "RETRY_LIMIT");
  read_reg(ERX_REG_STATUS, data);
  write_reg(ERX_REG_RETRY_LIMIT, 32'(data[23:16]) + 2);
  w1c_storm(ERX_IRQ_RETRY_LIMIT, 200);
  write_reg(ERX_REG_CTRL, 0);
  write_reg(ERX_REG_TIMEOUT0, ERX_RST_TIMEOUT0);

  // monitor sources on fixed coefficients, each a second time under W1Cs
  setup_fixed(0);
  write_reg(ERX_REG_CFG_LOS, (ERX_RST_CFG_LOS & 32'hffff_00ff) | 32'h2 << 8);
  wait_cycles(400);
  irq_round(ERX_IRQ_PRBS_LOCK, "PRBS_LOCK");
  command(ERX_CMD_PRBS_RESYNC);
  w1c_storm(ERX_IRQ_PRBS_LOCK, 40);
  channel.flips_pending = 1;
  wait_cycles(60);
  irq_round(ERX_IRQ_PRBS_ERR, "PRBS_ERR");
  for (int i = 0; i < 4; i++) begin
    channel.flips_pending = 1;
    w1c_storm(ERX_IRQ_PRBS_ERR, 12);
  end
  write_reg(ERX_REG_HIST_LEN, 64);
  write_reg(ERX_REG_HIST_CTRL, 1);
  wait_cycles(100);
  irq_round(ERX_IRQ_HIST_DONE, "HIST_DONE");
  write_reg(ERX_REG_HIST_LEN, 30);
  write_reg(ERX_REG_HIST_CTRL, 1);
  w1c_storm(ERX_IRQ_HIST_DONE, 60);
  read_reg(ERX_REG_CFG_MON, mon);
  write_reg(ERX_REG_CFG_MON, (mon & ~(32'h1f << ERX_MON_SNR_LOG2_LSB)) | 32'd8 << ERX_MON_SNR_LOG2_LSB);
  wait_irq_bit(ERX_IRQ_SNR_DONE, 1000, reached);
  wait_irq_bit(ERX_IRQ_SNR_DONE, 1000, reached);
  check(reached >= 0, "no SNR_DONE");
  wait_cycles(200);
  irq_round(ERX_IRQ_SNR_DONE, "SNR_DONE");
  w1c_storm(ERX_IRQ_SNR_DONE, 300);
  deposit_prbs(PRBS_FULL + 1 - 4 * (2 * NSYM), 64'h1_0000_0000);
  wait_cycles(60);
  irq_round(ERX_IRQ_CNT_SAT, "CNT_SAT");
  command(ERX_CMD_CNT_CLR);
  wait_cycles(2);
  deposit_prbs(PRBS_FULL + 1 - 6 * (2 * NSYM), 64'h1_0000_0000);
  w1c_storm(ERX_IRQ_CNT_SAT, 30);

  // every source enabled: irq is the OR, and events meet their W1C
  write_reg(ERX_REG_IRQ_ENABLE, 32'h1ff);
  write_reg(ERX_REG_CFG_MON, mon | 32'hfff << ERX_MON_PRBS_THR_LSB);
  channel.set_source(SOURCE_RANDOM);
  command(ERX_CMD_PRBS_RESYNC);
  wait_cycles(60);
  for (int i = 0; i < 16; i++) begin
    apb.idle_cycles = random.below(2);
    write_reg(ERX_REG_IRQ_RAW, 32'h1ff);
    read_reg(ERX_REG_IRQ_STATUS, data);
  end
  apb.idle_cycles = 0;
  channel.set_source(SOURCE_PRBS);
  write_reg(ERX_REG_CFG_MON, mon);
  wait_cycles(60);

  // loss of signal a second time, under W1Cs
  quiet = 1;
  w1c_storm(ERX_IRQ_LOS, 40);
  quiet = 0;
  wait_cycles(60);
  write_reg(ERX_REG_IRQ_RAW, 32'h1ff);
  write_reg(ERX_REG_IRQ_ENABLE, 0);
  @(negedge clk);
  check(irq === 1'b0, "irq high with every source disabled");
endtask

// LOCK AND LOSS OF LOCK
// Needs acquisition to TRACK.
task automatic test_irq_lock();
  longint enabled;
  longint locked;
  longint lost;
  acquire(30000, enabled, locked);
  if (locked < 0) return;
  irq_round(ERX_IRQ_LOCK, "LOCK");
  write_reg(ERX_REG_CFG_LOCK, ERX_RST_CFG_LOCK & 32'hffff_f00f);
  wait_state(ERX_ST_SIGNAL, 5000, lost);
  check(lost >= 0, "no loss of lock with an error threshold of 0");
  irq_round(ERX_IRQ_LOL, "LOL");
endtask

// EVENT COUNTER SATURATION
// Every live counter is preset three counts below full and the histogram
// bins six below, then each event is provoked: a main tap at its bound for
// FFE and branch-metric saturation, taps pinned by their bounds while
// adapting, an AGC target above the 128 samples of a frame, the detector bias
// of these taps integrated with Ki = 0 into the integral bound, then Kp = 0
// at that bound for the step clamps, and a constant input that puts every
// histogram sample in one bin.
localparam int INT_BOUND_CYCLES = 12000;

function automatic bit integral_at_bound();
  int value;
  value = int'($signed(dut.trc_cdr_int));
  return value >= ERX_INT_MAX || value <= -ERX_INT_MAX;
endfunction

task automatic test_cnt_sat();
  bit [31:0] data;
  int values[24];
  bit [31:0] cdr;
  bit [31:0] agc;
  setup_fixed(0);
  wait_cycles(300);

  // The AGC moves once a frame, so it starts next to its limit from a soft
  // reset with AGC_INIT at the top.
  agc = (ERX_RST_CFG_AGC & 32'hc000_0000) | 32'h3f << 24 | 32'h7 << 16 | 32'hff << 8 | 32'h1;
  quiet_begin();
  write_reg(ERX_REG_CFG_AGC, agc);
  write_reg(ERX_REG_CTRL, 32'h1 << ERX_CTRL_MANUAL | 32'h1 << ERX_CTRL_SOFT_RESET);
  write_reg(ERX_REG_CTRL, 32'h1 << ERX_CTRL_MANUAL);
  quiet_end();
  wait_cycles(140);
  write_reg(ERX_REG_IRQ_RAW, 32'h1ff);
  for (int index = 0; index < 7; index++) deposit_event(index, 32'hffff_fffc);
  deposit_histogram(65530);

  quiet_begin();
  values = fixed_coef;
  values[fixed_main_cursor] = 511;
  values[fixed_main_cursor + 1] = 511;
  write_shadow(values);
  for (int k = 0; k < 16; k++)
    if (k != fixed_main_cursor - 1)
      write_reg(ERX_REG_BOUND0 + 12'(4 * k), {6'h0, 10'(values[k]), 6'h0, 10'(values[k])});
  write_reg(ERX_REG_CTRL, 32'h1 << ERX_CTRL_MANUAL);
  command(ERX_CMD_LOAD);
  cdr = 32'(NSYM / 8) << 16;
  write_reg(ERX_REG_CFG_CDR, cdr | 32'hf);
  write_reg(ERX_REG_MANUAL, 32'h1 << ERX_MAN_CDR_RUN | 32'h1 << ERX_MAN_CDR_INTEGRATE | 32'h1 << ERX_MAN_MLSE_DEC |
            32'h1 << ERX_MAN_TAP_EN | 32'h1 << ERX_MAN_AGC_RUN);
  quiet_end();

  // The main and first post-cursor taps at 511 bias the detector at every
  // phase, so the loop slips and the integral runs into its bound.
  for (int i = 0; i < INT_BOUND_CYCLES && !integral_at_bound(); i++) @(negedge clk);
  check(integral_at_bound(), $sformatf("integral %0d short of its bound", $signed(dut.trc_cdr_int)));
  wait_cycles(50);
  quiet_begin();
  write_reg(ERX_REG_CFG_CDR, cdr | 32'hf << 4);
  quiet_end();
  wait_cycles(150);
  constant_enable = 1;
  constant_value = 40;
  wait_cycles(10);
  write_reg(ERX_REG_HIST_LEN, 0);
  write_reg(ERX_REG_HIST_CTRL, 1);
  wait_cycles(60);
  write_reg(ERX_REG_HIST_CTRL, 0);
  constant_enable = 0;

  snapshot_counters();
  for (int index = 0; index < 7; index++) begin
    read_reg(ERX_REG_CNT_FFE_SAT + 12'(4 * index), data);
    check(data == 32'hffff_ffff, $sformatf("event counter %0d reads %h, expected saturation", index, data));
  end
  read_reg(ERX_REG_STATUS, data);
  check(data[ERX_STATUS_CNT_SAT], $sformatf("STATUS %h: no counter saturation flag", data));
  expect_reg(ERX_REG_IRQ_RAW, 32'h1 << ERX_IRQ_CNT_SAT, 32'h1 << ERX_IRQ_CNT_SAT);
  for (int bin = 0; bin < 512; bin += 61) begin
    write_reg(ERX_REG_HIST_ADDR, 32'(bin));
    read_reg(ERX_REG_HIST_DATA, data);
  end

  // the clear drops the flag, and the counters count again from 0
  command(ERX_CMD_CNT_CLR);
  wait_cycles(20);
  snapshot_counters();
  counter_reads();
  read_reg(ERX_REG_STATUS, data);
  check(!data[ERX_STATUS_CNT_SAT], "counter saturation flag survived the clear");
endtask

// RESETS DURING ACQUISITION
task automatic dp_access_in_soft_reset();
  bit [31:0] data;
  bit [11:0] checked[10];
  checked = '{ERX_REG_STATUS, ERX_REG_HIST_DATA, ERX_REG_CDR_PHASE, ERX_REG_CDR_INT, ERX_REG_AGC_STATUS,
              ERX_REG_SNR, ERX_REG_MSE, ERX_REG_CNT_BM_SAT, ERX_REG_PRBS_ERRS_HI, ERX_REG_SNAPSHOT0 + 8};
  foreach (checked[i]) read_reg(checked[i], data, 1);
  for (int k = 0; k < 24; k += 7) read_reg(ERX_REG_ACTIVE0 + 12'(4 * k), data, 1);
  write_reg(ERX_REG_CMD, 32'h1 << ERX_CMD_LOAD | 32'h1 << ERX_CMD_CNT_CLR, 1);
  write_reg(ERX_REG_STATUS, 32'h0, 1);

  // csr-owned registers keep working
  read_reg(ERX_REG_IRQ_RAW, data);
  read_reg(ERX_REG_CFG_MON, data);
  read_reg(ERX_REG_SHADOW0 + 12, data);
  read_reg(ERX_REG_BOUND0 + 80, data);
  write_reg(ERX_REG_HIST_ADDR, 32'h1);
  write_reg(ERX_REG_IRQ_RAW, 32'h0);
endtask

task automatic test_reset_acq();
  longint reached;
  int code_before;
  bit [31:0] data;
  erx_tb_apb_request request;
  for (int round = 0; round < 4; round++) begin
    setup_auto();
    wait_cycles(300 + random.below(600));
    $display("reset round %0d in state %0d", round, dut.trc_seq_state);
    if (round % 2 == 0) begin
      // soft reset alone, datapath refused while it is held
      apb.idle_cycles = 0;
      write_reg(ERX_REG_CTRL, 32'h1 << ERX_CTRL_ENABLE | 32'h1 << ERX_CTRL_SOFT_RESET);
      repeat (3) @(negedge clk);
      code_before = pi_code;
      dp_access_in_soft_reset();
      check(pi_code == code_before, $sformatf("phase code moved from %0d to %0d in the soft reset", code_before,
                                              pi_code));
      release_soft_reset(32'h1 << ERX_CTRL_ENABLE);
      read_reg(ERX_REG_CDR_PHASE, data);
      check(data[16:10] == 7'(code_before), $sformatf("CDR_PHASE %h after the soft reset, code was %0d", data,
                                                       code_before));
      wait_cycles(200);
      write_reg(ERX_REG_CTRL, 0);
    end else begin
      // rst_n alone, an access posted in the first cycle after its release
      reset_request = 1;
      wait_cycles(1 + random.below(3));
      reset_request = 0;
      recenter_phase();
      if (round == 1) begin
        request = apb.post(0, ERX_REG_STATUS);
        apb.wait_done(request);
        check(!request.slverr, "first access after rst_n failed");
      end else access_after_reset(ERX_REG_CDR_PHASE, 0);
      expect_reg(ERX_REG_CTRL, 0);
      check(pi_code == 0, $sformatf("phase code %0d after rst_n", pi_code));
      wait_cycles(200);
    end
  end
endtask

// HISTOGRAM AGAINST THE MODEL
task automatic read_all_bins(output longint total);
  bit [31:0] data;
  total = 0;
  for (int bin = 0; bin < 512; bin++) begin
    write_reg(ERX_REG_HIST_ADDR, 32'(bin));
    read_reg(ERX_REG_HIST_DATA, data);
    total += data[15:0];
  end
endtask

task automatic test_hist_model();
  bit [31:0] data;
  longint total;
  setup_fixed(0);
  wait_cycles(300);

  // a constant input puts every sample in one bin, back to back on one word
  constant_enable = 1;
  constant_value = 20;
  wait_cycles(20);
  write_reg(ERX_REG_HIST_LEN, 200);
  write_reg(ERX_REG_HIST_CTRL, 1);
  for (int i = 0; i < 4; i++) read_reg(ERX_REG_HIST_DATA, data, 1);
  wait_cycles(250);
  read_all_bins(total);
  check(total == 200, $sformatf("histogram holds %0d samples of a constant input, expected 200", total));
  constant_enable = 0;

  // channel data added on top, with valid gaps
  valid_gaps = 1;
  gap_probability = 0.05;
  gap_longest = 4;
  write_reg(ERX_REG_HIST_LEN, 500);
  write_reg(ERX_REG_HIST_CTRL, 1);
  wait_cycles(1000);
  valid_gaps = 0;
  read_all_bins(total);
  check(total == 700, $sformatf("histogram holds %0d samples, expected 700", total));

  // rst_n in mid-run, a read right after it, then a run after a clear
  write_reg(ERX_REG_HIST_LEN, 0);
  write_reg(ERX_REG_HIST_CTRL, 1);
  wait_cycles(50);
  reset_request = 1;
  wait_cycles(2);
  reset_request = 0;
  recenter_phase();
  write_reg(ERX_REG_HIST_ADDR, 256 + 20);
  read_reg(ERX_REG_HIST_DATA, data);
  check(data == 0, $sformatf("bin read %0d right after rst_n", data));
  setup_fixed(0);
  wait_cycles(300);
  write_reg(ERX_REG_HIST_CTRL, 1);
  wait_cycles(100);
  write_reg(ERX_REG_HIST_CTRL, 0);
  command(ERX_CMD_HIST_CLEAR);
  read_reg(ERX_REG_HIST_DATA, data);
  check(data == 0, $sformatf("bin read %0d right after a clear", data));
  write_reg(ERX_REG_HIST_LEN, 300);
  write_reg(ERX_REG_HIST_CTRL, 1);
  wait_cycles(350);
  read_all_bins(total);
  check(total == 300, $sformatf("histogram holds %0d samples after a clear, expected 300", total));
endtask
