// One add-compare-select step for one trellis state.
`default_nettype none

module erx_mlse_acs (
    mlse_pm,
    mlse_bm,
    mlse_pm_next,
    mlse_survivor
);
  /* verilator lint_off UNUSEDPARAM */
  // The shared include declares more than one module uses.
  `include "erx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [ERX_STATES*ERX_PM_W-1:0] mlse_pm;  // predecessor p in field p
  input wire [ERX_STATES*ERX_BM_W-1:0] mlse_bm;  // branch from predecessor p
  output reg [ERX_PM_W-1:0] mlse_pm_next;
  output wire [ERX_D_W-1:0] mlse_survivor;  // surviving predecessor

  wire [ERX_STATES*ERX_PM_W-1:0] mlse_cand;
  wire [ERX_STATES-1:0] mlse_sel;

  // ADD
  genvar p;
  for (p = 0; p < ERX_STATES; p = p + 1) begin : gen_cand
    assign mlse_cand[p*ERX_PM_W+:ERX_PM_W] = mlse_pm[p*ERX_PM_W+:ERX_PM_W] +
        {{(ERX_PM_W - ERX_BM_W) {1'b0}}, mlse_bm[p*ERX_BM_W+:ERX_BM_W]};
  end

  // COMPARE
  erx_mlse_argmin u_argmin (
      .mlse_metric (mlse_cand),
      .mlse_min_sel(mlse_sel)
  );

  // SELECT
  integer q;
  always @* begin
    mlse_pm_next = {ERX_PM_W{1'b0}};
    for (q = 0; q < ERX_STATES; q = q + 1) begin
      mlse_pm_next = mlse_pm_next | ({ERX_PM_W{mlse_sel[q]}} & mlse_cand[q*ERX_PM_W+:ERX_PM_W]);
    end
  end

  assign mlse_survivor = {mlse_sel[3] | mlse_sel[2], mlse_sel[3] | mlse_sel[1]};

endmodule

`default_nettype wire
