// PAM4 slicer with first post-cursor cancellation, NSYM decisions per cycle.
`default_nettype none

module erx_ffe_slicer #(
    parameter integer NSYM  = 128,
    parameter integer GROUP = 16    // symbols per slicer group
) (
    clk,
    rst_n,
    soft_rst,
    slc_bank_thr,
    slc_bank_alpha,
    slc_bank_lvl,
    ffe_y_valid,
    ffe_y,
    slc_valid,
    slc_d,
    slc_u,
    slc_d_last,
    slc_u_last
);
  /* verilator lint_off UNUSEDPARAM */
  // Shared header, most of its names belong to other units.
  `include "erx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SLC_THRS = ERX_STATES - 1;
  localparam integer SLC_GROUPS = NSYM / GROUP;
  localparam integer SLC_SPEC_W = SLC_THRS * ERX_STATES * ERX_U_W;
  localparam integer SLC_AL_W = ERX_STATES * ERX_AL_W;
  localparam integer SLC_MAP_W = ERX_STATES * ERX_D_W;
  localparam integer SLC_PROD_W = ERX_ALPHA_W + 1 + ERX_LVL_W;
  localparam signed [SLC_PROD_W-1:0] SLC_ROUND = 1 << (ERX_ALPHA_SH - 1);

  input wire clk;
  input wire rst_n;
  input wire soft_rst;
  input wire [SLC_THRS*ERX_LVL_W-1:0] slc_bank_thr;  // T_0..T_2 of A[c]
  input wire [ERX_ALPHA_W-1:0] slc_bank_alpha;
  input wire [ERX_STATES*ERX_LVL_W-1:0] slc_bank_lvl;  // L_0..L_3
  input wire ffe_y_valid;
  input wire [NSYM*ERX_Y_W-1:0] ffe_y;
  output reg slc_valid;
  output reg [NSYM*ERX_D_W-1:0] slc_d;
  output reg [NSYM*ERX_U_W-1:0] slc_u;
  output reg [ERX_D_W-1:0] slc_d_last;
  output reg [ERX_U_W-1:0] slc_u_last;

  genvar prev;
  genvar thr;
  genvar group;

  // COEFFICIENT PIPELINE
  // Block b reads the bank of cycle b. Its thresholds must be in the group
  // copies in cycle b + 5 and its AL terms in cycle b + 6.
  reg [SLC_THRS*ERX_LVL_W-1:0] slc_thr_s1;
  reg [ERX_ALPHA_W-1:0] slc_alpha_s1;
  reg [ERX_STATES*ERX_LVL_W-1:0] slc_lvl_s1;
  reg [SLC_THRS*ERX_LVL_W-1:0] slc_thr_s2;
  reg [SLC_THRS*ERX_LVL_W-1:0] slc_thr_s3;
  reg [SLC_AL_W-1:0] slc_al_s3;
  reg [SLC_AL_W-1:0] slc_al_s4;
  reg [SLC_SPEC_W-1:0] slc_spec_s4;

  always @(posedge clk) begin
    slc_thr_s1 <= slc_bank_thr;
    slc_alpha_s1 <= slc_bank_alpha;
    slc_lvl_s1 <= slc_bank_lvl;
    slc_thr_s2 <= slc_thr_s1;
    slc_thr_s3 <= slc_thr_s2;
    slc_al_s4 <= slc_al_s3;
  end

  generate
    for (prev = 0; prev < ERX_STATES; prev = prev + 1) begin : g_al
      wire signed [ ERX_ALPHA_W:0] slc_alpha_s1_signed;
      wire signed [ ERX_LVL_W-1:0] slc_lvl_prev_s1;
      reg signed  [SLC_PROD_W-1:0] slc_prod_s2;
      /* verilator lint_off UNUSEDSIGNAL */
      // The shift drops the low bits, and the top bit only repeats the sign.
      wire signed [SLC_PROD_W-1:0] slc_round_s2;
      /* verilator lint_on UNUSEDSIGNAL */

      assign slc_alpha_s1_signed = {1'b0, slc_alpha_s1};
      assign slc_lvl_prev_s1 = slc_lvl_s1[prev*ERX_LVL_W+:ERX_LVL_W];

      always @(posedge clk) begin
        slc_prod_s2 <= slc_alpha_s1_signed * slc_lvl_prev_s1;
      end

      // |alpha * L| / 64 stays below 256 for any 6-bit alpha, so AL fits 9 bits.
      assign slc_round_s2 = slc_prod_s2 + SLC_ROUND;

      always @(posedge clk) begin
        slc_al_s3[prev*ERX_AL_W+:ERX_AL_W] <= slc_round_s2[ERX_ALPHA_SH+:ERX_AL_W];
      end

      for (thr = 0; thr < SLC_THRS; thr = thr + 1) begin : g_spec
        wire signed [ERX_LVL_W-1:0] slc_thr_s3_signed;
        wire signed [ ERX_AL_W-1:0] slc_al_prev_s3;
        wire signed [  ERX_U_W-1:0] slc_spec_s3;

        assign slc_thr_s3_signed = slc_thr_s3[thr*ERX_LVL_W+:ERX_LVL_W];
        assign slc_al_prev_s3 = slc_al_s3[prev*ERX_AL_W+:ERX_AL_W];
        assign slc_spec_s3 = slc_thr_s3_signed + slc_al_prev_s3;

        always @(posedge clk) begin
          slc_spec_s4[(thr*ERX_STATES+prev)*ERX_U_W+:ERX_U_W] <= slc_spec_s3;
        end
      end
    end
  endgenerate

  // VALIDITY
  // Block b is valid when y-blocks b - 1 and b are, because its first
  // decision reads the last decision of block b - 1.
  reg ffe_y_valid_s6;
  reg slc_valid_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ffe_y_valid_s6 <= 1'b0;
      slc_valid_s6 <= 1'b0;
      slc_valid <= 1'b0;
    end else if (soft_rst) begin
      ffe_y_valid_s6 <= 1'b0;
      slc_valid_s6 <= 1'b0;
      slc_valid <= 1'b0;
    end else begin
      ffe_y_valid_s6 <= ffe_y_valid;
      slc_valid_s6 <= ffe_y_valid & ffe_y_valid_s6;
      slc_valid <= slc_valid_s6;
    end
  end

  // GROUPS
  reg [ERX_D_W-1:0] slc_carry_d_s6;
  reg [ERX_U_W-1:0] slc_carry_u_s6;
  wire [SLC_GROUPS*SLC_MAP_W-1:0] slc_total_s6;
  wire [SLC_GROUPS*SLC_MAP_W-1:0] slc_reach_s6;
  wire [SLC_GROUPS*ERX_D_W-1:0] slc_group_in_s6;
  wire [NSYM*ERX_D_W-1:0] slc_d_s6;
  wire [NSYM*ERX_U_W-1:0] slc_u_s6;

  generate
    for (group = 0; group < SLC_GROUPS; group = group + 1) begin : g_group
      erx_ffe_slicer_group #(
          .GROUP(GROUP)
      ) u_group (
          .clk         (clk),
          .slc_spec_s4 (slc_spec_s4),
          .slc_al_s4   (slc_al_s4),
          .ffe_y_s5    (ffe_y[group*GROUP*ERX_Y_W+:GROUP*ERX_Y_W]),
          .slc_carry_s6(slc_group_in_s6[group*ERX_D_W+:ERX_D_W]),
          .slc_total_s6(slc_total_s6[group*SLC_MAP_W+:SLC_MAP_W]),
          .slc_d_s6    (slc_d_s6[group*GROUP*ERX_D_W+:GROUP*ERX_D_W]),
          .slc_u_s6    (slc_u_s6[group*GROUP*ERX_U_W+:GROUP*ERX_U_W])
      );
    end
  endgenerate

  // GROUP PREFIX
  erx_ffe_map_prefix #(
      .N(SLC_GROUPS)
  ) u_prefix (
      .slc_maps  (slc_total_s6),
      .slc_prefix(slc_reach_s6)
  );

  wire [SLC_MAP_W-1:0] slc_reach_block_s6;
  wire [  ERX_D_W-1:0] slc_last_d_s6;

  assign slc_group_in_s6[ERX_D_W-1:0] = slc_carry_d_s6;
  assign slc_reach_block_s6 = slc_reach_s6[(SLC_GROUPS-1)*SLC_MAP_W+:SLC_MAP_W];
  assign slc_last_d_s6 = slc_reach_block_s6[slc_carry_d_s6*ERX_D_W+:ERX_D_W];

  generate
    for (group = 1; group < SLC_GROUPS; group = group + 1) begin : g_group_in
      wire [SLC_MAP_W-1:0] slc_reach_prev_s6;

      assign slc_reach_prev_s6 = slc_reach_s6[(group-1)*SLC_MAP_W+:SLC_MAP_W];
      assign slc_group_in_s6[group*ERX_D_W+:ERX_D_W] =
          slc_reach_prev_s6[slc_carry_d_s6*ERX_D_W+:ERX_D_W];
    end
  endgenerate

  // CARRY
  // The carry into block b + 1 is the last symbol of y-block b, or decision
  // 0 and u = 0 when that y-block was invalid.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slc_carry_d_s6 <= {ERX_D_W{1'b0}};
      slc_carry_u_s6 <= {ERX_U_W{1'b0}};
      slc_d_last <= {ERX_D_W{1'b0}};
      slc_u_last <= {ERX_U_W{1'b0}};
    end else if (soft_rst) begin
      slc_carry_d_s6 <= {ERX_D_W{1'b0}};
      slc_carry_u_s6 <= {ERX_U_W{1'b0}};
      slc_d_last <= {ERX_D_W{1'b0}};
      slc_u_last <= {ERX_U_W{1'b0}};
    end else begin
      if (ffe_y_valid_s6) begin
        slc_carry_d_s6 <= slc_last_d_s6;
        slc_carry_u_s6 <= slc_u_s6[(NSYM-1)*ERX_U_W+:ERX_U_W];
      end else begin
        slc_carry_d_s6 <= {ERX_D_W{1'b0}};
        slc_carry_u_s6 <= {ERX_U_W{1'b0}};
      end
      slc_d_last <= slc_carry_d_s6;
      slc_u_last <= slc_carry_u_s6;
    end
  end

  // OUTPUT REGISTERS
  always @(posedge clk) begin
    slc_d <= slc_d_s6;
    slc_u <= slc_u_s6;
  end

endmodule

`default_nettype wire
