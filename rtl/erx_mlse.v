// Block-parallel 4-state Viterbi detector on the 1 + alpha D target.
`default_nettype none

module erx_mlse #(
    parameter integer NSYM = 128
) (
    clk,
    rst_n,
    soft_rst,
    ffe_y_valid,
    ffe_y,
    adp_bank,
    mlse_valid,
    mlse_d,
    mlse_bits,
    mlse_bm_sat_count
);
  /* verilator lint_off UNUSEDPARAM */
  // The shared include declares more than one module uses.
  `include "erx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // BUILD
  localparam integer SEG = (NSYM == 4) ? 4 : 8;
  localparam integer NWIN = NSYM / SEG;
  localparam integer STEPS = 2 * ERX_LEAD + SEG;
  localparam integer BMV_W = ERX_STATES * ERX_STATES * ERX_BM_W;
  localparam integer COUNT_W = 8;

  input wire clk;
  input wire rst_n;
  input wire soft_rst;  // one edge before the registers take it
  input wire ffe_y_valid;  // cycle b + 5
  input wire [ERX_Y_W*NSYM-1:0] ffe_y;  // cycle b + 5
  input wire [ERX_BANK_W-1:0] adp_bank;  // A[c]
  output wire mlse_valid;  // cycle b + 25
  output wire [ERX_D_W*NSYM-1:0] mlse_d;  // cycle b + 25
  output wire [ERX_D_W*NSYM-1:0] mlse_bits;  // cycle b + 25
  output wire [COUNT_W-1:0] mlse_bm_sat_count;  // cycle b + 6

  // SOFT RESET COPY
  // Only the valid chain and the saturation count are reset, and the windows
  // hold no reset register, so one copy serves the unit.
  wire mlse_soft_rst;

  erx_soft_rst_pipe #(
      .STAGES(1)
  ) u_soft_rst (
      .clk         (clk),
      .rst_n       (rst_n),
      .soft_rst_in (soft_rst),
      .soft_rst_out(mlse_soft_rst)
  );

  // METRICS
  wire [NWIN*STEPS*BMV_W-1:0] mlse_window_bm;
  wire [ERX_D_W*NSYM-1:0] mlse_d_s24;

  erx_mlse_metric #(
      .NSYM(NSYM)
  ) u_metric (
      .clk              (clk),
      .rst_n            (rst_n),
      .soft_rst         (mlse_soft_rst),
      .ffe_y_valid      (ffe_y_valid),
      .ffe_y            (ffe_y),
      .adp_bank         (adp_bank),
      .mlse_d_s24       (mlse_d_s24),
      .mlse_window_bm   (mlse_window_bm),
      .mlse_valid       (mlse_valid),
      .mlse_d           (mlse_d),
      .mlse_bits        (mlse_bits),
      .mlse_bm_sat_count(mlse_bm_sat_count)
  );

  // WINDOWS
  genvar w;
  for (w = 0; w < NWIN; w = w + 1) begin : gen_window
    erx_mlse_window #(
        .SEG(SEG)
    ) u_window (
        .clk       (clk),
        .mlse_bm   (mlse_window_bm[w*STEPS*BMV_W+:STEPS*BMV_W]),
        .mlse_seg_q(mlse_d_s24[w*SEG*ERX_D_W+:SEG*ERX_D_W])
    );
  end

endmodule

`default_nettype wire
