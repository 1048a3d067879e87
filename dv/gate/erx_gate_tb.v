// Lane testbench for the synthesized netlist in Icarus, started from X.
`timescale 1ps / 1ps
`default_nettype none

module erx_gate_tb;
  parameter integer NSYM = 4;
  parameter integer RUN_CYCLES = 2000;

  `include "erx_params.vh"
  `include "erx_regs.vh"

  localparam integer HALF_PERIOD = 1205;
  localparam integer SEG = (NSYM == 4) ? 4 : 8;
  localparam integer RESET_CYCLES = 8;
  localparam integer SYNC_CYCLES = 3;  // reset synchronizer and first registered outputs

  // PORTS
  reg                 clk;
  reg                 rst_n;
  reg                 adc_valid;
  reg  [7*NSYM-1:0]   adc_data;
  wire [       6:0]   pi_code;
  wire [       5:0]   vga_code;
  wire                rx_valid;
  wire [2*NSYM-1:0]   rx_data;
  wire                rx_lock;
  reg                 apb_psel;
  reg                 apb_penable;
  reg                 apb_pwrite;
  reg  [      11:0]   apb_paddr;
  reg  [      31:0]   apb_pwdata;
  reg  [       3:0]   apb_pstrb;
  reg  [       2:0]   apb_pprot;
  wire [      31:0]   apb_prdata;
  wire                apb_pready;
  wire                apb_pslverr;
  wire                irq;

  // The netlist keeps the RTL's port list but not its parameters, so the
  // parameter is passed only to the RTL build.
