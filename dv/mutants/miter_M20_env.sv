// depth: 2
// nsym: 16
module miter_env #(
    parameter int NSYM = 4
) (
    input logic                clk,
    input logic                rst_n,
    input logic                adc_valid,
    input logic [7*NSYM-1:0]   adc_data,
    input logic                apb_psel,
    input logic                apb_penable,
    input logic                apb_pwrite,
    input logic [      11:0]   apb_paddr,
    input logic [      31:0]   apb_pwdata,
    input logic [       3:0]   apb_pstrb,
    input logic [       2:0]   apb_pprot
);

  erx_lane #(
      .NSYM(NSYM)
  ) u_lane (
      .clk        (clk),
      .rst_n      (rst_n),
      .adc_valid  (adc_valid),
      .adc_data   (adc_data),
      .pi_code    (),
      .vga_code   (),
      .rx_valid   (),
      .rx_data    (),
      .rx_lock    (),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_paddr  (apb_paddr),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_pprot  (apb_pprot),
      .apb_prdata (),
      .apb_pready (),
      .apb_pslverr(),
      .irq        ()
  );

  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  always_comb begin
    if (first) assume (!rst_n);
  end

  // SIGNAL FLAG AFTER THE LANE RESET
  // In the cycle after an edge in reset, the flag that erx_seq samples is 0.
  logic in_reset = 1'b1;

  always_ff @(posedge clk) in_reset <= !u_lane.lane_rst_n;

  always_comb begin
    if (in_reset) signal_clear_after_reset : assert (!u_lane.adp_signal);
  end

endmodule
