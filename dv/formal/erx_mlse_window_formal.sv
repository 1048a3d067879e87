module erx_mlse_window_formal (
    input logic          clk,
    input logic [2687:0] mlse_bm  // 28 steps of sixteen 6-bit metrics
);

  import erx_mlse_formal_pkg::*;

  localparam int SEG = 4;
  localparam int NSTG = 14;

  // WINDOW
  // The window runs on any metrics and takes every ACS layer from the lemma
  // of erx_mlse_stage_formal, which leaves the start from zero and the chain
  // of stages to prove.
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
    logic [ PMV_W-1:0] pm_in;
    logic [ PMV_W-1:0] pm_mid;
    logic [ PMV_W-1:0] pm_next;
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
      assign first_ok[c] = candidates_close(
          cand_first
      ) && survivor_least(
          cand_first, pm_mid[c*PM_W+:PM_W]
      );
      assign second_ok[c] = candidates_close(
          cand_second
      ) && survivor_least(
          cand_second, pm_next[c*PM_W+:PM_W]
      );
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
