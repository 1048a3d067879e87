// PATH-METRIC SPREAD
// The window proof assumes one ACS layer lemma per layer, and the lemma is
// proved on erx_mlse_stage for every STEP the window uses. A single proof of
// the whole window does not finish, because each layer costs the solver about
// twenty seconds and the window chains 28 of them.

package erx_mlse_formal_pkg;

  localparam int STATES = 4;
  localparam int PM_W = 8;
  localparam int PMV_W = STATES * PM_W;
  localparam logic [PM_W-1:0] PM_SPREAD = 8'd63;
  localparam logic [PM_W-1:0] CAND_SPREAD = 8'd126;
  localparam logic [PM_W-1:0] HALF = 8'd128;

  // Every two metrics lie within 63 of each other, modulo 256. Below a third
  // of the circle this is the same as all four lying in one arc of 63.
  function automatic logic metrics_close(input logic [PMV_W-1:0] v);
    metrics_close = 1'b1;
    for (int p = 0; p < STATES; p++) begin
      for (int q = 0; q < STATES; q++) begin
        if (v[q*PM_W+:PM_W] - v[p*PM_W+:PM_W] > PM_SPREAD &&
            v[p*PM_W+:PM_W] - v[q*PM_W+:PM_W] > PM_SPREAD) begin
          metrics_close = 1'b0;
        end
      end
    end
  endfunction

  // All four candidates lie in [cand_p, cand_p + 126] for some p, modulo 256.
  function automatic logic candidates_close(input logic [PMV_W-1:0] cand);
    logic [STATES-1:0] base_ok;
    for (int p = 0; p < STATES; p++) begin
      base_ok[p] = 1'b1;
      for (int q = 0; q < STATES; q++) begin
        if (cand[q*PM_W+:PM_W] - cand[p*PM_W+:PM_W] > CAND_SPREAD) base_ok[p] = 1'b0;
      end
    end
    return |base_ok;
  endfunction

  // The survivor metric is one of the candidates and none precedes it.
  function automatic logic survivor_least(input logic [PMV_W-1:0] cand, input logic [PM_W-1:0] metric);
    logic found;
    logic below;
    found = 1'b0;
    below = 1'b0;
    for (int p = 0; p < STATES; p++) begin
      if (cand[p*PM_W+:PM_W] == metric) found = 1'b1;
      if (cand[p*PM_W+:PM_W] - metric >= HALF) below = 1'b1;
    end
    return found && !below;
  endfunction

endpackage

// One ACS layer of erx_mlse_stage: metrics within 63 give candidates within
// 126, a least survivor and new metrics within 63. LAYER selects the first or
// the second step of the stage.
module erx_mlse_stage_formal #(
    parameter int LAYER = 0
) (
    input logic         clk,
    input logic [ 31:0] pm_in,
    input logic [ 95:0] bm_first,
    input logic [ 95:0] bm_second,
    input logic [ 31:0] sr_in
);

  import erx_mlse_formal_pkg::*;

  localparam int SEG = 4;  // segment length at NSYM = 4
  localparam int NSTG = 14;

  // Every STEP of the window shares these inputs. The path-metric logic does
  // not depend on STEP, so the copies merge and cost one stage.
  for (genvar j = 0; j < NSTG; j++) begin : g_stage
    logic [PMV_W-1:0] pm_q;
    logic [2*SEG*STATES-1:0] sr_q;
    logic [PMV_W-1:0] layer_in;
    logic [PMV_W-1:0] layer_out;

    erx_mlse_stage #(
        .SEG (SEG),
        .STEP(2 * j)
    ) u_stage (
        .clk           (clk),
        .mlse_pm_in    (pm_in),
        .mlse_bm_first (bm_first),
        .mlse_bm_second(bm_second),
        .mlse_sr_in    (sr_in),
        .mlse_pm_q     (pm_q),
        .mlse_sr_q     (sr_q)
    );

    if (LAYER == 0) begin : g_first
      assign layer_in  = pm_in;
      assign layer_out = u_stage.mlse_pm_mid;
    end else begin : g_second
      assign layer_in  = u_stage.mlse_pm_mid;
      assign layer_out = u_stage.mlse_pm_next;
    end

    always_comb begin
      assume (metrics_close(layer_in));
      metrics_after_step : assert (metrics_close(layer_out));
    end

    for (genvar c = 0; c < STATES; c++) begin : g_state
      logic [PMV_W-1:0] cand;

      if (LAYER == 0) begin : g_first
        assign cand = u_stage.gen_state[c].u_acs_first.mlse_cand;
      end else begin : g_second
        assign cand = u_stage.gen_state[c].u_acs_second.mlse_cand;
      end

      always_comb begin
        candidates_in_range : assert (candidates_close(cand));
        survivor_is_least : assert (survivor_least(cand, layer_out[c*PM_W+:PM_W]));
      end
    end
  end

