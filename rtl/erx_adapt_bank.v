// Active bank with LOAD, discard window, epoch, snapshot and the update edge.
`default_nettype none

module erx_adapt_bank #(
    parameter integer COUNT_W = 5
) (
    clk,
    rst_n,
    soft_rst,
    csr_shadow,
    csr_committed,
    csr_bound_lo,
    csr_bound_hi,
    csr_freeze,
    csr_ctrl,
    csr_mu_cfg,
    csr_load,
    csr_capture,
    seq_load,
    seq_main_cursor,
    seq_hold,
    seq_tap_en,
    seq_alpha_en,
    seq_level_en,
    seq_thr_en,
    seq_gain_track,
    adp_valid_s27,
    adp_off_zero_s27,
    adp_tap_pos_s27,
    adp_tap_neg_s27,
    adp_tap_mag_s27,
    adp_alpha_pos_s27,
    adp_alpha_neg_s27,
    adp_alpha_mag_s27,
    adp_level_pos_s27,
    adp_level_neg_s27,
    adp_level_mag_s27,
    adp_bank,
    adp_epoch,
    adp_snapshot,
    adp_pin_ok,
    adp_clip_count
);
  /* verilator lint_off UNUSEDPARAM */
  // Shared headers, most of their names belong to other units.
  `include "erx_params.vh"
  `include "erx_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ADP_CTRL_W = 6;
  localparam integer ADP_MU_CFG_W = 32;
  localparam integer ADP_FIELDS_W = ERX_NCOEF * ERX_TAP_W;  // 10 bits per coefficient
  localparam integer ADP_MU_TAP_LSB = 0;
  localparam integer ADP_MU_ALPHA_LSB = 4;
  localparam integer ADP_MU_LEVEL_LSB = 8;
  localparam integer ADP_MU_THR_LSB = 12;
  localparam integer ADP_MU_TRACK_LSB = 16;  // tracking set above the acquisition set
  localparam integer ADP_THRS = ERX_STATES - 1;
  localparam integer ADP_DISCARD_W = 5;
  localparam integer ADP_CLIP_W = 5;
  localparam integer ADP_TAP_INDEX_W = $clog2(ERX_TAPS);
  localparam integer ADP_COEF_INDEX_W = $clog2(ERX_NCOEF);
  localparam [COUNT_W-1:0] ADP_THR_MAG = 1;  // one step of 2^mu
  localparam [COUNT_W-1:0] ADP_VOTE_MAG = 1;  // the sign of a block sum
  localparam [ADP_DISCARD_W-1:0] ADP_DISCARD_START = ERX_DISCARD[ADP_DISCARD_W-1:0];
  localparam [ERX_VOTE_W-1:0] ADP_VOTE_FULL = ERX_VOTE_DELAY[ERX_VOTE_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire soft_rst;
  input wire [ADP_FIELDS_W-1:0] csr_shadow;
  input wire [ADP_FIELDS_W-1:0] csr_committed;
  input wire [ADP_FIELDS_W-1:0] csr_bound_lo;
  input wire [ADP_FIELDS_W-1:0] csr_bound_hi;
  input wire [ERX_NCOEF-1:0] csr_freeze;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only ADAPT_HOLD and PIN_EN of CTRL and the mu fields and tracking bits of
  // CFG_MU are read.
  input wire [ADP_CTRL_W-1:0] csr_ctrl;
  input wire [ADP_MU_CFG_W-1:0] csr_mu_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire csr_load;
  input wire csr_capture;
  input wire seq_load;
  input wire [ERX_MCUR_W-1:0] seq_main_cursor;
  input wire seq_hold;
  input wire seq_tap_en;
  input wire seq_alpha_en;
  input wire seq_level_en;
  input wire seq_thr_en;
  input wire seq_gain_track;
  input wire adp_valid_s27;
  input wire adp_off_zero_s27;  // OFF of the block's cycle b + 25 was 0
  input wire [ERX_TAPS-1:0] adp_tap_pos_s27;
  input wire [ERX_TAPS-1:0] adp_tap_neg_s27;
  input wire [ERX_TAPS*COUNT_W-1:0] adp_tap_mag_s27;
  input wire adp_alpha_pos_s27;
  input wire adp_alpha_neg_s27;
  input wire [COUNT_W-1:0] adp_alpha_mag_s27;
  input wire [ERX_STATES-1:0] adp_level_pos_s27;
  input wire [ERX_STATES-1:0] adp_level_neg_s27;
  input wire [ERX_STATES*COUNT_W-1:0] adp_level_mag_s27;
  output wire [ERX_BANK_W-1:0] adp_bank;  // A[c]
  output reg adp_epoch;
  output reg [ERX_BANK_W-1:0] adp_snapshot;
  output wire adp_pin_ok;
  output wire [ADP_CLIP_W-1:0] adp_clip_count;

  genvar coef;

  // LOAD
  // The software LOAD copies the shadow bank and wins over the automatic one.
  wire adp_load_req;
  wire [ADP_FIELDS_W-1:0] adp_load_fields;

  assign adp_load_req = csr_load | seq_load;
  assign adp_load_fields = csr_load ? csr_shadow : csr_committed;

  // DISCARD WINDOW
  // Every LOAD restarts the count, so updates computed from blocks that read
  // the old bank never reach the new one.
  reg [ADP_DISCARD_W-1:0] adp_discard_count;
  wire adp_discard;

  assign adp_discard = |adp_discard_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adp_discard_count <= {ADP_DISCARD_W{1'b0}};
    end else if (soft_rst) begin
      adp_discard_count <= {ADP_DISCARD_W{1'b0}};
    end else if (adp_load_req) begin
      adp_discard_count <= ADP_DISCARD_START;
    end else if (adp_discard) begin
      adp_discard_count <= adp_discard_count - 1'b1;
    end
  end

  // EPOCH
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adp_epoch <= 1'b0;
    end else if (soft_rst) begin
      adp_epoch <= 1'b0;
    end else if (adp_load_req) begin
      adp_epoch <= ~adp_epoch;
    end
  end

  // SNAPSHOT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adp_snapshot <= {ERX_BANK_W{1'b0}};
    end else if (soft_rst) begin
      adp_snapshot <= {ERX_BANK_W{1'b0}};
    end else if (csr_capture) begin
      adp_snapshot <= adp_bank;
    end
  end

  // UPDATE ENABLES
  wire adp_hold;
  wire adp_update;
  wire [ERX_MU_W-1:0] adp_mu_tap_acq = csr_mu_cfg[ADP_MU_TAP_LSB+:ERX_MU_W];
  wire [ERX_MU_W-1:0] adp_mu_alpha_acq = csr_mu_cfg[ADP_MU_ALPHA_LSB+:ERX_MU_W];
  wire [ERX_MU_W-1:0] adp_mu_level_acq = csr_mu_cfg[ADP_MU_LEVEL_LSB+:ERX_MU_W];
  wire [ERX_MU_W-1:0] adp_mu_thr_acq = csr_mu_cfg[ADP_MU_THR_LSB+:ERX_MU_W];
  wire [ERX_MU_W-1:0] adp_mu_tap_trk = csr_mu_cfg[ADP_MU_TRACK_LSB+ADP_MU_TAP_LSB+:ERX_MU_W];
  wire [ERX_MU_W-1:0] adp_mu_alpha_trk = csr_mu_cfg[ADP_MU_TRACK_LSB+ADP_MU_ALPHA_LSB+:ERX_MU_W];
  wire [ERX_MU_W-1:0] adp_mu_level_trk = csr_mu_cfg[ADP_MU_TRACK_LSB+ADP_MU_LEVEL_LSB+:ERX_MU_W];
  wire [ERX_MU_W-1:0] adp_mu_thr_trk = csr_mu_cfg[ADP_MU_TRACK_LSB+ADP_MU_THR_LSB+:ERX_MU_W];

  assign adp_hold   = seq_hold | csr_ctrl[ERX_CTRL_ADAPT_HOLD];
  assign adp_update = adp_valid_s27 & ~adp_hold & ~adp_discard & ~adp_load_req;

  // VOTE DELAY
  // V counts the edges with the tracking gain set, so the taps can follow
  // the pin's ramp with the plain sums before the votes slow them.
  reg [ERX_VOTE_W-1:0] adp_vote_count;
  wire adp_vote_ready;

  assign adp_vote_ready = (adp_vote_count == ADP_VOTE_FULL);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adp_vote_count <= {ERX_VOTE_W{1'b0}};
    end else if (soft_rst) begin
      adp_vote_count <= {ERX_VOTE_W{1'b0}};
    end else if (!seq_gain_track) begin
      adp_vote_count <= {ERX_VOTE_W{1'b0}};
    end else if (!adp_vote_ready) begin
      adp_vote_count <= adp_vote_count + 1'b1;
    end
  end

  // TRACKING VOTES AND SLOW ALPHA
  // The votes are set up from registers alone. The tracking bit is a late
  // decode of the sequencer state, so it only picks between the acquisition
  // and the tracking result in each accumulator.
  wire adp_vote_on;
  wire adp_tap_vote_trk;
  wire adp_alpha_vote_trk;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read by the bound checkers only.
  wire adp_tap_vote;
  wire adp_alpha_vote;
  /* verilator lint_on UNUSEDSIGNAL */
  wire adp_alpha_skip;  // alpha sits out a block with OFF other than 0

  assign adp_vote_on = seq_gain_track & adp_vote_ready;
  assign adp_tap_vote_trk = adp_vote_ready & csr_mu_cfg[ERX_MU_TAP_VOTE_TRK];
  assign adp_alpha_vote_trk = adp_vote_ready & csr_mu_cfg[ERX_MU_ALPHA_VOTE_TRK];
  assign adp_tap_vote = seq_gain_track & adp_tap_vote_trk;
  assign adp_alpha_vote = seq_gain_track & adp_alpha_vote_trk;
  assign adp_alpha_skip = adp_vote_on & csr_mu_cfg[ERX_MU_ALPHA_SLOW_TRK] & ~adp_off_zero_s27;

  // STEPS IN BANK ORDER
  // Taps move against the correlation sum. Thresholds take one step towards
  // the midpoint of their levels in the bank as it stands now.
  wire [ERX_NCOEF-1:0] adp_group_en;
  wire [ERX_NCOEF-1:0] adp_step_up;
  wire [ERX_NCOEF-1:0] adp_step_down;
  wire [ERX_NCOEF*COUNT_W-1:0] adp_step_mag;
  wire [ERX_NCOEF*ERX_MU_W-1:0] adp_step_mu;
  wire [ERX_NCOEF*COUNT_W-1:0] adp_track_mag;
  wire [ERX_NCOEF*ERX_MU_W-1:0] adp_track_mu;
  wire [ERX_NCOEF*ERX_COEF_ACC_W-1:0] adp_acc;
  wire [ERX_NCOEF-1:0] adp_clip;
  wire [ERX_NCOEF-1:0] adp_coef_write;

  generate
    for (coef = ERX_K_TAP0; coef < ERX_K_TAP0 + ERX_TAPS; coef = coef + 1) begin : g_tap_step
      assign adp_group_en[coef] = seq_tap_en;
      assign adp_step_up[coef] = adp_tap_neg_s27[coef-ERX_K_TAP0];
      assign adp_step_down[coef] = adp_tap_pos_s27[coef-ERX_K_TAP0];
      assign adp_step_mag[coef*COUNT_W+:COUNT_W] =
          adp_tap_mag_s27[(coef-ERX_K_TAP0)*COUNT_W+:COUNT_W];
      assign adp_step_mu[coef*ERX_MU_W+:ERX_MU_W] = adp_mu_tap_acq;
      assign adp_track_mag[coef*COUNT_W+:COUNT_W] =
          adp_tap_vote_trk ? ADP_VOTE_MAG : adp_tap_mag_s27[(coef-ERX_K_TAP0)*COUNT_W+:COUNT_W];
      assign adp_track_mu[coef*ERX_MU_W+:ERX_MU_W] = adp_mu_tap_trk;
    end

    for (coef = ERX_K_THR0; coef < ERX_K_THR0 + ADP_THRS; coef = coef + 1) begin : g_thr_step
      localparam integer LOW = ERX_K_LVL0 + coef - ERX_K_THR0;

      wire signed [ERX_LVL_W-1:0] adp_thr;
      wire signed [ERX_LVL_W-1:0] adp_level_low;
      wire signed [ERX_LVL_W-1:0] adp_level_high;
      wire signed [  ERX_LVL_W:0] adp_level_sum;
      wire signed [  ERX_LVL_W:0] adp_thr_gap;

      assign adp_thr = adp_acc[coef*ERX_COEF_ACC_W+ERX_LVL_FRAC+:ERX_LVL_W];
      assign adp_level_low = adp_acc[LOW*ERX_COEF_ACC_W+ERX_LVL_FRAC+:ERX_LVL_W];
      assign adp_level_high = adp_acc[(LOW+1)*ERX_COEF_ACC_W+ERX_LVL_FRAC+:ERX_LVL_W];
      assign adp_level_sum = adp_level_low + adp_level_high;
      assign adp_thr_gap = (adp_level_sum >>> 1) - adp_thr;

      assign adp_group_en[coef] = seq_thr_en;
      assign adp_step_up[coef] = ~adp_thr_gap[ERX_LVL_W] & (|adp_thr_gap);
      assign adp_step_down[coef] = adp_thr_gap[ERX_LVL_W];
      assign adp_step_mag[coef*COUNT_W+:COUNT_W] = ADP_THR_MAG;
      assign adp_step_mu[coef*ERX_MU_W+:ERX_MU_W] = adp_mu_thr_acq;
      assign adp_track_mag[coef*COUNT_W+:COUNT_W] = ADP_THR_MAG;
      assign adp_track_mu[coef*ERX_MU_W+:ERX_MU_W] = adp_mu_thr_trk;
    end

    assign adp_group_en[ERX_K_ALPHA] = seq_alpha_en;
    assign adp_step_up[ERX_K_ALPHA] = adp_alpha_pos_s27;
    assign adp_step_down[ERX_K_ALPHA] = adp_alpha_neg_s27;
    assign adp_step_mag[ERX_K_ALPHA*COUNT_W+:COUNT_W] = adp_alpha_mag_s27;
    assign adp_step_mu[ERX_K_ALPHA*ERX_MU_W+:ERX_MU_W] = adp_mu_alpha_acq;
    assign adp_track_mag[ERX_K_ALPHA*COUNT_W+:COUNT_W] =
        adp_alpha_vote_trk ? ADP_VOTE_MAG : adp_alpha_mag_s27;
    assign adp_track_mu[ERX_K_ALPHA*ERX_MU_W+:ERX_MU_W] = adp_mu_alpha_trk;

    for (coef = ERX_K_LVL0; coef < ERX_K_LVL0 + ERX_STATES; coef = coef + 1) begin : g_level_step
      assign adp_group_en[coef] = seq_level_en;
      assign adp_step_up[coef] = adp_level_pos_s27[coef-ERX_K_LVL0];
      assign adp_step_down[coef] = adp_level_neg_s27[coef-ERX_K_LVL0];
      assign adp_step_mag[coef*COUNT_W+:COUNT_W] =
          adp_level_mag_s27[(coef-ERX_K_LVL0)*COUNT_W+:COUNT_W];
      assign adp_step_mu[coef*ERX_MU_W+:ERX_MU_W] = adp_mu_level_acq;
      assign adp_track_mag[coef*COUNT_W+:COUNT_W] =
          adp_level_mag_s27[(coef-ERX_K_LVL0)*COUNT_W+:COUNT_W];
      assign adp_track_mu[coef*ERX_MU_W+:ERX_MU_W] = adp_mu_level_trk;
    end
  endgenerate

  // A skipped alpha is not written at all, so it neither moves nor clips.
  wire [ERX_NCOEF-1:0] adp_skip;

  assign adp_skip = {{(ERX_NCOEF - ERX_K_ALPHA - 1) {1'b0}}, adp_alpha_skip, {ERX_K_ALPHA{1'b0}}};
  assign adp_coef_write = {ERX_NCOEF{adp_update}} & adp_group_en & ~csr_freeze & ~adp_skip;

  // ACCUMULATORS
  generate
    for (coef = 0; coef < ERX_NCOEF; coef = coef + 1) begin : g_coef
      localparam integer IS_ALPHA = (coef == ERX_K_ALPHA) ? 1 : 0;
      localparam integer IS_TAP = (coef < ERX_K_TAP0 + ERX_TAPS) ? 1 : 0;
      localparam integer FIELD_W =
          (IS_TAP != 0) ? ERX_TAP_W : ((IS_ALPHA != 0) ? ERX_ALPHA_W : ERX_LVL_W);
      localparam integer FRAC =
          (IS_TAP != 0) ? ERX_TAP_FRAC : ((IS_ALPHA != 0) ? ERX_ALPHA_FRAC : ERX_LVL_FRAC);
      localparam integer PRESET =
          (coef == ERX_PRESET_MAIN_TAP) ? ERX_PRESET_MAIN_VAL :
          (coef == ERX_K_THR0) ? ERX_PRESET_THR0 :
          (coef == ERX_K_THR0 + 1) ? ERX_PRESET_THR1 :
          (coef == ERX_K_THR0 + 2) ? ERX_PRESET_THR2 :
          (coef == ERX_K_LVL0) ? ERX_PRESET_LVL0 :
          (coef == ERX_K_LVL0 + 1) ? ERX_PRESET_LVL1 :
          (coef == ERX_K_LVL0 + 2) ? ERX_PRESET_LVL2 :
          (coef == ERX_K_LVL0 + 3) ? ERX_PRESET_LVL3 : 0;

      /* verilator lint_off UNUSEDSIGNAL */
      // Fields narrower than 10 bits arrive extended and use their low bits.
      wire [ERX_TAP_W-1:0] adp_load_word = adp_load_fields[coef*ERX_TAP_W+:ERX_TAP_W];
      wire [ERX_TAP_W-1:0] adp_lo_word = csr_bound_lo[coef*ERX_TAP_W+:ERX_TAP_W];
      wire [ERX_TAP_W-1:0] adp_hi_word = csr_bound_hi[coef*ERX_TAP_W+:ERX_TAP_W];
      /* verilator lint_on UNUSEDSIGNAL */

      erx_adapt_coef #(
          .FIELD_W(FIELD_W),
          .FRAC   (FRAC),
          .ALPHA  (IS_ALPHA),
          .PRESET (PRESET),
          .COUNT_W(COUNT_W)
      ) u_coef (
          .clk              (clk),
          .rst_n            (rst_n),
          .soft_rst         (soft_rst),
          .coef_load        (adp_load_req),
          .coef_load_field  (adp_load_word[FIELD_W-1:0]),
          .coef_write       (adp_coef_write[coef]),
          .coef_up          (adp_step_up[coef]),
          .coef_down        (adp_step_down[coef]),
          .coef_mag         (adp_step_mag[coef*COUNT_W+:COUNT_W]),
          .coef_mu          (adp_step_mu[coef*ERX_MU_W+:ERX_MU_W]),
          .coef_track       (seq_gain_track),
          .coef_track_mag   (adp_track_mag[coef*COUNT_W+:COUNT_W]),
          .coef_track_mu    (adp_track_mu[coef*ERX_MU_W+:ERX_MU_W]),
          .coef_track_centre((IS_ALPHA != 0) ? adp_alpha_vote_trk : 1'b0),
          .coef_bound_lo    (adp_lo_word[FIELD_W-1:0]),
          .coef_bound_hi    (adp_hi_word[FIELD_W-1:0]),
          .coef_acc         (adp_acc[coef*ERX_COEF_ACC_W+:ERX_COEF_ACC_W]),
          .coef_clip        (adp_clip[coef])
      );
    end
  endgenerate

  assign adp_bank = adp_acc;

  erx_popcount #(
      .N      (ERX_NCOEF),
      .COUNT_W(ADP_CLIP_W)
  ) u_clip_count (
      .flags(adp_clip),
      .count(adp_clip_count)
  );

  // PIN CONDITION
  // Tap m - 1 of the bank in this cycle, against its own bounds and freeze bit. The
  // gate and the bounds are registered from the cycle before, so that no input of the
  // unit reaches the CDR in the same cycle. The tap itself is read from the bank of
  // this cycle, so a tap that reaches a bound stops the pin at once.
  reg adp_pin_gate;
  reg [ADP_TAP_INDEX_W-1:0] adp_pin_tap;
  reg [ERX_TAP_W-1:0] adp_pin_lo;
  reg [ERX_TAP_W-1:0] adp_pin_hi;
  wire [ADP_TAP_INDEX_W-1:0] adp_pin_tap_d;
  wire [ADP_COEF_INDEX_W-1:0] adp_pin_index_d;
  wire [ERX_TAP_W-1:0] adp_pin_coef;

  assign adp_pin_tap_d   = {{(ADP_TAP_INDEX_W - ERX_MCUR_W) {1'b0}}, seq_main_cursor} - 1'b1;
  assign adp_pin_index_d = {{(ADP_COEF_INDEX_W - ADP_TAP_INDEX_W) {1'b0}}, adp_pin_tap_d};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adp_pin_gate <= 1'b0;
      adp_pin_tap  <= {ADP_TAP_INDEX_W{1'b0}};
      adp_pin_lo   <= {ERX_TAP_W{1'b0}};
      adp_pin_hi   <= {ERX_TAP_W{1'b0}};
    end else if (soft_rst) begin
      adp_pin_gate <= 1'b0;
      adp_pin_tap  <= {ADP_TAP_INDEX_W{1'b0}};
      adp_pin_lo   <= {ERX_TAP_W{1'b0}};
      adp_pin_hi   <= {ERX_TAP_W{1'b0}};
    end else begin
      adp_pin_gate <= csr_ctrl[ERX_CTRL_PIN_EN] & seq_tap_en & ~seq_hold &
          ~csr_ctrl[ERX_CTRL_ADAPT_HOLD] & ~csr_freeze[adp_pin_index_d];
      adp_pin_tap <= adp_pin_tap_d;
      adp_pin_lo <= csr_bound_lo[adp_pin_tap_d*ERX_TAP_W+:ERX_TAP_W];
      adp_pin_hi <= csr_bound_hi[adp_pin_tap_d*ERX_TAP_W+:ERX_TAP_W];
    end
  end

  assign adp_pin_coef = adp_acc[adp_pin_tap*ERX_COEF_ACC_W+ERX_TAP_FRAC+:ERX_TAP_W];
  assign adp_pin_ok   = adp_pin_gate & (adp_pin_coef != adp_pin_lo) & (adp_pin_coef != adp_pin_hi);

endmodule

`default_nettype wire
