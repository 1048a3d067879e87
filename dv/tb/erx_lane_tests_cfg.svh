// CONFIGURATION WRITES UNDER TRAFFIC
// Every write lands while valid blocks are in flight. The model replays the
// same writes, so the trace comparison checks the edge or block at which
// each field takes effect.

// reads whose data and error the model checks
task automatic read_unchecked(bit [11:0] address);
  bit [31:0] data;
  bit slverr;
  apb.read(address, data, slverr, 3'(random.below(8)));
endtask

function automatic int near(int centre, int span, int low, int high);
  int value;
  value = centre + random.below(2 * span + 1) - span;
  return value < low ? low : (value > high ? high : value);
endfunction

function automatic bit [31:0] random_ffe();
  int cursor;
  cursor = near(fixed_main_cursor, 1, 2, 5);
  return 32'(cursor) | 32'(near(fixed_unit, 2, 1, 40)) << 8 | 32'(random.below(4)) << 16;
endfunction

function automatic bit [31:0] random_cdr();
  bit [31:0] value;
  value = cdr_config();
  for (int field = 0; field < 4; field++) value[4*field+:4] = 4'(near(int'(value[4*field+:4]), 1, 0, 15));
  value[23:16] = 8'(random.below(NSYM / 4 + 1));
  return value;
endfunction

function automatic bit [31:0] random_pin();
  int target;
  target = near(fixed_coef[fixed_main_cursor-1], 3, -512, 511);
  return 32'(target) & 32'h3ff | 32'(random.below(5)) << 16 | 32'(random.below(4)) << 24;
endfunction

function automatic bit [31:0] random_mu();
  bit [31:0] value;
  value = 0;
  for (int field = 0; field < 8; field++) value[4*field+:3] = 3'(random.below(5));
  return value;
endfunction

function automatic bit [31:0] random_agc(int tolerance);
  return 32'(near(fixed_agc_mag, 2, 1, 63)) | 32'(near(fixed_agc_target, 2, 0, 128)) << 8 |
      32'(random.below(4)) << 16 | 32'(tolerance) << 20 | 32'(near(32, 2, 0, 63)) << 24;
endfunction

function automatic bit [31:0] random_los();
  return 32'(near(8, 4, 1, 63)) | 32'(random.below(scaled(16, 2) + 1)) << 8 | 32'(near(16, 8, 1, 255)) << 16 |
      32'(near(16, 8, 1, 255)) << 24;
endfunction

function automatic bit [31:0] random_lock();
  return 32'(random.below(3)) | 32'(near(16, 12, 0, 255)) << 4 | 32'(random.below(4)) << 12 |
      32'(random.below(4)) << 16;
endfunction

function automatic bit [31:0] random_acq();
  return 32'(random.below(4)) | 32'(random.below(5)) << 4 | 32'(random.below(6)) << 8 | 32'(random.below(8)) << 12 |
      32'(near(8, 8, 0, 255)) << 16;
endfunction

function automatic bit [31:0] random_mon();
  return 32'(random.below(4) != 0) | 32'(near(9, 2, 6, 22)) << 4 | 32'(random.below(4) != 0) << 12 |
      32'(near(8, 6, 0, 4095)) << 16;
endfunction

function automatic bit [31:0] random_bound(int k);
  int value;
  int low;
  int high;
  value = $signed(bank_field(k)) >>> fraction_bits(k);
  if (k == ERX_K_ALPHA) value = int'(bank_field(k) >> fraction_bits(k));
  low = value - random.below(4);
  high = value + random.below(4);
  if (random.below(8) == 0) low = high + 1;  // LO above HI
  return 32'(low) & 32'h3ff | (32'(high) & 32'h3ff) << 16;
endfunction

function automatic bit [31:0] random_manual();
  bit [31:0] value;
  value = 32'(random.below(1 << ERX_MAN_W));
  value[ERX_MAN_CDR_RUN] = 1'b1;
  return value;
endfunction

// manual mode or enabled, with the adaptation hold and the pin at random
function automatic bit [31:0] random_ctrl(bit manual);
  bit [31:0] value;
  value = manual ? 32'h1 << ERX_CTRL_MANUAL : 32'h1 << ERX_CTRL_ENABLE;
  if (random.below(4) == 0) value |= 32'h1 << ERX_CTRL_ADAPT_HOLD;
  if (random.below(4) != 0) value |= 32'h1 << ERX_CTRL_PIN_EN;
  return value;
endfunction

