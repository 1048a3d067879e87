// Sixteen branch metrics of one symbol.
`default_nettype none

module erx_mlse_bm (
    clk,
    mlse_y,
    mlse_expected,
    mlse_bm_q,
    mlse_bm_sat
);
  /* verilator lint_off UNUSEDPARAM */
  // The shared include declares more than one module uses.
  `include "erx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BRANCHES = ERX_STATES * ERX_STATES;
  localparam integer DIFF_W = ERX_ERR4_W;  // e4 = 4 y - E4
  localparam integer MAG_W = DIFF_W - 1;
  localparam integer SQUARE_W = 2 * ERX_BM_MAG_W;

  input wire clk;
  input wire [ERX_Y_W-1:0] mlse_y;  // cycle b + 5
  input wire [BRANCHES*ERX_E4_W-1:0] mlse_expected;  // E4(p, c) in field 4c + p, cycle b + 5
  output reg [BRANCHES*ERX_BM_W-1:0] mlse_bm_q;  // cycle b + 6
  output wire mlse_bm_sat;  // every metric over the limit, cycle b + 5

  wire [BRANCHES*ERX_BM_W-1:0] mlse_bm;
  wire [BRANCHES-1:0] mlse_over;

  function [ERX_BM_W-1:0] scaled_square;
    input [ERX_BM_MAG_W-1:0] value;
    /* verilator lint_off UNUSEDSIGNAL */
    // The bits below the metric scale are dropped.
    reg [SQUARE_W-1:0] square;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      square = value * value;
      scaled_square = square[SQUARE_W-1:ERX_BM_SHIFT];
    end
  endfunction

  // SQUARED DISTANCE
  // e4^2 >>> 10 exceeds 63 exactly when |e4| >= 256. The range test reads
  // the signed difference directly, and only the low eight bits of the
  // magnitude are formed, which keeps the negation off the path to the count.
  wire signed [DIFF_W-1:0] mlse_y4 = $signed(
      {{(DIFF_W - ERX_Y_W - ERX_FINE_W) {mlse_y[ERX_Y_W-1]}}, mlse_y, {ERX_FINE_W{1'b0}}}
  );

  genvar n;
  for (n = 0; n < BRANCHES; n = n + 1) begin : gen_branch
    wire signed [DIFF_W-1:0] mlse_diff = mlse_y4 - $signed(
        {mlse_expected[n*ERX_E4_W+ERX_E4_W-1], mlse_expected[n*ERX_E4_W+:ERX_E4_W]}
    );
    wire mlse_negative = mlse_diff[DIFF_W-1];
    wire [MAG_W-ERX_BM_MAG_W-1:0] mlse_high = mlse_diff[MAG_W-1:ERX_BM_MAG_W];
    wire [ERX_BM_MAG_W-1:0] mlse_low = mlse_diff[ERX_BM_MAG_W-1:0];
    wire [ERX_BM_MAG_W-1:0] mlse_low_negated = -mlse_low;
    wire [ERX_BM_MAG_W-1:0] mlse_magnitude = mlse_negative ? mlse_low_negated : mlse_low;
    wire [ERX_BM_W-1:0] mlse_metric = scaled_square(mlse_magnitude);

    assign mlse_over[n] = mlse_negative ? ~(&mlse_high & |mlse_low) : |mlse_high;
    assign mlse_bm[n*ERX_BM_W+:ERX_BM_W] = mlse_over[n] ? ERX_BM_MAX[ERX_BM_W-1:0] : mlse_metric;
  end

  assign mlse_bm_sat = &mlse_over;

  always @(posedge clk) begin
    mlse_bm_q <= mlse_bm;
  end

endmodule

`default_nettype wire
