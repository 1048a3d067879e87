// Coefficient adaptation: active bank, sign-sign LMS, AGC, signal detect and error statistics.
`default_nettype none

module erx_adapt #(
    parameter integer NSYM = 128
) (
    clk,
    rst_n,
    soft_rst,
    cap_valid,
    cap_data,
    ffe_y_valid,
    ffe_y,
    slc_valid,
    slc_d,
    slc_d_last,
    mlse_valid,
    mlse_d,
    csr_shadow,
    csr_committed,
    csr_bound_lo,
    csr_bound_hi,
    csr_freeze,
    csr_ctrl,
    csr_mu_cfg,
    csr_agc_cfg,
    csr_los_cfg,
    csr_err_threshold,
    csr_load,
    csr_capture,
    seq_load,
    seq_main_cursor,
    seq_decimation,
    seq_target_u,
    seq_hold,
    seq_tap_en,
    seq_alpha_en,
    seq_level_en,
    seq_thr_en,
    seq_gain_track,
    seq_mlse_decisions,
    seq_agc_run,
    seq_agc_level_hold,
    adp_bank,
    adp_epoch,
    adp_pin_ok,
    adp_snapshot,
    vga_code,
    adp_agc,
    adp_agc_eval,
    adp_agc_count,
    adp_signal,
    adp_err_valid,
    adp_err_count,
    adp_snr_count,
    adp_snr_err,
    adp_snr_sig,
    adp_clip_count,
    adp_agc_event
);
  /* verilator lint_off UNUSEDPARAM */
  // Shared header, most of its names belong to other units.
  `include "erx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Lane t serves position 8t + r, where r = OFF mod 8 of the cycle the
  // decisions arrive. Every decimation is a subset of the lanes.
  localparam integer ADP_STRIDE = 8;
  localparam integer ADP_PICK_W = 3;
  localparam integer ADP_LANES = (NSYM + ADP_STRIDE - 1) / ADP_STRIDE;
  localparam integer ADP_COUNT_W = $clog2(ADP_LANES + 1);
  localparam integer ADP_WLO = (ERX_LEAD + NSYM - 1) / NSYM;
  localparam integer ADP_SIGN_W = 2;
  localparam integer ADP_MAG4_W = ERX_ERR4_W - 1;  // |e4| <= 3054
  localparam integer ADP_ESQ_W = 2 * ERX_E4_W - 2;
  localparam integer ADP_PAIRS = ERX_STATES * ERX_STATES;
  localparam integer ADP_CFG_W = 8;  // 8-bit counts, thresholds and statistics
  localparam integer ADP_SNR_W = ERX_SNR_SUM_W;
  localparam integer ADP_CLIP_W = 5;
  localparam integer ADP_FIELDS_W = ERX_NCOEF * ERX_TAP_W;
  localparam integer ADP_CTRL_W = 6;
  localparam integer ADP_MU_CFG_W = 32;
  localparam integer ADP_AGC_CFG_W = 30;
  localparam integer ADP_LOS_CFG_W = 16;
  localparam integer ADP_AGC_MAG_LSB = 0;
  localparam integer ADP_LOS_MAG_LSB = 0;

  // Sample span of a lane: x(n + m - j) for m = 2..5, j = 0..15, r = 0..7.
  localparam integer ADP_X_BEFORE = ERX_TAPS - 1 - ERX_MCUR_MIN;
  localparam integer ADP_X_AFTER = ERX_MCUR_MAX;
  localparam integer ADP_XPICKS = ADP_STRIDE + ERX_MCUR_MAX - ERX_MCUR_MIN;
  localparam integer ADP_XSPAN = ERX_TAPS + ADP_XPICKS - 1;
  localparam integer ADP_XPICK_W = 4;
  localparam integer ADP_WORDS_BEFORE = (ADP_X_BEFORE + NSYM - 1) / NSYM;
  localparam integer ADP_WORDS_AFTER = (ADP_X_AFTER + NSYM - 1) / NSYM;
  localparam integer ADP_WORDS_OLD = ADP_WORDS_BEFORE + ADP_WORDS_AFTER;
  localparam integer ADP_SIGN_WORD_W = ADP_SIGN_W * NSYM;
  localparam integer ADP_WINDOW = (ADP_WORDS_OLD + 1) * NSYM;
  localparam integer ADP_SIGN_DELAY = ERX_LAT_BITS - ADP_WORDS_AFTER;

  // Block validity is known once y-block b + WLO has arrived.
  localparam integer ADP_Y_HISTORY = 2 * ADP_WLO + 1;
  localparam integer ADP_VALID_LINE = ERX_LAT_SUM - ERX_LAT_Y - ADP_WLO;

  // OFF of cycle b + 25, seen earlier.
  localparam integer ADP_Y_LEAD_CYCLES = ERX_LAT_BITS - ERX_LAT_Y;
  localparam integer ADP_SLC_LEAD_CYCLES = ERX_LAT_BITS - ERX_LAT_SLICER;
  localparam [ADP_PICK_W-1:0] ADP_Y_LEAD = ADP_Y_LEAD_CYCLES[ADP_PICK_W-1:0];
  localparam [ADP_PICK_W-1:0] ADP_SLC_LEAD = ADP_SLC_LEAD_CYCLES[ADP_PICK_W-1:0];
  localparam [ERX_MCUR_W:0] ADP_MCUR_BASE = ERX_MCUR_MIN[ERX_MCUR_W:0];

  input wire clk;
  input wire rst_n;
  input wire soft_rst;
  input wire cap_valid;
  input wire [ERX_X_W*NSYM-1:0] cap_data;
  input wire ffe_y_valid;
  input wire [ERX_Y_W*NSYM-1:0] ffe_y;
  /* verilator lint_off UNUSEDSIGNAL */
  // Validity comes from the y-blocks. The bound checker compares it with these bits.
  input wire slc_valid;
  input wire mlse_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [ERX_D_W*NSYM-1:0] slc_d;
  input wire [ERX_D_W-1:0] slc_d_last;
  input wire [ERX_D_W*NSYM-1:0] mlse_d;
  input wire [ADP_FIELDS_W-1:0] csr_shadow;
  input wire [ADP_FIELDS_W-1:0] csr_committed;
  input wire [ADP_FIELDS_W-1:0] csr_bound_lo;
  input wire [ADP_FIELDS_W-1:0] csr_bound_hi;
  input wire [ERX_NCOEF-1:0] csr_freeze;
  input wire [ADP_CTRL_W-1:0] csr_ctrl;
  input wire [ADP_MU_CFG_W-1:0] csr_mu_cfg;
  input wire [ADP_AGC_CFG_W-1:0] csr_agc_cfg;
  input wire [ADP_LOS_CFG_W-1:0] csr_los_cfg;
  input wire [ADP_CFG_W-1:0] csr_err_threshold;
  input wire csr_load;
  input wire csr_capture;
  input wire seq_load;
  input wire [ERX_MCUR_W-1:0] seq_main_cursor;
  input wire [ERX_DEC_W-1:0] seq_decimation;
  input wire [ERX_TU_W-1:0] seq_target_u;
  input wire seq_hold;
  input wire seq_tap_en;
  input wire seq_alpha_en;
  input wire seq_level_en;
  input wire seq_thr_en;
  input wire seq_gain_track;
  input wire seq_mlse_decisions;
  input wire seq_agc_run;
  input wire seq_agc_level_hold;
  output wire [ERX_BANK_W-1:0] adp_bank;
  output wire adp_epoch;
  output wire adp_pin_ok;
  output wire [ERX_BANK_W-1:0] adp_snapshot;
  output wire [ERX_VGA_W-1:0] vga_code;
  output wire [ERX_AGC_W-1:0] adp_agc;
  output wire adp_agc_eval;
  output wire [ADP_CFG_W-1:0] adp_agc_count;
  output wire adp_signal;
  output wire adp_err_valid;
  output wire [ADP_CFG_W-1:0] adp_err_count;
  output wire [ADP_CFG_W-1:0] adp_snr_count;
  output wire [ADP_SNR_W-1:0] adp_snr_err;
  output wire [ADP_SNR_W-1:0] adp_snr_sig;
  output wire [ADP_CLIP_W-1:0] adp_clip_count;
  output wire adp_agc_event;

  genvar sym;
  genvar lane;
  genvar entry;

  // SAMPLE FLAGS OF ADC WORD B
  wire [ADP_SIGN_WORD_W-1:0] adp_sign_s0;
  wire [NSYM-1:0] adp_agc_hit_s0;
  wire [NSYM-1:0] adp_los_hit_s0;

  generate
    for (sym = 0; sym < NSYM; sym = sym + 1) begin : g_sample
      erx_adapt_sample u_sample (
          .cap_sample (cap_data[sym*ERX_X_W+:ERX_X_W]),
          .agc_mag    (csr_agc_cfg[ADP_AGC_MAG_LSB+:ERX_MAG_W]),
          .los_mag    (csr_los_cfg[ADP_LOS_MAG_LSB+:ERX_MAG_W]),
          .sample_sign(adp_sign_s0[sym*ADP_SIGN_W+:ADP_SIGN_W]),
          .agc_hit    (adp_agc_hit_s0[sym]),
          .los_hit    (adp_los_hit_s0[sym])
      );
    end
  endgenerate

  // AGC AND SIGNAL DETECT
  wire adp_slc_valid_s7;

  erx_adapt_agc #(
      .NSYM(NSYM)
  ) u_agc (
      .clk               (clk),
      .rst_n             (rst_n),
      .soft_rst          (soft_rst),
      .cap_valid         (cap_valid),
      .adp_agc_hit_s0    (adp_agc_hit_s0),
      .adp_los_hit_s0    (adp_los_hit_s0),
      .slc_valid         (adp_slc_valid_s7),
      .slc_d             (slc_d),
      .seq_agc_run       (seq_agc_run),
      .seq_agc_level_hold(seq_agc_level_hold),
      .csr_agc_cfg       (csr_agc_cfg),
      .csr_los_cfg       (csr_los_cfg),
      .vga_code          (vga_code),
      .adp_agc           (adp_agc),
      .adp_agc_eval      (adp_agc_eval),
      .adp_agc_count     (adp_agc_count),
      .adp_signal        (adp_signal),
      .adp_agc_event     (adp_agc_event)
  );

  // DECIMATION OFFSET
  reg [ERX_OFF_W-1:0] adp_offset;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adp_offset <= {ERX_OFF_W{1'b0}};
    end else if (soft_rst) begin
      adp_offset <= {ERX_OFF_W{1'b0}};
    end else begin
      adp_offset <= adp_offset + 1'b1;
    end
  end

  // The update of the block adapted in cycle b + 25 sees whether OFF was 0.
  reg adp_off_zero_s26;
  reg adp_off_zero_s27;

  always @(posedge clk) begin
    adp_off_zero_s26 <= ~(|adp_offset);
    adp_off_zero_s27 <= adp_off_zero_s26;
  end

  // STATIC CONFIGURATION OF THE BLOCK
  // m, D and U of cycle b travel with the block, so a write in manual mode
  // never gives one block two values.
  wire [ERX_MCUR_W-1:0] adp_main_cursor_s25;
  wire [ ERX_DEC_W-1:0] adp_decimation_s25;
  wire [  ERX_TU_W-1:0] adp_target_u_s25;

  erx_adapt_delay #(
      .WIDTH(ERX_MCUR_W + ERX_DEC_W + ERX_TU_W),
      .DEPTH(ERX_LAT_BITS)
  ) u_static_delay (
      .clk      (clk),
      .delay_in ({seq_main_cursor, seq_decimation, seq_target_u}),
      .delay_out({adp_main_cursor_s25, adp_decimation_s25, adp_target_u_s25})
  );

  wire [ADP_PICK_W-1:0] adp_pick_s5;
  wire [ADP_PICK_W-1:0] adp_pick_s7;
  wire [ERX_OFF_W-ADP_PICK_W-1:0] adp_lane_mask_s25;  // D / 8 - 1

  assign adp_pick_s5 = adp_offset[ADP_PICK_W-1:0] + ADP_Y_LEAD;
  assign adp_pick_s7 = adp_offset[ADP_PICK_W-1:0] + ADP_SLC_LEAD;
  assign adp_lane_mask_s25 = ~({(ERX_OFF_W - ADP_PICK_W) {1'b1}} << adp_decimation_s25);

  // BLOCK VALIDITY
  // The adaptation of block b needs y-blocks b - WLO - 1 .. b + WLO.
  reg [ADP_Y_HISTORY-1:0] adp_y_history;
  reg [ADP_VALID_LINE-1:0] adp_valid_line;
  wire adp_valid_now;
  wire adp_valid_s27;

  assign adp_valid_now = ffe_y_valid & (&adp_y_history);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adp_y_history  <= {ADP_Y_HISTORY{1'b0}};
      adp_valid_line <= {ADP_VALID_LINE{1'b0}};
    end else if (soft_rst) begin
      adp_y_history  <= {ADP_Y_HISTORY{1'b0}};
      adp_valid_line <= {ADP_VALID_LINE{1'b0}};
    end else begin
      adp_y_history  <= {adp_y_history[ADP_Y_HISTORY-2:0], ffe_y_valid};
      adp_valid_line <= {adp_valid_line[ADP_VALID_LINE-2:0], adp_valid_now};
    end
  end

  assign adp_valid_s27 = adp_valid_line[ADP_VALID_LINE-1];

  // Slicer block b is valid when y-blocks b - 1 and b are. It is rebuilt here so that
  // adp_agc_eval comes from registers of this unit. The slicer takes the soft reset at
  // the same edge, so the two always agree.
  assign adp_slc_valid_s7 = adp_y_history[1] & adp_y_history[2];

  // SAMPLE SIGNS
  // Whole sign words are delayed, because the lanes together read every
  // sample and a per-lane span would be wider.
  wire [ADP_SIGN_WORD_W-1:0] adp_sign_new_s25;  // word b + WORDS_AFTER
  reg [ADP_WORDS_OLD*ADP_SIGN_WORD_W-1:0] adp_sign_old_s25;  // older words, oldest lowest
  /* verilator lint_off UNUSEDSIGNAL */
  // Samples out of reach of every lane are not read.
  wire [ADP_WINDOW*ADP_SIGN_W-1:0] adp_sign_window_s25;
  /* verilator lint_on UNUSEDSIGNAL */

  erx_adapt_delay #(
      .WIDTH(ADP_SIGN_WORD_W),
      .DEPTH(ADP_SIGN_DELAY)
  ) u_sign_delay (
      .clk      (clk),
      .delay_in (adp_sign_s0),
      .delay_out(adp_sign_new_s25)
  );

  always @(posedge clk) begin
    adp_sign_old_s25 <= {
      adp_sign_new_s25, adp_sign_old_s25[ADP_WORDS_OLD*ADP_SIGN_WORD_W-1:ADP_SIGN_WORD_W]
    };
  end

  assign adp_sign_window_s25 = {adp_sign_new_s25, adp_sign_old_s25};

  // MLSE DECISION BEFORE THE BLOCK
  reg [ERX_D_W-1:0] adp_mlse_last;

  always @(posedge clk) begin
    adp_mlse_last <= mlse_d[ERX_D_W*NSYM-1-:ERX_D_W];
  end

  // BLOCKS OF ONE DECISION LEVEL
  // A run of one level can show samples of both signs under an offset, so the
  // LMS sums also need two levels among the block's decisions and the one before.
  wire [NSYM-1:0] adp_slc_other_s7;
  wire [NSYM-1:0] adp_mlse_other_s25;
  wire adp_slc_levels_s7;
  wire adp_slc_levels_s25;
  wire adp_mlse_levels_s25;
  reg adp_levels_s26;
  reg adp_levels_s27;

  generate
    for (sym = 0; sym < NSYM; sym = sym + 1) begin : g_level_run
      assign adp_slc_other_s7[sym]   = slc_d[sym*ERX_D_W+:ERX_D_W] != slc_d_last;
      assign adp_mlse_other_s25[sym] = mlse_d[sym*ERX_D_W+:ERX_D_W] != adp_mlse_last;
    end
  endgenerate

  assign adp_slc_levels_s7   = |adp_slc_other_s7;
  assign adp_mlse_levels_s25 = |adp_mlse_other_s25;

  erx_adapt_delay #(
      .WIDTH(1),
      .DEPTH(ADP_SLC_LEAD_CYCLES)
  ) u_slc_levels_delay (
      .clk      (clk),
      .delay_in (adp_slc_levels_s7),
      .delay_out(adp_slc_levels_s25)
  );

  always @(posedge clk) begin
    adp_levels_s26 <= seq_mlse_decisions ? adp_mlse_levels_s25 : adp_slc_levels_s25;
    adp_levels_s27 <= adp_levels_s26;
  end

  // TARGETS AND EXPECTED LEVELS OF THE BLOCK
  wire [  ADP_PAIRS*ERX_E_W-1:0] adp_target_s25;
  wire [ ADP_PAIRS*ERX_E4_W-1:0] adp_level4_s25;
  wire [ADP_PAIRS*ADP_ESQ_W-1:0] adp_level_sq_s25;

  erx_adapt_target u_target (
      .clk             (clk),
      .adp_bank        (adp_bank),
      .seq_target_u    (adp_target_u_s25),
      .adp_target_s25  (adp_target_s25),
      .adp_level4_s25  (adp_level4_s25),
      .adp_level_sq_s25(adp_level_sq_s25)
  );

  // LANES
  wire [ADP_LANES*ADP_SIGN_W-1:0] adp_lane_err_sign_s26;
  wire [ADP_LANES*ADP_SIGN_W-1:0] adp_lane_err_m_sign_s26;
  wire [ADP_LANES*ADP_MAG4_W-1:0] adp_lane_err4_mag_s26;
  wire [ADP_LANES*ADP_ESQ_W-1:0] adp_lane_level_sq_s26;
  wire [ADP_LANES*ERX_D_W-1:0] adp_lane_d_s26;
  wire [ADP_LANES-1:0] adp_lane_prev_neg_s26;
  wire [ADP_LANES*ERX_TAPS*ADP_SIGN_W-1:0] adp_lane_x_sign_s26;
  wire [ADP_LANES-1:0] adp_lane_active_s26;

  generate
    for (lane = 0; lane < ADP_LANES; lane = lane + 1) begin : g_lane
      localparam integer FIRST = ADP_STRIDE * lane;  // position at r = 0
      localparam integer ROOM = NSYM - FIRST;  // positions left in the block
      localparam integer PHASE = lane % ADP_STRIDE;
      localparam [ERX_OFF_W-ADP_PICK_W-1:0] INDEX = PHASE[ERX_OFF_W-ADP_PICK_W-1:0];

      wire [ADP_STRIDE*ERX_Y_W-1:0] adp_lane_y_group_s5;
      wire [(ADP_STRIDE+1)*ERX_D_W-1:0] adp_lane_slc_group_s7;
      wire [(ADP_STRIDE+1)*ERX_D_W-1:0] adp_lane_mlse_group_s25;
      wire [ADP_XSPAN*ADP_SIGN_W-1:0] adp_lane_x_group_s25;
      wire adp_lane_room_s25;
      wire adp_lane_active_s25;

      // Positions past the block end exist only at NSYM = 4 and are never active.
      for (entry = 0; entry < ADP_STRIDE; entry = entry + 1) begin : g_y
        if (FIRST + entry < NSYM) begin : g_in
          assign adp_lane_y_group_s5[entry*ERX_Y_W+:ERX_Y_W] = ffe_y[(FIRST+entry)*ERX_Y_W+:ERX_Y_W];
        end else begin : g_out
          assign adp_lane_y_group_s5[entry*ERX_Y_W+:ERX_Y_W] = {ERX_Y_W{1'b0}};
        end
      end

      // Entry e holds the decision of position 8t - 1 + e.
      for (entry = 0; entry <= ADP_STRIDE; entry = entry + 1) begin : g_d
        if (FIRST + entry == 0) begin : g_last
          assign adp_lane_slc_group_s7[entry*ERX_D_W+:ERX_D_W]   = slc_d_last;
          assign adp_lane_mlse_group_s25[entry*ERX_D_W+:ERX_D_W] = adp_mlse_last;
        end else if (FIRST + entry <= NSYM) begin : g_in
          assign adp_lane_slc_group_s7[entry*ERX_D_W+:ERX_D_W] = slc_d[(FIRST+entry-1)*ERX_D_W+:ERX_D_W];
          assign adp_lane_mlse_group_s25[entry*ERX_D_W+:ERX_D_W] =
              mlse_d[(FIRST+entry-1)*ERX_D_W+:ERX_D_W];
        end else begin : g_out
          assign adp_lane_slc_group_s7[entry*ERX_D_W+:ERX_D_W]   = {ERX_D_W{1'b0}};
          assign adp_lane_mlse_group_s25[entry*ERX_D_W+:ERX_D_W] = {ERX_D_W{1'b0}};
        end
      end

      // Entry e holds the sign of symbol 8t - 13 + e of the block.
      for (entry = 0; entry < ADP_XSPAN; entry = entry + 1) begin : g_x
        localparam integer SOURCE = ADP_WORDS_BEFORE * NSYM + FIRST - ADP_X_BEFORE + entry;

        if (SOURCE < ADP_WINDOW) begin : g_in
          assign adp_lane_x_group_s25[entry*ADP_SIGN_W+:ADP_SIGN_W] =
              adp_sign_window_s25[SOURCE*ADP_SIGN_W+:ADP_SIGN_W];
        end else begin : g_out
          assign adp_lane_x_group_s25[entry*ADP_SIGN_W+:ADP_SIGN_W] = {ADP_SIGN_W{1'b0}};
        end
      end

      // Each lane counts its own copy of the offset, so the picks of cycle
      // b + 25 do not hang on one register with a fan-out of every lane.
      reg  [  ERX_OFF_W-1:0] adp_lane_offset;
      wire [ ADP_PICK_W-1:0] adp_lane_pick_s25;
      wire [ADP_XPICK_W-1:0] adp_lane_x_pick_s25;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          adp_lane_offset <= {ERX_OFF_W{1'b0}};
        end else if (soft_rst) begin
          adp_lane_offset <= {ERX_OFF_W{1'b0}};
        end else begin
          adp_lane_offset <= adp_lane_offset + 1'b1;
        end
      end

      assign adp_lane_pick_s25 = adp_lane_offset[ADP_PICK_W-1:0];
      assign adp_lane_x_pick_s25 = {1'b0, adp_lane_pick_s25} + {1'b0, adp_main_cursor_s25} - ADP_MCUR_BASE;

      if (ROOM >= ADP_STRIDE) begin : g_full
        assign adp_lane_room_s25 = 1'b1;
      end else begin : g_part
        assign adp_lane_room_s25 = adp_lane_pick_s25 < ROOM[ADP_PICK_W-1:0];
      end

      assign adp_lane_active_s25 = adp_lane_room_s25 &
          ((INDEX & adp_lane_mask_s25) == (adp_lane_offset[ERX_OFF_W-1:ADP_PICK_W] & adp_lane_mask_s25));

      erx_adapt_lane u_lane (
          .clk(clk),
          .adp_lane_y_group_s5(adp_lane_y_group_s5),
          .adp_lane_y_pick_s5(adp_pick_s5),
          .adp_lane_slc_group_s7(adp_lane_slc_group_s7),
          .adp_lane_slc_pick_s7(adp_pick_s7),
          .adp_lane_mlse_group_s25(adp_lane_mlse_group_s25),
          .adp_lane_pick_s25(adp_lane_pick_s25),
          .adp_lane_use_mlse_s25(seq_mlse_decisions),
          .adp_lane_x_group_s25(adp_lane_x_group_s25),
          .adp_lane_x_pick_s25(adp_lane_x_pick_s25),
          .adp_lane_active_s25(adp_lane_active_s25),
          .adp_target_s25(adp_target_s25),
          .adp_level4_s25(adp_level4_s25),
          .adp_level_sq_s25(adp_level_sq_s25),
          .adp_lane_err_sign_s26(adp_lane_err_sign_s26[lane*ADP_SIGN_W+:ADP_SIGN_W]),
          .adp_lane_err_m_sign_s26(adp_lane_err_m_sign_s26[lane*ADP_SIGN_W+:ADP_SIGN_W]),
          .adp_lane_err4_mag_s26(adp_lane_err4_mag_s26[lane*ADP_MAG4_W+:ADP_MAG4_W]),
          .adp_lane_level_sq_s26(adp_lane_level_sq_s26[lane*ADP_ESQ_W+:ADP_ESQ_W]),
          .adp_lane_d_s26(adp_lane_d_s26[lane*ERX_D_W+:ERX_D_W]),
          .adp_lane_prev_neg_s26(adp_lane_prev_neg_s26[lane]),
          .adp_lane_x_sign_s26(adp_lane_x_sign_s26[lane*ERX_TAPS*ADP_SIGN_W+:ERX_TAPS*ADP_SIGN_W]),
          .adp_lane_active_s26(adp_lane_active_s26[lane])
      );
    end
  endgenerate

  // SUMS OVER THE POSITIONS
  reg [ADP_CFG_W-1:0] adp_err_threshold_s26;
  wire [ERX_TAPS-1:0] adp_tap_pos_s27;
  wire [ERX_TAPS-1:0] adp_tap_neg_s27;
  wire [ERX_TAPS*ADP_COUNT_W-1:0] adp_tap_mag_s27;
  wire adp_alpha_pos_s27;
  wire adp_alpha_neg_s27;
  wire [ADP_COUNT_W-1:0] adp_alpha_mag_s27;
  wire [ERX_STATES-1:0] adp_level_pos_s27;
  wire [ERX_STATES-1:0] adp_level_neg_s27;
  wire [ERX_STATES*ADP_COUNT_W-1:0] adp_level_mag_s27;
  wire [ADP_COUNT_W-1:0] adp_err_count_s27;
  wire [ADP_COUNT_W-1:0] adp_position_count_s27;

  always @(posedge clk) begin
    adp_err_threshold_s26 <= csr_err_threshold;
  end

  erx_adapt_sum #(
      .LANES  (ADP_LANES),
      .COUNT_W(ADP_COUNT_W)
  ) u_sum (
      .clk                    (clk),
      .adp_lane_err_sign_s26  (adp_lane_err_sign_s26),
      .adp_lane_err_m_sign_s26(adp_lane_err_m_sign_s26),
      .adp_lane_err4_mag_s26  (adp_lane_err4_mag_s26),
      .adp_lane_level_sq_s26  (adp_lane_level_sq_s26),
      .adp_lane_d_s26         (adp_lane_d_s26),
      .adp_lane_prev_neg_s26  (adp_lane_prev_neg_s26),
      .adp_lane_x_sign_s26    (adp_lane_x_sign_s26),
      .adp_lane_active_s26    (adp_lane_active_s26),
      .adp_err_threshold_s26  (adp_err_threshold_s26),
      .adp_tap_pos_s27        (adp_tap_pos_s27),
      .adp_tap_neg_s27        (adp_tap_neg_s27),
      .adp_tap_mag_s27        (adp_tap_mag_s27),
      .adp_alpha_pos_s27      (adp_alpha_pos_s27),
      .adp_alpha_neg_s27      (adp_alpha_neg_s27),
      .adp_alpha_mag_s27      (adp_alpha_mag_s27),
      .adp_level_pos_s27      (adp_level_pos_s27),
      .adp_level_neg_s27      (adp_level_neg_s27),
      .adp_level_mag_s27      (adp_level_mag_s27),
      .adp_err_count_s27      (adp_err_count_s27),
      .adp_position_count_s27 (adp_position_count_s27),
      .adp_snr_err_s27        (adp_snr_err),
      .adp_snr_sig_s27        (adp_snr_sig)
  );

  assign adp_err_valid = adp_valid_s27;
  assign adp_err_count = {{(ADP_CFG_W - ADP_COUNT_W) {1'b0}}, adp_err_count_s27};
  assign adp_snr_count = {{(ADP_CFG_W - ADP_COUNT_W) {1'b0}}, adp_position_count_s27};

  // ACTIVE BANK
  erx_adapt_bank #(
      .COUNT_W(ADP_COUNT_W)
  ) u_bank (
      .clk              (clk),
      .rst_n            (rst_n),
      .soft_rst         (soft_rst),
      .csr_shadow       (csr_shadow),
      .csr_committed    (csr_committed),
      .csr_bound_lo     (csr_bound_lo),
      .csr_bound_hi     (csr_bound_hi),
      .csr_freeze       (csr_freeze),
      .csr_ctrl         (csr_ctrl),
      .csr_mu_cfg       (csr_mu_cfg),
      .csr_load         (csr_load),
      .csr_capture      (csr_capture),
      .seq_load         (seq_load),
      .seq_main_cursor  (seq_main_cursor),
      .seq_hold         (seq_hold),
      .seq_tap_en       (seq_tap_en),
      .seq_alpha_en     (seq_alpha_en),
      .seq_level_en     (seq_level_en),
      .seq_thr_en       (seq_thr_en),
      .seq_gain_track   (seq_gain_track),
      .adp_valid_s27    (adp_valid_s27),
      .adp_off_zero_s27 (adp_off_zero_s27),
      .adp_tap_pos_s27  (adp_tap_pos_s27 & {ERX_TAPS{adp_levels_s27}}),
      .adp_tap_neg_s27  (adp_tap_neg_s27 & {ERX_TAPS{adp_levels_s27}}),
      .adp_tap_mag_s27  (adp_tap_mag_s27),
      .adp_alpha_pos_s27(adp_alpha_pos_s27 & adp_levels_s27),
      .adp_alpha_neg_s27(adp_alpha_neg_s27 & adp_levels_s27),
      .adp_alpha_mag_s27(adp_alpha_mag_s27),
      .adp_level_pos_s27(adp_level_pos_s27 & {ERX_STATES{adp_levels_s27}}),
      .adp_level_neg_s27(adp_level_neg_s27 & {ERX_STATES{adp_levels_s27}}),
      .adp_level_mag_s27(adp_level_mag_s27),
      .adp_bank         (adp_bank),
      .adp_epoch        (adp_epoch),
      .adp_snapshot     (adp_snapshot),
      .adp_pin_ok       (adp_pin_ok),
      .adp_clip_count   (adp_clip_count)
  );

endmodule

`default_nettype wire
