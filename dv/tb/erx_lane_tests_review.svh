// END OF EACH ZEROING SWEEP
// STATUS is read back to back across the end of the sweep after rst_n, a
// soft reset and a clear, starting once on an even and once on an odd cycle,
// so that every cycle around the busy edge is sampled. The model checks the
// read data.
task automatic status_burst(int reads);
  erx_tb_apb_request request;
  for (int i = 0; i < reads; i++) request = apb.post(0, ERX_REG_STATUS);
  apb.wait_done(request);
endtask

task automatic test_sweep_end();
  setup_fixed(0);
  wait_cycles(300);
  apb.idle_cycles = 0;
  for (int phase = 0; phase < 2; phase++) begin
    // rst_n
    reset_request = 1;
    wait_cycles(2);
    reset_request = 0;
    recenter_phase();
    wait_cycles(100 + phase);
    status_burst(24);

    // soft reset
    write_reg(ERX_REG_CTRL, 32'h1 << ERX_CTRL_SOFT_RESET);
    wait_cycles(3);
    write_reg(ERX_REG_CTRL, 0);
    wait_cycles(100 + phase);
    status_burst(24);

    // clear
    command(ERX_CMD_HIST_CLEAR);
    wait_cycles(100 + phase);
    status_burst(24);
  end
endtask
