// Balanced adder tree that counts the set flags of a word.
`default_nettype none

module erx_ffe_popcount #(
    parameter integer N = 128  // power of two
) (
    flags,
    count
);
  localparam integer LEVELS = $clog2(N);

  input wire [N-1:0] flags;
  output wire [LEVELS:0] count;

  genvar level;
  genvar node;

  // Level l holds N >> l partial counts of l + 1 bits each.
  generate
    for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
      wire [(N>>level)*(level+1)-1:0] partial;

      if (level == 0) begin : g_leaf
        assign partial = flags;
      end else begin : g_node
        for (node = 0; node < (N >> level); node = node + 1) begin : g_add
          wire [level-1:0] left = g_level[level-1].partial[(2*node)*level+:level];
          wire [level-1:0] right = g_level[level-1].partial[(2*node+1)*level+:level];

          assign partial[node*(level+1)+:level+1] = {1'b0, left} + {1'b0, right};
        end
      end
    end
  endgenerate

  assign count = g_level[LEVELS].partial;

endmodule

`default_nettype wire
