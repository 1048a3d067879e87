// Shadow, committed and bound registers of one coefficient.

`default_nettype none

module erx_csr_coef #(
    parameter integer COEF_W       = 10,
    parameter integer COEF_SIGNED  = 1,
    parameter integer SHADOW_RESET = 0,
    parameter integer LO_RESET     = -512,
    parameter integer HI_RESET     = 511
) (
    clk,
    rst_n,
    coef_shadow_write,
    coef_bound_write,
    coef_write_data,
    coef_write_mask,
    coef_edit,
    coef_shadow,
    coef_committed,
    coef_lo,
    coef_hi,
    coef_shadow_read,
    coef_bound_read
);

  /* verilator lint_off UNUSEDPARAM */  // shared include, only some constants are used here
  `include "erx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DATA_W = 32;
  localparam integer HALF_W = DATA_W / 2;
  localparam integer HI_LSB = HALF_W;
  localparam [COEF_W-1:0] SHADOW_INIT = SHADOW_RESET[COEF_W-1:0];
  localparam [COEF_W-1:0] LO_INIT = LO_RESET[COEF_W-1:0];
  localparam [COEF_W-1:0] HI_INIT = HI_RESET[COEF_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire coef_shadow_write;
  input wire coef_bound_write;
  /* verilator lint_off UNUSEDSIGNAL */  // bits above the fields are dropped on write
  input wire [DATA_W-1:0] coef_write_data;
  input wire [DATA_W-1:0] coef_write_mask;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire coef_edit;  // CTRL.SHADOW_EDIT
  output wire [ERX_TAP_W-1:0] coef_shadow;
  output wire [ERX_TAP_W-1:0] coef_committed;
  output wire [ERX_TAP_W-1:0] coef_lo;
  output wire [ERX_TAP_W-1:0] coef_hi;
  output wire [DATA_W-1:0] coef_shadow_read;
  output wire [DATA_W-1:0] coef_bound_read;

  reg  [COEF_W-1:0] coef_shadow_q;
  reg  [COEF_W-1:0] coef_committed_q;
  reg  [COEF_W-1:0] coef_lo_q;
  reg  [COEF_W-1:0] coef_hi_q;

  wire [COEF_W-1:0] coef_lo_data;
  wire [COEF_W-1:0] coef_lo_mask;
  wire [COEF_W-1:0] coef_hi_data;
  wire [COEF_W-1:0] coef_hi_mask;

  // WRITES
  assign coef_lo_data = coef_write_data[COEF_W-1:0];
  assign coef_lo_mask = coef_write_mask[COEF_W-1:0];
  assign coef_hi_data = coef_write_data[HI_LSB+:COEF_W];
  assign coef_hi_mask = coef_write_mask[HI_LSB+:COEF_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_shadow_q <= SHADOW_INIT;
      coef_lo_q     <= LO_INIT;
      coef_hi_q     <= HI_INIT;
    end else begin
      if (coef_shadow_write) begin
        coef_shadow_q <= (coef_shadow_q & ~coef_lo_mask) | (coef_lo_data & coef_lo_mask);
      end
      if (coef_bound_write) begin
        coef_lo_q <= (coef_lo_q & ~coef_lo_mask) | (coef_lo_data & coef_lo_mask);
        coef_hi_q <= (coef_hi_q & ~coef_hi_mask) | (coef_hi_data & coef_hi_mask);
      end
    end
  end

  // COMMITTED COPY
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_committed_q <= SHADOW_INIT;
    end else if (!coef_edit) begin
      coef_committed_q <= coef_shadow_q;
    end
  end

  // EXTENSION
  // The sign bit is replicated together with itself, so a 10-bit field needs no empty
  // replication.
  generate
    if (COEF_SIGNED != 0) begin : g_signed
      assign coef_shadow = {
        {(ERX_TAP_W - COEF_W + 1) {coef_shadow_q[COEF_W-1]}}, coef_shadow_q[COEF_W-2:0]
      };
      assign coef_committed = {
        {(ERX_TAP_W - COEF_W + 1) {coef_committed_q[COEF_W-1]}}, coef_committed_q[COEF_W-2:0]
      };
      assign coef_lo = {{(ERX_TAP_W - COEF_W + 1) {coef_lo_q[COEF_W-1]}}, coef_lo_q[COEF_W-2:0]};
      assign coef_hi = {{(ERX_TAP_W - COEF_W + 1) {coef_hi_q[COEF_W-1]}}, coef_hi_q[COEF_W-2:0]};
      assign coef_shadow_read = {
        {(DATA_W - COEF_W + 1) {coef_shadow_q[COEF_W-1]}}, coef_shadow_q[COEF_W-2:0]
      };
    end else begin : g_unsigned
      assign coef_shadow = {{(ERX_TAP_W - COEF_W) {1'b0}}, coef_shadow_q};
      assign coef_committed = {{(ERX_TAP_W - COEF_W) {1'b0}}, coef_committed_q};
      assign coef_lo = {{(ERX_TAP_W - COEF_W) {1'b0}}, coef_lo_q};
      assign coef_hi = {{(ERX_TAP_W - COEF_W) {1'b0}}, coef_hi_q};
      assign coef_shadow_read = {{(DATA_W - COEF_W) {1'b0}}, coef_shadow_q};
    end
  endgenerate

  // Each bound reads back extended to its 10-bit register field.
  assign coef_bound_read = {
    {(HALF_W - ERX_TAP_W) {1'b0}}, coef_hi, {(HALF_W - ERX_TAP_W) {1'b0}}, coef_lo
  };

endmodule

`default_nettype wire
