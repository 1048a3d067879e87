// Count of slicer errors in the block, the eye-closure measure of the slip detector.
`default_nettype none

module erx_cdr_err #(
    parameter integer NSYM = 128
) (
    clk,
    slc_d,
    slc_u,
    seq_target_u,
    csr_err_threshold,
    cdr_err_s8
);

  // shared include, most of its names are used by other units
  /* verilator lint_off UNUSEDPARAM */
  `include "erx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer THRESHOLD_W = 8;
  localparam integer COUNT_W = 8;
  localparam integer BOUND_W = ERX_U_W + 1;  // level plus or minus the threshold
  localparam integer LEVEL_W = ERX_TU_W + 2;  // 3 U, unsigned
  localparam integer LEVELS = 4;

  input wire clk;
  input wire [ERX_D_W*NSYM-1:0] slc_d;
  input wire [ERX_U_W*NSYM-1:0] slc_u;
  input wire [ERX_TU_W-1:0] seq_target_u;
  input wire [THRESHOLD_W-1:0] csr_err_threshold;
  output reg [COUNT_W-1:0] cdr_err_s8;

  // BOUNDS PER LEVEL
  // u(k) is an error when it lies outside U (2 d - 3) -/+ ERR_THRESHOLD. The eight bounds are
  // formed once, so every symbol needs a select and two compares.
  wire [LEVEL_W-1:0] cdr_unit_s7;
  wire [LEVEL_W-1:0] cdr_triple_s7;
  wire [BOUND_W-1:0] cdr_threshold_s7;
  wire [LEVELS*BOUND_W-1:0] cdr_upper_s7;
  wire [LEVELS*BOUND_W-1:0] cdr_lower_s7;

  assign cdr_unit_s7 = {2'b00, seq_target_u};
  assign cdr_triple_s7 = cdr_unit_s7 + {cdr_unit_s7[LEVEL_W-2:0], 1'b0};
  assign cdr_threshold_s7 = {{(BOUND_W - THRESHOLD_W) {1'b0}}, csr_err_threshold};

  genvar level;
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : gen_level
      wire [BOUND_W-1:0] cdr_magnitude_s7;
      wire [BOUND_W-1:0] cdr_level_s7;

      if (level == 0 || level == 3) begin : gen_outer
        assign cdr_magnitude_s7 = {{(BOUND_W - LEVEL_W) {1'b0}}, cdr_triple_s7};
      end else begin : gen_inner
        assign cdr_magnitude_s7 = {{(BOUND_W - LEVEL_W) {1'b0}}, cdr_unit_s7};
      end

      if (level < 2) begin : gen_negative
        assign cdr_level_s7 = ~cdr_magnitude_s7 + 1'b1;
      end else begin : gen_positive
        assign cdr_level_s7 = cdr_magnitude_s7;
      end

      assign cdr_upper_s7[level*BOUND_W+:BOUND_W] = cdr_level_s7 + cdr_threshold_s7;
      assign cdr_lower_s7[level*BOUND_W+:BOUND_W] = cdr_level_s7 - cdr_threshold_s7;
    end
  endgenerate

  // ERROR FLAGS
  wire [NSYM-1:0] cdr_error_s7;

  genvar symbol;
  generate
    for (symbol = 0; symbol < NSYM; symbol = symbol + 1) begin : gen_symbol
      wire [ERX_D_W-1:0] cdr_d_s7;
      wire signed [BOUND_W-1:0] cdr_u_s7;
      wire signed [BOUND_W-1:0] cdr_upper_bound_s7;
      wire signed [BOUND_W-1:0] cdr_lower_bound_s7;

      assign cdr_d_s7 = slc_d[symbol*ERX_D_W+:ERX_D_W];
      assign cdr_u_s7 = $signed({slc_u[symbol*ERX_U_W+ERX_U_W-1], slc_u[symbol*ERX_U_W+:ERX_U_W]});
      assign cdr_upper_bound_s7 = cdr_upper_s7[cdr_d_s7*BOUND_W+:BOUND_W];
      assign cdr_lower_bound_s7 = cdr_lower_s7[cdr_d_s7*BOUND_W+:BOUND_W];
      assign cdr_error_s7[symbol] = (cdr_u_s7 > cdr_upper_bound_s7) | (cdr_u_s7 < cdr_lower_bound_s7);
    end
  endgenerate

  // COUNT
  wire [COUNT_W-1:0] cdr_err_s7;

  erx_popcount #(
      .N      (NSYM),
      .COUNT_W(COUNT_W)
  ) u_count (
      .flags(cdr_error_s7),
      .count(cdr_err_s7)
  );

  always @(posedge clk) begin
    cdr_err_s8 <= cdr_err_s7;
  end

endmodule

`default_nettype wire
