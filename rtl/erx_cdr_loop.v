// Second-order loop filter with step clamp, bounded integral and phase accumulator.
`default_nettype none

module erx_cdr_loop #(
    parameter integer GAIN_W = 4
) (
    clk,
    rst_n,
    soft_rst,
    cdr_z_valid_s8,
    cdr_z_s8,
    cdr_trans_s8,
    cdr_kp_acq,
    cdr_ki_acq,
    cdr_kp_trk,
    cdr_ki_trk,
    cdr_trans_min,
    seq_cdr_run,
    seq_cdr_integrate,
    seq_gain_track,
    seq_int_load,
    seq_int_value,
    seq_slew,
    cdr_phase_s9,
    cdr_int_s9,
    cdr_step_s9,
    cdr_clamp_event_s9,
    cdr_bound_event_s9
);

  // shared include, most of its names are used by other units
  /* verilator lint_off UNUSEDPARAM */
  `include "erx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire soft_rst;
  input wire cdr_z_valid_s8;
  input wire [ERX_Z_W-1:0] cdr_z_s8;
  input wire [ERX_TRANS_W-1:0] cdr_trans_s8;
  input wire [GAIN_W-1:0] cdr_kp_acq;
  input wire [GAIN_W-1:0] cdr_ki_acq;
  input wire [GAIN_W-1:0] cdr_kp_trk;
  input wire [GAIN_W-1:0] cdr_ki_trk;
  input wire [ERX_TRANS_W-1:0] cdr_trans_min;
  input wire seq_cdr_run;
  input wire seq_cdr_integrate;
  input wire seq_gain_track;
  input wire seq_int_load;
  input wire [ERX_INT_W-1:0] seq_int_value;
  input wire [ERX_SLEW_W-1:0] seq_slew;
  output reg [ERX_PHI_W-1:0] cdr_phase_s9;
  output reg [ERX_INT_W-1:0] cdr_int_s9;
  output reg [ERX_Z_W-1:0] cdr_step_s9;
  output reg cdr_clamp_event_s9;
  output reg cdr_bound_event_s9;

  localparam integer RATE_W = ERX_INT_W - ERX_INT_SHIFT;
  localparam integer SUM_W = ERX_Z_W + 1;
  localparam integer STEP_LOW_VALUE = -ERX_STEP_MAX;
  localparam integer INT_LOW_VALUE = -ERX_INT_MAX;
  localparam signed [ERX_INC_W-1:0] STEP_HIGH = ERX_STEP_MAX[ERX_INC_W-1:0];
  localparam signed [ERX_INC_W-1:0] STEP_LOW = STEP_LOW_VALUE[ERX_INC_W-1:0];
  localparam signed [SUM_W-1:0] INT_HIGH = ERX_INT_MAX[SUM_W-1:0];
  localparam signed [SUM_W-1:0] INT_LOW = INT_LOW_VALUE[SUM_W-1:0];

  // GAINS AND PATH CONTROL
  wire [GAIN_W-1:0] cdr_kp_s8;
  wire [GAIN_W-1:0] cdr_ki_s8;
  wire cdr_open_s8;
  wire cdr_integrate_s8;

  assign cdr_kp_s8 = seq_gain_track ? cdr_kp_trk : cdr_kp_acq;
  assign cdr_ki_s8 = seq_gain_track ? cdr_ki_trk : cdr_ki_acq;
  assign cdr_open_s8 = cdr_z_valid_s8 && seq_cdr_run && (cdr_trans_s8 >= cdr_trans_min);
  assign cdr_integrate_s8 = cdr_open_s8 && seq_cdr_integrate;

  // PROPORTIONAL STEP AND CLAMP
  wire signed [ERX_Z_W-1:0] cdr_z_signed_s8;
  wire signed [ERX_Z_W-1:0] cdr_shifted_s8;
  wire signed [ERX_Z_W-1:0] cdr_step_s8;
  wire signed [RATE_W-1:0] cdr_rate_s8;
  wire signed [ERX_INC_W-1:0] cdr_drift_s8;
  wire signed [ERX_INC_W-1:0] cdr_inc_raw_s8;
  wire cdr_clamp_high_s8;
  wire cdr_clamp_low_s8;
  wire [ERX_PHI_W-1:0] cdr_phase_free_s8;
  wire [ERX_PHI_W-1:0] cdr_phase_high_s8;
  wire [ERX_PHI_W-1:0] cdr_phase_low_s8;
  wire [ERX_PHI_W-1:0] cdr_phase_next_s8;

  assign cdr_z_signed_s8 = cdr_z_s8;
  assign cdr_shifted_s8 = cdr_z_signed_s8 >>> cdr_kp_s8;
  assign cdr_step_s8 = cdr_open_s8 ? cdr_shifted_s8 : {ERX_Z_W{1'b0}};
  assign cdr_rate_s8 = cdr_int_s9[ERX_INT_W-1:ERX_INT_SHIFT];
  // The Centre step's slew joins the integral term, beside the proportional shift.
  assign cdr_drift_s8 = {{(ERX_INC_W - RATE_W) {cdr_rate_s8[RATE_W-1]}}, cdr_rate_s8}
      + {{(ERX_INC_W - ERX_SLEW_W - ERX_PHI_FRAC) {1'b0}}, seq_slew, {ERX_PHI_FRAC{1'b0}}};
  assign cdr_inc_raw_s8 = {cdr_step_s8[ERX_Z_W-1], cdr_step_s8} + cdr_drift_s8;
  assign cdr_clamp_high_s8 = cdr_inc_raw_s8 > STEP_HIGH;
  assign cdr_clamp_low_s8 = cdr_inc_raw_s8 < STEP_LOW;

  // The unclamped phase sum runs beside the clamp decision instead of after it.
  assign cdr_phase_free_s8 = cdr_phase_s9 + cdr_step_s8[ERX_PHI_W-1:0]
      + cdr_drift_s8[ERX_PHI_W-1:0];
  assign cdr_phase_high_s8 = cdr_phase_s9 + STEP_HIGH[ERX_PHI_W-1:0];
  assign cdr_phase_low_s8 = cdr_phase_s9 + STEP_LOW[ERX_PHI_W-1:0];
  assign cdr_phase_next_s8 = cdr_clamp_high_s8 ? cdr_phase_high_s8
      : cdr_clamp_low_s8 ? cdr_phase_low_s8 : cdr_phase_free_s8;

  // INTEGRAL WITH BOUND AND ANTI-WINDUP
  wire signed [ERX_Z_W-1:0] cdr_int_step_s8;
  wire signed [SUM_W-1:0] cdr_int_sum_s8;
  wire cdr_bound_high_s8;
  wire cdr_bound_low_s8;
  wire [ERX_INT_W-1:0] cdr_int_limited_s8;
  wire cdr_int_step_positive_s8;
  wire cdr_int_step_negative_s8;
  wire cdr_windup_s8;
  wire cdr_int_update_s8;
  wire [ERX_INT_W-1:0] cdr_int_next_s8;

  assign cdr_int_step_s8 = cdr_z_signed_s8 >>> cdr_ki_s8;
  assign cdr_int_sum_s8 = {{(SUM_W - ERX_INT_W) {cdr_int_s9[ERX_INT_W-1]}}, cdr_int_s9}
      + {cdr_int_step_s8[ERX_Z_W-1], cdr_int_step_s8};
  assign cdr_bound_high_s8 = cdr_int_sum_s8 > INT_HIGH;
  assign cdr_bound_low_s8 = cdr_int_sum_s8 < INT_LOW;
  assign cdr_int_limited_s8 = cdr_bound_high_s8 ? INT_HIGH[ERX_INT_W-1:0]
      : cdr_bound_low_s8 ? INT_LOW[ERX_INT_W-1:0] : cdr_int_sum_s8[ERX_INT_W-1:0];

  assign cdr_int_step_negative_s8 = cdr_int_step_s8[ERX_Z_W-1];
  assign cdr_int_step_positive_s8 = !cdr_int_step_s8[ERX_Z_W-1] && (|cdr_int_step_s8);
  assign cdr_windup_s8 = (cdr_clamp_high_s8 && cdr_int_step_positive_s8)
      || (cdr_clamp_low_s8 && cdr_int_step_negative_s8);
  assign cdr_int_update_s8 = cdr_integrate_s8 && !cdr_windup_s8;
  assign cdr_int_next_s8 = seq_int_load ? seq_int_value
      : cdr_int_update_s8 ? cdr_int_limited_s8 : cdr_int_s9;

  // LOOP STATE
  // The soft reset keeps the integer phase because the phase interpolator clocks the lane.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cdr_phase_s9       <= {ERX_PHI_W{1'b0}};
      cdr_int_s9         <= {ERX_INT_W{1'b0}};
      cdr_step_s9        <= {ERX_Z_W{1'b0}};
      cdr_clamp_event_s9 <= 1'b0;
      cdr_bound_event_s9 <= 1'b0;
    end else if (soft_rst) begin
      cdr_phase_s9       <= {cdr_phase_s9[ERX_PHI_W-1:ERX_PHI_FRAC], {ERX_PHI_FRAC{1'b0}}};
      cdr_int_s9         <= {ERX_INT_W{1'b0}};
      cdr_step_s9        <= {ERX_Z_W{1'b0}};
      cdr_clamp_event_s9 <= 1'b0;
      cdr_bound_event_s9 <= 1'b0;
    end else begin
      cdr_phase_s9 <= cdr_phase_next_s8;
      cdr_int_s9 <= cdr_int_next_s8;
      cdr_step_s9 <= cdr_step_s8;
      cdr_clamp_event_s9 <= cdr_clamp_high_s8 || cdr_clamp_low_s8;
      cdr_bound_event_s9 <= cdr_int_update_s8 && !seq_int_load
          && (cdr_bound_high_s8 || cdr_bound_low_s8);
    end
  end

endmodule

`default_nettype wire
