module erx_mlse_tb;
  parameter int NSYM = 16;

  `include "erx_params.vh"

  localparam int Y_BUS = NSYM * ERX_Y_W;
  localparam int D_BUS = NSYM * ERX_D_W;
  localparam int REPORT_LIMIT = 20;

  // DUT PORTS
  logic                  clk = 1'b0;
  logic                  rst_n = 1'b1;
  logic                  soft_rst = 1'b0;
  logic                  ffe_y_valid = 1'b0;
  logic [     Y_BUS-1:0] ffe_y = '0;
  logic [ERX_BANK_W-1:0] adp_bank = '0;
  logic                  mlse_valid;
  logic [     D_BUS-1:0] mlse_d;
  logic [     D_BUS-1:0] mlse_bits;
  logic [           7:0] mlse_bm_sat_count;

  erx_mlse #(
      .NSYM(NSYM)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .soft_rst         (soft_rst),
      .ffe_y_valid      (ffe_y_valid),
      .ffe_y            (ffe_y),
      .adp_bank         (adp_bank),
      .mlse_valid       (mlse_valid),
      .mlse_d           (mlse_d),
      .mlse_bits        (mlse_bits),
      .mlse_bm_sat_count(mlse_bm_sat_count)
  );

  always #1 clk = ~clk;

  // CHECKING
  string case_name = "mlse";
  int cycle = 0;
  int errors = 0;
  int checks = 0;

  task automatic mismatch(input string port, input int symbol, input longint expected,
                          input longint seen);
    errors++;
    if (errors <= REPORT_LIMIT)
      $display(
          "MISMATCH %s cycle %0d block %0d port %s symbol %0d expected %0d seen %0d",
          case_name,
          cycle,
          cycle - ERX_LAT_BITS,
          port,
          symbol,
          expected,
          seen
      );
  endtask

  // FILES
  int                    stim_file;
  int                    expect_file;
  int                    watchdog_cycles;

  int                    s_rst_n;
  int                    s_soft;
  int                    s_valid;
  logic [     Y_BUS-1:0] s_y;
  logic [ERX_BANK_W-1:0] s_bank;

  int                    e_valid;
  logic [     D_BUS-1:0] e_d;
  logic [     D_BUS-1:0] e_bits;
  int                    e_bm_valid;
  int                    e_bm_count;

  function automatic bit read_stimulus();
    return $fscanf(stim_file, "%d %d %d %h %h\n", s_rst_n, s_soft, s_valid, s_y, s_bank) == 5;
  endfunction

  function automatic bit read_expected();
    return $fscanf(expect_file, "%d %h %h %d %d\n", e_valid, e_d, e_bits, e_bm_valid, e_bm_count) ==
        5;
  endfunction

  task automatic check_cycle();
    checks++;
    if (mlse_valid !== e_valid[0]) mismatch("mlse_valid", -1, e_valid, longint'(mlse_valid));
    if (e_valid == 1 && mlse_valid) begin
      checks++;
      if (mlse_d !== e_d) begin
        for (int i = 0; i < NSYM; i++)
        if (mlse_d[i*2+:2] !== e_d[i*2+:2])
          mismatch("mlse_d", i, longint'(e_d[i*2+:2]), longint'(mlse_d[i*2+:2]));
      end
      checks++;
      if (mlse_bits !== e_bits) begin
        for (int i = 0; i < NSYM; i++)
        if (mlse_bits[i*2+:2] !== e_bits[i*2+:2])
          mismatch("mlse_bits", i, longint'(e_bits[i*2+:2]), longint'(mlse_bits[i*2+:2]));
      end
    end

    // every metric clipped, counted on valid y-blocks only
    checks++;
    if (mlse_bm_sat_count !== 8'(e_bm_count))
      mismatch(e_bm_valid == 1 ? "mlse_bm_sat_count" : "mlse_bm_sat_count (invalid block)", -1,
               e_bm_count, longint'(mlse_bm_sat_count));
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
      ffe_y_valid = s_valid[0];
      ffe_y = s_y;
      adp_bank = s_bank;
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