// one write from each group in turn, with random gaps and some reads
task automatic write_groups(int rounds, bit with_ffe);
  int group;
  int k;
  for (int round = 0; round < rounds; round++) begin
    wait_cycles(random.below(24));
    group = random.below(19);
    case (group)
      0: if (with_ffe) write_reg(ERX_REG_CFG_FFE, random_ffe());
      1: write_reg(ERX_REG_CFG_CDR, random_cdr());
      2: write_reg(ERX_REG_CFG_PIN, random_pin());
      3: write_reg(ERX_REG_CFG_MU, random_mu());
      4: write_reg(ERX_REG_CFG_AGC, random_agc(random.below(16)));
      5: write_reg(ERX_REG_CFG_LOS, random_los());
      6: write_reg(ERX_REG_CFG_LOCK, random_lock());
      7: begin
        write_reg(ERX_REG_ERR_MAX, 32'(random.below(scaled(ERX_RST_ERR_MAX, 4) * 2)));
        write_reg(ERX_REG_PV_MAX, 32'(random.below(1 << 20)));
      end
      8: write_reg(ERX_REG_CFG_ACQ, random_acq());
      9: write_reg(ERX_REG_TIMEOUT0 + 12'(4 * random.below(3)), 32'(near(4, 3, 0, 8)) | 32'(near(4, 3, 0, 8)) << 16);
      10: write_reg(ERX_REG_RETRY_LIMIT, 32'(random.below(8)));
      11: write_reg(ERX_REG_FREEZE, 32'(random.below(1 << 24)) & 32'(random.below(1 << 24)));
      12: write_reg(ERX_REG_CFG_MON, random_mon());
      13: begin
        write_reg(ERX_REG_HIST_LEN, 32'(random.below(64)));
        write_reg(ERX_REG_HIST_CTRL, 32'(random.below(2)));
      end
      14: begin
        write_reg(ERX_REG_HIST_ADDR, 32'(random.below(512)));
        read_unchecked(ERX_REG_HIST_DATA);
      end
      15: begin
        k = random.below(24);
        write_reg(ERX_REG_BOUND0 + 12'(4 * k), random_bound(k));
      end
      16: if (with_ffe) write_reg(ERX_REG_MANUAL, random_manual());
      17: write_reg(ERX_REG_CTRL, random_ctrl(with_ffe));
      18: write_reg(ERX_REG_IRQ_ENABLE, 32'(random.below(1 << ERX_IRQ_W)));
      default: ;
    endcase
    if (random.below(4) == 0) read_unchecked(ERX_REG_STATUS);
    if (random.below(8) == 0) read_unchecked(ERX_REG_IRQ_RAW);
    if (random.below(8) == 0) read_unchecked(ERX_REG_SNR);
    if (random.below(8) == 0) read_unchecked(ERX_REG_AGC_STATUS);
  end
endtask

task automatic restore_bounds();
  for (int k = 0; k < 24; k++) begin
    if (k < ERX_K_THR0) write_reg(ERX_REG_BOUND0 + 12'(4 * k), 32'h01ff_0200);
    else if (k == ERX_K_ALPHA) write_reg(ERX_REG_BOUND0 + 12'(4 * k), 32'h0030_0000);
    else write_reg(ERX_REG_BOUND0 + 12'(4 * k), 32'h00ff_0100);
  end
endtask

task automatic test_cfg_traffic();
  longint reached;

  // manual mode, every loop and adaptation group running
  setup_fixed(1);
  write_reg(ERX_REG_CTRL, 32'h1 << ERX_CTRL_MANUAL | 32'h1 << ERX_CTRL_PIN_EN);
  write_reg(ERX_REG_CFG_PIN, (ERX_RST_CFG_PIN & 32'hffff_fc00) | 32'(fixed_coef[fixed_main_cursor-1]) & 32'h3ff);
  write_reg(ERX_REG_IRQ_ENABLE, 32'h1ff);
  write_reg(ERX_REG_MANUAL, 32'h1 << ERX_MAN_CDR_RUN | 32'h1 << ERX_MAN_CDR_INTEGRATE | 32'h1 << ERX_MAN_AGC_RUN |
            32'h1 << ERX_MAN_AGC_LEVEL_HOLD | 32'h1 << ERX_MAN_TAP_EN | 32'h1 << ERX_MAN_ALPHA_EN |
            32'h1 << ERX_MAN_LEVEL_EN | 32'h1 << ERX_MAN_THR_EN | 32'h1 << ERX_MAN_MLSE_DEC);
  wait_cycles(600);
  write_groups(160, 1);

  // back to the fixed set, then the sequencer's registers in every state
  // it reaches
  restore_bounds();
  write_reg(ERX_REG_FREEZE, 0);
  write_reg(ERX_REG_CFG_MU, ERX_RST_CFG_MU);
  setup_auto();
  write_reg(ERX_REG_CFG_AGC, random_agc(15));
  write_groups(200, 0);
  write_reg(ERX_REG_TIMEOUT0, ERX_RST_TIMEOUT0);
  write_reg(ERX_REG_TIMEOUT1, ERX_RST_TIMEOUT1);
  write_reg(ERX_REG_TIMEOUT2, ERX_RST_TIMEOUT2);
  write_reg(ERX_REG_CFG_AGC, random_agc(15));
  command(ERX_CMD_RESTART);
  wait_state(3, 3000, reached);
  write_groups(120, 0);

  // frequency acquisition whose lock windows never pass, so it measures and
  // confirms while CFG_ACQ and CFG_LOCK change
  write_reg(ERX_REG_PV_MAX, 0);
  write_reg(ERX_REG_TIMEOUT1, ERX_RST_TIMEOUT1 & 32'hffff_0000 | 32'h0000_0100);
  write_reg(ERX_REG_CFG_LOCK, ERX_RST_CFG_LOCK & 32'hffff_fff0);
  write_reg(ERX_REG_CFG_AGC, random_agc(15));
  command(ERX_CMD_RESTART);
  wait_state(3, 3000, reached);
  for (int round = 0; round < 40; round++) begin
    wait_cycles(random.below(100));
    if (random.below(2) == 0) write_reg(ERX_REG_CFG_ACQ, random_acq());
    else write_reg(ERX_REG_CFG_LOCK, ERX_RST_CFG_LOCK & 32'hffff_fff0 | 32'(random.below(4)));
    read_unchecked(ERX_REG_CDR_INT);
  end
  wait_cycles(100);
endtask
