// Speculative decisions of one symbol for each possible previous decision.
`default_nettype none

module erx_ffe_slicer_map (
    ffe_y_s5,
    slc_spec_s5,
    slc_map_s5
);
  /* verilator lint_off UNUSEDPARAM */
  // Shared header, most of its names belong to other units.
  `include "erx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SLC_THRS = ERX_STATES - 1;
  localparam integer SLC_MAP_W = ERX_STATES * ERX_D_W;

  input wire [ERX_Y_W-1:0] ffe_y_s5;
  input wire [SLC_THRS*ERX_STATES*ERX_U_W-1:0] slc_spec_s5;  // T_j + AL_p at index j * 4 + p
  output wire [SLC_MAP_W-1:0] slc_map_s5;

  genvar prev;
  genvar thr;

  wire signed [ERX_U_W-1:0] slc_y_s5;

  assign slc_y_s5 = {{(ERX_U_W - ERX_Y_W) {ffe_y_s5[ERX_Y_W-1]}}, ffe_y_s5};

  generate
    for (prev = 0; prev < ERX_STATES; prev = prev + 1) begin : g_prev
      wire [SLC_THRS-1:0] slc_above_s5;

      for (thr = 0; thr < SLC_THRS; thr = thr + 1) begin : g_thr
        wire signed [ERX_U_W-1:0] slc_bound_s5;

        assign slc_bound_s5 = slc_spec_s5[(thr*ERX_STATES+prev)*ERX_U_W+:ERX_U_W];
        assign slc_above_s5[thr] = (slc_y_s5 >= slc_bound_s5);
      end

      // The decision is the number of thresholds passed, so unsorted
      // thresholds still give a defined index.
      assign slc_map_s5[prev*ERX_D_W+:ERX_D_W] =
          {1'b0, slc_above_s5[0]} + {1'b0, slc_above_s5[1]} + {1'b0, slc_above_s5[2]};
    end
  endgenerate

endmodule

`default_nettype wire
