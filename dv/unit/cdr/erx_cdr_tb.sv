module erx_cdr_tb;
  parameter int NSYM = 16;

  `include "erx_params.vh"

  localparam int D_BUS = NSYM * ERX_D_W;
  localparam int U_BUS = NSYM * ERX_U_W;
  localparam int REPORT_LIMIT = 20;
  localparam int CODES = 1 << ERX_CODE_W;

  // DUT PORTS
  logic                   clk = 1'b0;
  logic                   rst_n = 1'b1;
  logic                   soft_rst = 1'b0;
  logic                   slc_valid = 1'b0;
  logic [      D_BUS-1:0] slc_d = '0;
  logic [      U_BUS-1:0] slc_u = '0;
  logic [    ERX_D_W-1:0] slc_d_last = '0;
  logic [    ERX_U_W-1:0] slc_u_last = '0;
  logic [ ERX_BANK_W-1:0] adp_bank = '0;
  logic                   adp_epoch = 1'b0;
  logic                   adp_pin_ok = 1'b0;
  logic [ ERX_MCUR_W-1:0] seq_main_cursor = 3'd3;
  logic [   ERX_TU_W-1:0] seq_target_u = 6'd32;
  logic [           23:0] csr_cdr_cfg = 24'h10C4A3;
  logic [            7:0] csr_err_threshold = 8'd24;
  logic [           26:0] csr_pin_cfg = '0;
  logic                   seq_cdr_run = 1'b0;
  logic                   seq_cdr_integrate = 1'b0;
  logic                   seq_gain_track = 1'b0;
  logic                   seq_int_load = 1'b0;
  logic [  ERX_INT_W-1:0] seq_int_value = '0;
  logic [ ERX_SLEW_W-1:0] seq_slew = '0;
  logic [ ERX_CODE_W-1:0] pi_code;
  logic [  ERX_PHI_W-1:0] cdr_phase;
  logic [  ERX_INT_W-1:0] cdr_int;
  logic                   cdr_z_valid;
  logic [    ERX_Z_W-1:0] cdr_z;
  logic [ERX_TRANS_W-1:0] cdr_trans;
  logic [   ERX_PD_W-1:0] cdr_pd;
  logic [            7:0] cdr_err;
  logic [    ERX_Z_W-1:0] cdr_step;
  logic                   cdr_clamp_event;
  logic                   cdr_bound_event;

  erx_cdr #(
      .NSYM(NSYM)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .soft_rst         (soft_rst),
      .slc_valid        (slc_valid),
      .slc_d            (slc_d),
      .slc_u            (slc_u),
      .slc_d_last       (slc_d_last),
      .slc_u_last       (slc_u_last),
      .adp_bank         (adp_bank),
      .adp_epoch        (adp_epoch),
      .adp_pin_ok       (adp_pin_ok),
      .seq_main_cursor  (seq_main_cursor),
      .seq_target_u     (seq_target_u),
      .csr_cdr_cfg      (csr_cdr_cfg),
      .csr_err_threshold(csr_err_threshold),
      .csr_pin_cfg      (csr_pin_cfg),
      .seq_cdr_run      (seq_cdr_run),
      .seq_cdr_integrate(seq_cdr_integrate),
      .seq_gain_track   (seq_gain_track),
      .seq_int_load     (seq_int_load),
      .seq_int_value    (seq_int_value),
      .seq_slew         (seq_slew),
      .pi_code          (pi_code),
      .cdr_phase        (cdr_phase),
      .cdr_int          (cdr_int),
      .cdr_z_valid      (cdr_z_valid),
      .cdr_z            (cdr_z),
      .cdr_trans        (cdr_trans),
      .cdr_pd           (cdr_pd),
      .cdr_err          (cdr_err),
      .cdr_step         (cdr_step),
      .cdr_clamp_event  (cdr_clamp_event),
      .cdr_bound_event  (cdr_bound_event)
  );

  always #1 clk = ~clk;

  // CHECKING
  string case_name = "cdr";
  int cycle = 0;
  int errors = 0;
  int checks = 0;
  int watchdog_cycles;

  task automatic mismatch(input string port, input longint expected, input longint seen);
    errors++;
    if (errors <= REPORT_LIMIT)
      $display(
          "MISMATCH %s cycle %0d port %s expected %0d seen %0d",
          case_name,
          cycle,
          port,
          expected,
          seen
      );
  endtask

  task automatic check_value(input string port, input longint expected, input longint seen);
    checks++;
    if (expected != seen) mismatch(port, expected, seen);
  endtask

  // The code moves by at most 8 outside rst_n, modulo 128.
  logic [ERX_CODE_W-1:0] last_code = '0;
  int largest_step = 0;

  function automatic int code_step(input logic [ERX_CODE_W-1:0] now,
                                   input logic [ERX_CODE_W-1:0] earlier);
    int step;
    step = (int'(now) - int'(earlier) + CODES) % CODES;
    return step >= CODES / 2 ? step - CODES : step;
  endfunction

  task automatic check_step(input bit hard_reset);
    int step;
    step = code_step(pi_code, last_code);
    if (!hard_reset) begin
      if (step > largest_step) largest_step = step;
      if (-step > largest_step) largest_step = -step;
      checks++;
      if (step > 8 || step < -8) mismatch("pi_code step", 8, step);
    end
    last_code = pi_code;
  endtask

  task automatic finish();
    if (errors != 0) begin
      $display("FAIL %s cycles %0d checks %0d mismatches %0d", case_name, cycle, checks, errors);
      $fatal(1, "FAIL %s", case_name);
    end
    $display("PASS %s cycles %0d checks %0d largest code step %0d", case_name, cycle, checks,
             largest_step);
    $finish;
  endtask

  // VECTOR MODE
  int                    stim_file;
  int                    expect_file;

  int                    s_rst_n;
  int                    s_soft;
  int                    s_valid;
  logic [     D_BUS-1:0] s_d;
  logic [     U_BUS-1:0] s_u;
  int                    s_d_last;
  logic [   ERX_U_W-1:0] s_u_last;
  logic [ERX_BANK_W-1:0] s_bank;
  int                    s_pin_ok;
  int                    s_epoch;
  int                    s_cursor;
  logic [          23:0] s_cdr_cfg;
  logic [          26:0] s_pin_cfg;
  int                    s_run;
  int                    s_integrate;
  int                    s_track;
  int                    s_int_load;
  logic [ ERX_INT_W-1:0] s_int_value;
  int                    s_target_u;
  int                    s_err_threshold;

  logic [ ERX_PHI_W-1:0] e_phase;
  logic [ ERX_INT_W-1:0] e_int;
  int                    e_z_valid;
  logic [   ERX_Z_W-1:0] e_z;
  int                    e_trans;
  logic [  ERX_PD_W-1:0] e_pd;
  int                    e_err;
  logic [   ERX_Z_W-1:0] e_step;
  int                    e_clamp;
  int                    e_bound;
  int                    e_hard;

  function automatic bit read_stimulus();
    int count;
    count = $fscanf(
        stim_file,
        "%d %d %d %h %h %d %h %h %d %d %d %h %h %d %d %d %d %h %d %d\n",
        s_rst_n,
        s_soft,
        s_valid,
        s_d,
        s_u,
        s_d_last,
        s_u_last,
        s_bank,
        s_pin_ok,
        s_epoch,
        s_cursor,
        s_cdr_cfg,
        s_pin_cfg,
        s_run,
        s_integrate,
        s_track,
        s_int_load,
        s_int_value,
        s_target_u,
        s_err_threshold
    );
    return count == 20;
  endfunction

  function automatic bit read_expected();
    int count;
    count = $fscanf(
        expect_file,
        "%h %h %d %h %d %h %d %h %d %d %d\n",
        e_phase,
        e_int,
        e_z_valid,
        e_z,
        e_trans,
        e_pd,
        e_err,
        e_step,
        e_clamp,
        e_bound,
        e_hard
    );
    return count == 11;
  endfunction

  task automatic check_cycle();
    check_value("cdr_phase", longint'(e_phase), longint'(cdr_phase));
    check_value("pi_code", longint'(e_phase[ERX_PHI_W-1:ERX_PHI_FRAC]), longint'(pi_code));
    check_value("cdr_int", longint'($signed(e_int)), longint'($signed(cdr_int)));
    check_value("cdr_step", longint'($signed(e_step)), longint'($signed(cdr_step)));
    check_value("cdr_clamp_event", e_clamp, longint'(cdr_clamp_event));
    check_value("cdr_bound_event", e_bound, longint'(cdr_bound_event));
    check_value("cdr_z_valid", e_z_valid, longint'(cdr_z_valid));
    if (e_z_valid == 1 && cdr_z_valid) begin
      check_value("cdr_z", longint'($signed(e_z)), longint'($signed(cdr_z)));
      check_value("cdr_trans", e_trans, longint'(cdr_trans));
      check_value("cdr_pd", longint'($signed(e_pd)), longint'($signed(cdr_pd)));
      check_value("cdr_err", e_err, longint'(cdr_err));
    end
    check_step(e_hard != 0);
  endtask

  task automatic run_vectors(input string stim_path, input string expect_path);
    stim_file   = $fopen(stim_path, "r");
    expect_file = $fopen(expect_path, "r");
    if (stim_file == 0 || expect_file == 0) $fatal(1, "FAIL %s: vector files not found", case_name);
    while (read_stimulus()) begin
      rst_n = s_rst_n[0];
      soft_rst = s_soft[0];
      slc_valid = s_valid[0];
      slc_d = s_d;
      slc_u = s_u;
      slc_d_last = ERX_D_W'(s_d_last);
      slc_u_last = s_u_last;
      adp_bank = s_bank;
      adp_pin_ok = s_pin_ok[0];
      adp_epoch = s_epoch[0];
      seq_main_cursor = ERX_MCUR_W'(s_cursor);
      csr_cdr_cfg = s_cdr_cfg;
      csr_pin_cfg = s_pin_cfg;
      seq_cdr_run = s_run[0];
      seq_cdr_integrate = s_integrate[0];
      seq_gain_track = s_track[0];
      seq_int_load = s_int_load[0];
      seq_int_value = s_int_value;
      seq_target_u = ERX_TU_W'(s_target_u);
      csr_err_threshold = 8'(s_err_threshold);
      @(posedge clk);
      @(negedge clk);
      if (!read_expected())
        $fatal(1, "FAIL %s: expected vectors end at cycle %0d", case_name, cycle);
      check_cycle();
      cycle++;
    end
    if (cycle == 0) $fatal(1, "FAIL %s: no vectors", case_name);
  endtask

  // CLOSED LOOP
  // The bench stands in for the phase interpolator, ADC, FFE and slicer: PAM4
  // symbols go through the equalized pulse at the phase that the code set
  // latency + 1 cycles before capture, and a fixed slicer with the alpha
  // term forms d and u. u is scaled to set the detector gain.
  real pulse_table[$];
  int pulse_pre;
  int pulse_post;
  int pulse_points;
  int alpha;
  int level[4];
  int threshold[3];
  logic [23:0] sweep_cdr_cfg;
  int failed_points = 0;
  string lost_points = "";
  int trace_blocks = 0;  // +trace=N prints the first N blocks of every point

  function automatic real pulse_at(input real t);
    real position;
    int  index;
    position = (t + pulse_pre) * pulse_points;
    if (position < 0.0 || position >= real'(pulse_table.size() - 1)) return 0.0;
    index = $rtoi(position);
    return pulse_table[index] + (position - index) * (pulse_table[index+1] - pulse_table[index]);
  endfunction

  function automatic real gaussian();
    real first;
    real second;
    first  = (real'($urandom) + 1.0) / 4294967297.0;
    second = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(first)) * $cos(6.283185307179586 * second);
  endfunction

  function automatic int alpha_term(input int p);
    return (alpha * level[p] + 32) >>> 6;
  endfunction

  task automatic run_point(input string name, input int track, input real gain, input real drift,
                           input real start, input int integral, input int point_cycles,
                           input int settle, input real lock, input real noise, input int latency);
    byte symbol     [];
    int  code       [];
    real error      [];
    int  unwrapped;
    int  previous;
    int  step;
    int  block;
    int  source;
    int  settled_at;
    int  slip_at;
    int  clamps;
    real theta;
    real rate;
    real tau;
    real sample;
    real sum_square;
    real sum;
    real mean;
    real worst;
    int  count;
    int  y;
    int  d;
    int  u;
    int  alpha_u;
    int  last_d;
    int  last_u;
    bit  pass;

    symbol = new[(point_cycles + 2) * NSYM + 64];
    foreach (symbol[k]) symbol[k] = byte'($urandom_range(3, 0));
    code  = new[point_cycles];
    rate  = real'(integral) / 262144.0;
    error = new[point_cycles];

    // fresh loop from rst_n, integral loaded near the frequency
    @(negedge clk);
    rst_n = 1'b0;
    slc_valid = 1'b0;
    repeat (2) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    csr_cdr_cfg = sweep_cdr_cfg;
    seq_gain_track = track[0];
    seq_cdr_run = 1'b1;
    seq_cdr_integrate = 1'b1;
    seq_int_load = 1'b1;
    seq_int_value = ERX_INT_W'(integral);
    last_code = '0;
    unwrapped = 0;
    previous = 0;
    last_d = 0;
    last_u = 0;
    slip_at = -1;
    clamps = 0;

    for (int t = 0; t < point_cycles; t++) begin
      @(posedge clk);
      @(negedge clk);
      seq_int_load = 1'b0;
      cycle++;
      clamps += int'(cdr_clamp_event);
      step = code_step(pi_code, last_code);
      check_step(1'b0);
      unwrapped += step;
      code[t] = unwrapped;

      // slicer block b sits in cycle b + 7, from the word captured at edge b
      block   = t - ERX_LAT_SLICER;
      if (block < 0) continue;
      // Before the point starts the code is taken to move at the loaded
      // frequency, as it would in a loop that already runs near it, and the
      // error of block 0 is the start offset.
      source = block - 1 - latency;
      theta  = (source >= 0 ? real'(code[source]) : rate * source) + drift * block;
      theta += start + rate * (1 + latency);
      error[block] = theta + drift * 0.5 - lock;
      if (slip_at < 0 && (error[block] > 64.0 || error[block] < -64.0)) slip_at = block;
      if (trace_blocks > block)
        $display(
            "TRACE %s block %0d code %0d error %.2f codes integral %0d step %0d",
            name,
            block,
            code[t],
            error[block],
            $signed(
                cdr_int
            ),
            $signed(
                cdr_step
            )
        );

      for (int i = 0; i < NSYM; i++) begin
        int k;
        k = block * NSYM + i + 32;
        tau = (theta + drift * i / NSYM) / 128.0;
        sample = 0.0;
        for (int j = -pulse_pre; j <= pulse_post; j++)
        sample += real'(2 * int'(symbol[k-j]) - 3) * pulse_at(real'(j) + tau);
        sample += noise * gaussian();
        y = $rtoi(sample + (sample < 0.0 ? -0.5 : 0.5));
        if (y > ERX_Y_MAX) y = ERX_Y_MAX;
        if (y < ERX_Y_MIN) y = ERX_Y_MIN;
        d = 0;
        for (int j = 0; j < 3; j++) if (y >= threshold[j] + alpha_term(previous)) d++;
        alpha_u = y - alpha_term(previous);
        sample = gain * alpha_u;
        u = $rtoi(sample + (sample < 0.0 ? -0.5 : 0.5));
        if (u > 511) u = 511;
        if (u < -512) u = -512;
        slc_d[i*ERX_D_W+:ERX_D_W] = ERX_D_W'(d);
        slc_u[i*ERX_U_W+:ERX_U_W] = ERX_U_W'(u);
        previous = d;
      end
      slc_d_last = ERX_D_W'(last_d);
      slc_u_last = ERX_U_W'(last_u);
      last_d = int'(slc_d[(NSYM-1)*ERX_D_W+:ERX_D_W]);
      last_u = int'($signed(slc_u[(NSYM-1)*ERX_U_W+:ERX_U_W]));
      slc_valid = 1'b1;
    end

    // settling to 0.05 UI, lock band 0.2 UI after the settle allowance
    settled_at = 0;
    sum_square = 0.0;
    sum = 0.0;
    worst = 0.0;
    count = 0;
    for (int b = 0; b < point_cycles - ERX_LAT_SLICER; b++) begin
      if (error[b] > 6.4 || error[b] < -6.4) settled_at = b + 1;
      if (b >= settle) begin
        sum_square += error[b] * error[b];
        sum += error[b];
        if (error[b] > worst) worst = error[b];
        if (-error[b] > worst) worst = -error[b];
        count++;
      end
    end
    pass = slip_at < 0 && worst <= 0.2 * 128.0;
    if (!pass) begin
      failed_points++;
      lost_points = {lost_points, " ", name};
    end
    mean = sum / count;
    $write("POINT %s settle %0d cycles, after cycle %0d rms %.4f UI", name, settled_at, settle,
           $sqrt(sum_square / count) / 128.0);
    $write(" (mean %.4f, deviation %.4f) max %.4f UI,", mean / 128.0, $sqrt
           (sum_square / count - mean * mean) / 128.0, worst / 128.0);
    $display(" integral %0d (%0d to cancel), clamps %0d%s %s", $signed(cdr_int), -$rtoi
             (drift * 262144.0), clamps, slip_at >= 0 ? $sformatf(", slip at block %0d", slip_at)
             : "", pass ? "PASS" : "FAIL");
  endtask

  task automatic run_sweep(input string sweep_path, input string pulse_path);
    int    file;
    int    value;
    string name;
    int    track;
    real   gain;
    real   drift;
    real   start;
    int    integral;
    int    point_cycles;
    int    settle;
    real   lock;
    real   noise;
    int    latency;
    int    points = 0;

    file = $fopen(pulse_path, "r");
    if (file == 0) $fatal(1, "FAIL %s: pulse table not found", case_name);
    if ($fscanf(file, "%d %d %d\n", pulse_pre, pulse_post, pulse_points) != 3)
      $fatal(1, "FAIL %s: pulse table header", case_name);
    while ($fscanf(file, "%d\n", value) == 1) pulse_table.push_back(real'(value) / 65536.0);
    $fclose(file);

    file = $fopen(sweep_path, "r");
    if (file == 0) $fatal(1, "FAIL %s: sweep list not found", case_name);
    if ($fscanf(
            file,
            "%d %d %d %d %d %d %d %d %h\n",
            alpha,
            level[0],
            level[1],
            level[2],
            level[3],
            threshold[0],
            threshold[1],
            threshold[2],
            sweep_cdr_cfg
        ) != 9)
      $fatal(1, "FAIL %s: sweep header", case_name);
    while ($fscanf(
        file,
        "%s %d %f %f %f %d %d %d %f %f %d\n",
        name,
        track,
        gain,
        drift,
        start,
        integral,
        point_cycles,
        settle,
        lock,
        noise,
        latency
    ) == 11) begin
      run_point(name, track, gain, drift, start, integral, point_cycles, settle, lock, noise,
                latency);
      points++;
    end
    $fclose(file);
    if (points == 0) $fatal(1, "FAIL %s: no sweep points", case_name);
    if (failed_points != 0) begin
      $display("FAIL %s %0d of %0d points lost lock:%s", case_name, failed_points, points,
               lost_points);
      errors++;
    end
  endtask

  // RUN
  initial begin
    string stim_path;
    string expect_path;
    string sweep_path;
    string pulse_path;
    void'($value$plusargs("case=%s", case_name));
    void'($value$plusargs("trace=%d", trace_blocks));

    // Assert rst_n with a falling edge, so the asynchronous resets see it
    // whatever the random initial state.
    #0.25 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);

    if ($value$plusargs("sweep=%s", sweep_path) && $value$plusargs("pulse=%s", pulse_path))
      run_sweep(sweep_path, pulse_path);
    else if ($value$plusargs("stim=%s", stim_path) && $value$plusargs("expect=%s", expect_path))
      run_vectors(stim_path, expect_path);
    else $fatal(1, "FAIL %s: +stim and +expect, or +sweep and +pulse, are required", case_name);
    finish();
  end

  initial begin
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 100000;
    repeat (watchdog_cycles) @(posedge clk);
    $fatal(1, "FAIL %s: watchdog after %0d cycles", case_name, watchdog_cycles);
  end
endmodule
