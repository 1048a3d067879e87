// Phase-detector partial products of one symbol, grouped around its slicer input u(k).
`default_nettype none

module erx_cdr_pd_symbol #(
    parameter integer PIN_VALUE_W = 18
) (
    sym_u,
    sym_d_prev,
    sym_d,
    sym_d_next,
    sym_pin_value,
    sym_pin_value_corrected,
    sym_low,
    sym_high,
    sym_pin,
    sym_transition
);

  // shared include, most of its names are used by other units
  /* verilator lint_off UNUSEDPARAM */
  `include "erx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [ERX_U_W-1:0] sym_u;  // u(k)
  input wire [ERX_D_W-1:0] sym_d_prev;  // d(k-1)
  input wire [ERX_D_W-1:0] sym_d;  // d(k)
  input wire [ERX_D_W-1:0] sym_d_next;  // d(k+1), 0 after the last symbol
  input wire [PIN_VALUE_W-1:0] sym_pin_value;  // q << PIN_SHIFT
  input wire [PIN_VALUE_W-1:0] sym_pin_value_corrected;  // the same plus 4
  output wire [ERX_U_W-1:0] sym_low;  // weight-2 row field, sign bit inverted
  output wire [ERX_U_W:0] sym_high;  // weight-2 row, correction bit then the weight-4 field
  output wire [PIN_VALUE_W-1:0] sym_pin;  // weight-1 row field, sign bit inverted
  output wire sym_transition;

  localparam [PIN_VALUE_W-1:0] CORRECTION = 4;

  wire sym_negative;
  wire [ERX_D_W-1:0] sym_magnitude;
  wire [ERX_U_W-1:0] sym_low_product;
  wire [ERX_U_W-1:0] sym_high_product;
  wire [ERX_U_W-1:0] sym_low_field;
  wire [ERX_U_W-1:0] sym_high_field;
  wire [PIN_VALUE_W-1:0] sym_pin_field;

  // weight d(k-1) - d(k+1) as sign and magnitude
  assign sym_negative = sym_d_next > sym_d_prev;
  assign sym_magnitude = sym_negative ? sym_d_next - sym_d_prev : sym_d_prev - sym_d_next;

  // A negative weight gives one's complements. The missing 2 + 4 is put back
  // in bit 1 of the high row and by the corrected pin values.
  assign sym_low_product = sym_magnitude[0] ? sym_u : {ERX_U_W{1'b0}};
  assign sym_high_product = sym_magnitude[1] ? sym_u : {ERX_U_W{1'b0}};
  assign sym_low_field = sym_low_product ^ {ERX_U_W{sym_negative}};
  assign sym_high_field = sym_high_product ^ {ERX_U_W{sym_negative}};

  // pin once per transition
  assign sym_transition = sym_d != sym_d_prev;
  assign sym_pin_field = sym_transition
      ? (sym_negative ? sym_pin_value_corrected : sym_pin_value)
      : (sym_negative ? CORRECTION : {PIN_VALUE_W{1'b0}});

  // inverted sign bits make every field unsigned with a fixed offset
  assign sym_low = {~sym_low_field[ERX_U_W-1], sym_low_field[ERX_U_W-2:0]};
  assign sym_high = {~sym_high_field[ERX_U_W-1], sym_high_field[ERX_U_W-2:0], sym_negative};
  assign sym_pin = {~sym_pin_field[PIN_VALUE_W-1], sym_pin_field[PIN_VALUE_W-2:0]};

endmodule

`default_nettype wire
