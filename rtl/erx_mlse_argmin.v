// Modulo-256 minimum of four path metrics, lowest index on a tie.
`default_nettype none

module erx_mlse_argmin (
    mlse_metric,
    mlse_min_sel
);
  /* verilator lint_off UNUSEDPARAM */
  // The shared include declares more than one module uses.
  `include "erx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [ERX_STATES*ERX_PM_W-1:0] mlse_metric;  // metric p in field p
  output wire [ERX_STATES-1:0] mlse_min_sel;  // one-hot

  wire [ERX_PM_W-1:0] mlse_metric_0 = mlse_metric[0*ERX_PM_W+:ERX_PM_W];
  wire [ERX_PM_W-1:0] mlse_metric_1 = mlse_metric[1*ERX_PM_W+:ERX_PM_W];
  wire [ERX_PM_W-1:0] mlse_metric_2 = mlse_metric[2*ERX_PM_W+:ERX_PM_W];
  wire [ERX_PM_W-1:0] mlse_metric_3 = mlse_metric[3*ERX_PM_W+:ERX_PM_W];

  // PAIRWISE ORDER
  // a <= b in the modulo order when (b - a) mod 256 is below 128, so only the
  // sign bit of each difference is needed.
  wire [ERX_PM_W-1:0] mlse_diff_01 = mlse_metric_1 - mlse_metric_0;
  wire [ERX_PM_W-1:0] mlse_diff_02 = mlse_metric_2 - mlse_metric_0;
  wire [ERX_PM_W-1:0] mlse_diff_03 = mlse_metric_3 - mlse_metric_0;
  wire [ERX_PM_W-1:0] mlse_diff_12 = mlse_metric_2 - mlse_metric_1;
  wire [ERX_PM_W-1:0] mlse_diff_13 = mlse_metric_3 - mlse_metric_1;
  wire [ERX_PM_W-1:0] mlse_diff_23 = mlse_metric_3 - mlse_metric_2;

  wire mlse_le_01 = ~mlse_diff_01[ERX_PM_W-1];
  wire mlse_le_02 = ~mlse_diff_02[ERX_PM_W-1];
  wire mlse_le_03 = ~mlse_diff_03[ERX_PM_W-1];
  wire mlse_le_12 = ~mlse_diff_12[ERX_PM_W-1];
  wire mlse_le_13 = ~mlse_diff_13[ERX_PM_W-1];
  wire mlse_le_23 = ~mlse_diff_23[ERX_PM_W-1];

  // SELECT
  assign mlse_min_sel[0] = mlse_le_01 & mlse_le_02 & mlse_le_03;
  assign mlse_min_sel[1] = ~mlse_le_01 & mlse_le_12 & mlse_le_13;
  assign mlse_min_sel[2] = ~mlse_le_02 & ~mlse_le_12 & mlse_le_23;
  assign mlse_min_sel[3] = ~mlse_le_03 & ~mlse_le_13 & ~mlse_le_23;

endmodule

`default_nettype wire
