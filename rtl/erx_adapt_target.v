// Per-block error targets and expected levels from the bank of the block.
`default_nettype none

module erx_adapt_target (
    clk,
    adp_bank,
    seq_target_u,
    adp_target_s25,
    adp_level4_s25,
    adp_level_sq_s25
);
  /* verilator lint_off UNUSEDPARAM */
  // Shared header, most of its names belong to other units.
  `include "erx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ADP_LEVELS_W = ERX_STATES * ERX_LVL4_W;
  localparam integer ADP_COPY_W = ERX_ALPHA_W + ADP_LEVELS_W;
  localparam integer ADP_BANK_DELAY = ERX_LAT_BITS - 2;
  localparam integer ADP_PAIRS = ERX_STATES * ERX_STATES;
  localparam integer ADP_ESQ_W = 2 * ERX_E4_W - 2;  // |E4| <= 2032
  localparam integer ADP_ALPHA3_W = ERX_ALPHA_W + 2;
  localparam integer ADP_PROD_W = ERX_ALPHA_W + ERX_LVL4_W + 1;
  localparam integer ADP_TU_PROD_W = ADP_ALPHA3_W + ERX_TU_W + 1;
  localparam integer ADP_TU_W = ADP_TU_PROD_W - ERX_ALPHA_SH;
  localparam integer ADP_UA_W = ERX_TU_W + 3;
  localparam signed [ADP_PROD_W-1:0] ADP_AL4_HALF = 1 << (ERX_ALPHA_SH - 1);
  localparam signed [ADP_TU_PROD_W-1:0] ADP_TU_HALF = 1 << (ERX_ALPHA_SH - 1);

  input wire clk;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only alpha and the levels are read here.
  input wire [ERX_BANK_W-1:0] adp_bank;  // A[c]
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [ERX_TU_W-1:0] seq_target_u;  // U of block b, cycle b + 25
  output wire [ADP_PAIRS*ERX_E_W-1:0] adp_target_s25;  // t(p, c) at index 4p + c
  output reg [ADP_PAIRS*ERX_E4_W-1:0] adp_level4_s25;  // E4(p, c)
  output reg [ADP_PAIRS*ADP_ESQ_W-1:0] adp_level_sq_s25;  // E4(p, c)^2

  genvar prev;
  genvar cur;

  // ALPHA AND LEVELS OF THE BLOCK
  wire [ADP_COPY_W-1:0] adp_bank_s0;
  wire [ADP_COPY_W-1:0] adp_bank_s23;  // alpha and levels of A[b]

  assign adp_bank_s0[ERX_ALPHA_W-1:0] =
      adp_bank[ERX_K_ALPHA*ERX_COEF_ACC_W+ERX_ALPHA_FRAC+:ERX_ALPHA_W];

  generate
    for (cur = 0; cur < ERX_STATES; cur = cur + 1) begin : g_copy
      assign adp_bank_s0[ERX_ALPHA_W+cur*ERX_LVL4_W+:ERX_LVL4_W] =
          adp_bank[(ERX_K_LVL0+cur)*ERX_COEF_ACC_W+ERX_LVL4_DROP+:ERX_LVL4_W];
    end
  endgenerate

  erx_adapt_delay #(
      .WIDTH(ADP_COPY_W),
      .DEPTH(ADP_BANK_DELAY)
  ) u_bank_delay (
      .clk      (clk),
      .delay_in (adp_bank_s0),
      .delay_out(adp_bank_s23)
  );

  wire [ERX_ALPHA_W-1:0] adp_alpha_s23;

  assign adp_alpha_s23 = adp_bank_s23[ERX_ALPHA_W-1:0];

  // EXPECTED LEVELS E4(p, c) = L4_c + AL4_p, AL4_p = (alpha L4_p + 32) >>> 6
  reg [ADP_PAIRS*ERX_E4_W-1:0] adp_level4_s24;
  reg [ERX_ALPHA_W-1:0] adp_alpha_s24;

  generate
    for (prev = 0; prev < ERX_STATES; prev = prev + 1) begin : g_prev
      wire signed [ERX_LVL4_W-1:0] adp_level_prev_s23;
      wire signed [ADP_PROD_W-1:0] adp_alpha_prod_s23;
      /* verilator lint_off UNUSEDSIGNAL */
      // The fraction is dropped and the rounded value fits ERX_AL4_W bits.
      wire signed [ADP_PROD_W-1:0] adp_alpha_round4_s23;
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [ ERX_AL4_W-1:0] adp_alpha_level4_s23;

      assign adp_level_prev_s23   = adp_bank_s23[ERX_ALPHA_W+prev*ERX_LVL4_W+:ERX_LVL4_W];
      assign adp_alpha_prod_s23   = $signed({1'b0, adp_alpha_s23}) * adp_level_prev_s23;
      assign adp_alpha_round4_s23 = adp_alpha_prod_s23 + ADP_AL4_HALF;
      assign adp_alpha_level4_s23 = adp_alpha_round4_s23[ERX_ALPHA_SH+:ERX_AL4_W];

      for (cur = 0; cur < ERX_STATES; cur = cur + 1) begin : g_cur
        wire signed [ERX_LVL4_W-1:0] adp_level_cur4_s23;
        wire signed [  ERX_E4_W-1:0] adp_expected4_s23;

        assign adp_level_cur4_s23 = adp_bank_s23[ERX_ALPHA_W+cur*ERX_LVL4_W+:ERX_LVL4_W];
        assign adp_expected4_s23  = adp_level_cur4_s23 + adp_alpha_level4_s23;

        always @(posedge clk) begin
          adp_level4_s24[(ERX_STATES*prev+cur)*ERX_E4_W+:ERX_E4_W] <= adp_expected4_s23;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    adp_alpha_s24 <= adp_alpha_s23;
  end

  // SQUARED LEVELS
  reg [ ERX_ALPHA_W-1:0] adp_alpha_s25;
  reg [ADP_ALPHA3_W-1:0] adp_alpha3_s25;

  generate
    for (prev = 0; prev < ADP_PAIRS; prev = prev + 1) begin : g_square
      wire signed [  ERX_E4_W-1:0] adp_expected_s24;
      /* verilator lint_off UNUSEDSIGNAL */
      // The square of |E4| <= 2032 fits ADP_ESQ_W bits.
      wire signed [2*ERX_E4_W-1:0] adp_square_s24;
      /* verilator lint_on UNUSEDSIGNAL */

      assign adp_expected_s24 = adp_level4_s24[prev*ERX_E4_W+:ERX_E4_W];
      assign adp_square_s24   = adp_expected_s24 * adp_expected_s24;

      always @(posedge clk) begin
        adp_level_sq_s25[prev*ADP_ESQ_W+:ADP_ESQ_W] <= adp_square_s24[ADP_ESQ_W-1:0];
      end
    end
  endgenerate

  always @(posedge clk) begin
    adp_level4_s25 <= adp_level4_s24;
    adp_alpha_s25  <= adp_alpha_s24;
    adp_alpha3_s25 <= {1'b0, adp_alpha_s24, 1'b0} + {2'b00, adp_alpha_s24};
  end

  // FFE TARGETS t(p, c) = U a_c + round(alpha U a_p / 64)
  // U is taken in cycle b + 25 with the decisions, so the alpha U products
  // are formed here and not earlier.
  wire [ADP_TU_PROD_W-2:0] adp_alpha_u1_mag_s25;
  wire [ADP_TU_PROD_W-2:0] adp_alpha_u3_mag_s25;
  wire signed [ADP_TU_PROD_W-1:0] adp_alpha_u1_s25;
  wire signed [ADP_TU_PROD_W-1:0] adp_alpha_u3_s25;
  wire signed [ADP_UA_W-1:0] adp_u1_s25;
  wire signed [ADP_UA_W-1:0] adp_u3_s25;

  assign adp_alpha_u1_mag_s25 = adp_alpha_s25 * seq_target_u;
  assign adp_alpha_u3_mag_s25 = adp_alpha3_s25 * seq_target_u;
  assign adp_alpha_u1_s25 = $signed({1'b0, adp_alpha_u1_mag_s25});
  assign adp_alpha_u3_s25 = $signed({1'b0, adp_alpha_u3_mag_s25});
  assign adp_u1_s25 = $signed({3'b000, seq_target_u});
  assign adp_u3_s25 = $signed({2'b00, seq_target_u, 1'b0}) + adp_u1_s25;

  generate
    for (prev = 0; prev < ERX_STATES; prev = prev + 1) begin : g_target_prev
      wire signed [ADP_TU_PROD_W-1:0] adp_tu_prod_s25;
      /* verilator lint_off UNUSEDSIGNAL */
      // The fraction is dropped and the rounded value fits ADP_TU_W bits.
      wire signed [ADP_TU_PROD_W-1:0] adp_tu_round_s25;
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [ADP_TU_W-1:0] adp_tu_s25;

      // a_p = 2p - 3
      if (prev == 0) begin : g_minus3
        assign adp_tu_prod_s25 = -adp_alpha_u3_s25;
      end else if (prev == 1) begin : g_minus1
        assign adp_tu_prod_s25 = -adp_alpha_u1_s25;
      end else if (prev == 2) begin : g_plus1
        assign adp_tu_prod_s25 = adp_alpha_u1_s25;
      end else begin : g_plus3
        assign adp_tu_prod_s25 = adp_alpha_u3_s25;
      end

      assign adp_tu_round_s25 = adp_tu_prod_s25 + ADP_TU_HALF;
      assign adp_tu_s25 = adp_tu_round_s25[ERX_ALPHA_SH+:ADP_TU_W];

      for (cur = 0; cur < ERX_STATES; cur = cur + 1) begin : g_target_cur
        wire signed [ADP_UA_W-1:0] adp_ua_s25;

        if (cur == 0) begin : g_minus3
          assign adp_ua_s25 = -adp_u3_s25;
        end else if (cur == 1) begin : g_minus1
          assign adp_ua_s25 = -adp_u1_s25;
        end else if (cur == 2) begin : g_plus1
          assign adp_ua_s25 = adp_u1_s25;
        end else begin : g_plus3
          assign adp_ua_s25 = adp_u3_s25;
        end

        assign adp_target_s25[(ERX_STATES*prev+cur)*ERX_E_W+:ERX_E_W] = adp_ua_s25 + adp_tu_s25;
      end
    end
  endgenerate

endmodule

`default_nettype wire
