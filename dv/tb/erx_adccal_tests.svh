// TARGETS AND SETTINGS
localparam real TARGET_OFFSET = 0.15;  // LSB rms
localparam real TARGET_GAIN = 0.3;  // % rms
localparam real TARGET_SKEW = 0.4;  // % UI rms
localparam bit [31:0] ALL_KINDS = 32'h7 << ERX_ADCCAL_CTRL_KIND_EN_LSB;
localparam bit [31:0] RUN_CTRL = 32'h1 << ERX_ADCCAL_CTRL_ENABLE | ALL_KINDS | 32'h1 << ERX_ADCCAL_CTRL_POLARITY;

int round_log2 = 10;
bit [31:0] shift_config = ERX_ADCCAL_RST_CFG_SHIFT;

// slices left out of the residuals
bit excluded[];

function automatic bit [31:0] round_config(int k, int los_mag = 8, int los_min = 16);
  return 32'(k) | 32'(los_mag) << ERX_ADCCAL_ROUND_MAG_LSB | 32'(los_min) << ERX_ADCCAL_ROUND_MIN_LSB;
endfunction

function automatic bit [31:0] shifts(int offset, int gain, int skew);
  return 32'(offset) | 32'(gain) << ERX_ADCCAL_SHIFT_STRIDE | 32'(skew) << 2 * ERX_ADCCAL_SHIFT_STRIDE;
endfunction

function automatic bit [31:0] trim_data(int kind, int code);
  bit [5:0] field;
  field = 6'(code);
  return 32'(kind) << ERX_ADCCAL_TRIM_KIND_LSB | 32'(field);
endfunction

function automatic bit [31:0] bound(int lo, int hi);
  bit [5:0] low;
  bit [5:0] high;
  low = 6'(lo);
  high = 6'(hi);
  return 32'(low) << ERX_ADCCAL_BOUND_LO_LSB | 32'(high) << ERX_ADCCAL_BOUND_HI_LSB;
endfunction

// The amplitude rule counts samples of a word at or above LOS_MAG, so its
// minimum scales with the slices of a word.
function automatic int los_minimum();
  return (NSLICE >= 16) ? NSLICE / 8 : 1;
endfunction

