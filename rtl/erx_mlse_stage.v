// Window pipeline stage: two trellis steps with their survivor exchange.
`default_nettype none

module erx_mlse_stage #(
    parameter integer SEG  = 8,
    parameter integer STEP = 0   // index of the first of the two steps
) (
    clk,
    mlse_pm_in,
    mlse_bm_first,
    mlse_bm_second,
    mlse_sr_in,
    mlse_pm_q,
    mlse_sr_q
);
  /* verilator lint_off UNUSEDPARAM */
  // The shared include declares more than one module uses.
  `include "erx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BMV_W = ERX_STATES * ERX_STATES * ERX_BM_W;  // metrics of one symbol
  localparam integer PMV_W = ERX_STATES * ERX_PM_W;
  localparam integer SR_STATE_W = ERX_D_W * SEG;  // survivor of one state
  localparam integer SRV_W = ERX_STATES * SR_STATE_W;
  localparam integer BMS_W = ERX_STATES * ERX_BM_W;  // metrics into one state

  input wire clk;
  input wire [PMV_W-1:0] mlse_pm_in;
  input wire [BMV_W-1:0] mlse_bm_first;  // step STEP, branch (p, c) in field 4c + p
  input wire [BMV_W-1:0] mlse_bm_second;  // step STEP + 1
  /* verilator lint_off UNUSEDSIGNAL */
  // Slots that are not yet written, or that this stage writes, are not read.
  input wire [SRV_W-1:0] mlse_sr_in;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg [PMV_W-1:0] mlse_pm_q;
  output wire [SRV_W-1:0] mlse_sr_q;

  wire [PMV_W-1:0] mlse_pm_mid;
  wire [PMV_W-1:0] mlse_pm_next;
  /* verilator lint_off UNUSEDSIGNAL */
  // Lead-in stages keep no survivor registers, so these are not read.
  wire [ERX_STATES*ERX_D_W-1:0] mlse_survivor_first;
  wire [ERX_STATES*ERX_D_W-1:0] mlse_survivor_second;
  wire [ERX_STATES*ERX_D_W-1:0] mlse_ancestor;
  /* verilator lint_on UNUSEDSIGNAL */

  // ADD-COMPARE-SELECT
  genvar c;
  genvar t;
  for (c = 0; c < ERX_STATES; c = c + 1) begin : gen_state
    erx_mlse_acs u_acs_first (
        .mlse_pm      (mlse_pm_in),
        .mlse_bm      (mlse_bm_first[c*BMS_W+:BMS_W]),
        .mlse_pm_next (mlse_pm_mid[c*ERX_PM_W+:ERX_PM_W]),
        .mlse_survivor(mlse_survivor_first[c*ERX_D_W+:ERX_D_W])
    );

    erx_mlse_acs u_acs_second (
        .mlse_pm      (mlse_pm_mid),
        .mlse_bm      (mlse_bm_second[c*BMS_W+:BMS_W]),
        .mlse_pm_next (mlse_pm_next[c*ERX_PM_W+:ERX_PM_W]),
        .mlse_survivor(mlse_survivor_second[c*ERX_D_W+:ERX_D_W])
    );

    // predecessor of state c two steps back
    assign mlse_ancestor[c*ERX_D_W+:ERX_D_W] =
        mlse_survivor_first[mlse_survivor_second[c*ERX_D_W+:ERX_D_W]*ERX_D_W+:ERX_D_W];
  end

  always @(posedge clk) begin
    mlse_pm_q <= mlse_pm_next;
  end

  // SURVIVORS
  // Slot t is written at step LEAD + t. A slot written by the second step
  // holds the state index itself, which needs no register.
  for (c = 0; c < ERX_STATES; c = c + 1) begin : gen_sr_state
    for (t = 0; t < SEG; t = t + 1) begin : gen_slot
      localparam integer WRITE_STEP = ERX_LEAD + t;
      localparam integer SLOT_LSB = c * SR_STATE_W + t * ERX_D_W;
      localparam [ERX_D_W-1:0] STATE = c;
      if (WRITE_STEP > STEP + 1) begin : gen_empty
        assign mlse_sr_q[SLOT_LSB+:ERX_D_W] = {ERX_D_W{1'b0}};
      end else if (WRITE_STEP == STEP + 1) begin : gen_second
        assign mlse_sr_q[SLOT_LSB+:ERX_D_W] = STATE;
      end else if (WRITE_STEP == STEP) begin : gen_first
        reg [ERX_D_W-1:0] mlse_slot_q;
        always @(posedge clk) begin
          mlse_slot_q <= mlse_survivor_second[c*ERX_D_W+:ERX_D_W];
        end
        assign mlse_sr_q[SLOT_LSB+:ERX_D_W] = mlse_slot_q;
      end else begin : gen_exchange
        reg [ERX_D_W-1:0] mlse_slot_q;
        always @(posedge clk) begin
          mlse_slot_q <= mlse_sr_in[mlse_ancestor[c*ERX_D_W+:ERX_D_W]*SR_STATE_W+t*ERX_D_W+:ERX_D_W];
        end
        assign mlse_sr_q[SLOT_LSB+:ERX_D_W] = mlse_slot_q;
      end
    end
  end

endmodule

`default_nettype wire
