// One detection window: NSTG stages of two steps and the best-state select.
`default_nettype none

module erx_mlse_window #(
    parameter integer SEG = 8
) (
    clk,
    mlse_bm,
    mlse_seg_q
);
  /* verilator lint_off UNUSEDPARAM */
  // The shared include declares more than one module uses.
  `include "erx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer STEPS = 2 * ERX_LEAD + SEG;
  localparam integer NSTG = STEPS / 2;
  localparam integer BMV_W = ERX_STATES * ERX_STATES * ERX_BM_W;
  localparam integer PMV_W = ERX_STATES * ERX_PM_W;
  localparam integer SR_STATE_W = ERX_D_W * SEG;
  localparam integer SRV_W = ERX_STATES * SR_STATE_W;

  input wire clk;
  input wire [STEPS*BMV_W-1:0] mlse_bm;  // metrics of step s in field s, each at its own delay
  output wire [SR_STATE_W-1:0] mlse_seg_q;

  // path metrics and survivors between stages, boundary j before stage j
  wire [(NSTG+1)*PMV_W-1:0] mlse_pm_chain;
  wire [(NSTG+1)*SRV_W-1:0] mlse_sr_chain;

  // every path metric starts at 0 and every survivor is empty
  assign mlse_pm_chain[PMV_W-1:0] = {PMV_W{1'b0}};
  assign mlse_sr_chain[SRV_W-1:0] = {SRV_W{1'b0}};

  // STAGES
  genvar j;
  for (j = 0; j < NSTG; j = j + 1) begin : gen_stage
    erx_mlse_stage #(
        .SEG (SEG),
        .STEP(2 * j)
    ) u_stage (
        .clk           (clk),
        .mlse_pm_in    (mlse_pm_chain[j*PMV_W+:PMV_W]),
        .mlse_bm_first (mlse_bm[(2*j)*BMV_W+:BMV_W]),
        .mlse_bm_second(mlse_bm[(2*j+1)*BMV_W+:BMV_W]),
        .mlse_sr_in    (mlse_sr_chain[j*SRV_W+:SRV_W]),
        .mlse_pm_q     (mlse_pm_chain[(j+1)*PMV_W+:PMV_W]),
        .mlse_sr_q     (mlse_sr_chain[(j+1)*SRV_W+:SRV_W])
    );
  end

  // BEST STATE
  erx_mlse_best #(
      .SEG(SEG)
  ) u_best (
      .clk       (clk),
      .mlse_pm   (mlse_pm_chain[NSTG*PMV_W+:PMV_W]),
      .mlse_sr   (mlse_sr_chain[NSTG*SRV_W+:SRV_W]),
      .mlse_seg_q(mlse_seg_q)
  );

endmodule

`default_nettype wire
