// CALIBRATION BESIDE THE LANE
// erx_adccal on the lane's ADC bus, its trim port writing the lane
// testbench's ADC model, and an APB master of its own.
`include "erx_adccal_params.vh"
`include "erx_adccal_regs.vh"

localparam int CAL_SW = $clog2(NSYM);
localparam real COSIM_SNR_LIMIT = 0.3;  // dB

logic              cal_trim_valid;
logic              cal_trim_ready;
logic [CAL_SW-1:0] cal_trim_slice;
logic [       1:0] cal_trim_kind;
logic [       5:0] cal_trim_code;
logic              cal_irq;

erx_tb_apb_if cal_bus (.clk(clk));

erx_adccal #(
    .NSLICE(NSYM),
    .G     ((NSYM == 128) ? 16 : NSYM)
) calibration (
    .clk        (clk),
    .rst_n      (rst_n),
    .adc_valid  (adc_valid),
    .adc_data   (adc_data),
    .trim_valid (cal_trim_valid),
    .trim_ready (cal_trim_ready),
    .trim_slice (cal_trim_slice),
    .trim_kind  (cal_trim_kind),
    .trim_code  (cal_trim_code),
    .apb_psel   (cal_bus.psel),
    .apb_penable(cal_bus.penable),
    .apb_pwrite (cal_bus.pwrite),
    .apb_paddr  (cal_bus.paddr),
    .apb_pwdata (cal_bus.pwdata),
    .apb_pstrb  (cal_bus.pstrb),
    .apb_pprot  (cal_bus.pprot),
    .apb_prdata (cal_bus.prdata),
    .apb_pready (cal_bus.pready),
    .apb_pslverr(cal_bus.pslverr),
    .irq        (cal_irq)
);

erx_tb_apb_master cal_apb;

initial begin
  cal_trim_ready = 1'b1;
  cal_apb = new(cal_bus);
  cal_apb.run();
end

// a trim reaches the ADC model at the edge that accepts it
always @(posedge clk)
  if (rst_n && cal_trim_valid === 1'b1 && cal_trim_ready === 1'b1)
    adc.write_trim(int'(cal_trim_slice), int'(cal_trim_kind), int'($signed(cal_trim_code)));

task automatic cal_write(bit [11:0] address, bit [31:0] data);
  bit slverr;
  cal_apb.write(address, data, slverr);
  check(!slverr, $sformatf("calibration write %h: PSLVERR", address));
endtask

// mean of a few SNR measurements, dB
task automatic snr_mean(int count, output real mean);
  bit [31:0] data;
  longint reached;
  mean = 0.0;
  for (int n = 0; n < count; n++) begin
    write_reg(ERX_REG_IRQ_RAW, 32'h1 << ERX_IRQ_SNR_DONE);
    wait_irq_bit(ERX_IRQ_SNR_DONE, 20000, reached);
    check(reached >= 0, "no SNR measurement finished");
    read_reg(ERX_REG_SNR, data);
    mean += real'($signed(data[11:0])) / 16.0;
  end
  mean /= count;
endtask

function automatic real cal_residual(int kind);
  real sum;
  real square;
  real value;
  sum = 0.0;
  square = 0.0;
  for (int i = 0; i < NSYM; i++) begin
    value = adc.residual(kind, i) * ((kind == TRIM_OFFSET) ? 1.0 : 100.0);
    sum += value;
    square += value * value;
  end
  if (kind == TRIM_OFFSET) return $sqrt(square / NSYM);
  return $sqrt(square / NSYM - (sum / NSYM) * (sum / NSYM));
endfunction

// The lane acquires behind a mismatch-free ADC, the slices then get random
// mismatch, and the calibration runs for a number of sweeps while the lane
// tracks. The SNR behind the calibrated ADC is compared with the SNR before
// the mismatch, unless +smoke asks only for the run and the model match.
task automatic test_adccal_snr();
  longint enabled;
  longint locked;
  real reference;
  real mismatched;
  real calibrated;
  int sweeps;
  int round_log2;
  bit [31:0] shift_value;
  bit [31:0] data;
  if (!$value$plusargs("sweeps=%d", sweeps)) sweeps = 40;
  if (!$value$plusargs("round_log2=%d", round_log2)) round_log2 = 12;
  if (!$value$plusargs("shifts=%h", shift_value)) shift_value = 32'h0001_0505;
  acquire(30000, enabled, locked);
  if (locked < 0) return;
  wait_cycles(5000);
  snr_mean(4, reference);

  for (int i = 0; i < NSYM; i++) begin
    adc.offset[i] = 3.0 * (2.0 * random.uniform() - 1.0);
    adc.gain_error[i] = 0.04 * (2.0 * random.uniform() - 1.0);
    adc.skew[i] = 0.02 * (2.0 * random.uniform() - 1.0);
  end
  wait_cycles(2000);
  snr_mean(4, mismatched);

  cal_write(ERX_ADCCAL_REG_CFG_ROUND, 32'(round_log2) | 32'd8 << ERX_ADCCAL_ROUND_MAG_LSB |
            32'((NSYM >= 16) ? NSYM / 8 : 1) << ERX_ADCCAL_ROUND_MIN_LSB);
  cal_write(ERX_ADCCAL_REG_CFG_SHIFT, shift_value);
  cal_write(ERX_ADCCAL_REG_CTRL, ERX_ADCCAL_RST_CTRL | 32'h1 << ERX_ADCCAL_CTRL_ENABLE);
  for (int n = 0; n < sweeps; n++) begin
    while (calibration.trc_phase != ERX_ADCCAL_PH_APPLY) wait_cycles(1);
    while (calibration.trc_phase == ERX_ADCCAL_PH_APPLY) wait_cycles(1);
  end
  while (calibration.trc_phase != ERX_ADCCAL_PH_SWEEP) wait_cycles(1);
  snr_mean(4, calibrated);
  check(sink.aligned, "PCS sink not aligned at the end");

  $display("RESULT SNR mismatch-free %.3f dB, with mismatch %.3f dB, calibrated %.3f dB after %0d sweeps", reference,
           mismatched, calibrated, sweeps);
  $display("RESULT residual offset %.4f LSB, gain %.4f %%, skew %.4f %% UI rms", cal_residual(TRIM_OFFSET),
           cal_residual(TRIM_GAIN), cal_residual(TRIM_SKEW));
  if (!$test$plusargs("smoke"))
    check(calibrated >= reference - COSIM_SNR_LIMIT, $sformatf(
          "SNR behind the calibrated ADC %.3f dB, %.3f dB below the mismatch-free %.3f dB", calibrated,
          reference - calibrated, reference));
  cal_write(ERX_ADCCAL_REG_CTRL, ERX_ADCCAL_RST_CTRL);
endtask
