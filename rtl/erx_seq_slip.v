// Slip detector: eye-closure bursts of the smoothed slicer error count and their sign.
`default_nettype none

module erx_seq_slip (
    clk,
    rst_n,
    soft_rst,
    slip_run,
    slip_start,
    slip_step_start,
    slip_smooth,
    slip_span,
    cdr_z_valid,
    cdr_pd,
    cdr_err,
    slip_burst,
    slip_fail_held,
    slip_end,
    slip_up,
    slip_down
);

  /* verilator lint_off UNUSEDPARAM */  // shared include, only some constants are used here
  `include "erx_params.vh"
  `include "erx_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer A_W = ERX_SLIP_A_W;
  localparam integer Z_W = ERX_SLIP_Z_W;
  localparam integer D_W = A_W + 1;  // A - LO is negative while A falls below LO
  localparam integer SMOOTH_W = ERX_ACQ_SMOOTH_W;
  localparam integer SPAN_W = ERX_ACQ_SPAN_W;
  localparam integer ERR_W = 8;

  input wire clk;
  input wire rst_n;
  input wire soft_rst;
  input wire slip_run;  // CDR_COARSE, FFE_SLICER, MLSE or TRACK
  input wire slip_start;  // first edge of a measurement
  input wire slip_step_start;  // first edge of a step, F and ACQ_SPAN are taken
  input wire [SMOOTH_W-1:0] slip_smooth;
  input wire [SPAN_W-1:0] slip_span;
  input wire cdr_z_valid;
  input wire [ERX_PD_W-1:0] cdr_pd;
  input wire [ERR_W-1:0] cdr_err;
  output wire slip_burst;  // B' of this edge
  output wire slip_fail_held;  // B' from the held settings of a running step
  output wire slip_end;  // a burst ends at this edge
  output wire slip_up;  // its sign is +1
  output wire slip_down;  // its sign is -1

  reg         [     A_W-1:0] slip_a_q;
  reg signed  [     Z_W-1:0] slip_z_q;
  reg         [     A_W-1:0] slip_lo_q;
  reg         [     A_W-1:0] slip_hi_q;
  reg                        slip_b_q;
  reg signed  [     Z_W-1:0] slip_zs_q;
  reg signed  [     D_W-1:0] slip_dist_q;  // A - LO
  reg         [     A_W-2:0] slip_half_q;  // (HI - LO) >> 1
  reg         [SMOOTH_W-1:0] slip_smooth_q;
  reg         [     A_W-1:0] slip_limit_q;  // ACQ_SPAN << F of the running step

  wire        [SMOOTH_W-1:0] slip_smooth_now;
  wire        [     A_W-1:0] slip_limit_now;
  wire        [     A_W-1:0] slip_limit_step;
  wire                       slip_rise;
  wire signed [     D_W-1:0] slip_half;
  wire signed [     D_W-1:0] slip_quarter;
  wire                       slip_above_half;
  wire                       slip_leave;
  wire                       slip_rise_held;
  wire                       slip_burst_held;
  wire                       slip_enter;
  wire        [     A_W-1:0] slip_err_ext;
  wire        [     A_W-1:0] slip_a_mask;
  wire        [     A_W-1:0] slip_a_floor;
  wire                       slip_a_rest;
  wire        [     A_W-1:0] slip_a_step;
  wire signed [     D_W-1:0] slip_dist_hold;
  wire signed [     D_W-1:0] slip_dist_step;
  reg signed  [     D_W-1:0] slip_dist_d;
  wire signed [     Z_W-1:0] slip_pd_ext;
  wire signed [     Z_W-1:0] slip_z_step;
  reg         [     A_W-1:0] slip_a_d;
  reg signed  [     Z_W-1:0] slip_z_d;
  reg         [     A_W-1:0] slip_lo_d;
  reg         [     A_W-1:0] slip_hi_d;
  reg                        slip_b_d;
  reg signed  [     Z_W-1:0] slip_zs_d;
  /* verilator lint_off UNUSEDSIGNAL */  // only HI - LO >> 1 and >> 2 are compared
  wire        [     A_W-1:0] slip_range_d;
  /* verilator lint_on UNUSEDSIGNAL */

  // SETTINGS OF THE STEP
  assign slip_smooth_now = slip_step_start ? slip_smooth : slip_smooth_q;
  assign slip_limit_step = {{(A_W - SPAN_W) {1'b0}}, slip_span} << slip_smooth;
  assign slip_limit_now = slip_step_start ? slip_limit_step : slip_limit_q;

  // BURST FLAG
  // A - LO and (HI - LO) >> 1 are kept in registers of their own, so the burst flag is a few
  // compares of registers. The flag against the held limit feeds the confirm decision.
  assign slip_half = $signed({2'b00, slip_half_q});
  assign slip_quarter = $signed({3'b000, slip_half_q[A_W-2:1]});
  assign slip_above_half = slip_dist_q >= slip_half;
  assign slip_leave = slip_b_q & (slip_dist_q < slip_quarter);
  assign slip_rise = slip_dist_q >= $signed({1'b0, slip_limit_now});
  assign slip_rise_held = slip_dist_q >= $signed({1'b0, slip_limit_q});
  assign slip_enter = ~slip_b_q & slip_rise & slip_above_half;
  assign slip_burst = ~slip_start & (slip_enter | (slip_b_q & ~slip_leave));
  assign slip_burst_held = (~slip_b_q & slip_rise_held & slip_above_half) | (slip_b_q & ~slip_leave);
  assign slip_fail_held = slip_burst_held;

  // END AND SIGN OF A BURST
  assign slip_end = ~slip_start & slip_leave;
  assign slip_up = slip_z_q < slip_zs_q;
  assign slip_down = slip_z_q > slip_zs_q;

  // SMOOTHED COUNT AND SUM
  assign slip_err_ext = {{(A_W - ERR_W) {1'b0}}, cdr_err};
  assign slip_pd_ext = {{(Z_W - ERX_PD_W) {cdr_pd[ERX_PD_W-1]}}, cdr_pd};
  // A decays by the rounded-up share, so a run of clean blocks takes it to 0. The share is
  // the shifted A plus one if any shifted-out bit is set, and it enters the sums as a
  // complement with the carry, so F reaches the registers through the shifter and one
  // carry-save adder.
  assign slip_a_mask = ~({A_W{1'b1}} << slip_smooth_now);
  assign slip_a_floor = slip_a_q >> slip_smooth_now;
  assign slip_a_rest = |(slip_a_q & slip_a_mask);
  assign slip_a_step = slip_a_q + slip_err_ext + ~slip_a_floor + {{(A_W - 1) {1'b0}}, ~slip_a_rest};
  assign slip_z_step = slip_z_q + slip_pd_ext - (slip_z_q >>> slip_smooth_now);

  always @* begin
    if (slip_start) begin
      slip_a_d  = cdr_z_valid ? (slip_err_ext << slip_smooth_now) : {A_W{1'b0}};
      slip_z_d  = cdr_z_valid ? (slip_pd_ext <<< slip_smooth_now) : {Z_W{1'b0}};
      slip_lo_d = slip_a_d;
      slip_hi_d = slip_a_d;
      slip_b_d  = 1'b0;
      slip_zs_d = {Z_W{1'b0}};
    end else begin
      slip_a_d  = cdr_z_valid ? slip_a_step : slip_a_q;
      slip_z_d  = cdr_z_valid ? slip_z_step : slip_z_q;
      slip_lo_d = (slip_a_q < slip_lo_q) ? slip_a_q : slip_lo_q;
      slip_hi_d = (slip_a_q > slip_hi_q) ? slip_a_q : slip_hi_q;
      slip_b_d  = slip_burst;
      slip_zs_d = slip_enter ? slip_z_q : slip_zs_q;
    end
  end

  assign slip_range_d = slip_hi_d - slip_lo_d;

  // A - LO after the edge
  // LO' is min(LO, A), so A' - LO' is the held difference plus this edge's count less the
  // share. A start sets LO' = A', so the difference is 0 there.
  assign slip_dist_hold = $signed({1'b0, slip_a_q}) - $signed({1'b0, slip_lo_d});
  // verilog_format: off
  assign slip_dist_step = slip_dist_hold + $signed({{(D_W - A_W) {1'b0}}, slip_err_ext})
                        + $signed({1'b1, ~slip_a_floor}) + $signed({{(D_W - 1) {1'b0}}, ~slip_a_rest});
  // verilog_format: on

  always @* begin
    if (slip_start) begin
      slip_dist_d = {D_W{1'b0}};
    end else if (cdr_z_valid) begin
      slip_dist_d = slip_dist_step;
    end else begin
      slip_dist_d = slip_dist_hold;
    end
  end

  // DETECTOR REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slip_a_q      <= {A_W{1'b0}};
      slip_z_q      <= {Z_W{1'b0}};
      slip_lo_q     <= {A_W{1'b0}};
      slip_hi_q     <= {A_W{1'b0}};
      slip_b_q      <= 1'b0;
      slip_zs_q     <= {Z_W{1'b0}};
      slip_dist_q   <= {D_W{1'b0}};
      slip_half_q   <= {(A_W - 1) {1'b0}};
      slip_smooth_q <= {SMOOTH_W{1'b0}};
      slip_limit_q  <= {A_W{1'b0}};
    end else if (soft_rst) begin
      slip_a_q      <= {A_W{1'b0}};
      slip_z_q      <= {Z_W{1'b0}};
      slip_lo_q     <= {A_W{1'b0}};
      slip_hi_q     <= {A_W{1'b0}};
      slip_b_q      <= 1'b0;
      slip_zs_q     <= {Z_W{1'b0}};
      slip_dist_q   <= {D_W{1'b0}};
      slip_half_q   <= {(A_W - 1) {1'b0}};
      slip_smooth_q <= {SMOOTH_W{1'b0}};
      slip_limit_q  <= {A_W{1'b0}};
    end else if (slip_run) begin
      slip_a_q      <= slip_a_d;
      slip_z_q      <= slip_z_d;
      slip_lo_q     <= slip_lo_d;
      slip_hi_q     <= slip_hi_d;
      slip_b_q      <= slip_b_d;
      slip_zs_q     <= slip_zs_d;
      slip_dist_q   <= slip_dist_d;
      slip_half_q   <= slip_start ? {(A_W - 1) {1'b0}} : slip_range_d[A_W-1:1];
      slip_smooth_q <= slip_smooth_now;
      slip_limit_q  <= slip_limit_now;
    end
  end

endmodule

`default_nettype wire
