// Pin value of each block, formed in the block's own cycle and carried to the detector stage.
`default_nettype none

module erx_cdr_pin #(
    parameter integer TARGET_W      = 10,
    parameter integer DEADBAND_W    = 8,
    parameter integer SHIFT_W       = 3,
    parameter integer PIN_SHIFTED_W = 18,
    parameter integer PIN_VALUE_W   = 6
) (
    clk,
    rst_n,
    soft_rst,
    adp_bank,
    adp_epoch,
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
  input wire rst_n;
  input wire soft_rst;
  input wire [ERX_BANK_W-1:0] adp_bank;
  input wire adp_epoch;
  input wire adp_pin_ok;
  input wire [ERX_MCUR_W-1:0] seq_main_cursor;
  input wire [TARGET_W-1:0] cdr_pin_target;  // signed
  input wire [DEADBAND_W-1:0] cdr_pin_deadband;
  input wire [SHIFT_W-1:0] cdr_pin_shift;
  output reg [PIN_VALUE_W-1:0] cdr_pin_value_s7;  // bounded q << PIN_SHIFT, 0 when the pin is not applied
  output reg [PIN_VALUE_W-1:0] cdr_pin_corrected_s7;  // the same plus 4

  // the value of cycle b is registered for the detector at edge b + 7
  localparam integer DELAY = ERX_LAT_SLICER;
  localparam integer COMPARE_W = ERX_PIN_W + 1;
  localparam [PIN_VALUE_W-1:0] CORRECTION = 4;
  localparam integer LIMIT_LOW_VALUE = -ERX_PIN_LIMIT;
  localparam signed [PIN_SHIFTED_W-1:0] LIMIT_HIGH = ERX_PIN_LIMIT[PIN_SHIFTED_W-1:0];
  localparam signed [PIN_SHIFTED_W-1:0] LIMIT_LOW = LIMIT_LOW_VALUE[PIN_SHIFTED_W-1:0];
  localparam [PIN_VALUE_W-1:0] VALUE_HIGH = ERX_PIN_LIMIT[PIN_VALUE_W-1:0];
  localparam [PIN_VALUE_W-1:0] VALUE_LOW = LIMIT_LOW_VALUE[PIN_VALUE_W-1:0];
  localparam [ERX_PIN_SLEW_W-1:0] SLEW_LAST = {ERX_PIN_SLEW_W{1'b1}};
  localparam signed [TARGET_W-1:0] STEP_ONE = 1;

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

  // APPLIED TARGET STATE
  reg [TARGET_W-1:0] cdr_pin_applied_target_s0;  // signed
  reg [ERX_PIN_SLEW_W-1:0] cdr_pin_slew_s0;
  reg cdr_pin_epoch_s0;  // bank epoch of the cycle before
  wire cdr_pin_apply_s0;

  // A cycle whose bank was loaded at its first edge carries no pin.
  assign cdr_pin_apply_s0 = adp_pin_ok && (adp_epoch == cdr_pin_epoch_s0);

  // DEADBAND AND SHIFT, CYCLE B
  wire signed [COMPARE_W-1:0] cdr_pin_error_s0;
  wire signed [COMPARE_W-1:0] cdr_pin_band_s0;
  wire cdr_pin_inside_s0;
  wire [PIN_SHIFTED_W-1:0] cdr_pin_error_wide_s0;
  wire [PIN_SHIFTED_W-1:0] cdr_pin_shifted_s0;

  assign cdr_pin_error_s0 = $signed(
      {{(COMPARE_W - ERX_TAP_W) {cdr_pin_tap_s0[ERX_TAP_W-1]}}, cdr_pin_tap_s0}
  ) - $signed(
      {{(COMPARE_W - TARGET_W) {cdr_pin_applied_target_s0[TARGET_W-1]}}, cdr_pin_applied_target_s0}
  );
  assign cdr_pin_band_s0 = $signed({{(COMPARE_W - DEADBAND_W) {1'b0}}, cdr_pin_deadband});
  assign cdr_pin_inside_s0 = (cdr_pin_error_s0 <= cdr_pin_band_s0)
      && (cdr_pin_error_s0 >= -cdr_pin_band_s0);

  assign cdr_pin_error_wide_s0 = {
    {(PIN_SHIFTED_W - COMPARE_W) {cdr_pin_error_s0[COMPARE_W-1]}}, cdr_pin_error_s0
  };
  assign cdr_pin_shifted_s0 = (cdr_pin_apply_s0 && !cdr_pin_inside_s0)
      ? cdr_pin_error_wide_s0 << cdr_pin_shift : {PIN_SHIFTED_W{1'b0}};

  // SLEW OF THE APPLIED TARGET
  // The target first follows c(m-1) inside the range from itself to
  // PIN_TARGET, then steps once when the slew count wraps.
  wire signed [TARGET_W-1:0] cdr_pin_tap_signed_s0;
  wire signed [TARGET_W-1:0] cdr_pin_goal_s0;
  wire signed [TARGET_W-1:0] cdr_pin_held_s0;
  wire signed [TARGET_W-1:0] cdr_pin_low_s0;
  wire signed [TARGET_W-1:0] cdr_pin_high_s0;
  wire signed [TARGET_W-1:0] cdr_pin_followed_s0;
  wire cdr_pin_goal_above_s0;
  wire cdr_pin_wrap_s0;
  wire signed [TARGET_W-1:0] cdr_pin_stepped_s0;

  assign cdr_pin_tap_signed_s0 = cdr_pin_tap_s0;
  assign cdr_pin_goal_s0 = cdr_pin_target;
  assign cdr_pin_held_s0 = cdr_pin_applied_target_s0;
  assign cdr_pin_goal_above_s0 = cdr_pin_goal_s0 > cdr_pin_held_s0;
  assign cdr_pin_low_s0 = cdr_pin_goal_above_s0 ? cdr_pin_held_s0 : cdr_pin_goal_s0;
  assign cdr_pin_high_s0 = cdr_pin_goal_above_s0 ? cdr_pin_goal_s0 : cdr_pin_held_s0;
  assign cdr_pin_followed_s0 = (cdr_pin_tap_signed_s0 < cdr_pin_low_s0) ? cdr_pin_low_s0
      : (cdr_pin_tap_signed_s0 > cdr_pin_high_s0) ? cdr_pin_high_s0 : cdr_pin_tap_signed_s0;
  assign cdr_pin_wrap_s0 = cdr_pin_slew_s0 == SLEW_LAST;
  assign cdr_pin_stepped_s0 = !cdr_pin_wrap_s0 ? cdr_pin_followed_s0
      : (cdr_pin_goal_s0 > cdr_pin_followed_s0) ? cdr_pin_followed_s0 + STEP_ONE
      : (cdr_pin_goal_s0 < cdr_pin_followed_s0) ? cdr_pin_followed_s0 - STEP_ONE : cdr_pin_followed_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cdr_pin_applied_target_s0 <= {TARGET_W{1'b0}};
      cdr_pin_slew_s0           <= {ERX_PIN_SLEW_W{1'b0}};
      cdr_pin_epoch_s0          <= 1'b0;
    end else if (soft_rst) begin
      cdr_pin_applied_target_s0 <= {TARGET_W{1'b0}};
      cdr_pin_slew_s0           <= {ERX_PIN_SLEW_W{1'b0}};
      cdr_pin_epoch_s0          <= 1'b0;
    end else begin
      cdr_pin_applied_target_s0 <= cdr_pin_apply_s0 ? cdr_pin_stepped_s0 : cdr_pin_tap_s0;
      cdr_pin_slew_s0 <= cdr_pin_apply_s0 ? cdr_pin_slew_s0 + 1'b1 : {ERX_PIN_SLEW_W{1'b0}};
      cdr_pin_epoch_s0 <= adp_epoch;
    end
  end

  // BOUND, CYCLE B + 1
  reg [PIN_SHIFTED_W-1:0] cdr_pin_shifted_s1;
  wire signed [PIN_SHIFTED_W-1:0] cdr_pin_shifted_signed_s1;
  wire [PIN_VALUE_W-1:0] cdr_pin_bounded_s1;

  assign cdr_pin_shifted_signed_s1 = cdr_pin_shifted_s1;
  assign cdr_pin_bounded_s1 = (cdr_pin_shifted_signed_s1 > LIMIT_HIGH) ? VALUE_HIGH
      : (cdr_pin_shifted_signed_s1 < LIMIT_LOW) ? VALUE_LOW : cdr_pin_shifted_s1[PIN_VALUE_W-1:0];

  // DELAY LINE
  // The detector stage has no time for the deadband, shift and bound, so the
  // value is formed in cycles b and b + 1, with CFG_PIN, m and the applied
  // target of cycle b, and travels with the block. The last register also
  // holds the value plus 4 that the symbol cells select on a negative weight.
  reg [(DELAY-2)*PIN_VALUE_W-1:0] cdr_pin_line;
  wire [PIN_VALUE_W-1:0] cdr_pin_value_s6;

  assign cdr_pin_value_s6 = cdr_pin_line[(DELAY-3)*PIN_VALUE_W+:PIN_VALUE_W];

  always @(posedge clk) begin
    cdr_pin_shifted_s1   <= cdr_pin_shifted_s0;
    cdr_pin_line         <= {cdr_pin_line[(DELAY-3)*PIN_VALUE_W-1:0], cdr_pin_bounded_s1};
    cdr_pin_value_s7     <= cdr_pin_value_s6;
    cdr_pin_corrected_s7 <= cdr_pin_value_s6 + CORRECTION;
  end

endmodule

`default_nettype wire
