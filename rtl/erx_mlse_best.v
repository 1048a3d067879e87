// Best-state selection at the end of a window.
`default_nettype none

module erx_mlse_best #(
    parameter integer SEG = 8
) (
    clk,
    mlse_pm,
    mlse_sr,
    mlse_seg_q
);
  /* verilator lint_off UNUSEDPARAM */
  // The shared include declares more than one module uses.
  `include "erx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PMV_W = ERX_STATES * ERX_PM_W;
  localparam integer SR_STATE_W = ERX_D_W * SEG;
  localparam integer SRV_W = ERX_STATES * SR_STATE_W;

  input wire clk;
  input wire [PMV_W-1:0] mlse_pm;
  input wire [SRV_W-1:0] mlse_sr;
  output reg [SR_STATE_W-1:0] mlse_seg_q;  // decisions of the segment, slot t in field t

  wire [ERX_STATES-1:0] mlse_best_sel;
  reg  [SR_STATE_W-1:0] mlse_seg;

  erx_mlse_argmin u_argmin (
      .mlse_metric (mlse_pm),
      .mlse_min_sel(mlse_best_sel)
  );

  integer c;
  always @* begin
    mlse_seg = {SR_STATE_W{1'b0}};
    for (c = 0; c < ERX_STATES; c = c + 1) begin
      mlse_seg = mlse_seg | ({SR_STATE_W{mlse_best_sel[c]}} & mlse_sr[c*SR_STATE_W+:SR_STATE_W]);
    end
  end

  always @(posedge clk) begin
    mlse_seg_q <= mlse_seg;
  end

endmodule

`default_nettype wire
