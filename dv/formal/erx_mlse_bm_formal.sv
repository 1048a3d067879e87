// Branch metrics of one symbol against the metric rule, for every y and E4.
module erx_mlse_bm_formal (
    input logic         clk,
    input logic [  8:0] y,
    input logic [191:0] expected
);

  `include "erx_params.vh"

  localparam int BRANCHES = ERX_STATES * ERX_STATES;

  logic [BRANCHES*ERX_BM_W-1:0] bm_q;
  logic                         bm_sat;

  erx_mlse_bm u_bm (
      .clk          (clk),
      .mlse_y       (y),
      .mlse_expected(expected),
      .mlse_bm_q    (bm_q),
      .mlse_bm_sat  (bm_sat)
  );

  // BM = min(63, (4 y - E4)^2 >>> 10), and the flag when all sixteen clip
  // The square is formed at full width here, 26 bits for any 13-bit e4.
  logic [BRANCHES*ERX_BM_W-1:0] bm_rule;
  logic [BRANCHES-1:0] over_rule;

  always_comb begin
    for (int n = 0; n < BRANCHES; n++) begin
      logic signed [25:0] error4;
      logic [25:0] raw;
      error4 = 26'(4 * $signed(y)) - 26'($signed(expected[n*ERX_E4_W+:ERX_E4_W]));
      raw = 26'(error4 * error4) >> ERX_BM_SHIFT;
      over_rule[n] = raw > 26'(ERX_BM_MAX);
      bm_rule[n*ERX_BM_W+:ERX_BM_W] = over_rule[n] ? ERX_BM_W'(ERX_BM_MAX) : raw[ERX_BM_W-1:0];
    end
  end

  always_comb begin
    metric_rule : assert (u_bm.mlse_bm == bm_rule);
    saturation_rule : assert (bm_sat == &over_rule);
  end

endmodule
