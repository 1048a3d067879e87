// Sklansky prefix of slicer decision maps, earliest symbol at index 0.
`default_nettype none

module erx_ffe_map_prefix #(
    parameter integer N = 16  // power of two
) (
    slc_maps,
    slc_prefix
);
  /* verilator lint_off UNUSEDPARAM */
  // Shared header, most of its names belong to other units.
  `include "erx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SLC_MAP_W = ERX_STATES * ERX_D_W;
  localparam integer LEVELS = $clog2(N);

  input wire [N*SLC_MAP_W-1:0] slc_maps;  // decision of symbol i per previous decision
  output wire [N*SLC_MAP_W-1:0] slc_prefix;  // decision of symbol i per decision before symbol 0

  // Entry p of a map holds the decision that follows a previous decision p.
  // The result applies the earlier map first.
  function [SLC_MAP_W-1:0] compose;
    input [SLC_MAP_W-1:0] later;
    input [SLC_MAP_W-1:0] earlier;
    integer p;
    begin
      for (p = 0; p < ERX_STATES; p = p + 1) begin
        compose[p*ERX_D_W+:ERX_D_W] = later[earlier[p*ERX_D_W+:ERX_D_W]*ERX_D_W+:ERX_D_W];
      end
    end
  endfunction

  genvar level;
  genvar index;

  generate
    for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
      wire [N*SLC_MAP_W-1:0] map;

      if (level == 0) begin : g_leaf
        assign map = slc_maps;
      end else begin : g_node
        for (index = 0; index < N; index = index + 1) begin : g_index
          // Every index in the upper half of a block of 2^level takes the
          // last prefix of the lower half.
          localparam integer HALF = 1 << (level - 1);
          localparam integer SOURCE = (index / HALF) * HALF - 1;

          if ((index / HALF) % 2 == 1) begin : g_compose
            assign map[index*SLC_MAP_W+:SLC_MAP_W] = compose(
                g_level[level-1].map[index*SLC_MAP_W+:SLC_MAP_W],
                g_level[level-1].map[SOURCE*SLC_MAP_W+:SLC_MAP_W]
            );
          end else begin : g_pass
            assign map[index*SLC_MAP_W+:SLC_MAP_W] = g_level[level-1].map[index*SLC_MAP_W+:SLC_MAP_W];
          end
        end
      end
    end
  endgenerate

  assign slc_prefix = g_level[LEVELS].map;

endmodule

`default_nettype wire
