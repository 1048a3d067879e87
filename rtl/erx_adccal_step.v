// Step, clamp and re-centring pipeline of one trim kind, one slice per cycle.
`default_nettype none

module erx_adccal_step (
    clk,
    step_estimate,
    step_acc,
    step_hold,
    step_frozen,
    step_shift,
    step_lo,
    step_hi,
    step_recentre,
    step_mean,
    step_stepped,
    step_pinned,
    step_result,
    step_clip,
    step_at_bound,
    step_changed,
    step_code_step
);

  `include "erx_adccal_params.vh"

  localparam integer ACC_W = ERX_ADCCAL_ACC_W;
  localparam integer CODE_W = ERX_ADCCAL_CODE_W;
  localparam integer FRAC = ERX_ADCCAL_ACC_FRAC;
  localparam integer V_W = ERX_ADCCAL_V_W;
  localparam integer STEP_W = ERX_ADCCAL_STEP_W;
  localparam integer SUM_W = STEP_W + 1;  // acc + step, never wraps
  localparam integer DIFF_W = ACC_W + 1;  // stepped - mean
  localparam integer SHIFT_W = ERX_ADCCAL_SHIFT_W;

  input wire clk;
  input wire [ACC_W-1:0] step_estimate;  // cycle t1, polarity applied
  input wire [ACC_W-1:0] step_acc;  // cycle t1
  input wire step_hold;  // cycle t1, kind disabled or slice frozen
  input wire step_frozen;  // cycle t1
  input wire [SHIFT_W-1:0] step_shift;  // held for the pass
  input wire [CODE_W-1:0] step_lo;  // held for the pass
  input wire [CODE_W-1:0] step_hi;  // held for the pass
  input wire step_recentre;  // held for the pass
  input wire [ACC_W-1:0] step_mean;  // held for the pass
  output reg [ACC_W-1:0] step_stepped;  // cycle t5
  output reg step_pinned;  // cycle t5
  output reg [ACC_W-1:0] step_result;  // cycle t7
  output reg step_clip;  // cycle t7
  output reg step_at_bound;  // cycle t7
  output reg step_changed;  // cycle t7, the trim code moved
  output reg [CODE_W-1:0] step_code_step;  // cycle t7, abs of the code change

  // BOUNDS
  wire signed [ACC_W-1:0] step_lo_acc;
  wire signed [ACC_W-1:0] step_hi_acc;

  assign step_lo_acc = {step_lo, {FRAC{1'b0}}};
  assign step_hi_acc = {step_hi, {FRAC{1'b1}}};

  // S1 SHIFT AND ROUNDING BITS
  // Round half to even: one is added when the bits shifted out exceed a
  // half, or equal it with an odd quotient. The value is widened so that
  // every shift up to 31 stays inside it.
  localparam integer WIDE_W = 1 << SHIFT_W;

  wire signed [WIDE_W-1:0] step_wide;
  /* verilator lint_off UNUSEDSIGNAL */
  // The quotient of a 24-bit value fits 24 bits.
  wire signed [WIDE_W-1:0] step_quotient;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SHIFT_W-1:0] step_shift_less;
  wire step_half;
  wire step_sticky;

  assign step_wide = {{(WIDE_W - ACC_W) {step_estimate[ACC_W-1]}}, step_estimate} <<< ERX_ADCCAL_STEP_PRE;
  assign step_quotient = step_wide >>> step_shift;
  assign step_shift_less = step_shift - 1'b1;
  assign step_half = (step_shift != {SHIFT_W{1'b0}}) && step_wide[step_shift_less];
  assign step_sticky = |(step_wide & ~({WIDE_W{1'b1}} << step_shift_less));

  reg signed [V_W-1:0] s1_quotient_q;
  reg s1_increment_q;
  reg signed [ACC_W-1:0] s1_acc_q;
  reg s1_hold_q;
  reg s1_frozen_q;

  always @(posedge clk) begin
    s1_quotient_q  <= step_quotient[V_W-1:0];
    s1_increment_q <= step_half & (step_sticky | step_quotient[0]);
    s1_acc_q       <= step_acc;
    s1_hold_q      <= step_hold;
    s1_frozen_q    <= step_frozen;
  end

  // S2 ROUNDED STEP
  reg signed [STEP_W-1:0] s2_step_q;
  reg signed [ACC_W-1:0] s2_acc_q;
  reg s2_hold_q;
  reg s2_frozen_q;

  always @(posedge clk) begin
    s2_step_q   <= {s1_quotient_q[V_W-1], s1_quotient_q} + {{(STEP_W - 1) {1'b0}}, s1_increment_q};
    s2_acc_q    <= s1_acc_q;
    s2_hold_q   <= s1_hold_q;
    s2_frozen_q <= s1_frozen_q;
  end

  // S3 SUM
  reg signed [SUM_W-1:0] s3_sum_q;
  reg signed [ACC_W-1:0] s3_acc_q;
  reg s3_hold_q;
  reg s3_frozen_q;

  always @(posedge clk) begin
    s3_sum_q    <= {{(SUM_W - ACC_W) {s2_acc_q[ACC_W-1]}}, s2_acc_q} + {s2_step_q[STEP_W-1], s2_step_q};
    s3_acc_q <= s2_acc_q;
    s3_hold_q <= s2_hold_q;
    s3_frozen_q <= s2_frozen_q;
  end

  // S4 STEP CLAMP
  // The upper bound decides when lo > hi.
  wire signed [SUM_W-1:0] s3_lo_wide;
  wire signed [SUM_W-1:0] s3_hi_wide;
  wire signed [SUM_W-1:0] s3_raised;
  wire signed [SUM_W-1:0] s3_limited;
  wire signed [ACC_W-1:0] s3_stepped;

  assign s3_lo_wide = {{(SUM_W - ACC_W) {step_lo_acc[ACC_W-1]}}, step_lo_acc};
  assign s3_hi_wide = {{(SUM_W - ACC_W) {step_hi_acc[ACC_W-1]}}, step_hi_acc};
  assign s3_raised  = (s3_sum_q < s3_lo_wide) ? s3_lo_wide : s3_sum_q;
  assign s3_limited = (s3_raised > s3_hi_wide) ? s3_hi_wide : s3_raised;
  assign s3_stepped = s3_hold_q ? s3_acc_q : s3_limited[ACC_W-1:0];

  reg s4_clip_q;
  reg [CODE_W-1:0] s4_code_q;  // code before the update

  always @(posedge clk) begin
    step_stepped <= s3_stepped;
    step_pinned  <= s3_frozen_q || (s3_stepped == step_lo_acc) || (s3_stepped == step_hi_acc);
    s4_clip_q    <= !s3_hold_q && (s3_limited != s3_sum_q);
    s4_code_q    <= s3_acc_q[ACC_W-1-:CODE_W];
  end

  // S5 RE-CENTRING
  reg signed [DIFF_W-1:0] s5_diff_q;
  reg signed [ACC_W-1:0] s5_stepped_q;
  reg s5_clip_q;
  reg [CODE_W-1:0] s5_code_q;

  always @(posedge clk) begin
    s5_diff_q    <= {step_stepped[ACC_W-1], step_stepped} - {step_mean[ACC_W-1], step_mean};
    s5_stepped_q <= step_stepped;
    s5_clip_q    <= s4_clip_q;
    s5_code_q    <= s4_code_q;
  end

  // S6 RE-CENTRING CLAMP AND CODE CHANGE
  wire signed [DIFF_W-1:0] s5_lo_wide;
  wire signed [DIFF_W-1:0] s5_hi_wide;
  wire signed [DIFF_W-1:0] s5_raised;
  wire signed [DIFF_W-1:0] s5_limited;
  wire signed [ ACC_W-1:0] s5_result;
  wire signed [  CODE_W:0] s5_code_diff;
  /* verilator lint_off UNUSEDSIGNAL */
  // The magnitude of a change of two 6-bit codes is at most 63.
  wire signed [  CODE_W:0] s5_code_negated;
  /* verilator lint_on UNUSEDSIGNAL */

  assign s5_lo_wide = {step_lo_acc[ACC_W-1], step_lo_acc};
  assign s5_hi_wide = {step_hi_acc[ACC_W-1], step_hi_acc};
  assign s5_raised = (s5_diff_q < s5_lo_wide) ? s5_lo_wide : s5_diff_q;
  assign s5_limited = (s5_raised > s5_hi_wide) ? s5_hi_wide : s5_raised;
  assign s5_result = step_recentre ? s5_limited[ACC_W-1:0] : s5_stepped_q;
  assign s5_code_diff = {s5_result[ACC_W-1], s5_result[ACC_W-1-:CODE_W]} - {s5_code_q[CODE_W-1], s5_code_q};
  assign s5_code_negated = -s5_code_diff;

  always @(posedge clk) begin
    step_result <= s5_result;
    step_clip <= s5_clip_q || (step_recentre && (s5_limited != s5_diff_q));
    step_at_bound <= (s5_result == step_lo_acc) || (s5_result == step_hi_acc);
    step_changed <= s5_code_diff != {(CODE_W + 1) {1'b0}};
    step_code_step <= s5_code_diff[CODE_W] ? s5_code_negated[CODE_W-1:0] : s5_code_diff[CODE_W-1:0];
  end

endmodule

`default_nettype wire
