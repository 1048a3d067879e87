// Pin value of each block, formed in the block's own cycle and carried to the detector stage.
`default_nettype none

module erx_cdr_pin #(
    parameter integer TARGET_W    = 10,
    parameter integer DEADBAND_W  = 8,
    parameter integer SHIFT_W     = 3,
    parameter integer PIN_VALUE_W = 18
) (
    clk,
    adp_bank,
    adp_pin_ok,
    seq_main_cursor,
    cdr_pin_target,
    cdr_pin_deadband,
    cdr_pin_shift,
    cdr_pin_value_s7,
    cdr_pin_corrected_s7
);

  // shared include, most of its names are used by other units
  /* verilator lint_off UNUSEDPARAM */
  `include "erx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire [ERX_BANK_W-1:0] adp_bank;
  input wire adp_pin_ok;
  input wire [ERX_MCUR_W-1:0] seq_main_cursor;
  input wire [TARGET_W-1:0] cdr_pin_target;  // signed
  input wire [DEADBAND_W-1:0] cdr_pin_deadband;
  input wire [SHIFT_W-1:0] cdr_pin_shift;
  output reg [PIN_VALUE_W-1:0] cdr_pin_value_s7;  // q << PIN_SHIFT, 0 when the pin is off
  output reg [PIN_VALUE_W-1:0] cdr_pin_corrected_s7;  // the same plus 4

  // the value of cycle b is registered for the detector at edge b + 7
  localparam integer DELAY = ERX_LAT_SLICER;
  localparam integer COMPARE_W = ERX_PIN_W + 1;
  localparam [PIN_VALUE_W-1:0] CORRECTION = 4;

  // TAP SELECT, CYCLE B
  reg [ERX_TAP_W-1:0] cdr_pin_tap_s0;
  integer position;

  always @* begin
    cdr_pin_tap_s0 = adp_bank[(ERX_MCUR_MIN-1)*ERX_COEF_ACC_W+ERX_TAP_FRAC+:ERX_TAP_W];
    for (position = ERX_MCUR_MIN + 1; position <= ERX_MCUR_MAX; position = position + 1) begin
      if (seq_main_cursor == position[ERX_MCUR_W-1:0]) begin
        cdr_pin_tap_s0 = adp_bank[(position-1)*ERX_COEF_ACC_W+ERX_TAP_FRAC+:ERX_TAP_W];
      end
    end
  end

  // DEADBAND AND SHIFT, CYCLE B
  wire signed [COMPARE_W-1:0] cdr_pin_error_s0;
  wire signed [COMPARE_W-1:0] cdr_pin_band_s0;
  wire cdr_pin_inside_s0;
  wire [PIN_VALUE_W-1:0] cdr_pin_error_wide_s0;
  wire [PIN_VALUE_W-1:0] cdr_pin_value_s0;

  assign cdr_pin_error_s0 = $signed(
      {{(COMPARE_W - ERX_TAP_W) {cdr_pin_tap_s0[ERX_TAP_W-1]}}, cdr_pin_tap_s0}
  ) - $signed(
      {{(COMPARE_W - TARGET_W) {cdr_pin_target[TARGET_W-1]}}, cdr_pin_target}
  );
  assign cdr_pin_band_s0 = $signed({{(COMPARE_W - DEADBAND_W) {1'b0}}, cdr_pin_deadband});
  assign cdr_pin_inside_s0 = (cdr_pin_error_s0 <= cdr_pin_band_s0)
      && (cdr_pin_error_s0 >= -cdr_pin_band_s0);

  assign cdr_pin_error_wide_s0 = {
    {(PIN_VALUE_W - COMPARE_W) {cdr_pin_error_s0[COMPARE_W-1]}}, cdr_pin_error_s0
  };
  assign cdr_pin_value_s0 = (adp_pin_ok && !cdr_pin_inside_s0)
      ? cdr_pin_error_wide_s0 << cdr_pin_shift : {PIN_VALUE_W{1'b0}};

  // DELAY LINE
  // The detector stage has no time for the deadband and shift, so the value
  // is formed in cycle b, with CFG_PIN and m of that cycle, and travels with
  // the block. The last register also holds the value plus 4 that the symbol
  // cells select on a negative weight.
  reg [(DELAY-1)*PIN_VALUE_W-1:0] cdr_pin_line;
  wire [PIN_VALUE_W-1:0] cdr_pin_value_s6;

  assign cdr_pin_value_s6 = cdr_pin_line[(DELAY-2)*PIN_VALUE_W+:PIN_VALUE_W];

  always @(posedge clk) begin
    cdr_pin_line         <= {cdr_pin_line[(DELAY-2)*PIN_VALUE_W-1:0], cdr_pin_value_s0};
    cdr_pin_value_s7     <= cdr_pin_value_s6;
    cdr_pin_corrected_s7 <= cdr_pin_value_s6 + CORRECTION;
  end

endmodule

`default_nettype wire
