module erx_adccal_tb;
  import erx_tb_pkg::*;
  import erx_tb_apb_pkg::*;

  parameter int NSLICE = 16;
  parameter int G = (NSLICE == 128) ? 16 : NSLICE;

  `include "erx_adccal_params.vh"
  `include "erx_adccal_regs.vh"

  localparam int SW = $clog2(NSLICE);
  localparam int HALF_PERIOD = 1205;
  localparam int NGROUP = NSLICE / G;

  // PORTS
  logic                clk;
  logic                rst_n;
  logic                adc_valid;
  logic [7*NSLICE-1:0] adc_data;
  logic                trim_valid;
  logic                trim_ready;
  logic [    SW-1:0]   trim_slice;
  logic [       1:0]   trim_kind;
  logic [       5:0]   trim_code;
  logic                irq;

  erx_tb_apb_if apb_bus (.clk(clk));

  erx_adccal #(
      .NSLICE(NSLICE),
      .G     (G)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .adc_valid  (adc_valid),
      .adc_data   (adc_data),
      .trim_valid (trim_valid),
      .trim_ready (trim_ready),
      .trim_slice (trim_slice),
      .trim_kind  (trim_kind),
      .trim_code  (trim_code),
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

  // SETTINGS
  string test_name;
  string cases_dir;
  string trace_dir;
  string pulse_name;
  int seed;
  longint max_cycles;
  real noise_sigma;
  real sampling_phase;
  real fixed_gain;

  // DEVICE MODELS
  erx_tb_random random;
  erx_tb_channel channel;
  erx_tb_adc adc;
  erx_tb_apb_master apb;

  // STIMULUS CONTROL
  bit reset_request;
  bit quiet;
  real signal_scale;
  int vga;
  real ready_probability;
  bit ready_hold_low;

  // BOOKKEEPING
  longint cycle = -1;
  int errors;
  int checks;
  byte samples[];
  longint last_accept;
  longint accepted_count;
  int settle_cycles;
  int accepted_slice[$];  // every accepted trim transfer
  int accepted_kind[$];
  int accepted_code[$];
  longint sweep_starts;
  int pass_transfers[$];  // transfers of every finished write pass
  int pass_count;
  bit [SW+1+6+1:0] held_request;
  bit held_valid;

  // trace files
  int adc_fd;
  int loop_fd;
  int port_fd;
  int est_fd;
  int round_fd;
  int state_fd;
  int apb_fd;
  int meta_fd;
  longint edge_index = -1;
  longint setup_edge = -1;
  bit soft_reset_set;  // CTRL.SOFT_RESET as written
  bit soft_reset_acting;  // the soft reset acts at the last edge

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

  // TRACE
  function automatic int open_stream(string name);
    int fd;
    fd = $fopen({trace_dir, "/", name}, "w");
    if (fd == 0) $fatal(1, "cannot write trace file %s/%s", trace_dir, name);
    return fd;
  endfunction

  function automatic void meta(string key, string value);
    if (meta_fd != 0) $fwrite(meta_fd, "%s %s\n", key, value);
  endfunction

  function automatic void close_trace();
    if (adc_fd == 0) return;
    $fclose(adc_fd);
    $fclose(loop_fd);
    $fclose(port_fd);
    $fclose(est_fd);
    $fclose(round_fd);
    $fclose(state_fd);
    $fclose(apb_fd);
    $fclose(meta_fd);
    adc_fd = 0;
  endfunction

  always @(posedge clk) begin
    edge_index = edge_index + 1;
    soft_reset_acting = soft_reset_set && rst_n;
    if (!rst_n) soft_reset_set = 0;
    else if (apb_bus.psel && apb_bus.penable && apb_bus.pready && apb_bus.pwrite && !apb_bus.pslverr &&
             apb_bus.paddr[11:2] == ERX_ADCCAL_REG_CTRL[11:2] && apb_bus.pstrb[0])
      soft_reset_set = apb_bus.pwdata[ERX_ADCCAL_CTRL_SOFT_RESET];
    if (apb_bus.psel && !apb_bus.penable) setup_edge = edge_index;
    if (apb_bus.psel && apb_bus.penable && apb_bus.pready && apb_fd != 0)
      $fwrite(apb_fd, "%h %h %h %h %h %h %h %h %h\n", 32'(edge_index), 32'(setup_edge), apb_bus.pwrite,
              apb_bus.paddr, apb_bus.pwdata, apb_bus.pstrb, apb_bus.pprot, apb_bus.prdata, apb_bus.pslverr);
  end

  task automatic finish();
    check(apb.hangs == 0, $sformatf("%0d APB transfers never completed", apb.hangs));
    check(adc.trim_clamps == 0, $sformatf("%0d trim codes outside the DAC range", adc.trim_clamps));
    close_trace();
    if (errors == 0) $display("TEST PASSED %s (%0d checks, %0d cycles)", test_name, checks, cycle);
    else $display("TEST FAILED %s (%0d errors, %0d checks, %0d cycles)", test_name, errors, checks, cycle);
    $finish;
  endtask

  // STIMULUS, TRIM PORT AND TRACE
  // At the falling edge of cycle c: the records of cycle c, then the ADC word
  // of edge c + 1, then the trim port's ready for edge c + 1. An accepted trim
  // reaches the ADC after that word was sampled.
  bit [2:0] previous_phase;
  int pass_length;

  always @(negedge clk) begin : stimulus
    bit ready;
    if ($time == 0) disable stimulus;
    if (cycle >= 0) begin
      if (adc_fd != 0) begin
        $fwrite(adc_fd, "%h %h %h %h\n", 32'(cycle), rst_n, adc_valid, adc_data);
        $fwrite(loop_fd, "%h %h %h %h\n", 32'(cycle), dut.trc_phase, dut.trc_sweep_run, irq);
        if (dut.trc_est_wr_valid)
          $fwrite(est_fd, "%h %h %h %h\n", 32'(cycle), 8'(dut.trc_est_wr_slice), dut.trc_est_wr_data,
                  dut.trc_est_wr_mask);
        if (dut.trc_round_kept || dut.trc_round_discard != 0)
          $fwrite(round_fd, "%h %h %h\n", 32'(cycle), dut.trc_round_kept, dut.trc_round_discard);
        if (dut.trc_state_wr_en)
          $fwrite(state_fd, "%h %h %h %h\n", 32'(cycle), 8'(dut.trc_state_wr_slice), dut.trc_state_wr_data,
                  dut.trc_state_wr_mask);
      end

      // write passes and the settle rule
      if (dut.trc_phase == ERX_ADCCAL_PH_WRITE || dut.trc_phase == ERX_ADCCAL_PH_INIT) begin
        if (previous_phase != dut.trc_phase) pass_length = 0;
      end else if (previous_phase == ERX_ADCCAL_PH_WRITE || previous_phase == ERX_ADCCAL_PH_INIT) begin
        pass_transfers.push_back(pass_length);
        pass_count++;
      end
      if (dut.trc_sweep_run && previous_phase != ERX_ADCCAL_PH_SWEEP) begin
        sweep_starts++;
        if (last_accept >= 0)
          check(cycle + 1 >= last_accept + settle_cycles + 2, $sformatf(
                "sweep's first word %0d, last trim accepted at edge %0d", cycle + 1, last_accept));
      end
      previous_phase = dut.trc_phase;

      // a request holds until accepted, or until a reset withdraws it
      if (rst_n && !soft_reset_acting && held_valid && trim_valid !== 1'b1)
        error("trim_valid fell before the request was accepted");
      if (rst_n && !soft_reset_acting && held_valid && trim_valid === 1'b1 &&
          {trim_slice, trim_kind, trim_code} != held_request)
        error("trim request changed before it was accepted");
      if (max_cycles > 0 && cycle >= max_cycles) begin
        error($sformatf("watchdog: test still running after %0d cycles", max_cycles));
        finish();
      end
    end

    // ADC word of edge cycle + 1
    adc.block = cycle + 1;
    adc.amplitude = signal_scale;
    adc.sample_block(0, vga, samples);
    adc_valid <= !quiet;
    for (int i = 0; i < NSLICE; i++) adc_data[7*i+:7] <= quiet ? 7'(random.next()) : 7'(samples[i]);

    // trim port
    ready = !ready_hold_low && (ready_probability >= 1.0 || random.uniform() <= ready_probability);
    trim_ready <= ready;
    if (cycle >= 0 && port_fd != 0)
      $fwrite(port_fd, "%h %h %h %h %h %h\n", 32'(cycle), trim_valid === 1'b1, ready, 8'(trim_slice), trim_kind,
              trim_code);
    held_valid = 0;
    if (trim_valid === 1'b1 && rst_n) begin
      if (ready) begin
        adc.write_trim(int'(trim_slice), int'(trim_kind), int'($signed(trim_code)));
        last_accept = cycle + 1;
        accepted_count++;
        pass_length++;
        accepted_slice.push_back(int'(trim_slice));
        accepted_kind.push_back(int'(trim_kind));
        accepted_code.push_back(int'($signed(trim_code)));
      end else begin
        held_valid = 1;
        held_request = {trim_slice, trim_kind, trim_code};
      end
    end
    rst_n <= !reset_request;
  end

  // APB HELPERS
  task automatic write_reg(bit [11:0] address, bit [31:0] data, bit expect_error = 0, bit [3:0] strobe = 4'hf);
    bit slverr;
    apb.write(address, data, slverr, strobe, 3'(random.below(8)));
    check(slverr == expect_error, $sformatf("write %h: PSLVERR %0d, expected %0d", address, slverr, expect_error));
    if (address == ERX_ADCCAL_REG_CFG_SETTLE && !slverr) settle_cycles = int'(data[15:0]);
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

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic reset_block(int length);
    settle_cycles = int'(ERX_ADCCAL_RST_CFG_SETTLE);
    reset_request = 1;
    wait_cycles(length);
    reset_request = 0;
    wait_cycles(1);
  endtask

  function automatic int phase_now();
    return int'(dut.trc_phase);
  endfunction

  task automatic wait_phase(int phase, int limit = 2000000);
    int waited;
    waited = 0;
    while (phase_now() != phase && waited < limit) begin
      wait_cycles(1);
      waited++;
    end
    check(phase_now() == phase, $sformatf("phase %0d not reached within %0d cycles", phase, limit));
  endtask

  // waits for the end of the next APPLY, that is for the start of a write pass
  task automatic wait_sweeps(int count, int limit = 4000000);
    for (int n = 0; n < count; n++) begin
      wait_phase(ERX_ADCCAL_PH_APPLY, limit);
      wait_phase(ERX_ADCCAL_PH_WRITE, 4 * NSLICE + 64);
    end
  endtask

  `include "erx_adccal_tests.svh"

  // MAIN
  initial begin : main
    errors = 0;
    checks = 0;
    reset_request = 1;
    rst_n = 1'b1;
    adc_valid = 1'b0;
    adc_data = '0;
    trim_ready = 1'b0;
    quiet = 0;
    signal_scale = 1.0;
    vga = 32;
    ready_probability = 1.0;
    ready_hold_low = 0;
    last_accept = -1;
    accepted_count = 0;
    settle_cycles = int'(ERX_ADCCAL_RST_CFG_SETTLE);
    sweep_starts = 0;
    pass_count = 0;
    held_valid = 0;
    previous_phase = 0;
    pass_length = 0;
    adc_fd = 0;
    meta_fd = 0;
    apb_fd = 0;

    if (!$value$plusargs("test=%s", test_name)) test_name = "regs";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cases=%s", cases_dir)) cases_dir = "dv/tests/cases";
    if (!$value$plusargs("pulse=%s", pulse_name)) pulse_name = "14db";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200000;
    if (!$value$plusargs("noise=%f", noise_sigma)) noise_sigma = 0.01;
    if (!$value$plusargs("phase=%f", sampling_phase)) sampling_phase = 0.0;
    void'($value$plusargs("ready=%f", ready_probability));

    random = new(64'(seed) * 64'h1000_0001 + 64'd29);
    channel = new(64'(seed));
    adc = new(channel, NSLICE);
    apb = new(apb_bus);
    samples = new[NSLICE];
    fixed_gain = read_gain({cases_dir, "/fixed_", pulse_name, ".txt"});
    channel.load_pulse({cases_dir, "/pulse_", pulse_name, ".txt"});
    channel.noise_sigma = noise_sigma;
    channel.set_source(SOURCE_RANDOM);
    adc.start_offset = real'(channel.span_ui) + sampling_phase;
    adc.ppm = 0.0;
    adc.gain_base = fixed_gain;

    if ($value$plusargs("trace=%s", trace_dir)) begin
      adc_fd = open_stream("adc.trc");
      loop_fd = open_stream("loop.trc");
      port_fd = open_stream("port.trc");
      est_fd = open_stream("est.trc");
      round_fd = open_stream("round.trc");
      state_fd = open_stream("state.trc");
      apb_fd = open_stream("apb.trc");
      meta_fd = open_stream("meta.trc");
      meta("nslice", $sformatf("%0d", NSLICE));
      meta("group", $sformatf("%0d", G));
      meta("test", test_name);
      meta("seed", $sformatf("%0d", seed));
      meta("pulse", pulse_name);
    end

    // a falling rst_n before the first clock edge resets every flop
    #1 rst_n = 1'b0;
    fork
      apb.run();
    join_none
    wait_cycles(6);
    reset_request = 0;
    wait_cycles(1);

    run_test(test_name);
    finish();
  end

  function automatic real read_gain(string path);
    int fd;
    string line;
    string key;
    int index;
    real value;
    real gain;
    gain = 8.0;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while (!$feof(fd)) begin
      line = "";
      void'($fgets(line, fd));
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%s %d %f", key, index, value) == 3 && key == "gain") gain = value;
    end
    $fclose(fd);
    return gain;
  endfunction

endmodule
