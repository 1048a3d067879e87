// LOS_BLOCKS LOWERED BELOW THE RUN
// Valid all-zero words carry no signal, so the run without signal grows by one
// word a cycle while CTRL.ENABLE is clear. A LOS_BLOCKS written below the run
// at edge e asserts loss of signal at once, with the LOS event in cycle e. So
// IRQ_RAW.LOS must be set at edge e + 1, the edge at which an active state
// would enter LOS_HOLD, and irq must rise in cycle e + 1.
localparam int SILENT_RUN = 60;  // words without signal before the limit drops

function automatic bit [31:0] silence_config(int blocks);
  return 32'd8 | 32'd1 << 8 | 32'(blocks) << 16 | 32'd4 << 24;
endfunction

task automatic silence_start();
  constant_enable = 1;
  constant_value = 0;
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
    check(raised == written + 1, $sformatf("%s: irq rose in cycle %0d, LOS_BLOCKS 10 written at edge %0d", where,
                                           raised, written));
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
  check(!request.rdata[ERX_STATUS_LOS] && request.rdata[2:0] == ERX_ST_IDLE,
        $sformatf("first STATUS read after the soft reset %h, expected IDLE without LOS", request.rdata));
  lower_los_blocks(released + 3, "after the soft reset");
endtask

task automatic run_test_seq(string name, output bit found);
  found = 1;
  case (name)
    "los_lowered": test_los_lowered();
    "los_lowered_rst_n": test_los_lowered_rst_n();
    "los_lowered_soft": test_los_lowered_soft();
    default: found = 0;
  endcase
endtask
