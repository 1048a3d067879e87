module erx_mlse_stage_formal #(
    parameter int LAYER = 0  // first or second ACS step of the stage
) (
    input logic        clk,
    input logic [31:0] pm_in,
    input logic [95:0] bm_first,
    input logic [95:0] bm_second,
    input logic [31:0] sr_in
);

  import erx_mlse_formal_pkg::*;

  localparam int SEG = 4;  // segment length at NSYM = 4
  localparam int NSTG = 14;

  // ACS LAYER LEMMA
  // One proof of the whole window does not finish, because each ACS layer
  // costs the solver some twenty seconds and the window chains 28 of them. So
  // the lemma is proved here for one layer: metrics within 63 give candidates
  // within 126, a least survivor and new metrics within 63. Each STEP of the
  // window gets a copy on the same inputs. The path-metric logic does not
  // depend on STEP, so the copies merge and cost one stage.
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
