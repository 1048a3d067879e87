// One copy of the FFE taps and cursor alignment, shared by a group of symbol slices.
`default_nettype none

module erx_ffe_tap_replica (
    clk,
    rst_n,
    soft_rst,
    ffe_bank_taps,
    ffe_align_s0,
    ffe_taps_s1,
    ffe_align_s1
);
  /* verilator lint_off UNUSEDPARAM */
  // Shared headers, most of their names belong to other units.
  `include "erx_params.vh"
  `include "erx_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer FFE_TAPS_W = ERX_TAPS * ERX_TAP_W;
  localparam integer FFE_ALIGN_W = $clog2(ERX_MCUR_MAX - ERX_MCUR_MIN + 1);
  localparam [ERX_MCUR_W-1:0] FFE_MCUR_RESET = ERX_RST_CFG_FFE[ERX_MCUR_W-1:0];
  localparam [ERX_MCUR_W-1:0] FFE_ALIGN_FULL = FFE_MCUR_RESET - ERX_MCUR_MIN[ERX_MCUR_W-1:0];
  localparam [FFE_ALIGN_W-1:0] FFE_ALIGN_RESET = FFE_ALIGN_FULL[FFE_ALIGN_W-1:0];
  localparam [ERX_TAP_W-1:0] FFE_MAIN_PRESET = ERX_PRESET_MAIN_VAL[ERX_TAP_W-1:0];
  localparam [FFE_TAPS_W-1:0] FFE_TAP_PRESET = {
    {(FFE_TAPS_W - ERX_TAP_W) {1'b0}}, FFE_MAIN_PRESET
  } << (ERX_PRESET_MAIN_TAP * ERX_TAP_W);

  input wire clk;
  input wire rst_n;
  input wire soft_rst;
  input wire [FFE_TAPS_W-1:0] ffe_bank_taps;  // taps of A[c]
  input wire [FFE_ALIGN_W-1:0] ffe_align_s0;  // m - 2 of cycle c
  output reg [FFE_TAPS_W-1:0] ffe_taps_s1;  // taps of A[c - 1]
  output reg [FFE_ALIGN_W-1:0] ffe_align_s1;  // m - 2 of cycle c - 1

  // Reset to the presets, so the copy always equals the bank one cycle earlier.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ffe_taps_s1 <= FFE_TAP_PRESET;
    end else if (soft_rst) begin
      ffe_taps_s1 <= FFE_TAP_PRESET;
    end else begin
      ffe_taps_s1 <= ffe_bank_taps;
    end
  end

  // CURSOR COPY
  // The main cursor selects a sample in every tap of every symbol, so each
  // group takes a registered copy to keep the fan-out inside one cycle. The
  // copy lags the sequencer by a cycle, which only matters while it is idle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ffe_align_s1 <= FFE_ALIGN_RESET;
    end else if (soft_rst) begin
      ffe_align_s1 <= FFE_ALIGN_RESET;
    end else begin
      ffe_align_s1 <= ffe_align_s0;
    end
  end

endmodule

`default_nettype wire
