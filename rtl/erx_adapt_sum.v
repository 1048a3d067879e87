// Sums over the decimated positions of a block: update steps and error statistics.
`default_nettype none

module erx_adapt_sum #(
    parameter integer LANES   = 16,
    parameter integer COUNT_W = 5    // holds LANES
) (
    clk,
    adp_lane_err_sign_s26,
    adp_lane_err_m_sign_s26,
    adp_lane_err4_mag_s26,
    adp_lane_level_sq_s26,
    adp_lane_d_s26,
    adp_lane_prev_neg_s26,
    adp_lane_x_sign_s26,
    adp_lane_active_s26,
    adp_err_threshold_s26,
    adp_tap_pos_s27,
    adp_tap_neg_s27,
    adp_tap_mag_s27,
    adp_alpha_pos_s27,
    adp_alpha_neg_s27,
    adp_alpha_mag_s27,
    adp_level_pos_s27,
    adp_level_neg_s27,
    adp_level_mag_s27,
    adp_err_count_s27,
    adp_position_count_s27,
    adp_snr_err_s27,
    adp_snr_sig_s27
);
  /* verilator lint_off UNUSEDPARAM */
  // Shared header, most of its names belong to other units.
  `include "erx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ADP_SIGN_W = 2;
  localparam integer ADP_MAG4_W = ERX_ERR4_W - 1;  // |e4| <= 3054
  localparam integer ADP_ESQ_W = 2 * ERX_E4_W - 2;
  localparam integer ADP_THR_W = 8;
  localparam integer ADP_SNR_W = ERX_SNR_SUM_W;

  input wire clk;
  input wire [LANES*ADP_SIGN_W-1:0] adp_lane_err_sign_s26;
  input wire [LANES*ADP_SIGN_W-1:0] adp_lane_err_m_sign_s26;
  input wire [LANES*ADP_MAG4_W-1:0] adp_lane_err4_mag_s26;
  input wire [LANES*ADP_ESQ_W-1:0] adp_lane_level_sq_s26;
  input wire [LANES*ERX_D_W-1:0] adp_lane_d_s26;
  input wire [LANES-1:0] adp_lane_prev_neg_s26;
  input wire [LANES*ERX_TAPS*ADP_SIGN_W-1:0] adp_lane_x_sign_s26;
  input wire [LANES-1:0] adp_lane_active_s26;
  input wire [ADP_THR_W-1:0] adp_err_threshold_s26;
  output reg [ERX_TAPS-1:0] adp_tap_pos_s27;  // sum sgn(e) sgn(x) > 0
  output reg [ERX_TAPS-1:0] adp_tap_neg_s27;
  output reg [ERX_TAPS*COUNT_W-1:0] adp_tap_mag_s27;
  output reg adp_alpha_pos_s27;  // sum sgn(e) sgn(a(n - 1)) > 0
  output reg adp_alpha_neg_s27;
  output reg [COUNT_W-1:0] adp_alpha_mag_s27;
  output reg [ERX_STATES-1:0] adp_level_pos_s27;  // sum sgn(e4) over d(n) = i > 0
  output reg [ERX_STATES-1:0] adp_level_neg_s27;
  output reg [ERX_STATES*COUNT_W-1:0] adp_level_mag_s27;
  output reg [COUNT_W-1:0] adp_err_count_s27;
  output reg [COUNT_W-1:0] adp_position_count_s27;
  output reg [ADP_SNR_W-1:0] adp_snr_err_s27;
  output reg [ADP_SNR_W-1:0] adp_snr_sig_s27;

  genvar lane;
  genvar tap;
  genvar level;

  // PER-LANE TERMS
  wire [LANES-1:0] adp_err_pos_s26;  // e(n) > 0 at an active position
  wire [LANES-1:0] adp_err_neg_s26;
  wire [LANES-1:0] adp_err_m_pos_s26;
  wire [LANES-1:0] adp_err_m_neg_s26;
  wire [LANES-1:0] adp_err_flag_s26;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [ADP_SIGN_W-1:0] adp_sign_s26;
      wire [ADP_SIGN_W-1:0] adp_sign_m_s26;
      wire [ADP_MAG4_W-1:0] adp_mag4_s26;

      assign adp_sign_s26 = adp_lane_err_sign_s26[lane*ADP_SIGN_W+:ADP_SIGN_W];
      assign adp_sign_m_s26 = adp_lane_err_m_sign_s26[lane*ADP_SIGN_W+:ADP_SIGN_W];
      assign adp_mag4_s26 = adp_lane_err4_mag_s26[lane*ADP_MAG4_W+:ADP_MAG4_W];

      assign adp_err_pos_s26[lane] = adp_lane_active_s26[lane] & adp_sign_s26[0] & ~adp_sign_s26[1];
      assign adp_err_neg_s26[lane] = adp_lane_active_s26[lane] & adp_sign_s26[1];
      assign adp_err_m_pos_s26[lane] = adp_lane_active_s26[lane] & adp_sign_m_s26[0] &
          ~adp_sign_m_s26[1];
      assign adp_err_m_neg_s26[lane] = adp_lane_active_s26[lane] & adp_sign_m_s26[1];
      assign adp_err_flag_s26[lane] = adp_mag4_s26 > {
        {(ADP_MAG4_W - ADP_THR_W - ERX_FINE_W) {1'b0}}, adp_err_threshold_s26, {ERX_FINE_W{1'b0}}
      };
    end
  endgenerate

  // TAP STEPS
  generate
    for (tap = 0; tap < ERX_TAPS; tap = tap + 1) begin : g_tap
      wire [LANES-1:0] adp_prod_pos_s26;
      wire [LANES-1:0] adp_prod_neg_s26;
      wire adp_step_pos_s26;
      wire adp_step_neg_s26;
      wire [COUNT_W-1:0] adp_step_mag_s26;

      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        wire [ADP_SIGN_W-1:0] adp_x_s26;

        assign adp_x_s26 = adp_lane_x_sign_s26[(lane*ERX_TAPS+tap)*ADP_SIGN_W+:ADP_SIGN_W];
        assign adp_prod_pos_s26[lane] = adp_x_s26[0] &
            ((adp_err_pos_s26[lane] & ~adp_x_s26[1]) | (adp_err_neg_s26[lane] & adp_x_s26[1]));
        assign adp_prod_neg_s26[lane] = adp_x_s26[0] &
            ((adp_err_pos_s26[lane] & adp_x_s26[1]) | (adp_err_neg_s26[lane] & ~adp_x_s26[1]));
      end

      erx_adapt_step #(
          .LANES  (LANES),
          .COUNT_W(COUNT_W)
      ) u_step (
          .step_pos_flags(adp_prod_pos_s26),
          .step_neg_flags(adp_prod_neg_s26),
          .step_pos      (adp_step_pos_s26),
          .step_neg      (adp_step_neg_s26),
          .step_mag      (adp_step_mag_s26)
      );

      always @(posedge clk) begin
        adp_tap_pos_s27[tap] <= adp_step_pos_s26;
        adp_tap_neg_s27[tap] <= adp_step_neg_s26;
        adp_tap_mag_s27[tap*COUNT_W+:COUNT_W] <= adp_step_mag_s26;
      end
    end
  endgenerate

  // ALPHA STEP
  wire [LANES-1:0] adp_alpha_pos_flags_s26;
  wire [LANES-1:0] adp_alpha_neg_flags_s26;
  wire adp_alpha_pos_s26;
  wire adp_alpha_neg_s26;
  wire [COUNT_W-1:0] adp_alpha_mag_s26;

  assign adp_alpha_pos_flags_s26 = (adp_err_pos_s26 & ~adp_lane_prev_neg_s26) |
      (adp_err_neg_s26 & adp_lane_prev_neg_s26);
  assign adp_alpha_neg_flags_s26 = (adp_err_pos_s26 & adp_lane_prev_neg_s26) |
      (adp_err_neg_s26 & ~adp_lane_prev_neg_s26);

  erx_adapt_step #(
      .LANES  (LANES),
      .COUNT_W(COUNT_W)
  ) u_alpha_step (
      .step_pos_flags(adp_alpha_pos_flags_s26),
      .step_neg_flags(adp_alpha_neg_flags_s26),
      .step_pos      (adp_alpha_pos_s26),
      .step_neg      (adp_alpha_neg_s26),
      .step_mag      (adp_alpha_mag_s26)
  );

  always @(posedge clk) begin
    adp_alpha_pos_s27 <= adp_alpha_pos_s26;
    adp_alpha_neg_s27 <= adp_alpha_neg_s26;
    adp_alpha_mag_s27 <= adp_alpha_mag_s26;
  end

  // LEVEL STEPS
  generate
    for (level = 0; level < ERX_STATES; level = level + 1) begin : g_level
      wire [LANES-1:0] adp_decided_s26;
      wire adp_step_pos_s26;
      wire adp_step_neg_s26;
      wire [COUNT_W-1:0] adp_step_mag_s26;

      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        assign adp_decided_s26[lane] = adp_lane_d_s26[lane*ERX_D_W+:ERX_D_W] == level;
      end

      erx_adapt_step #(
          .LANES  (LANES),
          .COUNT_W(COUNT_W)
      ) u_step (
          .step_pos_flags(adp_err_m_pos_s26 & adp_decided_s26),
          .step_neg_flags(adp_err_m_neg_s26 & adp_decided_s26),
          .step_pos      (adp_step_pos_s26),
          .step_neg      (adp_step_neg_s26),
          .step_mag      (adp_step_mag_s26)
      );

      always @(posedge clk) begin
        adp_level_pos_s27[level] <= adp_step_pos_s26;
        adp_level_neg_s27[level] <= adp_step_neg_s26;
        adp_level_mag_s27[level*COUNT_W+:COUNT_W] <= adp_step_mag_s26;
      end
    end
  endgenerate

  // ERROR COUNT AND POSITIONS
  wire [COUNT_W-1:0] adp_err_count_s26;
  wire [COUNT_W-1:0] adp_position_count_s26;

  erx_popcount #(
      .N      (LANES),
      .COUNT_W(COUNT_W)
  ) u_err_count (
      .flags(adp_err_flag_s26),
      .count(adp_err_count_s26)
  );

  erx_popcount #(
      .N      (LANES),
      .COUNT_W(COUNT_W)
  ) u_position_count (
      .flags(adp_lane_active_s26),
      .count(adp_position_count_s26)
  );

  // SNR SUMS
  // The lanes zero the terms of inactive positions, and each sum is one
  // expression, so synthesis builds a single carry-save tree with the squares
  // inside it.
  reg [ADP_SNR_W-1:0] adp_snr_err_s26;
  reg [ADP_SNR_W-1:0] adp_snr_sig_s26;
  integer index;

  always @(*) begin
    adp_snr_err_s26 = {ADP_SNR_W{1'b0}};
    adp_snr_sig_s26 = {ADP_SNR_W{1'b0}};
    for (index = 0; index < LANES; index = index + 1) begin
      adp_snr_err_s26 = adp_snr_err_s26 +
          adp_lane_err4_mag_s26[index*ADP_MAG4_W+:ADP_MAG4_W] *
          adp_lane_err4_mag_s26[index*ADP_MAG4_W+:ADP_MAG4_W];
      adp_snr_sig_s26 = adp_snr_sig_s26 +
          {{(ADP_SNR_W - ADP_ESQ_W) {1'b0}}, adp_lane_level_sq_s26[index*ADP_ESQ_W+:ADP_ESQ_W]};
    end
  end

  always @(posedge clk) begin
    adp_err_count_s27 <= adp_err_count_s26;
    adp_position_count_s27 <= adp_position_count_s26;
    adp_snr_err_s27 <= adp_snr_err_s26;
    adp_snr_sig_s27 <= adp_snr_sig_s26;
  end

endmodule

`default_nettype wire
