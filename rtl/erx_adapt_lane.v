// One decimated symbol position: aligned y, decisions, errors and sample signs.
`default_nettype none

module erx_adapt_lane (
    clk,
    adp_lane_y_group_s5,
    adp_lane_y_pick_s5,
    adp_lane_slc_group_s7,
    adp_lane_slc_pick_s7,
    adp_lane_mlse_group_s25,
    adp_lane_pick_s25,
    adp_lane_use_mlse_s25,
    adp_lane_x_group_s25,
    adp_lane_x_pick_s25,
    adp_lane_active_s25,
    adp_target_s25,
    adp_level4_s25,
    adp_level_sq_s25,
    adp_lane_err_sign_s26,
    adp_lane_err_m_sign_s26,
    adp_lane_err4_mag_s26,
    adp_lane_level_sq_s26,
    adp_lane_d_s26,
    adp_lane_prev_neg_s26,
    adp_lane_x_sign_s26,
    adp_lane_active_s26
);
  /* verilator lint_off UNUSEDPARAM */
  // Shared header, most of its names belong to other units.
  `include "erx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ADP_STRIDE = 8;  // smallest decimation
  localparam integer ADP_PICK_W = 3;
  localparam integer ADP_XPICKS = ADP_STRIDE + ERX_MCUR_MAX - ERX_MCUR_MIN;
  localparam integer ADP_XSPAN = ERX_TAPS + ADP_XPICKS - 1;
  localparam integer ADP_XPICK_W = 4;
  localparam integer ADP_SIGN_W = 2;
  localparam integer ADP_PAIRS = ERX_STATES * ERX_STATES;
  localparam integer ADP_ERR_W = ERX_E_W + 1;
  localparam integer ADP_ERR4_W = ERX_ERR4_W;
  localparam integer ADP_MAG4_W = ERX_ERR4_W - 1;  // |e4| <= 3054
  localparam integer ADP_ESQ_W = 2 * ERX_E4_W - 2;  // |E4| <= 2032
  localparam integer ADP_Y_DELAY = ERX_LAT_BITS - ERX_LAT_Y;
  localparam integer ADP_SLC_DELAY = ERX_LAT_BITS - ERX_LAT_SLICER;

  input wire clk;
  input wire [ADP_STRIDE*ERX_Y_W-1:0] adp_lane_y_group_s5;  // y of positions 8t .. 8t + 7
  input wire [ADP_PICK_W-1:0] adp_lane_y_pick_s5;
  input wire [(ADP_STRIDE+1)*ERX_D_W-1:0] adp_lane_slc_group_s7;  // decisions 8t - 1 .. 8t + 7
  input wire [ADP_PICK_W-1:0] adp_lane_slc_pick_s7;
  input wire [(ADP_STRIDE+1)*ERX_D_W-1:0] adp_lane_mlse_group_s25;
  input wire [ADP_PICK_W-1:0] adp_lane_pick_s25;
  input wire adp_lane_use_mlse_s25;
  input wire [ADP_XSPAN*ADP_SIGN_W-1:0] adp_lane_x_group_s25;  // sgn x of 8t - 13 .. 8t + 12
  input wire [ADP_XPICK_W-1:0] adp_lane_x_pick_s25;  // r + m - 2
  input wire adp_lane_active_s25;
  input wire [ADP_PAIRS*ERX_E_W-1:0] adp_target_s25;  // t(p, c) at index 4p + c
  input wire [ADP_PAIRS*ERX_E4_W-1:0] adp_level4_s25;  // E4(p, c)
  input wire [ADP_PAIRS*ADP_ESQ_W-1:0] adp_level_sq_s25;  // E4(p, c)^2
  output reg [ADP_SIGN_W-1:0] adp_lane_err_sign_s26;  // sgn e(n), 0 on a span of one sign
  output reg [ADP_SIGN_W-1:0] adp_lane_err_m_sign_s26;  // sgn e4(n), 0 on a span of one sign
  output reg [ADP_MAG4_W-1:0] adp_lane_err4_mag_s26;  // |e4(n)|, 0 when inactive
  output reg [ADP_ESQ_W-1:0] adp_lane_level_sq_s26;  // 0 when inactive
  output reg [ERX_D_W-1:0] adp_lane_d_s26;
  output reg adp_lane_prev_neg_s26;  // a(n - 1) < 0
  output reg [ERX_TAPS*ADP_SIGN_W-1:0] adp_lane_x_sign_s26;  // sgn x(n + m - j) in field j
  output reg adp_lane_active_s26;

  // Y OF THE POSITION
  wire [ERX_Y_W-1:0] adp_lane_y_s5;
  wire [ERX_Y_W-1:0] adp_lane_y_s25;

  assign adp_lane_y_s5 = adp_lane_y_group_s5[adp_lane_y_pick_s5*ERX_Y_W+:ERX_Y_W];

  erx_adapt_delay #(
      .WIDTH(ERX_Y_W),
      .DEPTH(ADP_Y_DELAY)
  ) u_y_delay (
      .clk      (clk),
      .delay_in (adp_lane_y_s5),
      .delay_out(adp_lane_y_s25)
  );

  // SLICER DECISIONS, PREVIOUS FIRST
  wire [2*ERX_D_W-1:0] adp_lane_slc_pair_s7;
  wire [2*ERX_D_W-1:0] adp_lane_slc_pair_s25;

  assign adp_lane_slc_pair_s7 = adp_lane_slc_group_s7[adp_lane_slc_pick_s7*ERX_D_W+:2*ERX_D_W];

  erx_adapt_delay #(
      .WIDTH(2 * ERX_D_W),
      .DEPTH(ADP_SLC_DELAY)
  ) u_slc_delay (
      .clk      (clk),
      .delay_in (adp_lane_slc_pair_s7),
      .delay_out(adp_lane_slc_pair_s25)
  );

  // DECISION SOURCE
  wire [2*ERX_D_W-1:0] adp_lane_mlse_pair_s25;
  wire [2*ERX_D_W-1:0] adp_lane_pair_s25;
  wire [  ERX_D_W-1:0] adp_lane_d_s25;
  wire [  ERX_D_W-1:0] adp_lane_prev_s25;
  wire [2*ERX_D_W-1:0] adp_lane_index_s25;  // 4p + c

  assign adp_lane_mlse_pair_s25 = adp_lane_mlse_group_s25[adp_lane_pick_s25*ERX_D_W+:2*ERX_D_W];
  assign adp_lane_pair_s25 = adp_lane_use_mlse_s25 ? adp_lane_mlse_pair_s25 : adp_lane_slc_pair_s25;
  assign adp_lane_prev_s25 = adp_lane_pair_s25[ERX_D_W-1:0];
  assign adp_lane_d_s25 = adp_lane_pair_s25[2*ERX_D_W-1:ERX_D_W];
  assign adp_lane_index_s25 = {adp_lane_prev_s25, adp_lane_d_s25};

  // ERRORS
  wire signed [ADP_ERR_W-1:0] adp_lane_y_wide_s25;
  wire signed [  ERX_E_W-1:0] adp_lane_target_s25;
  wire signed [ADP_ERR_W-1:0] adp_lane_err_s25;

  assign adp_lane_y_wide_s25 = {
    {(ADP_ERR_W - ERX_Y_W) {adp_lane_y_s25[ERX_Y_W-1]}}, adp_lane_y_s25
  };
  assign adp_lane_target_s25 = adp_target_s25[adp_lane_index_s25*ERX_E_W+:ERX_E_W];
  assign adp_lane_err_s25 = adp_lane_y_wide_s25 - adp_lane_target_s25;

  // DETECTION ERROR e4 = 4 y - E4
  wire signed [ADP_ERR4_W-1:0] adp_lane_y4_s25;
  wire signed [  ERX_E4_W-1:0] adp_lane_level4_s25;
  wire signed [ADP_ERR4_W-1:0] adp_lane_err4_s25;
  /* verilator lint_off UNUSEDSIGNAL */
  // The magnitude of e4 fits ADP_MAG4_W bits.
  wire        [ADP_ERR4_W-1:0] adp_lane_err4_abs_s25;
  /* verilator lint_on UNUSEDSIGNAL */

  assign adp_lane_y4_s25 = {
    {(ADP_ERR4_W - ERX_Y_W - ERX_FINE_W) {adp_lane_y_s25[ERX_Y_W-1]}},
    adp_lane_y_s25,
    {ERX_FINE_W{1'b0}}
  };
  assign adp_lane_level4_s25 = adp_level4_s25[adp_lane_index_s25*ERX_E4_W+:ERX_E4_W];
  assign adp_lane_err4_s25 = adp_lane_y4_s25 - adp_lane_level4_s25;
  assign adp_lane_err4_abs_s25 = adp_lane_err4_s25[ADP_ERR4_W-1] ? -adp_lane_err4_s25 :
      adp_lane_err4_s25;

  // SAMPLE SIGNS
  // Tap j reads span entry pick + 15 - j, the sample of symbol n + m - j.
  reg [ERX_TAPS*ADP_SIGN_W-1:0] adp_lane_x_sign_s25;
  integer tap;
  integer pick;

  always @(*) begin
    adp_lane_x_sign_s25 = {ERX_TAPS * ADP_SIGN_W{1'b0}};
    for (tap = 0; tap < ERX_TAPS; tap = tap + 1) begin
      for (pick = 0; pick < ADP_XPICKS; pick = pick + 1) begin
        if (adp_lane_x_pick_s25 == pick[ADP_XPICK_W-1:0]) begin
          adp_lane_x_sign_s25[tap*ADP_SIGN_W+:ADP_SIGN_W] =
              adp_lane_x_group_s25[(pick+ERX_TAPS-1-tap)*ADP_SIGN_W+:ADP_SIGN_W];
        end
      end
    end
  end

  // SPAN WITH BOTH SIGNS
  // A span of one sign is a run of one level, and its error signs are zeroed
  // so that the taps, alpha and the levels do not learn from it.
  reg  adp_lane_span_pos_s25;
  reg  adp_lane_span_neg_s25;
  wire adp_lane_learn_s25;

  always @(*) begin
    adp_lane_span_pos_s25 = 1'b0;
    adp_lane_span_neg_s25 = 1'b0;
    for (tap = 0; tap < ERX_TAPS; tap = tap + 1) begin
      adp_lane_span_pos_s25 = adp_lane_span_pos_s25 |
          (adp_lane_x_sign_s25[tap*ADP_SIGN_W] & ~adp_lane_x_sign_s25[tap*ADP_SIGN_W+1]);
      adp_lane_span_neg_s25 = adp_lane_span_neg_s25 | adp_lane_x_sign_s25[tap*ADP_SIGN_W+1];
    end
  end

  assign adp_lane_learn_s25 = adp_lane_span_pos_s25 & adp_lane_span_neg_s25;

  // ERROR AND SIGN REGISTERS
  // The terms of the SNR sums are zeroed here for an inactive position, so
  // the squares in the next stage start straight from these registers.
  always @(posedge clk) begin
    adp_lane_err_sign_s26 <= {ADP_SIGN_W{adp_lane_learn_s25}} &
        {adp_lane_err_s25[ADP_ERR_W-1], |adp_lane_err_s25};
    adp_lane_err_m_sign_s26 <= {ADP_SIGN_W{adp_lane_learn_s25}} &
        {adp_lane_err4_s25[ADP_ERR4_W-1], |adp_lane_err4_s25};
    adp_lane_err4_mag_s26 <= {ADP_MAG4_W{adp_lane_active_s25}} &
        adp_lane_err4_abs_s25[ADP_MAG4_W-1:0];
    adp_lane_level_sq_s26 <= {ADP_ESQ_W{adp_lane_active_s25}} &
        adp_level_sq_s25[adp_lane_index_s25*ADP_ESQ_W+:ADP_ESQ_W];
    adp_lane_d_s26 <= adp_lane_d_s25;
    adp_lane_prev_neg_s26 <= ~adp_lane_prev_s25[ERX_D_W-1];
    adp_lane_x_sign_s26 <= adp_lane_x_sign_s25;
    adp_lane_active_s26 <= adp_lane_active_s25;
  end

endmodule

`default_nettype wire
