// AGC integrator, VGA code and signal detect.
`default_nettype none

module erx_adapt_agc #(
    parameter integer NSYM = 128
) (
    clk,
    rst_n,
    soft_rst,
    cap_valid,
    adp_agc_hit_s0,
    adp_los_hit_s0,
    slc_valid,
    slc_d,
    seq_agc_run,
    seq_agc_level_hold,
    csr_agc_cfg,
    csr_los_cfg,
    vga_code,
    adp_agc,
    adp_agc_eval,
    adp_agc_count,
    adp_signal,
    adp_agc_event
);
  /* verilator lint_off UNUSEDPARAM */
  // Shared headers, most of their names belong to other units.
  `include "erx_params.vh"
  `include "erx_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ADP_COUNT_W = 8;  // 0..128 samples of a frame
  localparam integer ADP_FRAME_W = 5;  // blocks of a frame, up to 32 at NSYM = 4
  localparam integer ADP_FRAME_BLOCKS = ERX_AGC_FRAME / NSYM;
  localparam [ADP_FRAME_W-1:0] ADP_FRAME_LAST = ADP_FRAME_BLOCKS[ADP_FRAME_W-1:0] - 1'b1;
  localparam integer ADP_AGC_CFG_W = 30;
  localparam integer ADP_AGC_MAG_LSB = 0;
  localparam integer ADP_LOS_CFG_W = 16;
  localparam integer ADP_AGC_TARGET_LSB = 8;
  localparam integer ADP_MU_AGC_LSB = 16;
  localparam integer ADP_AGC_INIT_LSB = 24;
  localparam integer ADP_LOS_MIN_LSB = 8;
  localparam integer ADP_AGC_FRAC = ERX_AGC_W - ERX_VGA_W;
  localparam [ERX_AGC_W-1:0] ADP_AGC_RESET = {
    ERX_RST_CFG_AGC[ADP_AGC_INIT_LSB+:ERX_VGA_W], {ADP_AGC_FRAC{1'b0}}
  };

  input wire clk;
  input wire rst_n;
  input wire soft_rst;
  input wire cap_valid;
  input wire [NSYM-1:0] adp_agc_hit_s0;  // |x| >= AGC_MAG per sample of word b
  input wire [NSYM-1:0] adp_los_hit_s0;  // |x| >= LOS_MAG per sample of word b
  input wire slc_valid;
  input wire [ERX_D_W*NSYM-1:0] slc_d;
  input wire seq_agc_run;
  input wire seq_agc_level_hold;
  /* verilator lint_off UNUSEDSIGNAL */
  // LOS_MAG feeds the sample flags and AGC_TOL is the sequencer's.
  input wire [ADP_AGC_CFG_W-1:0] csr_agc_cfg;
  input wire [ADP_LOS_CFG_W-1:0] csr_los_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [ERX_VGA_W-1:0] vga_code;
  output wire [ERX_AGC_W-1:0] adp_agc;
  output wire adp_agc_eval;
  output wire [ADP_COUNT_W-1:0] adp_agc_count;
  output reg adp_signal;
  output reg adp_agc_event;

  genvar sym;

  // CONFIGURATION FIELDS
  wire [ADP_COUNT_W-1:0] adp_agc_target;
  wire [ERX_MU_W-1:0] adp_agc_mu;
  wire [ERX_VGA_W-1:0] adp_agc_init;
  wire [ADP_COUNT_W-1:0] adp_los_min;

  assign adp_agc_target = csr_agc_cfg[ADP_AGC_TARGET_LSB+:ADP_COUNT_W];
  assign adp_agc_mu = csr_agc_cfg[ADP_MU_AGC_LSB+:ERX_MU_W];
  assign adp_agc_init = csr_agc_cfg[ADP_AGC_INIT_LSB+:ERX_VGA_W];
  assign adp_los_min = csr_los_cfg[ADP_LOS_MIN_LSB+:ADP_COUNT_W];

  // MAGNITUDE COUNTS OF ADC WORD B
  wire [ADP_COUNT_W-1:0] adp_agc_count_s0;
  wire [ADP_COUNT_W-1:0] adp_los_count_s0;
  reg [ADP_COUNT_W-1:0] adp_los_count_s1;
  reg adp_cap_valid_s1;

  erx_popcount #(
      .N      (NSYM),
      .COUNT_W(ADP_COUNT_W)
  ) u_agc_count (
      .flags(adp_agc_hit_s0),
      .count(adp_agc_count_s0)
  );

  erx_popcount #(
      .N      (NSYM),
      .COUNT_W(ADP_COUNT_W)
  ) u_los_count (
      .flags(adp_los_hit_s0),
      .count(adp_los_count_s0)
  );

  always @(posedge clk) begin
    adp_los_count_s1 <= adp_los_count_s0;
  end

  // The count travels with the AGC_MAG it was made with.
  wire [  ERX_MAG_W-1:0] adp_agc_mag_s0;
  wire [  ERX_MAG_W-1:0] adp_agc_mag_s7;
  wire [ADP_COUNT_W-1:0] adp_agc_count_s7;

  assign adp_agc_mag_s0 = csr_agc_cfg[ADP_AGC_MAG_LSB+:ERX_MAG_W];

  erx_adapt_delay #(
      .WIDTH(ERX_MAG_W + ADP_COUNT_W),
      .DEPTH(ERX_LAT_SLICER)
  ) u_agc_count_delay (
      .clk      (clk),
      .delay_in ({adp_agc_mag_s0, adp_agc_count_s0}),
      .delay_out({adp_agc_mag_s7, adp_agc_count_s7})
  );

  // SIGNAL DETECT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adp_cap_valid_s1 <= 1'b0;
      adp_signal <= 1'b0;
    end else if (soft_rst) begin
      adp_cap_valid_s1 <= 1'b0;
      adp_signal <= 1'b0;
    end else begin
      adp_cap_valid_s1 <= cap_valid;
      adp_signal <= adp_cap_valid_s1 & (adp_los_count_s1 >= adp_los_min);
    end
  end

  // LEVELS PRESENT IN SLICER BLOCK B
  wire [NSYM-1:0] adp_inner_s7;

  generate
    for (sym = 0; sym < NSYM; sym = sym + 1) begin : g_sym
      assign adp_inner_s7[sym] = slc_d[ERX_D_W*sym+1] ^ slc_d[ERX_D_W*sym];
    end
  endgenerate

  // FRAME OF 128 SAMPLES
  // The partial frame holds over invalid blocks and is dropped while the AGC is stopped.
  // A block counted with another AGC_MAG than the frame's drops it and starts a new one.
  reg [ADP_FRAME_W-1:0] adp_frame_blocks;
  reg [ADP_COUNT_W-1:0] adp_frame_count;
  reg [ERX_MAG_W-1:0] adp_frame_mag;
  reg adp_frame_inner;
  reg adp_frame_outer;
  wire adp_agc_block_s7;
  wire adp_frame_restart_s7;
  wire [ADP_FRAME_W-1:0] adp_frame_blocks_s7;
  wire adp_frame_last_s7;
  wire adp_frame_inner_s7;
  wire adp_frame_outer_s7;

  assign adp_agc_block_s7 = slc_valid & seq_agc_run;
  assign adp_frame_restart_s7 = (|adp_frame_blocks) & (adp_agc_mag_s7 != adp_frame_mag);
  assign adp_frame_blocks_s7 = adp_frame_restart_s7 ? {ADP_FRAME_W{1'b0}} : adp_frame_blocks;
  assign adp_frame_last_s7 = adp_frame_blocks_s7 == ADP_FRAME_LAST;
  assign adp_agc_count = (adp_frame_restart_s7 ? {ADP_COUNT_W{1'b0}} : adp_frame_count) +
      adp_agc_count_s7;
  assign adp_frame_inner_s7 = (adp_frame_inner & ~adp_frame_restart_s7) | (|adp_inner_s7);
  assign adp_frame_outer_s7 = (adp_frame_outer & ~adp_frame_restart_s7) | ~(&adp_inner_s7);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adp_frame_blocks <= {ADP_FRAME_W{1'b0}};
      adp_frame_count <= {ADP_COUNT_W{1'b0}};
      adp_frame_mag <= {ERX_MAG_W{1'b0}};
      adp_frame_inner <= 1'b0;
      adp_frame_outer <= 1'b0;
    end else if (soft_rst || !seq_agc_run || (adp_agc_block_s7 && adp_frame_last_s7)) begin
      adp_frame_blocks <= {ADP_FRAME_W{1'b0}};
      adp_frame_count <= {ADP_COUNT_W{1'b0}};
      adp_frame_mag <= {ERX_MAG_W{1'b0}};
      adp_frame_inner <= 1'b0;
      adp_frame_outer <= 1'b0;
    end else if (adp_agc_block_s7) begin
      adp_frame_blocks <= adp_frame_blocks_s7 + 1'b1;
      adp_frame_count <= adp_agc_count;
      adp_frame_mag <= adp_agc_mag_s7;
      adp_frame_inner <= adp_frame_inner_s7;
      adp_frame_outer <= adp_frame_outer_s7;
    end
  end

  // INTEGRATOR
  // The level hold skips the update only, so the sequencer still sees the comparison.
  reg [ERX_AGC_W-1:0] adp_gain;
  wire adp_agc_update;
  wire adp_count_above_s7;
  wire adp_count_below_s7;
  wire [ERX_AGC_W:0] adp_agc_step_s7;
  wire [ERX_AGC_W:0] adp_gain_down_s7;
  wire [ERX_AGC_W:0] adp_gain_up_s7;
  wire adp_gain_limited_s7;
  reg [ERX_AGC_W-1:0] adp_gain_next_s7;

  // The sequencer judges the comparison only in its AGC state, where seq_agc_run is set,
  // so the reported flag leaves the run gate out and takes no path from that port.
  assign adp_agc_eval = slc_valid & adp_frame_last_s7;
  assign adp_agc_update = adp_agc_block_s7 & adp_frame_last_s7 &
      (~seq_agc_level_hold | (adp_frame_inner_s7 & adp_frame_outer_s7));

  assign adp_count_above_s7 = adp_agc_count > adp_agc_target;
  assign adp_count_below_s7 = adp_agc_count < adp_agc_target;
  assign adp_agc_step_s7 = {{ERX_AGC_W{1'b0}}, 1'b1} << adp_agc_mu;
  assign adp_gain_down_s7 = {1'b0, adp_gain} - adp_agc_step_s7;
  assign adp_gain_up_s7 = {1'b0, adp_gain} + adp_agc_step_s7;

  // Bit ERX_AGC_W is the borrow of the decrement and the carry of the increment.
  assign adp_gain_limited_s7 = (adp_count_above_s7 & adp_gain_down_s7[ERX_AGC_W]) |
      (adp_count_below_s7 & adp_gain_up_s7[ERX_AGC_W]);

  always @(*) begin
    if (adp_count_above_s7) begin
      adp_gain_next_s7 = adp_gain_down_s7[ERX_AGC_W] ? {ERX_AGC_W{1'b0}} :
          adp_gain_down_s7[ERX_AGC_W-1:0];
    end else if (adp_count_below_s7) begin
      adp_gain_next_s7 = adp_gain_up_s7[ERX_AGC_W] ? {ERX_AGC_W{1'b1}} :
          adp_gain_up_s7[ERX_AGC_W-1:0];
    end else begin
      adp_gain_next_s7 = adp_gain;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adp_gain <= ADP_AGC_RESET;
      adp_agc_event <= 1'b0;
    end else if (soft_rst) begin
      adp_gain <= {adp_agc_init, {ADP_AGC_FRAC{1'b0}}};
      adp_agc_event <= 1'b0;
    end else begin
      if (adp_agc_update) begin
        adp_gain <= adp_gain_next_s7;
      end
      adp_agc_event <= adp_agc_update & adp_gain_limited_s7;
    end
  end

  assign adp_agc  = adp_gain;
  assign vga_code = adp_gain[ERX_AGC_W-1-:ERX_VGA_W];

endmodule

`default_nettype wire