endmodule

// Whole window with any metrics, every layer taken from the lemma above.
module erx_mlse_window_formal (
    input logic          clk,
    input logic [2687:0] mlse_bm  // 28 steps of sixteen 6-bit metrics
);

  import erx_mlse_formal_pkg::*;

  localparam int SEG = 4;
  localparam int NSTG = 14;

  logic [2*SEG-1:0] mlse_seg_q;

  erx_mlse_window #(
      .SEG(SEG)
  ) u_window (
      .clk       (clk),
      .mlse_bm   (mlse_bm),
      .mlse_seg_q(mlse_seg_q)
  );

  // FILL COUNT
  // Path-metric registers have no reset. The register behind stage j holds a
  // metric of a real window from edge j + 1 on, so boundary j is checked from
  // edge j.
  logic [4:0] filled = '0;

  always_ff @(posedge clk) if (filled <= 5'(NSTG)) filled <= filled + 5'd1;

  for (genvar j = 0; j < NSTG; j++) begin : g_stage
    logic [PMV_W-1:0] pm_in;
    logic [PMV_W-1:0] pm_mid;
    logic [PMV_W-1:0] pm_next;
    logic [STATES-1:0] first_ok;
    logic [STATES-1:0] second_ok;

    assign pm_in   = u_window.gen_stage[j].u_stage.mlse_pm_in;
    assign pm_mid  = u_window.gen_stage[j].u_stage.mlse_pm_mid;
    assign pm_next = u_window.gen_stage[j].u_stage.mlse_pm_next;

    for (genvar c = 0; c < STATES; c++) begin : g_state
      logic [PMV_W-1:0] cand_first;
      logic [PMV_W-1:0] cand_second;

      assign cand_first = u_window.gen_stage[j].u_stage.gen_state[c].u_acs_first.mlse_cand;
      assign cand_second = u_window.gen_stage[j].u_stage.gen_state[c].u_acs_second.mlse_cand;
      assign first_ok[c] = candidates_close(cand_first) &&
          survivor_least(cand_first, pm_mid[c*PM_W+:PM_W]);
      assign second_ok[c] = candidates_close(cand_second) &&
          survivor_least(cand_second, pm_next[c*PM_W+:PM_W]);
    end

    // layer lemmas, proved by erx_mlse_stage_formal
    always_comb begin
      assume (!metrics_close(pm_in) || (metrics_close(pm_mid) && (&first_ok)));
      assume (!metrics_close(pm_mid) || (metrics_close(pm_next) && (&second_ok)));
    end

    always_comb begin
      if (filled >= 5'(j)) begin
        metrics_into_stage : assert (metrics_close(pm_in));
        first_step_ordered : assert (&first_ok);
        metrics_mid_stage : assert (metrics_close(pm_mid));
        second_step_ordered : assert (&second_ok);
        metrics_out_of_stage : assert (metrics_close(pm_next));
      end
    end
  end

  always_comb begin
    if (filled >= 5'(NSTG)) begin
      metrics_into_best : assert (metrics_close(u_window.u_best.mlse_pm));
    end
  end

endmodule
