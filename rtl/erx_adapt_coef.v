// One accumulator of the active bank with LOAD, bounded update and clip flag.
`default_nettype none

module erx_adapt_coef #(
    parameter integer FIELD_W = 10,  // coefficient field width
    parameter integer FRAC = 6,  // fraction bits below the field
    parameter integer ALPHA = 0,  // 1 for the unsigned alpha accumulator
    parameter integer PRESET = 0,  // reset value in coefficient units
    parameter integer COUNT_W = 5
) (
    clk,
    rst_n,
    soft_rst,
    coef_load,
    coef_load_field,
    coef_write,
    coef_up,
    coef_down,
    coef_mag,
    coef_mu,
    coef_track,
    coef_track_mag,
    coef_track_mu,
    coef_track_centre,
    coef_bound_lo,
    coef_bound_hi,
    coef_acc,
    coef_clip
);
  /* verilator lint_off UNUSEDPARAM */
  // Shared header, most of its names belong to other units.
  `include "erx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer COEF_RAW_W = ERX_COEF_ACC_W + 2;
  localparam integer COEF_STEP_W = COUNT_W + (1 << ERX_MU_W) - 1;
  localparam integer COEF_EXT_W = COEF_RAW_W - FIELD_W - FRAC;
  localparam integer COEF_RESET_VALUE = PRESET * (1 << FRAC);
  localparam [ERX_COEF_ACC_W-1:0] COEF_RESET = COEF_RESET_VALUE[ERX_COEF_ACC_W-1:0];
  localparam [FIELD_W-1:0] COEF_ALPHA_MAX = ERX_ALPHA_MAX[FIELD_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire soft_rst;
  input wire coef_load;
  input wire [FIELD_W-1:0] coef_load_field;
  input wire coef_write;  // write the bounded update at this edge
  input wire coef_up;
  input wire coef_down;
  input wire [COUNT_W-1:0] coef_mag;
  input wire [ERX_MU_W-1:0] coef_mu;
  input wire coef_track;  // take the tracking step
  input wire [COUNT_W-1:0] coef_track_mag;
  input wire [ERX_MU_W-1:0] coef_track_mu;
  input wire coef_track_centre;  // a tracking result in a new code lands in its middle
  input wire [FIELD_W-1:0] coef_bound_lo;
  input wire [FIELD_W-1:0] coef_bound_hi;
  output reg [ERX_COEF_ACC_W-1:0] coef_acc;
  output reg coef_clip;  // the last edge wrote a limited result

  // ACCUMULATOR BOUNDS
  // Alpha is unsigned and both of its bounds are limited to 48.
  wire [FIELD_W-1:0] coef_lo_field;
  wire [FIELD_W-1:0] coef_hi_field;
  wire signed [COEF_RAW_W-1:0] coef_lo;
  wire signed [COEF_RAW_W-1:0] coef_hi;
  wire signed [COEF_RAW_W-1:0] coef_base;

  generate
    if (ALPHA != 0) begin : g_unsigned
      assign coef_lo_field = (coef_bound_lo > COEF_ALPHA_MAX) ? COEF_ALPHA_MAX : coef_bound_lo;
      assign coef_hi_field = (coef_bound_hi > COEF_ALPHA_MAX) ? COEF_ALPHA_MAX : coef_bound_hi;
      assign coef_lo = {{COEF_EXT_W{1'b0}}, coef_lo_field, {FRAC{1'b0}}};
      assign coef_hi = {{COEF_EXT_W{1'b0}}, coef_hi_field, {FRAC{1'b1}}};
      assign coef_base = {2'b00, coef_acc};
    end else begin : g_signed
      assign coef_lo_field = coef_bound_lo;
      assign coef_hi_field = coef_bound_hi;
      assign coef_lo = {{COEF_EXT_W{coef_lo_field[FIELD_W-1]}}, coef_lo_field, {FRAC{1'b0}}};
      assign coef_hi = {{COEF_EXT_W{coef_hi_field[FIELD_W-1]}}, coef_hi_field, {FRAC{1'b1}}};
      assign coef_base = {{2{coef_acc[ERX_COEF_ACC_W-1]}}, coef_acc};
    end
  endgenerate

  // CANDIDATES
  // Both step directions of the acquisition and the tracking step are
  // bounded in parallel, so the late direction and the late tracking bit only
  // drive the final selects.
  function signed [COEF_RAW_W-1:0] step;
    input [COUNT_W-1:0] mag;
    input [ERX_MU_W-1:0] mu;
    reg [COEF_STEP_W-1:0] shifted;
    begin
      shifted = {{(COEF_STEP_W - COUNT_W) {1'b0}}, mag} << mu;
      step = {{(COEF_RAW_W - COEF_STEP_W) {1'b0}}, shifted};
    end
  endfunction

  // The upper bound decides when lo > hi.
  function signed [COEF_RAW_W:0] bound;
    input signed [COEF_RAW_W-1:0] value;
    input signed [COEF_RAW_W-1:0] lower;
    input signed [COEF_RAW_W-1:0] upper;
    reg signed [COEF_RAW_W-1:0] raised;
    reg signed [COEF_RAW_W-1:0] limited;
    begin
      raised  = (value < lower) ? lower : value;
      limited = (raised > upper) ? upper : raised;
      bound   = {limited != value, limited};
    end
  endfunction

  wire signed [COEF_RAW_W-1:0] coef_step_acq;
  wire signed [COEF_RAW_W-1:0] coef_step_trk;
  /* verilator lint_off UNUSEDSIGNAL */
  // Bounded results lie inside the accumulator range.
  wire signed [COEF_RAW_W-1:0] coef_new_up_acq;
  wire signed [COEF_RAW_W-1:0] coef_new_down_acq;
  wire signed [COEF_RAW_W-1:0] coef_new_up_trk;
  wire signed [COEF_RAW_W-1:0] coef_new_down_trk;
  wire signed [COEF_RAW_W-1:0] coef_new_hold;
  /* verilator lint_on UNUSEDSIGNAL */
  wire coef_clip_up_acq;
  wire coef_clip_down_acq;
  wire coef_clip_up_trk;
  wire coef_clip_down_trk;
  wire coef_clip_hold;

  assign coef_step_acq = step(coef_mag, coef_mu);
  assign coef_step_trk = step(coef_track_mag, coef_track_mu);

  assign {coef_clip_up_acq, coef_new_up_acq} = bound(coef_base + coef_step_acq, coef_lo, coef_hi);
  assign {coef_clip_down_acq, coef_new_down_acq} = bound(
      coef_base - coef_step_acq, coef_lo, coef_hi
  );
  assign {coef_clip_up_trk, coef_new_up_trk} = bound(coef_base + coef_step_trk, coef_lo, coef_hi);
  assign {coef_clip_down_trk, coef_new_down_trk} = bound(
      coef_base - coef_step_trk, coef_lo, coef_hi
  );
  assign {coef_clip_hold, coef_new_hold} = bound(coef_base, coef_lo, coef_hi);

  reg [ERX_COEF_ACC_W-1:0] coef_next_acq;
  reg [ERX_COEF_ACC_W-1:0] coef_next_trk;
  reg [ERX_COEF_ACC_W-1:0] coef_centred_trk;
  reg coef_clip_acq;
  reg coef_clip_trk;

  always @(*) begin
    if (coef_up) begin
      coef_next_acq = coef_new_up_acq[ERX_COEF_ACC_W-1:0];
      coef_next_trk = coef_new_up_trk[ERX_COEF_ACC_W-1:0];
      coef_clip_acq = coef_clip_up_acq;
      coef_clip_trk = coef_clip_up_trk;
    end else if (coef_down) begin
      coef_next_acq = coef_new_down_acq[ERX_COEF_ACC_W-1:0];
      coef_next_trk = coef_new_down_trk[ERX_COEF_ACC_W-1:0];
      coef_clip_acq = coef_clip_down_acq;
      coef_clip_trk = coef_clip_down_trk;
    end else begin
      coef_next_acq = coef_new_hold[ERX_COEF_ACC_W-1:0];
      coef_next_trk = coef_new_hold[ERX_COEF_ACC_W-1:0];
      coef_clip_acq = coef_clip_hold;
      coef_clip_trk = coef_clip_hold;
    end
  end

  // CODE CENTRING
  // The clip flag belongs to the bounded result before centring.
  always @(*) begin
    coef_centred_trk = coef_next_trk;
    if (coef_track_centre &&
        (coef_next_trk[ERX_COEF_ACC_W-1:FRAC] != coef_acc[ERX_COEF_ACC_W-1:FRAC])) begin
      coef_centred_trk = {coef_next_trk[ERX_COEF_ACC_W-1:FRAC], 1'b1, {(FRAC - 1) {1'b0}}};
    end
  end

  // GAIN SET SELECT
  wire [ERX_COEF_ACC_W-1:0] coef_result;
  wire coef_next_clip;

  assign coef_result = coef_track ? coef_centred_trk : coef_next_acq;
  assign coef_next_clip = coef_track ? coef_clip_trk : coef_clip_acq;

  // ACCUMULATOR
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_acc  <= COEF_RESET;
      coef_clip <= 1'b0;
    end else if (soft_rst) begin
      coef_acc  <= COEF_RESET;
      coef_clip <= 1'b0;
    end else if (coef_load) begin
      coef_acc  <= {coef_load_field, {FRAC{1'b0}}};
      coef_clip <= 1'b0;
    end else begin
      if (coef_write) begin
        coef_acc <= coef_result;
      end
      coef_clip <= coef_write & coef_next_clip;
    end
  end

endmodule

`default_nettype wire
