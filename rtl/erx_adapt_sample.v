// Sign and magnitude flags of one captured ADC sample.
`default_nettype none

module erx_adapt_sample (
    cap_sample,
    agc_mag,
    los_mag,
    sample_sign,
    agc_hit,
    los_hit
);
  /* verilator lint_off UNUSEDPARAM */
  // Shared header, most of its names belong to other units.
  `include "erx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [ERX_X_W-1:0] cap_sample;
  input wire [ERX_MAG_W-1:0] agc_mag;
  input wire [ERX_MAG_W-1:0] los_mag;
  output wire [1:0] sample_sign;  // sgn(x) as a 2-bit signed value
  output wire agc_hit;  // |x| >= AGC_MAG
  output wire los_hit;  // |x| >= LOS_MAG

  wire sample_negative;
  wire [ERX_X_W-1:0] sample_magnitude;  // -64 reads as 64

  assign sample_negative = cap_sample[ERX_X_W-1];
  assign sample_magnitude = sample_negative ? -cap_sample : cap_sample;

  assign sample_sign = {sample_negative, |cap_sample};
  assign agc_hit = sample_magnitude >= {1'b0, agc_mag};
  assign los_hit = sample_magnitude >= {1'b0, los_mag};

endmodule

`default_nettype wire
