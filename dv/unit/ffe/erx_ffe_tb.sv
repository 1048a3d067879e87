module erx_ffe_tb;
  parameter int NSYM = 16;

  `include "erx_params.vh"

  localparam int X_BUS = NSYM * ERX_X_W;
  localparam int Y_BUS = NSYM * ERX_Y_W;
  localparam int D_BUS = NSYM * ERX_D_W;
  localparam int U_BUS = NSYM * ERX_U_W;
  localparam int REPORT_LIMIT = 20;

  // DUT PORTS
  logic                  clk = 1'b0;
  logic                  rst_n = 1'b1;
  logic                  soft_rst = 1'b0;
  logic                  adc_valid = 1'b0;
  logic [     X_BUS-1:0] adc_data = '0;
  logic [ERX_BANK_W-1:0] adp_bank = '0;
  logic [ERX_MCUR_W-1:0] seq_main_cursor = 3'd3;
  logic                  cap_valid;
  logic [     X_BUS-1:0] cap_data;
  logic                  ffe_y_valid;
  logic [     Y_BUS-1:0] ffe_y;
  logic [           7:0] ffe_sat_count;
  logic                  slc_valid;
  logic [     D_BUS-1:0] slc_d;
  logic [     U_BUS-1:0] slc_u;
  logic [   ERX_D_W-1:0] slc_d_last;
  logic [   ERX_U_W-1:0] slc_u_last;

  erx_ffe #(
      .NSYM(NSYM)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .soft_rst       (soft_rst),
      .adc_valid      (adc_valid),
      .adc_data       (adc_data),
      .adp_bank       (adp_bank),
      .seq_main_cursor(seq_main_cursor),
      .cap_valid      (cap_valid),
      .cap_data       (cap_data),
      .ffe_y_valid    (ffe_y_valid),
      .ffe_y          (ffe_y),
      .ffe_sat_count  (ffe_sat_count),
      .slc_valid      (slc_valid),
      .slc_d          (slc_d),
      .slc_u          (slc_u),
      .slc_d_last     (slc_d_last),
      .slc_u_last     (slc_u_last)
  );

  always #1 clk = ~clk;

  // CHECKING
  string case_name = "ffe";
  int cycle = 0;
  int errors = 0;
  int checks = 0;

  task automatic mismatch(input string port, input int symbol, input longint expected,
                          input longint seen);
    errors++;
    if (errors <= REPORT_LIMIT)
      $display(
          "MISMATCH %s cycle %0d port %s symbol %0d expected %0d seen %0d",
          case_name,
          cycle,
          port,
          symbol,
          expected,
          seen
      );
  endtask

  task automatic check_bit(input string port, input logic expected, input logic seen);
    checks++;
    if (seen !== expected) mismatch(port, -1, longint'(expected), longint'(seen));
  endtask

  // Buses are compared whole and reported per symbol, signed where the port is.
  task automatic check_bus(input string port, input int width, input bit signed_field,
                           input logic [U_BUS-1:0] expected, input logic [U_BUS-1:0] seen);
    longint e;
    longint s;
    checks++;
    if (seen === expected) return;
    for (int i = 0; i < NSYM; i++) begin
      e = longint'(expected[i*width+:ERX_U_W] & ((64'd1 << width) - 1));
      s = longint'(seen[i*width+:ERX_U_W] & ((64'd1 << width) - 1));
      if (signed_field && e >= (64'sd1 << (width - 1))) e -= 64'sd1 << width;
      if (signed_field && s >= (64'sd1 << (width - 1))) s -= 64'sd1 << width;
      if (e != s) mismatch(port, i, e, s);
    end
  endtask

  // FILES
  int                    stim_file;
  int                    expect_file;
  int                    watchdog_cycles;

  int                    s_rst_n;
  int                    s_soft;
  int                    s_valid;
  logic [     X_BUS-1:0] s_adc;
  logic [ERX_BANK_W-1:0] s_bank;
  int                    s_cursor;

  int                    e_cap_mode;
  int                    e_cap_valid;
  logic [     X_BUS-1:0] e_cap_data;
  int                    e_y_valid;
  logic [     Y_BUS-1:0] e_y;
  int                    e_sat;
  int                    e_slc_valid;
  logic [     D_BUS-1:0] e_d;
  logic [     U_BUS-1:0] e_u;
  int                    e_d_last;
  logic [   ERX_U_W-1:0] e_u_last;

  function automatic bit read_stimulus();
    int count;
    count = $fscanf(stim_file, "%d %d %d %h %h %d\n", s_rst_n, s_soft, s_valid, s_adc, s_bank,
                    s_cursor);
    return count == 6;
  endfunction

  function automatic bit read_expected();
    int count;
    count = $fscanf(
        expect_file,
        "%d %d %h %d %h %d %d %h %h %d %h\n",
        e_cap_mode,
        e_cap_valid,
        e_cap_data,
        e_y_valid,
        e_y,
        e_sat,
        e_slc_valid,
        e_d,
        e_u,
        e_d_last,
        e_u_last
    );
    return count == 11;
  endfunction

  task automatic check_cycle();
    check_bit("cap_valid", e_cap_valid[0], cap_valid);
    if (e_cap_mode == 2) check_bus("cap_data", ERX_X_W, 1'b1, U_BUS'(e_cap_data), U_BUS'(cap_data));

    check_bit("ffe_y_valid", e_y_valid[0], ffe_y_valid);
    checks++;
    if (ffe_sat_count != 8'(e_sat)) mismatch("ffe_sat_count", -1, e_sat, longint'(ffe_sat_count));
    if (e_y_valid == 1 && ffe_y_valid)
      check_bus("ffe_y", ERX_Y_W, 1'b1, U_BUS'(e_y), U_BUS'(ffe_y));

    check_bit("slc_valid", e_slc_valid[0], slc_valid);
    if (e_slc_valid == 1 && slc_valid) begin
      check_bus("slc_d", ERX_D_W, 1'b0, U_BUS'(e_d), U_BUS'(slc_d));
      check_bus("slc_u", ERX_U_W, 1'b1, U_BUS'(e_u), U_BUS'(slc_u));
      checks++;
      if (slc_d_last != e_d_last[1:0]) mismatch("slc_d_last", -1, e_d_last, longint'(slc_d_last));
      checks++;
      if (slc_u_last != e_u_last)
        mismatch("slc_u_last", -1, longint'($signed(e_u_last)), longint'($signed(slc_u_last)));
    end
  endtask

  // RUN
  initial begin
    string stim_path;
    string expect_path;
    void'($value$plusargs("case=%s", case_name));
    if (!$value$plusargs("stim=%s", stim_path) || !$value$plusargs("expect=%s", expect_path))
      $fatal(1, "FAIL %s: +stim and +expect are required", case_name);
    stim_file   = $fopen(stim_path, "r");
    expect_file = $fopen(expect_path, "r");
    if (stim_file == 0 || expect_file == 0) $fatal(1, "FAIL %s: vector files not found", case_name);

    // Assert rst_n with a falling edge, so the asynchronous resets see it
    // whatever the random initial state.
    #0.25 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    while (read_stimulus()) begin
      rst_n = s_rst_n[0];
      soft_rst = s_soft[0];
      adc_valid = s_valid[0];
      adc_data = s_adc;
      adp_bank = s_bank;
      seq_main_cursor = ERX_MCUR_W'(s_cursor);
      @(posedge clk);
      @(negedge clk);
      if (!read_expected())
        $fatal(1, "FAIL %s: expected vectors end at cycle %0d", case_name, cycle);
      check_cycle();
      cycle++;
    end

    if (cycle == 0 || errors != 0) begin
      $display("FAIL %s cycles %0d checks %0d mismatches %0d", case_name, cycle, checks, errors);
      $fatal(1, "FAIL %s", case_name);
    end
    $display("PASS %s cycles %0d checks %0d", case_name, cycle, checks);
    $finish;
  end

  initial begin
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 100000;
    repeat (watchdog_cycles) @(posedge clk);
    $fatal(1, "FAIL %s: watchdog after %0d cycles", case_name, watchdog_cycles);
  end
endmodule