`ifdef ERX_GATE
  erx_lane dut (
`else
  erx_lane #(
      .NSYM(NSYM)
  ) dut (
`endif
      .clk        (clk),
      .rst_n      (rst_n),
      .adc_valid  (adc_valid),
      .adc_data   (adc_data),
      .pi_code    (pi_code),
      .vga_code   (vga_code),
      .rx_valid   (rx_valid),
      .rx_data    (rx_data),
      .rx_lock    (rx_lock),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_paddr  (apb_paddr),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_pprot  (apb_pprot),
      .apb_prdata (apb_prdata),
      .apb_pready (apb_pready),
      .apb_pslverr(apb_pslverr),
      .irq        (irq)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  // CHECK STATE
  integer errors;
  integer cycle;
  reg     checking;
  integer trace;
  reg [8*256-1:0] trace_name;

  task fail(input [8*96-1:0] message);
    begin
      errors = errors + 1;
      if (errors <= 20) $display("ERROR cycle %0d: %0s", cycle, message);
    end
  endtask

  // CONTROL OUTPUTS KNOWN
  // Inputs change on the falling edge, so the outputs are sampled there,
  // half a period after the registers that drive them.
  always @(negedge clk) begin
    cycle = cycle + 1;
    if (checking) begin
      if (^pi_code === 1'bx) fail("pi_code unknown");
      if (^vga_code === 1'bx) fail("vga_code unknown");
      if (^rx_valid === 1'bx) fail("rx_valid unknown");
      if (^rx_lock === 1'bx) fail("rx_lock unknown");
      if (^apb_pready === 1'bx) fail("apb_pready unknown");
      if (^apb_pslverr === 1'bx) fail("apb_pslverr unknown");
      if (^irq === 1'bx) fail("irq unknown");
      if (trace != 0) begin
        $fdisplay(trace, "%0d %b %b %b %b %b %b", cycle, pi_code, vga_code, rx_valid, rx_lock, irq,
                  rx_valid === 1'b1 ? rx_data : {2 * NSYM{1'b0}});
      end
    end
  end

  // ADC STIMULUS
  // PAM4 symbols from a PRBS-15 generator through a two-tap channel.
  reg [14:0] prbs;
  reg signed [3:0] last_level;
  integer symbol;

  function signed [3:0] level_of(input [1:0] bits);
    begin
      level_of = $signed({1'b0, bits, 1'b0}) - 4'sd3;
    end
  endfunction

  task next_adc_word;
    reg signed [3:0] level;
    reg signed [7:0] sample;
    begin
      for (symbol = 0; symbol < NSYM; symbol = symbol + 1) begin
        prbs  = {prbs[13:0], prbs[14] ^ prbs[13]};
        prbs  = {prbs[13:0], prbs[14] ^ prbs[13]};
        level = level_of(prbs[1:0]);
        sample = 12 * level + 4 * last_level;
        adc_data[7*symbol+:7] = sample[6:0];
        last_level = level;
      end
    end
  endtask

  always @(negedge clk) begin
    if (adc_valid) next_adc_word;
  end

  // APB MASTER
  task apb_transfer(input write, input [11:0] address, input [31:0] wdata, input [3:0] strobe,
                    output [31:0] rdata, output slverr);
    integer waited;
    reg done;
    begin
      @(negedge clk);
      apb_psel    = 1'b1;
      apb_penable = 1'b0;
      apb_pwrite  = write;
      apb_paddr   = address;
      apb_pwdata  = write ? wdata : 32'h0;
      apb_pstrb   = write ? strobe : 4'h0;
      @(negedge clk);
      apb_penable = 1'b1;
      waited = 0;
      done = 1'b0;
      rdata = 32'h0;
      slverr = 1'b1;
      while (!done) begin
        #(HALF_PERIOD - 5);
        if (apb_pready === 1'b1) begin
          rdata  = apb_prdata;
          slverr = apb_pslverr;
          done   = 1'b1;
        end else begin
          waited = waited + 1;
          if (waited > 64) begin
            fail("no PREADY within 64 cycles");
            done = 1'b1;
          end
        end
        @(negedge clk);
      end
      apb_psel    = 1'b0;
      apb_penable = 1'b0;
      apb_pwrite  = 1'b0;
      apb_pwdata  = 32'h0;
      apb_pstrb   = 4'h0;
    end
  endtask

  task write_reg(input [11:0] address, input [31:0] value, input [3:0] strobe);
    reg [31:0] unused;
    reg slverr;
    begin
      apb_transfer(1'b1, address, value, strobe, unused, slverr);
      if (slverr !== 1'b0) begin
        $display("ERROR write %h: PSLVERR %b", address, slverr);
        errors = errors + 1;
      end
    end
  endtask

  task expect_reg(input [11:0] address, input [31:0] expected, input [31:0] mask);
    reg [31:0] value;
    reg slverr;
    begin
      apb_transfer(1'b0, address, 32'h0, 4'h0, value, slverr);
      if (slverr !== 1'b0 || ^value === 1'bx || (value & mask) !== (expected & mask)) begin
        $display("ERROR read %h: %h (PSLVERR %b), expected %h under mask %h", address, value, slverr, expected,
                 mask);
        errors = errors + 1;
      end
    end
  endtask

  task expect_known(input [11:0] address);
    reg [31:0] value;
    reg slverr;
    begin
      apb_transfer(1'b0, address, 32'h0, 4'h0, value, slverr);
      if (slverr !== 1'b0 || ^value === 1'bx) begin
        $display("ERROR read %h: %h (PSLVERR %b), expected a known value", address, value, slverr);
        errors = errors + 1;
      end
    end
  endtask

  // TEST
  integer k;
  reg signed [31:0] preset;

  initial begin
    errors     = 0;
    cycle      = 0;
    checking   = 1'b0;
    trace      = 0;
    prbs       = 15'h1;
    last_level = 4'sd0;
    if ($value$plusargs("trace=%s", trace_name)) trace = $fopen(trace_name, "w");

    // reset from unknown state
    rst_n       = 1'b0;
    adc_valid   = 1'b0;
    adc_data    = {7 * NSYM{1'b0}};
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite  = 1'b0;
    apb_paddr   = 12'h0;
    apb_pwdata  = 32'h0;
    apb_pstrb   = 4'h0;
    apb_pprot   = 3'h0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    repeat (SYNC_CYCLES) @(negedge clk);
    checking = 1'b1;
    $display("reset released, control outputs checked from cycle %0d", cycle);

    // identity and reset values
    expect_reg(ERX_REG_ID, ERX_ID_VALUE, 32'hffff_ffff);
    expect_reg(ERX_REG_PARAM, NSYM | SEG << 8 | ERX_LEAD << 16, 32'hffff_ffff);
    expect_reg(ERX_REG_CTRL, 32'h0, 32'hffff_ffff);
    expect_reg(ERX_REG_STATUS, 32'h0, 32'h0000_001f);
    expect_reg(ERX_REG_IRQ_ENABLE, 32'h0, 32'hffff_ffff);
    expect_reg(ERX_REG_IRQ_STATUS, 32'h0, 32'hffff_ffff);
    expect_reg(ERX_REG_CFG_FFE, ERX_RST_CFG_FFE, 32'hffff_ffff);
    expect_reg(ERX_REG_CFG_CDR, ERX_RST_CFG_CDR, 32'hffff_ffff);
    expect_reg(ERX_REG_CFG_PIN, ERX_RST_CFG_PIN, 32'hffff_ffff);
    expect_reg(ERX_REG_CFG_MU, ERX_RST_CFG_MU, 32'hffff_ffff);
    expect_reg(ERX_REG_CFG_AGC, ERX_RST_CFG_AGC, 32'hffff_ffff);
    expect_reg(ERX_REG_CFG_LOS, ERX_RST_CFG_LOS, 32'hffff_ffff);
    expect_reg(ERX_REG_CFG_LOCK, ERX_RST_CFG_LOCK, 32'hffff_ffff);
    expect_reg(ERX_REG_TIMEOUT0, ERX_RST_TIMEOUT0, 32'hffff_ffff);
    expect_reg(ERX_REG_RETRY_LIMIT, ERX_RST_RETRY_LIMIT, 32'hffff_ffff);
    expect_reg(ERX_REG_CFG_MON, ERX_RST_CFG_MON, 32'hffff_ffff);
    expect_reg(ERX_REG_CDR_PHASE, 32'h0, 32'hffff_ffff);
    expect_reg(ERX_REG_AGC_STATUS, 32'h0020_8000, 32'hffff_ffff);
    for (k = 0; k < 24; k = k + 1) begin
      case (k)
        3:       preset = 128;
        16:      preset = -64;
        18:      preset = 64;
        20:      preset = -96;
        21:      preset = -32;
        22:      preset = 32;
        23:      preset = 96;
        default: preset = 0;
      endcase
      expect_reg(ERX_REG_SHADOW0 + 4 * k, preset, 32'hffff_ffff);
    end

    // byte strobes
    write_reg(ERX_REG_HIST_LEN, 32'h1122_3344, 4'hf);
    write_reg(ERX_REG_HIST_LEN, 32'haabb_ccdd, 4'b0101);
    expect_reg(ERX_REG_HIST_LEN, 32'h11bb_33dd, 32'hffff_ffff);
    write_reg(ERX_REG_HIST_LEN, 32'h0, 4'hf);

    // LOAD copies the shadow bank
    for (k = 0; k < 4; k = k + 1) write_reg(ERX_REG_SHADOW0 + 4 * k, k * 7 + 3, 4'hf);
    write_reg(ERX_REG_CMD, 32'h1 << ERX_CMD_LOAD, 4'hf);
    repeat (40) @(negedge clk);
    for (k = 0; k < 4; k = k + 1) expect_reg(ERX_REG_ACTIVE0 + 4 * k, (k * 7 + 3) << ERX_TAP_FRAC, 32'hffff_ffff);

    // lane running on PAM4 traffic
    for (k = 0; k < 4; k = k + 1) write_reg(ERX_REG_SHADOW0 + 4 * k, (k == 3) ? 128 : 0, 4'hf);
    write_reg(ERX_REG_CMD, 32'h1 << ERX_CMD_LOAD, 4'hf);
    write_reg(ERX_REG_IRQ_ENABLE, 32'h1ff, 4'hf);
    write_reg(ERX_REG_CFG_MON, ERX_RST_CFG_MON | 32'h1 << ERX_MON_PRBS_EN | 32'h1 << ERX_MON_SNR_EN, 4'hf);
    adc_valid = 1'b1;
    write_reg(ERX_REG_CTRL, 32'h1 << ERX_CTRL_ENABLE | 32'h1 << ERX_CTRL_PIN_EN, 4'hf);
    repeat (RUN_CYCLES) @(negedge clk);
    expect_reg(ERX_REG_CTRL, 32'h1 << ERX_CTRL_ENABLE | 32'h1 << ERX_CTRL_PIN_EN, 32'hffff_ffff);
    expect_known(ERX_REG_STATUS);
    expect_known(ERX_REG_IRQ_RAW);
    expect_known(ERX_REG_CDR_PHASE);
    expect_known(ERX_REG_CDR_INT);
    expect_known(ERX_REG_AGC_STATUS);
    expect_known(ERX_REG_SNR);
    for (k = 0; k < 24; k = k + 1) expect_known(ERX_REG_ACTIVE0 + 4 * k);

    // soft reset and a second release
    write_reg(ERX_REG_CTRL, 32'h1 << ERX_CTRL_SOFT_RESET, 4'hf);
    repeat (8) @(negedge clk);
    write_reg(ERX_REG_CTRL, 32'h0, 4'hf);
    repeat (8) @(negedge clk);
    expect_reg(ERX_REG_STATUS, 32'h0, 32'h0000_001f);

    if (trace != 0) $fclose(trace);
    if (errors == 0) $display("TEST PASSED after %0d cycles", cycle);
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule

`default_nettype wire
