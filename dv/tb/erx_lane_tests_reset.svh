// FIRST EDGES AFTER A RESET
// Each part starts the lane from a reset and runs the unit under test within
// the first edges after the release, where a wrong reset value still shows.
// The bit-true model checks the traces and every APB read.
localparam bit [31:0] START_IRQ_ALL = (32'h1 << ERX_IRQ_W) - 1;

function automatic bit [31:0] los_config(int los_min, int los_blocks);
  bit [31:0] value;
  value = ERX_RST_CFG_LOS;
  value[15:8] = 8'(los_min);
  value[23:16] = 8'(los_blocks);
  return value;
endfunction

task automatic test_reset_start();
  bit [31:0] data;

  // rst_n without signal
  // The silence run starts at the release, so the LOS event falls on a fixed
  // edge. LOS_BLOCKS is raised first to leave time to enable the interrupt.
  quiet = 1;
  reset_lane(2 + random.below(3));
  read_reg(ERX_REG_IRQ_RAW, data);
  check((data & ~(32'h1 << ERX_IRQ_LOS)) == 0, $sformatf("IRQ_RAW %h after rst_n without signal", data));
  expect_reg(ERX_REG_SNR, 0);
  write_reg(ERX_REG_CFG_LOS, los_config(16, 200));
  write_reg(ERX_REG_IRQ_RAW, START_IRQ_ALL);
  write_reg(ERX_REG_IRQ_ENABLE, 32'h1 << ERX_IRQ_LOS);
  command(ERX_CMD_CNT_SNAP);
  for (int k = 0; k < 7; k++) expect_reg(ERX_REG_CNT_FFE_SAT + 12'(4 * k), 0);
  check(irq === 1'b0, "LOS interrupt before 200 words without signal");
  wait_cycles(250);
  check(irq === 1'b1, "no LOS interrupt after 250 words without signal");
  read_reg(ERX_REG_STATUS, data);
  check(data[ERX_STATUS_LOS], "STATUS.LOS clear after 250 words without signal");
  write_reg(ERX_REG_IRQ_ENABLE, 0);

  // rst_n with signal
  // One sample at or above LOS_MAG per word is signal, so the run without
  // signal never reaches LOS_BLOCKS.
  quiet = 0;
  reset_lane(2 + random.below(3));
  recenter_phase();
  write_reg(ERX_REG_CFG_LOS, los_config(1, 200));
  wait_cycles(250);
  read_reg(ERX_REG_STATUS, data);
  check(!data[ERX_STATUS_LOS], "STATUS.LOS set with signal present");
  read_reg(ERX_REG_IRQ_RAW, data);
  check(!data[ERX_IRQ_LOS], "LOS interrupt with signal present");

  // soft reset under manual adaptation
  // The adaptation keeps running through the release, so the first blocks
  // after it write the bank, with no LOAD to open a discard window.
  setup_fixed(0);
  quiet_begin();
  write_reg(ERX_REG_MANUAL, 32'h1 << ERX_MAN_CDR_RUN | 32'h1 << ERX_MAN_TAP_EN | 32'h1 << ERX_MAN_ALPHA_EN |
            32'h1 << ERX_MAN_LEVEL_EN | 32'h1 << ERX_MAN_THR_EN);
  quiet_end();
  wait_cycles(300);
  for (int round = 0; round < 2; round++) begin
    write_reg(ERX_REG_CTRL, 32'h1 << ERX_CTRL_MANUAL | 32'h1 << ERX_CTRL_SOFT_RESET);
    wait_cycles(5 + random.below(20));
    write_reg(ERX_REG_CTRL, 32'h1 << ERX_CTRL_MANUAL);
    wait_cycles(200);
    command(ERX_CMD_CNT_SNAP);
    for (int k = 0; k < 7; k++) read_reg(ERX_REG_CNT_FFE_SAT + 12'(4 * k), data);
  end
endtask
