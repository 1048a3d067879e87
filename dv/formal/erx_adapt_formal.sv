module erx_adapt_formal #(
    parameter bit COPIES = 1'b0  // check the copies of the bank, else its updates
) (
    input logic         clk,
    input logic         rst_n,
    input logic         soft_rst,
    input logic         adc_valid,
    input logic [ 27:0] adc_data,
    input logic [ 27:0] cap_data,
    input logic [ 35:0] ffe_y,
    input logic [  7:0] slc_d,
    input logic [  1:0] slc_d_last,
    input logic [  7:0] mlse_d,
    input logic [239:0] csr_shadow,
    input logic [239:0] csr_committed,
    input logic [239:0] csr_bound_lo,
    input logic [239:0] csr_bound_hi,
    input logic [ 23:0] csr_freeze,
    input logic [  5:0] csr_ctrl,
    input logic [ 31:0] csr_mu_cfg,
    input logic [ 29:0] csr_agc_cfg,
    input logic [ 15:0] csr_los_cfg,
    input logic [  7:0] csr_err_threshold,
    input logic         csr_load,
    input logic         csr_capture,
    input logic         seq_load,
    input logic [  2:0] seq_main_cursor,
    input logic [  1:0] seq_decimation,
    input logic [  5:0] seq_target_u,
    input logic         seq_hold,
    input logic         seq_tap_en,
    input logic         seq_alpha_en,
    input logic         seq_level_en,
    input logic         seq_thr_en,
    input logic         seq_gain_track,
    input logic         seq_mlse_decisions,
    input logic         seq_agc_run,
    input logic         seq_agc_level_hold
);

  `include "erx_params.vh"
  `include "erx_regs.vh"

  localparam int NSYM = 4;
  localparam int THRS = ERX_STATES - 1;
  localparam int WLO = (ERX_LEAD + NSYM - 1) / NSYM;
  localparam int ADAPT_AGE = ERX_UPDATE_LAT - 1;  // block age when its update is written
  localparam int USE_AGE = ERX_LAT_BITS;  // block age when adapt forms its targets
  localparam int HISTORY = ERX_UPDATE_LAT;
  localparam int COPY_DELAY = ERX_LAT_BITS - 2;  // bank delay in front of adapt's targets

  logic                    ffe_cap_valid;
  logic [NSYM*ERX_X_W-1:0] ffe_cap_data;
  logic                    ffe_y_valid_out;
  logic [NSYM*ERX_Y_W-1:0] ffe_y_out;
  logic [             7:0] ffe_sat_count;
  logic                    slc_valid_out;
  logic [NSYM*ERX_D_W-1:0] slc_d_out;
  logic [NSYM*ERX_U_W-1:0] slc_u_out;
  logic [     ERX_D_W-1:0] slc_d_last_out;
  logic [     ERX_U_W-1:0] slc_u_last_out;
  logic                    mlse_valid_out;
  logic [NSYM*ERX_D_W-1:0] mlse_d_out;
  logic [NSYM*ERX_D_W-1:0] mlse_bits;
  logic [             7:0] mlse_bm_sat_count;

  // SOFT RESET
  // As in erx_lane, erx_ffe and erx_mlse take the soft reset one stage early
  // and register it once more inside, so every unit resets at the same edges.
  logic soft_rst_unit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) soft_rst_unit <= 1'b0;
    else soft_rst_unit <= soft_rst;
  end

  // ERX_ADAPT
  // Block data and decisions into erx_adapt are free, which covers every
  // stream that erx_ffe and erx_mlse can give it. The valid bits come from
  // those units, because a block's validity is what protects it across a
  // soft reset.
  logic [  ERX_BANK_W-1:0] adp_bank;
  logic                    adp_epoch;
  logic                    adp_pin_ok;
  logic [  ERX_BANK_W-1:0] adp_snapshot;
  logic [   ERX_VGA_W-1:0] vga_code;
  logic [   ERX_AGC_W-1:0] adp_agc;
  logic                    adp_agc_eval;
  logic [             7:0] adp_agc_count;
  logic                    adp_signal;
  logic                    adp_err_valid;
  logic [             7:0] adp_err_count;
  logic [             7:0] adp_snr_count;
  logic [            27:0] adp_snr_err;
  logic [            27:0] adp_snr_sig;
  logic [             4:0] adp_clip_count;
  logic                    adp_agc_event;

  erx_adapt #(
      .NSYM(NSYM)
  ) u_adapt (
      .clk               (clk),
      .rst_n             (rst_n),
      .soft_rst          (soft_rst_unit),
      .cap_valid         (ffe_cap_valid),
      .cap_data          (cap_data),
      .ffe_y_valid       (ffe_y_valid_out),
      .ffe_y             (ffe_y),
      .slc_valid         (slc_valid_out),
      .slc_d             (slc_d),
      .slc_d_last        (slc_d_last),
      .mlse_valid        (mlse_valid_out),
      .mlse_d            (mlse_d),
      .csr_shadow        (csr_shadow),
      .csr_committed     (csr_committed),
      .csr_bound_lo      (csr_bound_lo),
      .csr_bound_hi      (csr_bound_hi),
      .csr_freeze        (csr_freeze),
      .csr_ctrl          (csr_ctrl),
      .csr_mu_cfg        (csr_mu_cfg),
      .csr_agc_cfg       (csr_agc_cfg),
      .csr_los_cfg       (csr_los_cfg),
      .csr_err_threshold (csr_err_threshold),
      .csr_load          (csr_load),
      .csr_capture       (csr_capture),
      .seq_load          (seq_load),
      .seq_main_cursor   (seq_main_cursor),
      .seq_decimation    (seq_decimation),
      .seq_target_u      (seq_target_u),
      .seq_hold          (seq_hold),
      .seq_tap_en        (seq_tap_en),
      .seq_alpha_en      (seq_alpha_en),
      .seq_level_en      (seq_level_en),
      .seq_thr_en        (seq_thr_en),
      .seq_gain_track    (seq_gain_track),
      .seq_mlse_decisions(seq_mlse_decisions),
      .seq_agc_run       (seq_agc_run),
      .seq_agc_level_hold(seq_agc_level_hold),
      .adp_bank          (adp_bank),
      .adp_epoch         (adp_epoch),
      .adp_pin_ok        (adp_pin_ok),
      .adp_snapshot      (adp_snapshot),
      .vga_code          (vga_code),
      .adp_agc           (adp_agc),
      .adp_agc_eval      (adp_agc_eval),
      .adp_agc_count     (adp_agc_count),
      .adp_signal        (adp_signal),
      .adp_err_valid     (adp_err_valid),
      .adp_err_count     (adp_err_count),
      .adp_snr_count     (adp_snr_count),
      .adp_snr_err       (adp_snr_err),
      .adp_snr_sig       (adp_snr_sig),
      .adp_clip_count    (adp_clip_count),
      .adp_agc_event     (adp_agc_event)
  );

  // ERX_FFE AND ERX_MLSE
  // Both take the bank from erx_adapt, as in erx_lane.

  erx_ffe #(
      .NSYM(NSYM)
  ) u_ffe (
      .clk            (clk),
      .rst_n          (rst_n),
      .soft_rst       (soft_rst),
      .adc_valid      (adc_valid),
      .adc_data       (adc_data),
      .adp_bank       (adp_bank),
      .seq_main_cursor(seq_main_cursor),
      .cap_valid      (ffe_cap_valid),
      .cap_data       (ffe_cap_data),
      .ffe_y_valid    (ffe_y_valid_out),
      .ffe_y          (ffe_y_out),
      .ffe_sat_count  (ffe_sat_count),
      .slc_valid      (slc_valid_out),
      .slc_d          (slc_d_out),
      .slc_u          (slc_u_out),
      .slc_d_last     (slc_d_last_out),
      .slc_u_last     (slc_u_last_out)
  );


  erx_mlse #(
      .NSYM(NSYM)
  ) u_mlse (
      .clk              (clk),
      .rst_n            (rst_n),
      .soft_rst         (soft_rst),
      .ffe_y_valid      (ffe_y_valid_out),
      .ffe_y            (ffe_y_out),
      .adp_bank         (adp_bank),
      .mlse_valid       (mlse_valid_out),
      .mlse_d           (mlse_d_out),
      .mlse_bits        (mlse_bits),
      .mlse_bm_sat_count(mlse_bm_sat_count)
  );

  // PROTOCOL
  // The lane starts in rst_n, and erx_seq limits m to 2..4 and U to 40.
  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  always_comb begin
    if (first) assume (!rst_n);
    assume (seq_main_cursor >= 3'd2 && seq_main_cursor <= 3'd4);
    assume (seq_target_u <= 6'(ERX_TU_MAX));
  end

  // BANK FIELDS OF THE CURRENT CYCLE
  logic [ERX_TAPS*ERX_TAP_W-1:0] bank_taps;
  logic [THRS*ERX_LVL_W-1:0] bank_thr;
  logic [ERX_STATES*ERX_LVL_W-1:0] bank_lvl;
  logic [ERX_STATES*ERX_LVL4_W-1:0] bank_lvl4;
  logic [ERX_ALPHA_W-1:0] bank_alpha;

  always_comb begin
    for (int j = 0; j < ERX_TAPS; j++) begin
      bank_taps[j*ERX_TAP_W+:ERX_TAP_W] =
          adp_bank[(ERX_K_TAP0+j)*ERX_COEF_ACC_W+ERX_TAP_FRAC+:ERX_TAP_W];
    end
    for (int j = 0; j < THRS; j++) begin
      bank_thr[j*ERX_LVL_W+:ERX_LVL_W] =
          adp_bank[(ERX_K_THR0+j)*ERX_COEF_ACC_W+ERX_LVL_FRAC+:ERX_LVL_W];
    end
    for (int i = 0; i < ERX_STATES; i++) begin
      bank_lvl[i*ERX_LVL_W+:ERX_LVL_W] =
          adp_bank[(ERX_K_LVL0+i)*ERX_COEF_ACC_W+ERX_LVL_FRAC+:ERX_LVL_W];
      bank_lvl4[i*ERX_LVL4_W+:ERX_LVL4_W] =
          adp_bank[(ERX_K_LVL0+i)*ERX_COEF_ACC_W+ERX_LVL4_DROP+:ERX_LVL4_W];
    end
    bank_alpha = adp_bank[ERX_K_ALPHA*ERX_COEF_ACC_W+ERX_ALPHA_FRAC+:ERX_ALPHA_W];
  end

  // BLOCK RECORDS
  // Entry a - 1 of each record belongs to the block captured a edges ago.
  localparam int LEVELS_W = ERX_STATES * ERX_LVL_W;
  localparam int LEVELS4_W = ERX_STATES * ERX_LVL4_W;
  localparam int AL_W = ERX_STATES * ERX_AL_W;
  localparam int AL4_W = ERX_STATES * ERX_AL4_W;

  logic [ERX_TAPS*ERX_TAP_W-1:0] taps_1;
  logic [4:0][THRS*ERX_LVL_W-1:0] thr_hist;
  logic [LEVELS_W-1:0] lvl_1;  // whole levels, read by the slicer only
  logic [USE_AGE-1:0][LEVELS4_W-1:0] lvl4_hist;
  logic [USE_AGE-1:0][ERX_ALPHA_W-1:0] alpha_hist;
  // The records of control signals start as after a long reset.
  logic [HISTORY-1:0] epoch_hist = '0;
  logic [HISTORY-1:0] load_hist = '0;
  logic [HISTORY-1:0] y_valid_hist = '0;
  logic [HISTORY-1:0] reset_hist = '1;  // rst_n low or soft reset
  logic [5:0] age;  // edges since the start, saturating
  logic load_req;

  assign load_req = csr_load || seq_load;

  always_ff @(posedge clk) begin
    taps_1 <= bank_taps;
    thr_hist[0] <= bank_thr;
    lvl_1 <= bank_lvl;
    lvl4_hist[0] <= bank_lvl4;
    alpha_hist[0] <= bank_alpha;
    epoch_hist <= {epoch_hist[HISTORY-2:0], adp_epoch};
    load_hist <= {load_hist[HISTORY-2:0], load_req && rst_n && !soft_rst_unit};
    y_valid_hist <= {y_valid_hist[HISTORY-2:0], ffe_y_valid_out};
    reset_hist <= {reset_hist[HISTORY-2:0], !rst_n || soft_rst_unit};
    for (int a = 1; a < 5; a++) thr_hist[a] <= thr_hist[a-1];
    for (int a = 1; a < USE_AGE; a++) begin
      lvl4_hist[a]  <= lvl4_hist[a-1];
      alpha_hist[a] <= alpha_hist[a-1];
    end
    if (!(&age)) age <= age + 1'b1;
    if (first) age <= 6'd1;
  end

  // COPIES USED FOR BLOCK B
  // Every bank field is compared where a unit reads it for block b. A product
  // alpha L_p is taken from the unit in the cycle it is formed, from inputs
  // checked in that same cycle, and followed from there to its use. So no
  // multiplier has to be proved equal to another one.
  function automatic logic [ERX_E_W-1:0] level_plus_al(input logic [ERX_LVL_W-1:0] level,
                                                       input logic [ERX_AL_W-1:0] al);
    return ERX_E_W'($signed(level)) + ERX_E_W'($signed(al));
  endfunction

  // FFE taps, used for the products in cycle b + 1
  logic taps_ok_s1;

  assign taps_ok_s1 = u_ffe.ffe_taps_s1 == taps_1;

  // Slicer: alpha, levels and thresholds in cycle b + 1, alpha L_p in cycle
  // b + 2, thresholds T_j + AL_p in cycle b + 5 and AL_p for u in cycle b + 6.
  logic slc_in_ok_s1;
  logic [AL_W-1:0] slc_al_s2;
  logic [3:0][AL_W-1:0] slc_al_line;  // entry a: slc_al_s2 of a + 1 cycles ago
  logic slc_spec_ok_s5;
  logic slc_al_ok_s6;

  assign slc_in_ok_s1 = u_ffe.u_slicer.slc_alpha_s1 == alpha_hist[0] &&
      u_ffe.u_slicer.slc_lvl_s1 == lvl_1 && u_ffe.u_slicer.slc_thr_s1 == thr_hist[0];

  for (genvar p = 0; p < ERX_STATES; p++) begin : g_slc_product
    logic signed [ERX_ALPHA_W+ERX_LVL_W:0] product;

    assign product = u_ffe.u_slicer.g_al[p].slc_prod_s2;
    assign slc_al_s2[p*ERX_AL_W+:ERX_AL_W] =
        ERX_AL_W'((product + (1 <<< (ERX_ALPHA_SH - 1))) >>> ERX_ALPHA_SH);
  end

  always_comb begin
    logic [THRS*ERX_STATES*ERX_U_W-1:0] spec;
    spec = u_ffe.u_slicer.g_group[0].u_group.slc_spec_s5;
    slc_spec_ok_s5 = 1'b1;
    for (int j = 0; j < THRS; j++) begin
      for (int p = 0; p < ERX_STATES; p++) begin
        if (spec[(j*ERX_STATES+p)*ERX_U_W+:ERX_U_W] != level_plus_al(
                thr_hist[4][j*ERX_LVL_W+:ERX_LVL_W], slc_al_line[2][p*ERX_AL_W+:ERX_AL_W]
            )) begin
          slc_spec_ok_s5 = 1'b0;
        end
      end
    end
    slc_al_ok_s6 = u_ffe.u_slicer.g_group[0].u_group.slc_al_s6 == slc_al_line[3];
  end

  // E4(p, c) = L4_c + AL4_p
  function automatic logic [ERX_E4_W-1:0] level4_plus_al4(input logic [ERX_LVL4_W-1:0] level,
                                                          input logic [ERX_E4_W-1:0] al);
    return ERX_E4_W'($signed(level)) + al;
  endfunction

  // MLSE: alpha and L4 in cycle b + 4, expected levels in cycle b + 5
  logic mlse_in_ok_s4;
  logic [ERX_STATES*ERX_E4_W-1:0] mlse_al_s5;  // AL4_p formed in cycle b + 4
  logic mlse_ok_s5;

  assign mlse_in_ok_s4 = u_mlse.u_metric.mlse_coef_s4 == {lvl4_hist[3], alpha_hist[3]};

  always_comb begin
    mlse_ok_s5 = 1'b1;
    for (int c = 0; c < ERX_STATES; c++) begin
      for (int p = 0; p < ERX_STATES; p++) begin
        if (u_mlse.u_metric.mlse_expected_s5[(c*ERX_STATES+p)*ERX_E4_W+:ERX_E4_W] !=
            level4_plus_al4(lvl4_hist[4][c*ERX_LVL4_W+:ERX_LVL4_W],
                            mlse_al_s5[p*ERX_E4_W+:ERX_E4_W])) begin
          mlse_ok_s5 = 1'b0;
        end
      end
    end
  end

  // erx_adapt: alpha and levels in cycle b + 23, expected levels and alpha of
  // the targets in cycle b + 25
  logic adapt_in_ok_s23;
  logic [AL4_W-1:0] adapt_al_s23;
  logic [1:0][AL4_W-1:0] adapt_al_line;
  logic adapt_ok_s25;

  assign adapt_in_ok_s23 = u_adapt.u_target.adp_bank_s23 ==
      {lvl4_hist[COPY_DELAY-1], alpha_hist[COPY_DELAY-1]};

  for (genvar p = 0; p < ERX_STATES; p++) begin : g_adapt_product
    assign adapt_al_s23[p*ERX_AL4_W+:ERX_AL4_W] = u_adapt.u_target.g_prev[p].adp_alpha_level4_s23;
  end

  always_comb begin
    adapt_ok_s25 = u_adapt.u_target.adp_alpha_s25 == alpha_hist[USE_AGE-1];
    for (int c = 0; c < ERX_STATES; c++) begin
      for (int p = 0; p < ERX_STATES; p++) begin
        if (u_adapt.u_target.adp_level4_s25[(p*ERX_STATES+c)*ERX_E4_W+:ERX_E4_W] != level4_plus_al4(
                lvl4_hist[USE_AGE-1][c*ERX_LVL4_W+:ERX_LVL4_W],
                ERX_E4_W'($signed(adapt_al_line[1][p*ERX_AL4_W+:ERX_AL4_W]))
            )) begin
          adapt_ok_s25 = 1'b0;
        end
      end
    end
  end

  // RESULTS PER BLOCK
  // Each result waits for the block's valid bit at the unit's output.
  logic [3:0] taps_ok_line;  // bit a: taps_ok_s1 of a + 1 cycles ago
  logic [5:0] slc_in_ok_line;
  logic [1:0] slc_spec_ok_line;
  logic slc_al_ok_line;
  logic mlse_in_ok_line;
  logic [3:0] adapt_in_ok_line;
  logic [1:0] adapt_ok_line;

  always_ff @(posedge clk) begin
    taps_ok_line <= {taps_ok_line[2:0], taps_ok_s1};
    slc_in_ok_line <= {slc_in_ok_line[4:0], slc_in_ok_s1};
    slc_al_line <= {slc_al_line[2:0], slc_al_s2};
    slc_spec_ok_line <= {slc_spec_ok_line[0], slc_spec_ok_s5};
    slc_al_ok_line <= slc_al_ok_s6;
    mlse_in_ok_line <= mlse_in_ok_s4;
    mlse_al_s5 <= u_mlse.u_metric.mlse_al_s4;
    adapt_in_ok_line <= {adapt_in_ok_line[2:0], adapt_in_ok_s23};
    adapt_al_line <= {adapt_al_line[0], adapt_al_s23};
    adapt_ok_line <= {adapt_ok_line[0], adapt_ok_s25};
  end

  // UPDATE OF BLOCK B, WRITTEN AT EDGE B + 28
  // The adaptation of block b needs y-blocks b - WLO - 1 .. b + WLO, seen on
  // ffe_y_valid in cycles b + 1 .. b + 8, and neither reset since.
  logic [ERX_NCOEF-1:0] coef_write;
  logic                 update;
  logic                 load_recent;  // a LOAD in cycles b .. b + 27
  logic                 block_valid;
  logic                 hold;

  assign coef_write = u_adapt.u_bank.adp_coef_write;
  assign update = |coef_write;
  assign hold = seq_hold || csr_ctrl[ERX_CTRL_ADAPT_HOLD];

  always_comb begin
    load_recent = load_req;
    for (int a = 0; a < ADAPT_AGE; a++) load_recent |= load_hist[a];
    block_valid = 1'b1;
    for (int a = 0; a < ADAPT_AGE - 1; a++) block_valid &= !reset_hist[a];
    for (int a = ADAPT_AGE - 1 - ERX_LAT_Y - WLO; a <= ADAPT_AGE - ERX_LAT_Y + WLO; a++) begin
      block_valid &= y_valid_hist[a];
    end
  end

  // BANK CHANGES
  logic [ERX_BANK_W-1:0] bank_prev;
  logic [ ERX_NCOEF-1:0] write_prev;
  logic                  load_prev;
  logic                  soft_prev;
  logic                  rst_n_prev;

  always_ff @(posedge clk) begin
    bank_prev  <= adp_bank;
    write_prev <= coef_write;
    load_prev  <= load_req;
    soft_prev  <= soft_rst_unit;
    rst_n_prev <= rst_n;
  end

  // PROPERTIES
  // The copies are checked with the bank cut free in the script, because
  // they must follow any bank and the update logic only slows the solver.
  if (COPIES) begin : g_copies
    always_comb begin
      if (!first && rst_n) begin
        if (age >= 6'd5) begin
          ffe_taps_of_block : assert (!ffe_y_valid_out || taps_ok_line[3]);
          mlse_levels_of_block : assert (!ffe_y_valid_out || (mlse_in_ok_line && mlse_ok_s5));
        end
        if (age >= 6'd7) begin
          slicer_coefficients_of_block :
          assert (!slc_valid_out || (slc_in_ok_line[5] && slc_spec_ok_line[1] && slc_al_ok_line));
        end
        if (age >= 6'(USE_AGE + 2)) begin
          adapt_levels_of_block :
          assert (!adp_err_valid || (adapt_in_ok_line[3] && adapt_ok_line[1]));
        end
      end
    end

    // Every unit must see valid blocks, or the checks above say nothing.
    always_comb begin
      if (!first && rst_n) begin
        slicer_block_seen : cover (slc_valid_out);
        adapt_block_seen : cover (adp_err_valid);
      end
    end
  end else begin : g_updates
    always_comb begin
      if (!first && rst_n && update && !soft_rst_unit) begin
        no_update_after_load : assert (!load_recent);
        update_same_epoch : assert (epoch_hist[ADAPT_AGE-1] == adp_epoch);
        update_of_valid_block : assert (block_valid && !hold);
      end
    end

    // An update after a LOAD must be reachable, or the checks above say nothing.
    always_comb begin
      if (!first && rst_n)
        update_after_load_seen : cover (update && !soft_rst_unit && load_hist[HISTORY-1]);
    end

    for (genvar k = 0; k < ERX_NCOEF; k++) begin : g_coef
      always_comb begin
        if (!first && rst_n && rst_n_prev && !soft_prev) begin
          bank_changes_on_load_or_update :
          assert (adp_bank[k*ERX_COEF_ACC_W+:ERX_COEF_ACC_W] ==
                  bank_prev[k*ERX_COEF_ACC_W+:ERX_COEF_ACC_W] || load_prev || write_prev[k]);
        end
      end
    end
  end

  // INDUCTION HELPERS
  // These tie the long lines of erx_adapt to the records above, so the proof
  // closes at a depth that covers the short pipelines only.
  localparam int Y_SPAN = 2 * WLO + 2;  // y-blocks one adaptation reads
  localparam int Y_GUARD = 10;  // cycles before a valid y-block free of resets
  localparam int VALID_LINE = ERX_LAT_SUM - ERX_LAT_Y - WLO;

  logic [4:0] discard_expected;
  logic [COPY_DELAY-1:0][ERX_ALPHA_W+LEVELS4_W-1:0] copy_line;

  always_comb begin
    discard_expected = '0;
    for (int a = ERX_DISCARD - 1; a >= 0; a--) begin
      if (reset_hist[a]) discard_expected = '0;
      else if (load_hist[a]) discard_expected = 5'(ERX_DISCARD - a);
    end
    for (int a = 0; a < COPY_DELAY; a++) begin
      copy_line[a] = u_adapt.u_target.u_bank_delay.delay_line[a*(ERX_ALPHA_W+LEVELS4_W)+:
          ERX_ALPHA_W+LEVELS4_W];
    end
  end

  always_comb begin
    if (!COPIES && !first && rst_n) begin
      helper_discard_count : assert (u_adapt.u_bank.adp_discard_count == discard_expected);
      helper_epoch_now : assert (adp_epoch == epoch_hist[0] || load_hist[0] || reset_hist[0]);
    end
  end

  for (genvar a = 0; a < HISTORY; a++) begin : g_record
    if (a + 1 < HISTORY) begin : g_epoch
      always_comb begin
        if (!COPIES && !first) begin
          helper_epoch_chain :
          assert (epoch_hist[a] == epoch_hist[a+1] || load_hist[a+1] || reset_hist[a+1] ||
                  reset_hist[a]);
        end
      end
    end

    // a valid y-block had no reset in the ten cycles before it
    for (genvar d = 1; d <= Y_GUARD && a + d < HISTORY; d++) begin : g_guard
      always_comb begin
        if (!COPIES && !first) begin
          helper_y_valid_guard : assert (!y_valid_hist[a] || !reset_hist[a+d]);
        end
      end
    end

    if (a < Y_GUARD) begin : g_guard_now
      always_comb begin
        if (!COPIES && !first && rst_n) begin
          helper_y_valid_now : assert (!ffe_y_valid_out || !reset_hist[a]);
        end
      end
    end

    if (a < 2 * WLO + 1) begin : g_y_history
      logic expected;

      always_comb begin
        expected = y_valid_hist[a];
        for (int r = 0; r <= a; r++) expected &= !reset_hist[r];
        if (!COPIES && !first && rst_n) begin
          helper_y_history : assert (u_adapt.adp_y_history[a] == expected);
        end
      end
    end

    if (a < VALID_LINE) begin : g_valid_line
      logic expected;

      always_comb begin
        expected = 1'b1;
        for (int r = a; r < a + Y_SPAN; r++) expected &= y_valid_hist[r];
        for (int r = 0; r < a + Y_SPAN; r++) expected &= !reset_hist[r];
        if (!COPIES && !first && rst_n) begin
          helper_valid_line : assert (u_adapt.adp_valid_line[a] == expected);
        end
      end
    end

    if (a < COPY_DELAY) begin : g_copy
      always_comb begin
        if (COPIES && !first && age > 6'(a)) begin
          helper_copy_line : assert (copy_line[a] == {lvl4_hist[a], alpha_hist[a]});
        end
      end
    end
  end

endmodule
