// Slicer for one group of symbols, resolved against the decision before it.
`default_nettype none

module erx_ffe_slicer_group #(
    parameter integer GROUP = 16  // symbols, power of two
) (
    clk,
    slc_spec_s4,
    slc_al_s4,
    ffe_y_s5,
    slc_carry_s6,
    slc_total_s6,
    slc_d_s6,
    slc_u_s6
);
  /* verilator lint_off UNUSEDPARAM */
  // Shared header, most of its names belong to other units.
  `include "erx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SLC_THRS = ERX_STATES - 1;
  localparam integer SLC_SPEC_W = SLC_THRS * ERX_STATES * ERX_U_W;
  localparam integer SLC_AL_W = ERX_STATES * ERX_AL_W;
  localparam integer SLC_MAP_W = ERX_STATES * ERX_D_W;

  input wire clk;
  input wire [SLC_SPEC_W-1:0] slc_spec_s4;  // T_j + AL_p, one cycle ahead of ffe_y_s5
  input wire [SLC_AL_W-1:0] slc_al_s4;
  input wire [GROUP*ERX_Y_W-1:0] ffe_y_s5;
  input wire [ERX_D_W-1:0] slc_carry_s6;  // decision before the first symbol
  output wire [SLC_MAP_W-1:0] slc_total_s6;  // map over the whole group
  output wire [GROUP*ERX_D_W-1:0] slc_d_s6;
  output wire [GROUP*ERX_U_W-1:0] slc_u_s6;

  genvar sym;

  // LOCAL COPY OF THE THRESHOLDS
  reg [SLC_SPEC_W-1:0] slc_spec_s5;
  reg [  SLC_AL_W-1:0] slc_al_s5;
  reg [  SLC_AL_W-1:0] slc_al_s6;

  always @(posedge clk) begin
    slc_spec_s5 <= slc_spec_s4;
    slc_al_s5   <= slc_al_s4;
    slc_al_s6   <= slc_al_s5;
  end

  // SPECULATIVE MAPS AND LOCAL PREFIX
  wire [GROUP*SLC_MAP_W-1:0] slc_map_s5;
  wire [GROUP*SLC_MAP_W-1:0] slc_prefix_s5;
  reg  [GROUP*SLC_MAP_W-1:0] slc_prefix_s6;
  reg  [  GROUP*ERX_Y_W-1:0] ffe_y_s6;

  generate
    for (sym = 0; sym < GROUP; sym = sym + 1) begin : g_map
      erx_ffe_slicer_map u_map (
          .ffe_y_s5   (ffe_y_s5[sym*ERX_Y_W+:ERX_Y_W]),
          .slc_spec_s5(slc_spec_s5),
          .slc_map_s5 (slc_map_s5[sym*SLC_MAP_W+:SLC_MAP_W])
      );
    end
  endgenerate

  erx_ffe_map_prefix #(
      .N(GROUP)
  ) u_prefix (
      .slc_maps  (slc_map_s5),
      .slc_prefix(slc_prefix_s5)
  );

  always @(posedge clk) begin
    slc_prefix_s6 <= slc_prefix_s5;
    ffe_y_s6 <= ffe_y_s5;
  end

  assign slc_total_s6 = slc_prefix_s6[(GROUP-1)*SLC_MAP_W+:SLC_MAP_W];

  // DECISIONS AND SLICER INPUT
  generate
    for (sym = 0; sym < GROUP; sym = sym + 1) begin : g_pick
      wire [ERX_D_W-1:0] slc_prev_s6;
      wire [SLC_MAP_W-1:0] slc_path_s6;
      wire signed [ERX_AL_W-1:0] slc_al_prev_s6;
      wire signed [ERX_Y_W-1:0] slc_y_s6;

      if (sym == 0) begin : g_first
        assign slc_prev_s6 = slc_carry_s6;
      end else begin : g_next
        assign slc_prev_s6 = slc_d_s6[(sym-1)*ERX_D_W+:ERX_D_W];
      end

      assign slc_path_s6 = slc_prefix_s6[sym*SLC_MAP_W+:SLC_MAP_W];
      assign slc_d_s6[sym*ERX_D_W+:ERX_D_W] = slc_path_s6[slc_carry_s6*ERX_D_W+:ERX_D_W];

      assign slc_al_prev_s6 = slc_al_s6[slc_prev_s6*ERX_AL_W+:ERX_AL_W];
      assign slc_y_s6 = ffe_y_s6[sym*ERX_Y_W+:ERX_Y_W];
      assign slc_u_s6[sym*ERX_U_W+:ERX_U_W] = slc_y_s6 - slc_al_prev_s6;
    end
  endgenerate

endmodule

`default_nettype wire
