module erx_lane_tb;
  import erx_tb_pkg::*;
  import erx_tb_apb_pkg::*;

  parameter int NSYM = 128;

  `include "erx_params.vh"
  `include "erx_regs.vh"

  localparam int HFFE = (15 + NSYM - 1) / NSYM;
  localparam int WLO = (12 + NSYM - 1) / NSYM;
  localparam int SEG = (NSYM == 4) ? 4 : 8;
  localparam int LAT_CODE = 9;
  localparam int LAT_OUT = 25;
  localparam int HALF_PERIOD = 1205;
  localparam int RING = 256;
  localparam int PEAK_UI = 8;  // pulse peak in the case files
  localparam int QUIET_CYCLES = 32;

  // PORTS
  logic                clk;
  logic                rst_n;
  logic                adc_valid;
  logic [7*NSYM-1:0]   adc_data;
  logic [       6:0]   pi_code;
  logic [       5:0]   vga_code;
  logic                rx_valid;
  logic [2*NSYM-1:0]   rx_data;
  logic                rx_lock;
  logic                irq;

  erx_tb_apb_if apb_bus (.clk(clk));

  erx_lane #(
      .NSYM(NSYM)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .adc_valid  (adc_valid),
      .adc_data   (adc_data),
      .pi_code    (pi_code),
      .vga_code   (vga_code),
      .rx_valid   (rx_valid),
      .rx_data    (rx_data),
      .rx_lock    (rx_lock),
      .apb_psel   (apb_bus.psel),
      .apb_penable(apb_bus.penable),
      .apb_pwrite (apb_bus.pwrite),
      .apb_paddr  (apb_bus.paddr),
      .apb_pwdata (apb_bus.pwdata),
      .apb_pstrb  (apb_bus.pstrb),
      .apb_pprot  (apb_bus.pprot),
      .apb_prdata (apb_bus.prdata),
      .apb_pready (apb_bus.pready),
      .apb_pslverr(apb_bus.pslverr),
      .irq        (irq)
  );

  erx_tb_trace #(
      .NSYM(NSYM)
  ) trace (
      .clk       (clk),
      .rst_n     (rst_n),
      .adc_valid (adc_valid),
      .adc_data  (adc_data),
      .pi_code   (pi_code),
      .vga_code  (vga_code),
      .rx_valid  (rx_valid),
      .rx_data   (rx_data),
      .rx_lock   (rx_lock),
      .irq       (irq),
      .psel      (apb_bus.psel),
      .penable   (apb_bus.penable),
      .pwrite    (apb_bus.pwrite),
      .paddr     (apb_bus.paddr),
      .pwdata    (apb_bus.pwdata),
      .pstrb     (apb_bus.pstrb),
      .pprot     (apb_bus.pprot),
      .prdata    (apb_bus.prdata),
      .pready    (apb_bus.pready),
      .pslverr   (apb_bus.pslverr),
      .y_valid   (dut.trc_y_valid),
      .y         (dut.trc_y),
      .slc_valid (dut.trc_slc_valid),
      .slc_d     (dut.trc_slc_d),
      .slc_u     (dut.trc_slc_u),
      .pd_valid  (dut.trc_pd_valid),
      .pd_z      (dut.trc_pd_z),
      .pd_trans  (dut.trc_pd_trans),
      .cdr_phase (dut.trc_cdr_phase),
      .cdr_int   (dut.trc_cdr_int),
      .agc       (dut.trc_agc),
      .mlse_valid(dut.trc_mlse_valid),
      .mlse_d    (dut.trc_mlse_d),
      .bank      (dut.trc_bank),
      .bank_epoch(dut.trc_bank_epoch),
      .seq_state (dut.trc_seq_state),
      .acq_step  (dut.trc_acq_step),
      .ctr_phase (dut.trc_ctr_phase),
      .ctr_pick  (dut.trc_ctr_pick),
      .ctr_ref   (dut.trc_ctr_ref)
  );

  // SETTINGS
  string test_name;
  string cases_dir;
  string trace_dir;
  string pulse_name;
  int seed;
  int lext;
  longint max_cycles;
  real noise_sigma;
  real ppm;
  real start_phase;
  real phase_span;

  // DEVICE MODELS
  erx_tb_random random;
  erx_tb_channel channel;
  erx_tb_adc adc;
  erx_tb_pcs_sink sink;
  erx_tb_prbs_checker prbs_checker;
  erx_tb_apb_master apb;

  // STIMULUS CONTROL
  bit reset_request;
  bit valid_gaps;
  real gap_probability;
  int gap_longest;
  int gap_left;
  bit poke_enable;
  longint poke_block;
  int poke_slice;
  int poke_value;
  bit constant_enable;
  int constant_value;
  bit open_loop;
  bit quiet;
  bit window_enable;
  longint window_first;
  longint window_last;
  real signal_scale;

  // BOOKKEEPING
  longint cycle = -1;
  int errors;
  int checks;
  int code_history[$];
  int vga_history[$];
  byte samples[];
  bit [1:0] gray[];
  int last_code;
  bit last_code_ok;
  bit ring_word_ok[RING];
  bit ring_reset_edge[RING];
  longint release_edge;
  bit in_hard_reset;
  bit soft_reset_reg;
  bit soft_stages[2];  // CTRL.SOFT_RESET on its way to the datapath
  bit check_valid_rule;
  bit debug_apb;
  longint valid_rule_mismatches;
  longint rx_valid_count;
  real phase_error[$];  // sampling phase error per cycle, UI
  bit [16:0] phase_ring[RING];  // trace wires per cycle, for the read timing
  bit [21:0] integral_ring[RING];
  bit [15:0] agc_ring[RING];
  bit [24*16-1:0] bank_ring[RING];

  // CLEAN DATA IN LOCK
  int clean_limit;  // symbol errors allowed in one burst window
  bit ring_disturbed[RING];  // ADC word changed on purpose, seen by the sink
  bit ring_off_prbs[RING];  // ADC word carries no clean PRBS31
  real last_scale;
  bit disturb_hold;  // a test corrupts the words on purpose
  longint last_flips;
  longint locked_cycles;
  longint unaligned_symbols;
  bit sink_reported;
  bit prbs_reported;
  bit was_locked;

  // FIXED COEFFICIENT SET
  real fixed_gain;
  int fixed_main_cursor;
  int fixed_unit;
  int fixed_agc_mag;
  int fixed_agc_target;
  int fixed_coef[24];
  int fixed_pin_target;  // c_(m-1) at the float model's best phase
  int unit_override;

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // REPORTING
  function automatic void error(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) error(message);
  endfunction

  task automatic finish();
    check(apb.hangs == 0, $sformatf("%0d APB transfers never completed", apb.hangs));
    trace.meta("clean_lock_worst", $sformatf("%0d %0d", sink.burst_worst, prbs_checker.burst_worst));
    trace.close();
    $display("sink: aligned %0d delay %0d symbols %0d symbol_errors %0d bit_errors %0d alignments %0d", sink.aligned,
             sink.delay, sink.symbols, sink.symbol_errors, sink.bit_errors, sink.alignments);
    $display("clean lock: %0d locked cycles, floor %0d, worst window %0d at the sink over %0d symbols, %0d at the PRBS checker over %0d",
             locked_cycles, clean_limit, sink.burst_worst, sink.burst_symbols, prbs_checker.burst_worst,
             prbs_checker.burst_symbols);
    if (check_valid_rule) $display("valid rule mismatches %0d", valid_rule_mismatches);
    if (errors == 0) $display("TEST PASSED %s (%0d checks, %0d cycles)", test_name, checks, cycle);
    else $display("TEST FAILED %s (%0d errors, %0d checks, %0d cycles)", test_name, errors, checks, cycle);
    $finish;
  endtask

  // RESET AND VALIDITY BOOKKEEPING
  // Word e is usable if adc_valid was high at edge e and no reset acted at
  // edge e. The soft reset passes two register stages, so a bit set at edge
  // w and cleared at edge f acts at edges w + 3 to f + 2.
  always @(posedge clk) begin : bookkeeping
    longint edge_now;
    bit hard;
    bit soft_acting;
    edge_now = cycle + 1;
    if (!rst_n) in_hard_reset = 1;
    else if (in_hard_reset) begin
      in_hard_reset = 0;
      release_edge = edge_now;
    end
    hard = !rst_n || (edge_now < release_edge + 2);
    soft_acting = soft_stages[1] && !hard;
    soft_stages[1] = soft_stages[0] && !hard;
    soft_stages[0] = soft_reset_reg && !hard;
    ring_reset_edge[edge_now%RING] = hard || soft_acting;
    ring_word_ok[edge_now%RING] = adc_valid && !(hard || soft_acting);
    if (debug_apb && (apb_bus.psel || !rst_n || hard))
      $display("edge %0d: rst_n %b internal reset %b psel %b penable %b pready %b paddr %h", edge_now, rst_n, hard,
               apb_bus.psel, apb_bus.penable, apb_bus.pready, apb_bus.paddr);
    if (!rst_n) soft_reset_reg = 0;
    else if (apb_bus.psel && apb_bus.penable && apb_bus.pready && apb_bus.pwrite &&
             apb_bus.paddr[11:2] == ERX_REG_CTRL[11:2] && apb_bus.pstrb[0])
      soft_reset_reg = apb_bus.pwdata[ERX_CTRL_SOFT_RESET];
  end

  // Bits of block b appear in cycle b + 25. They are valid if ADC words
  // b - WLO - HFFE .. b + WLO + 1 were usable and no reset acted on the
  // pipeline between the capture of the first of them and the output.
  function automatic bit expected_rx_valid(longint c);
    longint block;
    block = c - LAT_OUT;
    if (block - WLO - HFFE < 0 || c - (block - WLO - HFFE) >= RING) return 0;
    for (longint e = block - WLO - HFFE; e <= block + WLO + 1; e++) if (!ring_word_ok[e%RING]) return 0;
    for (longint e = block - WLO - HFFE + 1; e <= c; e++) if (ring_reset_edge[e%RING]) return 0;
    return 1;
  endfunction

  // Bit word c carries block c - LAT_OUT, which reads ADC words within
  // CLEAN_MARGIN blocks of its own through the FFE, the MLSE window, the
  // outside latency and the pulse.
  function automatic bit near_mark(ref bit ring[RING], longint c);
    int margin;
    margin = HFFE + WLO + 2 + lext + (channel.span_ui + NSYM - 1) / NSYM;
    if (margin > LAT_OUT - 1) margin = LAT_OUT - 1;
    for (longint b = c - LAT_OUT - margin; b <= c - LAT_OUT + margin; b++) if (b >= 0 && ring[b%RING]) return 1;
    return 0;
  endfunction

  // While rx_lock is high the sink stays aligned and neither it nor the
  // PRBS checker sees more than clean_limit errors in one burst window.
  // Words that a test disturbs on purpose are left out, and the PRBS
  // checker is sent back to HUNT by them.
  function automatic void clean_lock_check(longint c, bit valid);
    bit locked;
    bit sink_clean;
    bit prbs_clean;
    locked = rx_lock === 1'b1;
    sink_clean = locked && !near_mark(ring_disturbed, c);
    prbs_clean = sink_clean && !near_mark(ring_off_prbs, c);
    if (!sink_clean && sink.burst_on) sink.burst_restart();
    if (!prbs_clean && prbs_checker.burst_on) prbs_checker.burst_restart();
    if (near_mark(ring_off_prbs, c) || (locked && !was_locked)) prbs_checker.resync();
    was_locked = locked;
    sink.burst_on = sink_clean;
    prbs_checker.burst_on = prbs_clean;
    if (!locked) begin
      unaligned_symbols = 0;
      sink_reported = 0;
      prbs_reported = 0;
      return;
    end
    locked_cycles++;
    if (sink_clean && valid && !sink.aligned) unaligned_symbols += NSYM;
    else if (sink.aligned) unaligned_symbols = 0;
    if (!sink_reported && unaligned_symbols > 2 * 64 + NSYM) begin
      sink_reported = 1;
      error($sformatf("lock with the PCS sink unaligned for %0d symbols", unaligned_symbols));
    end
  endfunction

  function automatic void clean_lock_judge();
    if (!sink_reported && sink.burst_worst > clean_limit) begin
      sink_reported = 1;
      error($sformatf("lock with %0d symbol errors at the PCS sink within %0d symbols, floor %0d",
                      sink.burst_worst, BURST_WINDOW, clean_limit));
    end
    if (!prbs_reported && prbs_checker.burst_worst > clean_limit) begin
      prbs_reported = 1;
      error($sformatf("lock with %0d errored symbols at the PRBS checker within %0d symbols, floor %0d",
                      prbs_checker.burst_worst, BURST_WINDOW, clean_limit));
    end
  endfunction

  // OUTPUT CHECKS, TRACE AND STIMULUS
  always @(negedge clk) begin : stimulus
    int code_used;
    int vga_used;
    int step;
    bit word_valid;

    // The clock may start with a falling edge at time 0, which would drive
    // block 0 or not depending on the random start, so it is skipped.
    if ($time == 0) disable stimulus;
    if (cycle >= 0) begin
      trace.write_cycle(cycle);
      phase_ring[cycle%RING] = dut.trc_cdr_phase;
      integral_ring[cycle%RING] = dut.trc_cdr_int;
      agc_ring[cycle%RING] = dut.trc_agc;
      bank_ring[cycle%RING] = dut.trc_bank;

      // phase code step bound, outside rst_n
      if (rst_n && last_code_ok) begin
        step = ((int'(pi_code) - last_code + 64) & 127) - 64;
        if (step > 8 || step < -8) error($sformatf("phase code stepped by %0d (%0d to %0d)", step, last_code, pi_code));
      end
      last_code = pi_code;
      last_code_ok = rst_n;

      // validity rule
      if (check_valid_rule && rst_n && rx_valid !== expected_rx_valid(cycle)) begin
        valid_rule_mismatches++;
        if (valid_rule_mismatches <= 10)
          error($sformatf("rx_valid %0d, the validity rule gives %0d", rx_valid, expected_rx_valid(cycle)));
      end

      // PCS sink, told where the channel puts the main cursor of block
      // c - 25 so that it searches only near there
      if (cycle >= LAT_OUT + 1) begin
        sink.hint_valid = 1;
        sink.hint = LAT_OUT * NSYM + PEAK_UI - longint'($floor(phase_error[cycle-LAT_OUT] + 0.5));
      end
      for (int i = 0; i < NSYM; i++) gray[i] = {rx_data[2*i], rx_data[2*i+1]};
      clean_lock_check(cycle, rx_valid === 1'b1);
      sink.receive(cycle, rx_valid === 1'b1, gray);
      prbs_checker.receive(rx_valid === 1'b1, gray);
      clean_lock_judge();
      if (rx_valid === 1'b1) rx_valid_count++;

      // sampling phase error against the symbol grid
      phase_error.push_back(adc.first_instant - real'((cycle) * NSYM));

      if (max_cycles > 0 && cycle >= max_cycles) begin
        error($sformatf("watchdog: test still running after %0d cycles", max_cycles));
        finish();
      end
    end

    // codes as the lane drove them L_ext + 1 edges before the capture
    code_history.push_front(open_loop ? 0 : int'(pi_code));
    vga_history.push_front(int'(vga_code));
    while (code_history.size() > lext + 1) void'(code_history.pop_back());
    while (vga_history.size() > lext + 1) void'(vga_history.pop_back());
    code_used = code_history[code_history.size()-1];
    vga_used = vga_history[vga_history.size()-1];

    // ADC word of block cycle + 1
    adc.block = cycle + 1;
    adc.amplitude = signal_scale;
    adc.sample_block(code_used, vga_used, samples);
    trace.write_channel(cycle + 1, code_used, vga_used, adc.phase_unwrapped, adc.first_instant);
    if (constant_enable) foreach (samples[i]) samples[i] = byte'(constant_value);
    if (poke_enable && cycle + 1 == poke_block) samples[poke_slice] = byte'(poke_value);
    ring_disturbed[(cycle+1)%RING] = constant_enable || (poke_enable && cycle + 1 == poke_block) || open_loop ||
        signal_scale == 0.0 || signal_scale != last_scale || disturb_hold;
    ring_off_prbs[(cycle+1)%RING] = ring_disturbed[(cycle+1)%RING] || channel.source != SOURCE_PRBS ||
        channel.flips_done != last_flips;
    last_scale = signal_scale;
    last_flips = channel.flips_done;

    word_valid = !quiet;
    if (window_enable) word_valid = cycle + 1 >= window_first && cycle + 1 <= window_last;
    if (valid_gaps) begin
      if (gap_left > 0) begin
        word_valid = 0;
        gap_left--;
      end else if (random.uniform() < gap_probability) begin
        word_valid = 0;
        gap_left = random.below(gap_longest);
      end
    end
    adc_valid <= word_valid;
    for (int i = 0; i < NSYM; i++)
      adc_data[7*i+:7] <= word_valid ? 7'(samples[i]) : 7'(random.next());
    rst_n <= !reset_request;
  end

  // APB HELPERS
  task automatic write_reg(bit [11:0] address, bit [31:0] data, bit expect_error = 0, bit [3:0] strobe = 4'hf);
    bit slverr;
    apb.write(address, data, slverr, strobe, 3'(random.below(8)));
    check(slverr == expect_error, $sformatf("write %h: PSLVERR %0d, expected %0d", address, slverr, expect_error));
  endtask

  task automatic read_reg(bit [11:0] address, output bit [31:0] data, input bit expect_error = 0);
    bit slverr;
    apb.read(address, data, slverr, 3'(random.below(8)));
    check(slverr == expect_error, $sformatf("read %h: PSLVERR %0d, expected %0d", address, slverr, expect_error));
    if (slverr) check(data == 0, $sformatf("read %h with PSLVERR returned %h", address, data));
  endtask

  task automatic expect_reg(bit [11:0] address, bit [31:0] expected, bit [31:0] mask = 32'hffff_ffff);
    bit [31:0] data;
    read_reg(address, data);
    check((data & mask) == (expected & mask), $sformatf("read %h = %h, expected %h (mask %h)", address, data,
                                                        expected, mask));
  endtask

  // Datapath registers answer with PSLVERR until two cycles after the bit
  // clears, so the first access that may reach them is set up two cycles
  // after the write.
  task automatic release_soft_reset(bit [31:0] ctrl);
    write_reg(ERX_REG_CTRL, ctrl);
    repeat (2) @(posedge clk);
  endtask

  task automatic command(int bit_index);
    write_reg(ERX_REG_CMD, 32'h1 << bit_index);
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  // A reset moves the phase code to 0 and so the sampling phase anywhere.
  // This puts the next block back at a random phase within phase_span UI of
  // the peak, as a new start would.
  function automatic void recenter_phase();
    real now;
    real target;
    int pending;

    // The ADC can still be sampling with the code from before the reset, so
    // the step to code 0 that it has yet to follow is added first.
    pending = ((-adc.last_code + 64) & 127) - 64;
    now = adc.instant(longint'(cycle + 2) * NSYM, 0) + real'(pending) / POINTS_PER_UI * (1.0 - adc.ppm * 1.0e-6);
    target = phase_span * (random.uniform() - 0.5);
    adc.start_offset += target - (now - $floor(now + 0.5));
  endfunction

  task automatic reset_lane(int length);
    reset_request = 1;
    wait_cycles(length);
    reset_request = 0;
    wait_cycles(1);
  endtask

  // FIXED COEFFICIENTS
  function automatic void load_fixed(string name);
    int fd;
    string line;
    string key;
    int index;
    real value;
    fd = $fopen({cases_dir, "/fixed_", name, ".txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open fixed coefficient set %s", name);
    while (!$feof(fd)) begin
      line = "";
      void'($fgets(line, fd));
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%s %d %f", key, index, value) != 3) continue;
      if (key == "gain") fixed_gain = value;
      else if (key == "main_cursor") fixed_main_cursor = int'(value);
      else if (key == "target_u") fixed_unit = int'(value);
      else if (key == "agc_mag") fixed_agc_mag = int'(value);
      else if (key == "agc_target") fixed_agc_target = int'(value);
      else if (key == "coef") fixed_coef[index] = int'(value);
      else if (key == "pin_target") fixed_pin_target = int'(value);
    end
    $fclose(fd);
  endfunction

  task automatic write_shadow(int values[24]);
    write_reg(ERX_REG_CTRL, 32'h1 << ERX_CTRL_SHADOW_EDIT | 32'h1 << ERX_CTRL_MANUAL);
    for (int k = 0; k < 24; k++) write_reg(ERX_REG_SHADOW0 + 12'(4 * k), 32'(values[k]));
  endtask

  // The reset gains and transition minimum suit NSYM = 128. Smaller builds
  // sum fewer symbols a block, so their gains are raised to match.
  function automatic bit [31:0] cdr_config();
    int shift;
    bit [31:0] value;
    shift = $clog2(128 / NSYM);
    value = ERX_RST_CFG_CDR;
    for (int field = 0; field < 4; field++)
      value[4*field+:4] = (int'(value[4*field+:4]) > shift) ? 4'(int'(value[4*field+:4]) - shift) : 4'd0;
    value[23:16] = 8'(NSYM / 8);
    return value;
  endfunction

  // Acquisition steps of taps, alpha and levels raised for fewer positions
  // per block. The base is the specified reset value, not the include's, so
  // the smaller builds keep their steps while the RTL reset value changes.
  // The tap step is raised by one less, because MU_TAP_ACQ cannot go below 0
  // at NSYM = 128, and NSYM = 16 keeps the tap step it was tuned with.
  localparam bit [31:0] PRODUCT_MU = 32'h2020_4110;

  function automatic bit [31:0] mu_config();
    int shift;
    int raised;
    bit [31:0] value;
    shift = $clog2(128 / NSYM);
    value = PRODUCT_MU;
    for (int field = 0; field < 3; field++) begin
      raised = int'(value[4*field+:3]) + (field == 0 && shift > 0 ? shift - 1 : shift);
      value[4*field+:3] = raised > 7 ? 3'd7 : 3'(raised);
    end
    return value;
  endfunction

  // Configuration other than the banks may only change while no valid block
  // is in flight, so the ADC words are held invalid around such writes.
  task automatic quiet_begin();
    quiet = 1;
    wait_cycles(QUIET_CYCLES);
  endtask

  task automatic quiet_end();
    quiet = 0;
  endtask

  // Manual mode with the fixed set loaded and a first-order loop
  task automatic setup_fixed(bit second_order = 0);
    bit [31:0] manual;
    quiet_begin();
    write_reg(ERX_REG_CFG_FFE, 32'(fixed_main_cursor) | 32'(fixed_unit) << 8);
    write_reg(ERX_REG_CFG_CDR, cdr_config());
    write_shadow(fixed_coef);
    write_reg(ERX_REG_CTRL, 32'h1 << ERX_CTRL_MANUAL);
    command(ERX_CMD_LOAD);
    write_reg(ERX_REG_CFG_MON, ERX_RST_CFG_MON | 32'h1 << 12 | 32'h1);
    manual = 32'h1 << ERX_MAN_CDR_RUN | 32'h1 << ERX_MAN_MLSE_DEC;
    if (second_order) manual |= 32'h1 << ERX_MAN_CDR_INTEGRATE;
    write_reg(ERX_REG_MANUAL, manual);
    quiet_end();
  endtask

  task automatic check_prbs_clean(longint cleared_count);
    bit [31:0] bits_lo;
    bit [31:0] bits_hi;
    bit [31:0] errs_lo;
    bit [31:0] errs_hi;
    bit [31:0] status;
    longint blocks;
    command(ERX_CMD_CNT_SNAP);
    blocks = rx_valid_count - cleared_count;
    read_reg(ERX_REG_STATUS, status);
    read_reg(ERX_REG_PRBS_BITS_LO, bits_lo);
    read_reg(ERX_REG_PRBS_BITS_HI, bits_hi);
    read_reg(ERX_REG_PRBS_ERRS_LO, errs_lo);
    read_reg(ERX_REG_PRBS_ERRS_HI, errs_hi);
    check(status[ERX_STATUS_PRBS_SYNC], "PRBS checker not in SYNC");
    check({errs_hi[15:0], errs_lo} == 0, $sformatf("PRBS checker counted %0d errors", {errs_hi[15:0], errs_lo}));
    check({bits_hi[15:0], bits_lo} >= 48'((blocks - 4) * 2 * NSYM) && {bits_hi[15:0], bits_lo} <= 48'((blocks + 4) * 2 * NSYM),
          $sformatf("PRBS checker counted %0d bits over about %0d blocks", {bits_hi[15:0], bits_lo}, blocks));
  endtask

  task automatic check_sink_clean(longint minimum_symbols);
    check(sink.aligned, "PCS sink lost alignment");
    check(sink.symbols >= minimum_symbols, $sformatf("PCS sink compared only %0d symbols", sink.symbols));
    check(sink.symbol_errors == 0, $sformatf("PCS sink counted %0d symbol errors in %0d", sink.symbol_errors,
                                             sink.symbols));
  endtask

  `include "erx_lane_tests_cov.svh"
  `include "erx_lane_tests.svh"
  `include "erx_lane_tests_cfg.svh"
`ifdef ERX_ADCCAL_COSIM
  `include "erx_adccal_cosim.svh"
`endif

  // MAIN
  initial begin : main
    string text;
    longint unsigned mixed;
    errors = 0;
    checks = 0;
    valid_rule_mismatches = 0;
    rx_valid_count = 0;
    reset_request = 1;
    rst_n = 1'b1;
    adc_valid = 1'b0;
    adc_data = '0;
    valid_gaps = 0;
    gap_probability = 0.0;
    gap_longest = 1;
    gap_left = 0;
    poke_enable = 0;
    constant_enable = 0;
    open_loop = 0;
    quiet = 0;
    window_enable = 0;
    signal_scale = 1.0;
    last_code_ok = 0;
    in_hard_reset = 1;
    release_edge = 0;
    soft_reset_reg = 0;
    soft_stages = '{0, 0};
    check_valid_rule = 1;
    last_scale = 1.0;
    disturb_hold = 0;
    last_flips = 0;
    locked_cycles = 0;
    unaligned_symbols = 0;
    sink_reported = 0;
    prbs_reported = 0;
    was_locked = 0;
    foreach (ring_disturbed[i]) ring_disturbed[i] = 0;
    foreach (ring_off_prbs[i]) ring_off_prbs[i] = 0;
    debug_apb = $test$plusargs("debug_apb");
    foreach (ring_word_ok[i]) ring_word_ok[i] = 0;
    foreach (ring_reset_edge[i]) ring_reset_edge[i] = 1;

    if (!$value$plusargs("test=%s", test_name)) test_name = "regs";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cases=%s", cases_dir)) cases_dir = "dv/tests/cases";
    if (!$value$plusargs("pulse=%s", pulse_name)) pulse_name = "14db";
    if (!$value$plusargs("lext=%d", lext)) lext = 0;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 20000;
    if (!$value$plusargs("noise=%f", noise_sigma)) noise_sigma = 0.01;
    if (!$value$plusargs("ppm=%f", ppm)) ppm = 20.0;

    random = new(64'(seed) * 64'h1000_0001 + 64'd17);
    channel = new(64'(seed));
    adc = new(channel, NSYM);
    sink = new(channel, NSYM);
    prbs_checker = new(NSYM);
    apb = new(apb_bus);
    samples = new[NSYM];
    gray = new[NSYM];

    // random initial phase within phase_span UI of the pulse peak, with the
    // history of the pulse span ahead of it
    if (!$value$plusargs("phase_span=%f", phase_span)) phase_span = 1.0;
    if (!$value$plusargs("phase=%f", start_phase)) start_phase = phase_span * (random.uniform() - 0.5);
    load_fixed(pulse_name);

    // another target unit, with PIN_TARGET scaled to it
    if ($value$plusargs("unit=%d", unit_override)) begin
      fixed_pin_target = int'(real'(fixed_pin_target) * real'(unit_override) / real'(fixed_unit));
      fixed_unit = unit_override;
    end
    channel.load_pulse({cases_dir, "/pulse_", pulse_name, ".txt"});
    channel.noise_sigma = noise_sigma;

    // Below a noise of 0.15 the float MMSE equalizer's SER is under 1e-9 on
    // every test channel, so a locked lane shows no error at all.
    clean_limit = noise_sigma <= 0.15 ? 0 : 48;
    adc.start_offset = real'(channel.span_ui) + start_phase;
    adc.ppm = ppm;
    adc.gain_base = fixed_gain;
    if ($value$plusargs("gain=%f", adc.gain_base)) fixed_gain = adc.gain_base;
    if ($value$plusargs("sj_pp=%f", adc.jitter_pp)) adc.jitter_phase = 2.0 * PI * random.uniform();
    void'($value$plusargs("sj_freq=%f", adc.jitter_frequency));

    if ($value$plusargs("trace=%s", trace_dir)) begin
      trace.open(trace_dir, !$test$plusargs("trace_light"));
      channel.trace_symbols(trace.sym_fd, NSYM);
      trace.meta("nsym", $sformatf("%0d", NSYM));
      trace.meta("test", test_name);
      trace.meta("seed", $sformatf("%0d", seed));
      trace.meta("pulse", pulse_name);
      trace.meta("lext", $sformatf("%0d", lext));
      trace.meta("ppm", $sformatf("%g", ppm));
      trace.meta("noise", $sformatf("%g", noise_sigma));
      trace.meta("gain", $sformatf("%g", adc.gain_base));
      trace.meta("phase", $sformatf("%g", start_phase));
      trace.meta("peak_ui", "8");
    end

    // a falling rst_n before the first clock edge resets every flop
    #1 rst_n = 1'b0;
    fork
      apb.run();
    join_none
    wait_cycles(6);
    reset_request = 0;
    wait_cycles(1);

`ifdef ERX_ADCCAL_COSIM
    if (test_name == "adccal_snr") test_adccal_snr();
    else run_test(test_name);
`else
    run_test(test_name);
`endif
    finish();
  end

endmodule
