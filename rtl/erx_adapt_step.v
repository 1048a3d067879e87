// Signed sum of one coefficient's sign products over the lanes, as sign and magnitude.
`default_nettype none

module erx_adapt_step #(
    parameter integer LANES   = 16,
    parameter integer COUNT_W = 5    // holds LANES
) (
    step_pos_flags,
    step_neg_flags,
    step_pos,
    step_neg,
    step_mag
);
  input wire [LANES-1:0] step_pos_flags;  // lanes whose product is +1
  input wire [LANES-1:0] step_neg_flags;  // lanes whose product is -1
  output wire step_pos;  // sum > 0
  output wire step_neg;  // sum < 0
  output wire [COUNT_W-1:0] step_mag;  // |sum|

  wire [COUNT_W-1:0] step_pos_count;
  wire [COUNT_W-1:0] step_neg_count;

  erx_popcount #(
      .N      (LANES),
      .COUNT_W(COUNT_W)
  ) u_pos_count (
      .flags(step_pos_flags),
      .count(step_pos_count)
  );

  erx_popcount #(
      .N      (LANES),
      .COUNT_W(COUNT_W)
  ) u_neg_count (
      .flags(step_neg_flags),
      .count(step_neg_count)
  );

  assign step_pos = step_pos_count > step_neg_count;
  assign step_neg = step_neg_count > step_pos_count;
  assign step_mag = step_pos ? step_pos_count - step_neg_count : step_neg_count - step_pos_count;

endmodule

`default_nettype wire
