// Balanced adder tree that counts the set flags of a word of any width.
`default_nettype none

module erx_popcount #(
    parameter integer N = 128,
    parameter integer COUNT_W = 8  // at least $clog2(N + 1)
) (
    flags,
    count
);
  localparam integer LOW_N = N / 2;
  localparam integer HIGH_N = N - LOW_N;

  input wire [N-1:0] flags;
  output wire [COUNT_W-1:0] count;

  // Each half is counted by a smaller copy of this module.
  generate
    if (N == 1) begin : g_leaf
      assign count = {{(COUNT_W - 1) {1'b0}}, flags};
    end else begin : g_split
      wire [COUNT_W-1:0] count_low;
      wire [COUNT_W-1:0] count_high;

      erx_popcount #(
          .N      (LOW_N),
          .COUNT_W(COUNT_W)
      ) u_low (
          .flags(flags[LOW_N-1:0]),
          .count(count_low)
      );

      erx_popcount #(
          .N      (HIGH_N),
          .COUNT_W(COUNT_W)
      ) u_high (
          .flags(flags[N-1:LOW_N]),
          .count(count_high)
      );

      assign count = count_low + count_high;
    end
  endgenerate

endmodule

`default_nettype wire
