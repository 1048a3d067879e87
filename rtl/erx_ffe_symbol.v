// One symbol of the FFE, from its sample span to the saturated output.
`default_nettype none

module erx_ffe_symbol (
    clk,
    ffe_span_s1,
    ffe_align_s1,
    ffe_taps_s1,
    ffe_y_s5,
    ffe_sat_s4
);
  /* verilator lint_off UNUSEDPARAM */
  // Shared header, most of its names belong to other units.
  `include "erx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer FFE_ALIGNS = ERX_MCUR_MAX - ERX_MCUR_MIN + 1;
  localparam integer FFE_ALIGN_W = $clog2(FFE_ALIGNS);
  localparam integer FFE_SPAN = ERX_TAPS + FFE_ALIGNS - 1;
  localparam integer FFE_PART = 4;  // products per first-stage sum
  localparam integer FFE_PARTS = ERX_TAPS / FFE_PART;
  localparam integer FFE_PART_W = ERX_PROD_W + 2;
  localparam integer FFE_TOP_LSB = ERX_FFE_SHIFT + ERX_Y_W - 1;
  localparam signed [ERX_ACC_W-1:0] FFE_ROUND = 1 << (ERX_FFE_SHIFT - 1);

  input wire clk;
  input wire [FFE_SPAN*ERX_X_W-1:0] ffe_span_s1;  // samples k - 13 .. k + 5
  input wire [FFE_ALIGN_W-1:0] ffe_align_s1;  // m - 2
  input wire [ERX_TAPS*ERX_TAP_W-1:0] ffe_taps_s1;
  output reg [ERX_Y_W-1:0] ffe_y_s5;
  output wire ffe_sat_s4;

  function signed [FFE_PART_W-1:0] extend_prod;
    input [ERX_PROD_W-1:0] value;
    begin
      extend_prod = {{(FFE_PART_W - ERX_PROD_W) {value[ERX_PROD_W-1]}}, value};
    end
  endfunction

  function signed [ERX_ACC_W-1:0] extend_part;
    input [FFE_PART_W-1:0] value;
    begin
      extend_part = {{(ERX_ACC_W - FFE_PART_W) {value[FFE_PART_W-1]}}, value};
    end
  endfunction

  genvar tap;
  genvar part;

  // WINDOW AND PRODUCTS
  reg signed [ERX_PROD_W-1:0] ffe_prod_s2[0:ERX_TAPS-1];

  generate
    for (tap = 0; tap < ERX_TAPS; tap = tap + 1) begin : g_tap
      wire [FFE_ALIGNS*ERX_X_W-1:0] ffe_choice_s1;
      wire signed [ERX_X_W-1:0] ffe_sample_s1;
      wire signed [ERX_TAP_W-1:0] ffe_coef_s1;
      wire signed [ERX_PROD_W-1:0] ffe_prod_s1;

      // Tap j weighs window sample 15 - j, the sample of symbol k + m - j.
      assign ffe_choice_s1 = ffe_span_s1[(ERX_TAPS-1-tap)*ERX_X_W+:FFE_ALIGNS*ERX_X_W];
      assign ffe_sample_s1 = ffe_choice_s1[ffe_align_s1*ERX_X_W+:ERX_X_W];
      assign ffe_coef_s1   = ffe_taps_s1[tap*ERX_TAP_W+:ERX_TAP_W];
      assign ffe_prod_s1   = ffe_sample_s1 * ffe_coef_s1;

      always @(posedge clk) begin
        ffe_prod_s2[tap] <= ffe_prod_s1;
      end
    end
  endgenerate

  // FIRST ADDER STAGE
  reg signed [FFE_PART_W-1:0] ffe_part_s3[0:FFE_PARTS-1];

  generate
    for (part = 0; part < FFE_PARTS; part = part + 1) begin : g_part
      localparam integer FIRST = FFE_PART * part;

      wire signed [FFE_PART_W-1:0] ffe_low_s2;
      wire signed [FFE_PART_W-1:0] ffe_high_s2;

      assign ffe_low_s2  = extend_prod(ffe_prod_s2[FIRST]) + extend_prod(ffe_prod_s2[FIRST+1]);
      assign ffe_high_s2 = extend_prod(ffe_prod_s2[FIRST+2]) + extend_prod(ffe_prod_s2[FIRST+3]);

      always @(posedge clk) begin
        ffe_part_s3[part] <= ffe_low_s2 + ffe_high_s2;
      end
    end
  endgenerate

  // SECOND ADDER STAGE
  // The rounding half is added here, so the last stage only shifts and clamps.
  wire signed [ERX_ACC_W-1:0] ffe_low_s3;
  wire signed [ERX_ACC_W-1:0] ffe_high_s3;
  reg signed  [ERX_ACC_W-1:0] ffe_acc_s4;

  assign ffe_low_s3  = extend_part(ffe_part_s3[0]) + extend_part(ffe_part_s3[1]);
  assign ffe_high_s3 = extend_part(ffe_part_s3[2]) + extend_part(ffe_part_s3[3]);

  always @(posedge clk) begin
    ffe_acc_s4 <= ffe_low_s3 + ffe_high_s3 + FFE_ROUND;
  end

  // ROUND AND SATURATE
  wire [ERX_ACC_W-FFE_TOP_LSB-1:0] ffe_top_s4;
  wire ffe_sign_s4;

  assign ffe_top_s4  = ffe_acc_s4[ERX_ACC_W-1:FFE_TOP_LSB];
  assign ffe_sign_s4 = ffe_acc_s4[ERX_ACC_W-1];
  assign ffe_sat_s4  = (|ffe_top_s4) & ~(&ffe_top_s4);

  always @(posedge clk) begin
    if (ffe_sat_s4) begin
      ffe_y_s5 <= {ffe_sign_s4, {(ERX_Y_W - 1) {~ffe_sign_s4}}};
    end else begin
      ffe_y_s5 <= ffe_acc_s4[FFE_TOP_LSB:ERX_FFE_SHIFT];
    end
  end

endmodule

`default_nettype wire