// +round_log2 and +shifts (hex, as CFG_SHIFT) override a test's settings.
// +reset_values keeps K and the shifts at their reset values. LOS_MIN is
// still written, because its reset value of 16 samples suits NSLICE = 128.
task automatic configure(int k, bit [31:0] shift_value, int settle = 64);
  bit [31:0] value;
  round_log2 = k;
  shift_config = shift_value;
  void'($value$plusargs("round_log2=%d", round_log2));
  if ($value$plusargs("shifts=%h", value)) shift_config = value;
  if ($test$plusargs("reset_values")) begin
    round_log2 = int'(ERX_ADCCAL_RST_CFG_ROUND[3:0]);
    shift_config = ERX_ADCCAL_RST_CFG_SHIFT;
  end else begin
    write_reg(ERX_ADCCAL_REG_CFG_SHIFT, shift_config);
  end
  write_reg(ERX_ADCCAL_REG_CFG_ROUND, round_config(round_log2, 8, los_minimum()));
  write_reg(ERX_ADCCAL_REG_CFG_SETTLE, 32'(settle));
endtask

// MISMATCH AND RESIDUALS
function automatic void random_mismatch(real offset, real gain, real skew);
  for (int i = 0; i < NSLICE; i++) begin
    adc.offset[i] = offset * (2.0 * random.uniform() - 1.0);
    adc.gain_error[i] = 0.01 * gain * (2.0 * random.uniform() - 1.0);
    adc.skew[i] = 0.01 * skew * (2.0 * random.uniform() - 1.0);
  end
endfunction

// rms of the offset in LSB, and about the mean the gain in % and skew in % UI
function automatic real residual(int kind);
  real sum;
  real square;
  real value;
  int count;
  sum = 0.0;
  square = 0.0;
  count = 0;
  for (int i = 0; i < NSLICE; i++) begin
    if (excluded.size() == NSLICE && excluded[i]) continue;
    value = adc.residual(kind, i) * ((kind == TRIM_OFFSET) ? 1.0 : 100.0);
    sum += value;
    square += value * value;
    count++;
  end
  if (kind == TRIM_OFFSET) return $sqrt(square / count);
  return $sqrt(square / count - (sum / count) * (sum / count));
endfunction

function automatic bit within_targets();
  return residual(TRIM_OFFSET) <= TARGET_OFFSET && residual(TRIM_GAIN) <= TARGET_GAIN &&
      residual(TRIM_SKEW) <= TARGET_SKEW;
endfunction

function automatic string residual_text();
  return $sformatf("offset %.4f LSB, gain %.4f %%, skew %.4f %% UI rms", residual(TRIM_OFFSET), residual(TRIM_GAIN),
                   residual(TRIM_SKEW));
endfunction

// Runs sweeps and reports the residual after every write pass. Convergence
// is the first sweep after which every residual stays within its target to
// the end of the run.
task automatic converge(int sweeps, string label, output int reached, output longint reached_cycle);
  longint start;
  start = cycle;
  reached = -1;
  reached_cycle = -1;
  for (int n = 1; n <= sweeps; n++) begin
    wait_sweeps(1);
    wait_phase(ERX_ADCCAL_PH_SETTLE, 1000000);
    if (within_targets()) begin
      if (reached < 0) begin
        reached = n;
        reached_cycle = cycle - start;
      end
    end else begin
      reached = -1;
    end
    if (n % 10 == 0 || n == sweeps) $display("%s sweep %0d: %s", label, n, residual_text());
  end
endtask

// The readback of every slice must agree with the ADC's trims.
task automatic check_readback(string when);
  bit [31:0] data;
  for (int i = 0; i < NSLICE; i++) begin
    write_reg(ERX_ADCCAL_REG_SLICE_INDEX, 32'(i));
    for (int kind = 0; kind < 3; kind++) begin
      read_reg(ERX_ADCCAL_REG_RB_ACC_OFFSET + 12'(4 * kind), data);
      check(int'($signed(data[15:10])) == adc.trim[kind][i], $sformatf(
            "%s: slice %0d kind %0d reads code %0d, the ADC holds %0d", when, i, kind, int'($signed(data[15:10])),
            adc.trim[kind][i]));
    end
  end
endtask

task automatic start_block(bit [31:0] ctrl = RUN_CTRL);
  write_reg(ERX_ADCCAL_REG_CTRL, ctrl);
endtask

// REGISTERS
task automatic test_regs();
  bit [31:0] data;
  bit [31:0] masks[12];
  bit [11:0] addresses[12];

  // reset values
  expect_reg(ERX_ADCCAL_REG_ID, ERX_ADCCAL_ID_VALUE);
  expect_reg(ERX_ADCCAL_REG_PARAM, 32'(NSLICE) | 32'(G) << 8);
  expect_reg(ERX_ADCCAL_REG_CTRL, ERX_ADCCAL_RST_CTRL);
  expect_reg(ERX_ADCCAL_REG_CFG_ROUND, ERX_ADCCAL_RST_CFG_ROUND);
  expect_reg(ERX_ADCCAL_REG_CFG_SHIFT, ERX_ADCCAL_RST_CFG_SHIFT);
  for (int k = 0; k < 3; k++) expect_reg(ERX_ADCCAL_REG_BOUND_OFFSET + 12'(4 * k), ERX_ADCCAL_RST_BOUND, 32'h3f3f);
  expect_reg(ERX_ADCCAL_REG_CFG_SETTLE, ERX_ADCCAL_RST_CFG_SETTLE);
  expect_reg(ERX_ADCCAL_REG_CFG_STALL, ERX_ADCCAL_RST_CFG_STALL);
  expect_reg(ERX_ADCCAL_REG_CFG_CONV, ERX_ADCCAL_RST_CFG_CONV);
  expect_reg(ERX_ADCCAL_REG_IRQ_RAW, 0);
  expect_reg(ERX_ADCCAL_REG_IRQ_ENABLE, 0);
  expect_reg(ERX_ADCCAL_REG_IRQ_STATUS, 0);
  expect_reg(ERX_ADCCAL_REG_SWEEP_COUNT, 0);
  for (int k = 0; k < 3; k++) begin
    expect_reg(ERX_ADCCAL_REG_CNT_CLIP_OFFSET + 12'(4 * k), 0);
    expect_reg(ERX_ADCCAL_REG_CNT_DISCARD_INVALID + 12'(4 * k), 0);
  end
  expect_reg(ERX_ADCCAL_REG_SLICE_INDEX, 0);

  // after the CLEAR and INIT passes the loop waits in IDLE with every trim at 0
  wait_cycles(3 * NSLICE + 40);
  expect_reg(ERX_ADCCAL_REG_STATUS, 0, 32'hff_ff7f);
  check(adc.trim_writes == 3 * NSLICE, $sformatf("%0d trim writes after reset, expected %0d", adc.trim_writes,
                                                 3 * NSLICE));

  // writable bits of every RW register
  addresses = '{ERX_ADCCAL_REG_CTRL, ERX_ADCCAL_REG_IRQ_ENABLE, ERX_ADCCAL_REG_CFG_ROUND, ERX_ADCCAL_REG_CFG_SHIFT,
                ERX_ADCCAL_REG_BOUND_OFFSET, ERX_ADCCAL_REG_BOUND_GAIN, ERX_ADCCAL_REG_BOUND_SKEW,
                ERX_ADCCAL_REG_CFG_SETTLE, ERX_ADCCAL_REG_CFG_STALL, ERX_ADCCAL_REG_CFG_CONV,
                ERX_ADCCAL_REG_SLICE_INDEX, ERX_ADCCAL_REG_CFG_ROUND};
  masks = '{32'h170, 32'h7, 32'hff3f0f, 32'h1f1f1f, 32'h3f3f, 32'h3f3f, 32'h3f3f, 32'hffff, 32'hfffff, 32'hff3f,
            32'(NSLICE - 1), 32'hff3f0f};
  for (int r = 0; r < 11; r++) begin
    // CTRL keeps ENABLE and SOFT_RESET clear here
    write_reg(addresses[r], 32'hffff_ffff & ((r == 0) ? ~32'h3 : 32'hffff_ffff));
    if (addresses[r] != ERX_ADCCAL_REG_BOUND_OFFSET && addresses[r] != ERX_ADCCAL_REG_BOUND_GAIN &&
        addresses[r] != ERX_ADCCAL_REG_BOUND_SKEW)
      expect_reg(addresses[r], masks[r]);
    else expect_reg(addresses[r], masks[r], 32'h3f3f);
    write_reg(addresses[r], 32'h0);
    expect_reg(addresses[r], 32'h0, (r == 4 || r == 5 || r == 6) ? 32'h3f3f : 32'hffff_ffff);
  end

  for (int k = 0; k < 3; k++) write_reg(ERX_ADCCAL_REG_BOUND_OFFSET + 12'(4 * k), ERX_ADCCAL_RST_BOUND);
  write_reg(ERX_ADCCAL_REG_CTRL, ERX_ADCCAL_RST_CTRL);

  // byte strobes
  write_reg(ERX_ADCCAL_REG_CFG_ROUND, 32'h00aa_bbcc, 0, 4'b0101);
  expect_reg(ERX_ADCCAL_REG_CFG_ROUND, 32'h00aa_000c);
  write_reg(ERX_ADCCAL_REG_CFG_ROUND, 32'h0011_2203, 0, 4'b0010);
  expect_reg(ERX_ADCCAL_REG_CFG_ROUND, 32'h00aa_220c);
  write_reg(ERX_ADCCAL_REG_CFG_ROUND, ERX_ADCCAL_RST_CFG_ROUND);

  // errors
  write_reg(ERX_ADCCAL_REG_ID, 32'h1234, 1);
  write_reg(ERX_ADCCAL_REG_STATUS, 32'h1, 1);
  write_reg(ERX_ADCCAL_REG_SWEEP_COUNT, 32'h1, 1);
  write_reg(ERX_ADCCAL_REG_RB_ACC_GAIN, 32'h1, 1);
  read_reg(ERX_ADCCAL_REG_TRIM_WRITE, data, 1);
  read_reg(ERX_ADCCAL_REG_FREEZE_WRITE, data, 1);
  read_reg(ERX_ADCCAL_REG_CMD, data, 1);
  read_reg(12'h05c, data, 1);
  read_reg(12'h06c, data, 1);
  read_reg(12'h08c, data, 1);
  write_reg(12'hffc, 32'h1, 1);
  write_reg(ERX_ADCCAL_REG_TRIM_WRITE, 32'h3 << ERX_ADCCAL_TRIM_KIND_LSB | 32'h5, 1);
  expect_reg(ERX_ADCCAL_REG_ID, ERX_ADCCAL_ID_VALUE);

  // byte lanes of the slice registers
  write_reg(ERX_ADCCAL_REG_SLICE_INDEX, 32'h2);
  write_reg(ERX_ADCCAL_REG_TRIM_WRITE, trim_data(0, 9), 0, 4'b0001);
  write_reg(ERX_ADCCAL_REG_TRIM_WRITE, trim_data(3, 9), 0, 4'b0001);
  write_reg(ERX_ADCCAL_REG_FREEZE_WRITE, 32'h7, 0, 4'b1110);
  write_reg(ERX_ADCCAL_REG_SLICE_INDEX, 32'h3, 0, 4'b1110);
  expect_reg(ERX_ADCCAL_REG_SLICE_INDEX, 32'h2);
  expect_reg(ERX_ADCCAL_REG_RB_ACC_OFFSET, 32'h0);
  expect_reg(ERX_ADCCAL_REG_RB_STATE, 32'h0);

  // software slice access while idle
  for (int i = 0; i < NSLICE; i += (NSLICE > 4) ? 5 : 1) begin
    write_reg(ERX_ADCCAL_REG_SLICE_INDEX, 32'(i));
    write_reg(ERX_ADCCAL_REG_TRIM_WRITE, trim_data(i % 3, i - 7));
    write_reg(ERX_ADCCAL_REG_FREEZE_WRITE, 32'(i % 8));
    write_reg(ERX_ADCCAL_REG_SLICE_INDEX, 32'(i));
    expect_reg(ERX_ADCCAL_REG_RB_ACC_OFFSET + 12'(4 * (i % 3)), 32'(i - 7) << 10);
    expect_reg(ERX_ADCCAL_REG_RB_STATE, 32'(1 << (i % 3)) | 32'(i % 8) << ERX_ADCCAL_RB_FREEZE_LSB);
  end

  // a software code outside the bounds is clamped and counted
  write_reg(ERX_ADCCAL_REG_BOUND_GAIN, bound(-4, 5));
  write_reg(ERX_ADCCAL_REG_SLICE_INDEX, 1);
  write_reg(ERX_ADCCAL_REG_TRIM_WRITE, trim_data(1, 9));
  write_reg(ERX_ADCCAL_REG_SLICE_INDEX, 1);
  expect_reg(ERX_ADCCAL_REG_RB_ACC_GAIN, 32'd5 << 10);
  expect_reg(ERX_ADCCAL_REG_CNT_CLIP_GAIN, 1);
  write_reg(ERX_ADCCAL_REG_CMD, 32'h1 << ERX_ADCCAL_CMD_CNT_CLR);
  expect_reg(ERX_ADCCAL_REG_CNT_CLIP_GAIN, 0);

  // soft reset: datapath registers refuse, the others work
  write_reg(ERX_ADCCAL_REG_CTRL, 32'h1 << ERX_ADCCAL_CTRL_SOFT_RESET);
  read_reg(ERX_ADCCAL_REG_STATUS, data, 1);
  write_reg(ERX_ADCCAL_REG_SLICE_INDEX, 32'h2, 1);
  write_reg(ERX_ADCCAL_REG_TRIM_WRITE, 32'h1, 1);
  read_reg(ERX_ADCCAL_REG_RB_ACC_OFFSET, data, 1);
  expect_reg(ERX_ADCCAL_REG_CFG_SETTLE, 32'h0);
  write_reg(ERX_ADCCAL_REG_CTRL, 32'h0);
  expect_reg(ERX_ADCCAL_REG_SLICE_INDEX, 32'h1);

  // the soft reset cleared the slices and wrote every trim with code 0
  wait_cycles(3 * NSLICE + 40);
  for (int i = 0; i < NSLICE; i++)
    for (int kind = 0; kind < 3; kind++)
      check(adc.trim[kind][i] == 0, $sformatf("slice %0d kind %0d holds code %0d after the soft reset", i, kind,
                                             adc.trim[kind][i]));
  check_readback("after the soft reset");
endtask

// CONVERGENCE FROM RANDOM MISMATCH
task automatic test_converge();
  bit [31:0] data;
  real start_residual[3];
  int sweeps;
  int reached;
  longint reached_cycle;
  if (!$value$plusargs("sweeps=%d", sweeps)) sweeps = 60;
  random_mismatch(3.0, 4.0, 2.0);
  for (int kind = 0; kind < 3; kind++) start_residual[kind] = residual(kind);
  $display("start: %s", residual_text());
  configure(12, shifts(5, 5, 1), 64);
  start_block();

  // estimates of a slice between the CLEAR phase and its first round
  wait_phase(ERX_ADCCAL_PH_SWEEP);
  write_reg(ERX_ADCCAL_REG_SLICE_INDEX, 32'(NSLICE - 1));
  for (int kind = 0; kind < 3; kind++) read_reg(ERX_ADCCAL_REG_RB_EST_OFFSET + 12'(4 * kind), data);

  converge(sweeps, "converge", reached, reached_cycle);
  $display("RESULT residual %s", residual_text());
  $display("RESULT convergence sweeps %0d cycles %0d", reached, reached_cycle);

  // A smoke run is too short to converge and checks only that every residual fell.
  if ($test$plusargs("smoke"))
    check(residual(TRIM_OFFSET) < start_residual[0] && residual(TRIM_GAIN) < start_residual[1] &&
          residual(TRIM_SKEW) < start_residual[2], $sformatf("residuals did not fall: %s", residual_text()));
  else
    check(reached > 0, $sformatf("residuals not within the targets after %0d sweeps: %s", sweeps, residual_text()));
  check_readback("after convergence");
endtask

// C1: LOSS OF SIGNAL, A LONG RUN AND A SQUARE WAVE
// Every round that sees the disturbance is discarded, so no trim moves on
// its account. The model checks the discards and that no estimate is written.
task automatic count_discards(output int values[3]);
  bit [31:0] data;
  for (int r = 0; r < 3; r++) begin
    read_reg(ERX_ADCCAL_REG_CNT_DISCARD_INVALID + 12'(4 * r), data);
    values[r] = int'(data);
  end
endtask

task automatic test_c1_traffic();
  int earlier[3];
  int later[3];
  int codes[3][];
  int round_cycles;
  configure(8, shifts(5, 5, 1), 32);
  round_cycles = (1 << 8) + 16;
  start_block();
  wait_sweeps(2);
  wait_phase(ERX_ADCCAL_PH_SWEEP);

  // loss of signal over the last quarter of a round
  count_discards(earlier);
  wait_cycles(3 * round_cycles / 4 - 10);
  signal_scale = 0.0;
  wait_cycles(round_cycles / 4);
  signal_scale = 1.0;
  wait_cycles(2 * round_cycles);
  count_discards(later);
  check(later[1] > earlier[1], "no round discarded by the amplitude rule after a loss of signal in mid-round");

  // 1,000 cycles of +3
  foreach (codes[kind]) codes[kind] = adc.trim[kind];
  count_discards(earlier);
  channel.set_source(SOURCE_LEVEL, 3);
  wait_cycles(1000);
  channel.set_source(SOURCE_RANDOM);
  count_discards(later);
  check(later[2] - earlier[2] >= 1000 / round_cycles - 1, $sformatf(
        "%0d rounds discarded by the balance rule in a run of +3", later[2] - earlier[2]));
  wait_cycles(2 * round_cycles);

  // 8/8 square wave
  count_discards(earlier);
  channel.square_half = 8;
  channel.set_source(SOURCE_SQUARE);
  wait_cycles(1000);
  channel.set_source(SOURCE_RANDOM);
  count_discards(later);
  check(later[2] - earlier[2] >= 1000 / round_cycles - 1, $sformatf(
        "%0d rounds discarded by the balance rule in a square wave", later[2] - earlier[2]));

  // invalid words in mid-round
  count_discards(earlier);
  wait_cycles(round_cycles / 2);
  quiet = 1;
  wait_cycles(3);
  quiet = 0;
  wait_cycles(2 * round_cycles);
  count_discards(later);
  check(later[0] > earlier[0], "no round discarded for invalid words");
endtask

// C2: VGA STEPS BETWEEN ROUNDS
// The lane's AGC moves the common gain between rounds. Once converged, steps
// of one VGA code between rounds must leave the residuals within the targets.
task automatic test_c2_vga();
  int reached;
  longint reached_cycle;
  int sweeps;
  if (!$value$plusargs("sweeps=%d", sweeps)) sweeps = 40;
  random_mismatch(3.0, 4.0, 2.0);
  configure(12, shifts(5, 5, 1), 64);
  start_block();
  converge(sweeps, "c2 converge", reached, reached_cycle);
  $display("before the VGA steps: %s", residual_text());
  fork
    begin : steps
      forever begin
        @(negedge clk);
        // one code up or down in the gap between two rounds
        if (dut.trc_round_kept || dut.trc_round_discard != 0) begin
          vga = 32 + ((vga == 32) ? ((random.below(2) == 0) ? 1 : -1) : 0);
        end
      end
    end
  join_none
  converge(20, "c2 with VGA steps", reached, reached_cycle);
  disable steps;
  vga = 32;
  $display("RESULT residual with VGA steps %s", residual_text());
  check(within_targets(), $sformatf("residuals with VGA steps between rounds: %s", residual_text()));
endtask

// C3: SOFTWARE TRIM WRITE IN MID-ROUND
task automatic test_c3_software();
  int slice;
  int code;
  int seen;
  int passes_before;
  bit [31:0] data;
  int first;
  configure(10, shifts(6, 6, 6), 32);
  write_reg(ERX_ADCCAL_REG_CTRL, RUN_CTRL & ~(32'h7 << ERX_ADCCAL_CTRL_KIND_EN_LSB) |
            32'h1 << ERX_ADCCAL_CTRL_KIND_EN_LSB);
  wait_sweeps(1);
  for (int n = 0; n < 3; n++) begin
    wait_phase(ERX_ADCCAL_PH_SWEEP);
    wait_cycles(100 + random.below(100));
    slice = random.below(NSLICE);
    code = 20 + n;
    write_reg(ERX_ADCCAL_REG_SLICE_INDEX, 32'(slice));
    write_reg(ERX_ADCCAL_REG_TRIM_WRITE, trim_data(2, code));
    write_reg(ERX_ADCCAL_REG_SLICE_INDEX, 32'(slice));
    read_reg(ERX_ADCCAL_REG_RB_ACC_SKEW, data);
    check(data == 32'(code) << 10, $sformatf("slice %0d skew accumulator %h after a software write of %0d", slice,
                                             data, code));
    read_reg(ERX_ADCCAL_REG_RB_STATE, data);
    check(data[ERX_ADCCAL_RB_PENDING_LSB+2], "pending bit clear after a software write");
    check(adc.trim[TRIM_SKEW][slice] != code, "the software code reached the ADC before a write pass");

    // the skew kind is disabled, so the code goes out once, in the next pass
    seen = 0;
    first = accepted_slice.size();
    wait_phase(ERX_ADCCAL_PH_WRITE);
    while (phase_now() == ERX_ADCCAL_PH_WRITE) wait_cycles(1);
    for (int t = first; t < accepted_slice.size(); t++) begin
      if (accepted_slice[t] != slice || accepted_kind[t] != TRIM_SKEW) continue;
      seen++;
      check(accepted_code[t] == code, $sformatf("slice %0d skew code %0d on the port, written %0d", slice,
                                                accepted_code[t], code));
    end
    check(seen == 1, $sformatf("software skew code of slice %0d written %0d times in the next pass", slice, seen));
    check(adc.trim[TRIM_SKEW][slice] == code, "the ADC does not hold the software code after the pass");
  end
  check_readback("after software writes");
endtask

// C4: RESET IN MID-SWEEP AND IN MID-WRITE-PASS
// The ADC keeps its trims through a reset of the block, so after either
// reset every trim is written once and the ADC agrees with the readback.
task automatic soft_reset_pulse();
  write_reg(ERX_ADCCAL_REG_CTRL, RUN_CTRL | 32'h1 << ERX_ADCCAL_CTRL_SOFT_RESET);
  wait_cycles(1 + random.below(4));
  write_reg(ERX_ADCCAL_REG_CTRL, RUN_CTRL);
endtask

task automatic test_c4_reset();
  bit [31:0] data;
  random_mismatch(3.0, 4.0, 2.0);
  configure(8, shifts(4, 4, 1), 32);
  start_block();
  wait_sweeps(3);

  // soft reset in mid-sweep
  wait_phase(ERX_ADCCAL_PH_SWEEP);
  wait_cycles(50 + random.below(100));
  soft_reset_pulse();
  wait_phase(ERX_ADCCAL_PH_SWEEP, 10 * NSLICE + 200);
  check_readback("after a soft reset in mid-sweep");
  wait_sweeps(2);

  // soft reset in mid-write-pass, the ADC holding ready low part of the time
  ready_probability = 0.3;
  wait_phase(ERX_ADCCAL_PH_WRITE);
  wait_cycles(2 + random.below(NSLICE));
  soft_reset_pulse();
  ready_probability = 1.0;
  wait_phase(ERX_ADCCAL_PH_SWEEP, 10 * NSLICE + 200);
  check_readback("after a soft reset in mid-write-pass");
  wait_sweeps(2);

  // rst_n in mid-sweep, then the loop is enabled again
  wait_phase(ERX_ADCCAL_PH_SWEEP);
  wait_cycles(20 + random.below(100));
  reset_block(2 + random.below(3));
  wait_phase(ERX_ADCCAL_PH_IDLE, 10 * NSLICE + 200);
  check_readback("after rst_n in mid-sweep");
  configure(8, shifts(4, 4, 1), 32);
  start_block();
  wait_sweeps(2);

  // rst_n in mid-write-pass
  ready_probability = 0.3;
  wait_phase(ERX_ADCCAL_PH_WRITE);
  wait_cycles(2 + random.below(NSLICE));
  reset_block(2);
  ready_probability = 1.0;
  wait_phase(ERX_ADCCAL_PH_IDLE, 10 * NSLICE + 200);
  check_readback("after rst_n in mid-write-pass");
  read_reg(ERX_ADCCAL_REG_CTRL, data);
  check(data == ERX_ADCCAL_RST_CTRL, $sformatf("CTRL %h after rst_n", data));
endtask

// C5: ONE SLICE FROZEN, ONE AT A BOUND
// The gain and skew kinds stop re-centring while a slice is pinned, so the
// other slices follow the pinned one and their spread must still reach the
// targets. The frozen slice sits 3 codes off its ideal trims, and the clipped
// slice's gain error lies 0.4 % beyond its bound, so that following it stays
// within the other slices' range.
task automatic test_c5_pinned();
  int frozen;
  int clipped;
  int reached;
  longint reached_cycle;
  int sweeps;
  int gain_code;
  int skew_code;
  bit [31:0] data;
  if (!$value$plusargs("sweeps=%d", sweeps)) sweeps = 60;
  random_mismatch(3.0, 4.0, 2.0);
  frozen = 1 + random.below(NSLICE / 2 - 1);
  clipped = NSLICE / 2 + random.below(NSLICE / 2);
  adc.gain_error[clipped] = 0.044;
  gain_code = int'(adc.gain_error[frozen] / 0.002) + 3;
  skew_code = int'(adc.skew[frozen] / 0.001) - 3;
  excluded = new[NSLICE];
  excluded[frozen] = 1;
  excluded[clipped] = 1;
  configure(12, shifts(5, 5, 1), 64);
  write_reg(ERX_ADCCAL_REG_BOUND_GAIN, bound(-20, 20));
  write_reg(ERX_ADCCAL_REG_SLICE_INDEX, 32'(frozen));
  write_reg(ERX_ADCCAL_REG_TRIM_WRITE, trim_data(1, gain_code));
  write_reg(ERX_ADCCAL_REG_TRIM_WRITE, trim_data(2, skew_code));
  write_reg(ERX_ADCCAL_REG_FREEZE_WRITE, 32'h6);
  write_reg(ERX_ADCCAL_REG_IRQ_ENABLE, 32'h1 << ERX_ADCCAL_IRQ_BOUND);
  start_block();
  converge(sweeps, "c5", reached, reached_cycle);
  $display("RESULT residual without the pinned slices %s", residual_text());
  check(reached > 0, $sformatf("the unpinned slices did not reach the targets: %s", residual_text()));
  check(adc.trim[TRIM_GAIN][frozen] == gain_code && adc.trim[TRIM_SKEW][frozen] == skew_code,
        "the frozen slice's trims moved");
  check(adc.trim[TRIM_GAIN][clipped] == 20, $sformatf("the clipped slice's gain code is %0d, not at its bound",
                                                     adc.trim[TRIM_GAIN][clipped]));
  read_reg(ERX_ADCCAL_REG_STATUS, data);
  check(data[ERX_ADCCAL_STATUS_PINNED_LSB+1] && data[ERX_ADCCAL_STATUS_PINNED_LSB+2], $sformatf(
        "STATUS.PINNED %b with a frozen and a clipped slice", data[ERX_ADCCAL_STATUS_PINNED_LSB+:3]));
  check(irq === 1'b1, "no BOUND interrupt with a slice at its bound");
endtask

// THE ADC HOLDS READY LOW
task automatic test_ready_low();
  bit [31:0] data;
  int hold;
  if (!$value$plusargs("hold=%d", hold)) hold = 20000;
  random_mismatch(3.0, 4.0, 2.0);
  configure(8, shifts(4, 4, 1), 32);
  write_reg(ERX_ADCCAL_REG_CFG_STALL, 1000);
  write_reg(ERX_ADCCAL_REG_IRQ_ENABLE, 32'h1 << ERX_ADCCAL_IRQ_STALL);
  start_block();
  wait_sweeps(1);
  wait_phase(ERX_ADCCAL_PH_WRITE);
  wait_cycles(1 + random.below(4));
  ready_hold_low = 1;
  wait_cycles(hold);
  check(phase_now() == ERX_ADCCAL_PH_WRITE, $sformatf("phase %0d while the ADC holds ready low", phase_now()));
  read_reg(ERX_ADCCAL_REG_STATUS, data);
  check(data[ERX_ADCCAL_STATUS_STALLED], "STATUS.STALLED clear while the ADC holds ready low");
  check(irq === 1'b1, "no STALL interrupt while the ADC holds ready low");

  ready_hold_low = 0;
  wait_phase(ERX_ADCCAL_PH_SWEEP, 4 * NSLICE + 200);
  write_reg(ERX_ADCCAL_REG_IRQ_RAW, 32'h7);
  read_reg(ERX_ADCCAL_REG_STATUS, data);
  check(!data[ERX_ADCCAL_STATUS_STALLED], "STATUS.STALLED set after the ADC accepted the request");
  wait_sweeps(2);
  check_readback("after a long ready-low");
endtask

// EVERY INTERRUPT
task automatic test_irq();
  bit [31:0] data;
  configure(8, shifts(4, 4, 4), 32);
  write_reg(ERX_ADCCAL_REG_CFG_CONV, 32'd63 | 32'd3 << ERX_ADCCAL_CONV_SWEEPS_LSB);
  write_reg(ERX_ADCCAL_REG_CFG_STALL, 200);
  random_mismatch(3.0, 4.0, 2.0);
  adc.offset[0] = 6.0;
  write_reg(ERX_ADCCAL_REG_BOUND_OFFSET, bound(-8, 8));

  // disabled events set IRQ_RAW without irq
  start_block();
  wait_sweeps(4);
  wait_phase(ERX_ADCCAL_PH_SETTLE);
  read_reg(ERX_ADCCAL_REG_IRQ_RAW, data);
  check(data[ERX_ADCCAL_IRQ_CONVERGED], "no CONVERGED event after 4 sweeps with a step limit of 63 codes");
  check(data[ERX_ADCCAL_IRQ_BOUND], "no BOUND event with a slice beyond its offset bound");
  check(irq === 1'b0, "irq with every interrupt disabled");
  read_reg(ERX_ADCCAL_REG_STATUS, data);
  check(data[ERX_ADCCAL_STATUS_CONVERGED], "STATUS.CONVERGED clear");
  check(data[ERX_ADCCAL_STATUS_CONV_LSB+:8] >= 3, "STATUS.CONV_COUNT below CONV_SWEEPS");

  // enable, status, clear
  for (int bit_index = 0; bit_index < 2; bit_index++) begin
    write_reg(ERX_ADCCAL_REG_IRQ_ENABLE, 32'h1 << bit_index);
    wait_cycles(2);
    check(irq === 1'b1, $sformatf("irq low with IRQ_RAW bit %0d set and enabled", bit_index));
    expect_reg(ERX_ADCCAL_REG_IRQ_STATUS, 32'h1 << bit_index);
    write_reg(ERX_ADCCAL_REG_IRQ_ENABLE, 0);
  end
  write_reg(ERX_ADCCAL_REG_IRQ_RAW, 32'h1 << ERX_ADCCAL_IRQ_CONVERGED);
  read_reg(ERX_ADCCAL_REG_IRQ_RAW, data);
  check(!data[ERX_ADCCAL_IRQ_CONVERGED], "CONVERGED not cleared by a W1C write");

  // STALL
  write_reg(ERX_ADCCAL_REG_IRQ_ENABLE, 32'h1 << ERX_ADCCAL_IRQ_STALL);
  wait_phase(ERX_ADCCAL_PH_WRITE);
  ready_hold_low = 1;
  wait_cycles(150);
  check(irq === 1'b0, "STALL interrupt before the limit");
  wait_cycles(100);
  check(irq === 1'b1, "no STALL interrupt past the limit");
  ready_hold_low = 0;
  wait_cycles(10);
  write_reg(ERX_ADCCAL_REG_IRQ_RAW, 32'h7);
  wait_cycles(2);
  check(irq === 1'b0, "irq after every IRQ_RAW bit was cleared");

  // the converged count after a soft reset
  soft_reset_pulse();
  wait_sweeps(1);
  wait_phase(ERX_ADCCAL_PH_SETTLE);
  read_reg(ERX_ADCCAL_REG_STATUS, data);
  $display("RESULT CONV_COUNT %0d one sweep after a soft reset", data[ERX_ADCCAL_STATUS_CONV_LSB+:8]);

  // the converged count restarts when a step is too large
  write_reg(ERX_ADCCAL_REG_CFG_CONV, 32'd0 | 32'd200 << ERX_ADCCAL_CONV_SWEEPS_LSB);
  wait_sweeps(2);
  read_reg(ERX_ADCCAL_REG_SWEEP_COUNT, data);
  check(data >= 6, $sformatf("SWEEP_COUNT %0d after 6 sweeps", data));
  write_reg(ERX_ADCCAL_REG_CTRL, RUN_CTRL & ~32'h1);
  wait_phase(ERX_ADCCAL_PH_IDLE, 100000);
endtask

// EACH RESET ALONE IN MID-TRAFFIC
// The APB master keeps a transfer queued while the reset ends, so the first
// access falls in the first cycle after the release.
task automatic test_reset_traffic();
  bit [31:0] data;
  erx_tb_apb_request request;
  random_mismatch(3.0, 4.0, 2.0);
  configure(8, shifts(4, 4, 1), 32);
  start_block();
  wait_sweeps(1);
  wait_phase(ERX_ADCCAL_PH_SWEEP);
  wait_cycles(30);

  // rst_n with a read of SLICE_INDEX queued
  write_reg(ERX_ADCCAL_REG_SLICE_INDEX, 3);
  reset_request = 1;
  wait_cycles(3);
  request = apb.post(0, ERX_ADCCAL_REG_CFG_SETTLE);
  reset_request = 0;
  apb.wait_done(request);
  check(!request.slverr && request.rdata == ERX_ADCCAL_RST_CFG_SETTLE, $sformatf(
        "first access after rst_n: PSLVERR %0d data %h", request.slverr, request.rdata));
  expect_reg(ERX_ADCCAL_REG_SLICE_INDEX, 0);
  wait_phase(ERX_ADCCAL_PH_IDLE, 10 * NSLICE + 200);
  check_readback("after rst_n in mid-traffic");

  // soft reset with a datapath access right after it ends
  configure(8, shifts(4, 4, 1), 32);
  start_block();
  wait_sweeps(1);
  wait_phase(ERX_ADCCAL_PH_SWEEP);
  wait_cycles(40);
  write_reg(ERX_ADCCAL_REG_CTRL, RUN_CTRL | 32'h1 << ERX_ADCCAL_CTRL_SOFT_RESET);
  wait_cycles(5);
  void'(apb.post(1, ERX_ADCCAL_REG_CTRL, RUN_CTRL));
  request = apb.post(0, ERX_ADCCAL_REG_STATUS);
  apb.wait_done(request);
  check(!request.slverr, "STATUS read right after the soft reset ended completed with PSLVERR");
  check(request.rdata[2:0] == ERX_ADCCAL_PH_CLEAR, $sformatf("phase %0d right after the soft reset",
                                                            request.rdata[2:0]));
  wait_phase(ERX_ADCCAL_PH_SWEEP, 10 * NSLICE + 200);
  check_readback("after the soft reset in mid-traffic");
  wait_sweeps(1);
endtask

// REQUESTS THAT MEET
// The collision rows of the interface document. Where the outcome is exact
// the testbench checks it, and the model checks every row.
task automatic test_collide();
  bit [31:0] data;
  erx_tb_apb_request request;
  random_mismatch(3.0, 4.0, 2.0);
  configure(8, shifts(4, 4, 2), 32);
  start_block();
  wait_sweeps(1);

  // TRIM_WRITE during MEASURE waits for APPLY and replaces the sweep's update
  wait_phase(ERX_ADCCAL_PH_MEASURE);
  write_reg(ERX_ADCCAL_REG_SLICE_INDEX, 32'(NSLICE - 1));
  check(phase_now() == ERX_ADCCAL_PH_WRITE || phase_now() == ERX_ADCCAL_PH_SETTLE, $sformatf(
        "SLICE_INDEX write during MEASURE completed in phase %0d", phase_now()));
  wait_phase(ERX_ADCCAL_PH_MEASURE);
  write_reg(ERX_ADCCAL_REG_TRIM_WRITE, trim_data(TRIM_GAIN, 13));
  wait_phase(ERX_ADCCAL_PH_SETTLE);
  check(adc.trim[TRIM_GAIN][NSLICE-1] == 13, $sformatf("slice %0d gain code %0d after a write during MEASURE",
                                                        NSLICE - 1, adc.trim[TRIM_GAIN][NSLICE-1]));

  // TRIM_WRITE during a slow write pass, in this pass or the next
  ready_probability = 0.3;
  wait_phase(ERX_ADCCAL_PH_WRITE);
  wait_cycles(3);
  write_reg(ERX_ADCCAL_REG_SLICE_INDEX, 32'(NSLICE / 2));
  write_reg(ERX_ADCCAL_REG_TRIM_WRITE, trim_data(TRIM_OFFSET, -11));
  ready_probability = 1.0;
  wait_phase(ERX_ADCCAL_PH_SWEEP);
  wait_sweeps(1);
  wait_phase(ERX_ADCCAL_PH_SWEEP);
  check_readback("after a software write during a write pass");

  // CFG_ROUND in mid-round, the shifts and bounds in mid-update
  wait_cycles(100);
  write_reg(ERX_ADCCAL_REG_CFG_ROUND, round_config(9, 8, los_minimum()));
  wait_phase(ERX_ADCCAL_PH_MEASURE);
  write_reg(ERX_ADCCAL_REG_CFG_SHIFT, shifts(3, 3, 3));
  write_reg(ERX_ADCCAL_REG_BOUND_OFFSET, bound(-1, 1));
  wait_phase(ERX_ADCCAL_PH_SETTLE);
  wait_sweeps(1);
  read_reg(ERX_ADCCAL_REG_CNT_CLIP_OFFSET, data);
  check(data != 0, "no offset clip after bounds of -1..1");
  write_reg(ERX_ADCCAL_REG_BOUND_OFFSET, ERX_ADCCAL_RST_BOUND);

  // ENABLE cleared and set again during APPLY has no effect
  wait_phase(ERX_ADCCAL_PH_APPLY);
  write_reg(ERX_ADCCAL_REG_CTRL, RUN_CTRL & ~32'h1);
  write_reg(ERX_ADCCAL_REG_CTRL, RUN_CTRL);
  wait_phase(ERX_ADCCAL_PH_SETTLE, 4 * NSLICE + 64);

  // ENABLE cleared in mid-round abandons it, and setting it again runs INIT
  wait_phase(ERX_ADCCAL_PH_SWEEP);
  wait_cycles(50);
  write_reg(ERX_ADCCAL_REG_CTRL, RUN_CTRL & ~32'h1);
  wait_phase(ERX_ADCCAL_PH_IDLE, 8);
  wait_cycles(600);
  write_reg(ERX_ADCCAL_REG_CTRL, RUN_CTRL);
  wait_phase(ERX_ADCCAL_PH_INIT, 8);
  wait_phase(ERX_ADCCAL_PH_SWEEP, 4 * NSLICE + 200);
  check_readback("after ENABLE set again");

  // SLICE_INDEX read and an estimate write of the same slice
  request = apb.post(1, ERX_ADCCAL_REG_SLICE_INDEX, 32'h0);
  apb.wait_done(request);
  wait_sweeps(1);
endtask

// ENABLE CLEARED IN THE SKEW STREAM
// The stream of e_s follows the write of the last slice of the sweep's last
// group. Clearing ENABLE in it stops the stream at the slice being read, with
// no est_sweep_done, and the model checks that no late write or done pulse
// reaches the next sweep. The CTRL write lands about four slices after the
// wait, so the first four passes cut the stream from near its start to near
// its end. The last pass clears ENABLE in MEASURE, where it has no effect.
task automatic test_stream_cut();
  random_mismatch(3.0, 4.0, 2.0);
  configure(8, shifts(4, 4, 2), 32);
  start_block();
  wait_sweeps(1);
  for (int n = 0; n <= 4; n++) begin
    wait_phase(ERX_ADCCAL_PH_SWEEP);
    do wait_cycles(1);
    while (!(dut.trc_est_wr_valid && int'(dut.trc_est_wr_slice) == NSLICE - 1 && dut.trc_est_wr_mask[0]));
    wait_cycles(((n < 4) ? n * (NSLICE - 4) / 4 : NSLICE + 4) + int'(random.below(3)));
    write_reg(ERX_ADCCAL_REG_CTRL, RUN_CTRL & ~32'h1);
    wait_phase(ERX_ADCCAL_PH_IDLE, 8 * NSLICE + 200);
    wait_cycles(50 + int'(random.below(50)));
    write_reg(ERX_ADCCAL_REG_CTRL, RUN_CTRL);
    wait_sweeps(1);
  end
  check_readback("after ENABLE cleared in the skew stream");
endtask

// STALL_LIMIT LOWERED BELOW THE WAIT
// The ADC holds trim_ready low from reset, so the first request of the
// initial pass waits. A STALL_LIMIT written below its wait must give exactly
// one stall event for that request, and STATUS.STALLED must hold until the
// request is accepted.
task automatic test_stall_lowered();
  bit [31:0] data;
  longint waiting;
  longint written;
  longint raised;
  ready_hold_low = 1;
  write_reg(ERX_ADCCAL_REG_CFG_STALL, 1000);
  write_reg(ERX_ADCCAL_REG_IRQ_ENABLE, 32'h1 << ERX_ADCCAL_IRQ_STALL);
  waiting = -1;
  for (int i = 0; i < 10 * NSLICE + 100 && waiting < 0; i++) begin
    if (trim_valid === 1'b1) waiting = cycle;
    else wait_cycles(1);
  end
  check(waiting >= 0, $sformatf("no trim request from the initial pass, phase %0d", phase_now()));
  if (waiting < 0) return;
  check(phase_now() == ERX_ADCCAL_PH_INIT, $sformatf("first request in phase %0d, not INIT", phase_now()));
  while (cycle < waiting + 10) wait_cycles(1);
  check(irq === 1'b0, "STALL interrupt before STALL_LIMIT was lowered");

  write_reg(ERX_ADCCAL_REG_CFG_STALL, 3);
  wait_cycles(1);
  written = cycle;
  raised = -1;
  for (int i = 0; i < 40 && raised < 0; i++) begin
    if (irq === 1'b1) raised = cycle;
    else wait_cycles(1);
  end
  check(accepted_count == 0, $sformatf("%0d trims accepted with trim_ready low", accepted_count));
  if (raised < 0)
    error($sformatf("no STALL interrupt within 40 cycles of STALL_LIMIT 3 written at edge %0d, wait %0d cycles",
                    written, written - waiting));
  else
    check(raised <= written + 2, $sformatf("STALL interrupt in cycle %0d, STALL_LIMIT 3 written at edge %0d", raised,
                                           written));
  read_reg(ERX_ADCCAL_REG_STATUS, data);
  check(data[ERX_ADCCAL_STATUS_STALLED], "STATUS.STALLED clear with the request waiting past STALL_LIMIT");
  read_reg(ERX_ADCCAL_REG_IRQ_RAW, data);
  check(data[ERX_ADCCAL_IRQ_STALL], "IRQ_RAW.STALL clear with the request waiting past STALL_LIMIT");

  // one event per request
  write_reg(ERX_ADCCAL_REG_IRQ_RAW, 32'h1 << ERX_ADCCAL_IRQ_STALL);
  while (cycle < written + 40) wait_cycles(1);
  check(trim_valid === 1'b1, "trim request withdrawn while trim_ready was low");
  read_reg(ERX_ADCCAL_REG_IRQ_RAW, data);
  check(!data[ERX_ADCCAL_IRQ_STALL], "second STALL event for the same request");
  read_reg(ERX_ADCCAL_REG_STATUS, data);
  check(data[ERX_ADCCAL_STATUS_STALLED], "STATUS.STALLED cleared before the request was accepted");

  ready_hold_low = 0;
  wait_phase(ERX_ADCCAL_PH_IDLE, 10 * NSLICE + 200);
  read_reg(ERX_ADCCAL_REG_STATUS, data);
  check(!data[ERX_ADCCAL_STATUS_STALLED], "STATUS.STALLED set after the request was accepted");
  check_readback("after the stalled initial pass");
endtask

task automatic run_test(string name);
  case (name)
    "regs": test_regs();
    "converge": test_converge();
    "c1_traffic": test_c1_traffic();
    "c2_vga": test_c2_vga();
    "c3_software": test_c3_software();
    "c4_reset": test_c4_reset();
    "c5_pinned": test_c5_pinned();
    "ready_low": test_ready_low();
    "irq": test_irq();
    "reset_traffic": test_reset_traffic();
    "collide": test_collide();
    "stream_cut": test_stream_cut();
    "stall_lowered": test_stall_lowered();
    default: error($sformatf("unknown test %s", name));
  endcase
endtask
