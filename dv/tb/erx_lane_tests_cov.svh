// MAIN-CURSOR POSITIONS
// The fixed set is moved along the taps with the main cursor, so the lane
// equalizes as before. Taps moved past either end are dropped, and those of
// the committed sets are at most 2 in size.
task automatic test_cursor();
  int cursor;
  int shift;
  int moved[24];
  if (!$value$plusargs("cursor=%d", cursor)) cursor = fixed_main_cursor;
  shift = cursor - fixed_main_cursor;
  moved = fixed_coef;
  for (int k = 0; k < ERX_TAPS; k++) begin
    moved[k] = (k - shift >= 0 && k - shift < ERX_TAPS) ? fixed_coef[k-shift] : 0;
  end
  fixed_coef = moved;
  fixed_main_cursor = cursor;
  setup_fixed(0);
  check(dut.seq_main_cursor == 3'(cursor), $sformatf("main cursor %0d not taken", cursor));
  settle_and_check(1200, 1000);
endtask

// DECIMATION
// Fixed set first, then every coefficient group adapts at D = 8 · 2^v with
// the loop closed.
task automatic test_decimation();
  int code;
  if (!$value$plusargs("decimation=%d", code)) code = 0;
  setup_fixed(0);
  wait_cycles(600);

  quiet_begin();
  write_reg(ERX_REG_CFG_FFE, 32'(fixed_main_cursor) | 32'(fixed_unit) << 8 | 32'(code) << 16);
  write_reg(ERX_REG_MANUAL, 32'h1 << ERX_MAN_CDR_RUN | 32'h1 << ERX_MAN_MLSE_DEC | 32'h1 << ERX_MAN_TAP_EN |
            32'h1 << ERX_MAN_ALPHA_EN | 32'h1 << ERX_MAN_LEVEL_EN | 32'h1 << ERX_MAN_THR_EN);
  quiet_end();
  check(dut.seq_decimation == 2'(code), $sformatf("decimation code %0d not taken", code));
  settle_and_check(1500, 1000);
endtask
