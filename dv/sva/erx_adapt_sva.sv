// Bound checker of erx_adapt: one bank per block, hold and freeze, bounds and AGC range.
module erx_adapt_sva #(
    parameter int NSYM = 128
) (
    input logic         clk,
    input logic         rst_n,
    input logic         soft_rst,
    input logic         csr_load,
    input logic         seq_load,
    input logic         csr_capture,
    input logic [ 23:0] csr_freeze,
    /* verilator lint_off UNUSEDSIGNAL */
    // Whole register words are bound, the checker reads some fields only.
    input logic [  5:0] csr_ctrl,
    input logic [239:0] csr_bound_lo,
    input logic [239:0] csr_bound_hi,
    input logic [ 29:0] csr_agc_cfg,
    input logic [ 31:0] csr_mu_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         seq_gain_track,
    input logic         seq_hold,
    input logic         seq_tap_en,
    input logic         seq_alpha_en,
    input logic         seq_level_en,
    input logic         seq_thr_en,
    input logic         mlse_valid,
    input logic         slc_valid,
    input logic         slc_valid_own,    // the unit's rebuilt slicer valid
    input logic [  2:0] seq_main_cursor,
    input logic         adp_pin_ok,
    input logic [383:0] adp_bank,
    input logic         adp_epoch,
    input logic [383:0] adp_snapshot,
    input logic [ 15:0] adp_agc,
    input logic [  7:0] adp_agc_count,
    input logic [ 23:0] coef_write,       // update written at the next edge
    input logic [  2:0] vote_apply,       // tap vote, alpha vote, alpha skip
    input logic         agc_update,       // integrator written at the next edge
    input logic [ 49:0] bank_copy_s23,    // alpha and L4 used for block b in cycle b + 23
    input logic [ 31:0] valid_line
);

  /* verilator lint_off UNUSEDPARAM */
  `include "erx_params.vh"
  `include "erx_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int COPY_W = ERX_ALPHA_W + ERX_STATES * ERX_LVL4_W;
  localparam int COPY_DELAY = ERX_LAT_BITS - 2;
  localparam int WLO = (ERX_LEAD + NSYM - 1) / NSYM;
  localparam int VALID_S25 = ERX_LAT_BITS - ERX_LAT_Y - WLO - 1;  // valid line bit of cycle b + 25
  localparam int QUIET = 32;  // cycles after a reset before the MLSE valid is compared
  localparam int CFG_W = 8;
  localparam int AGC_TARGET_LSB = 8;
  localparam int MU_AGC_LSB = 16;
  localparam int RAW_W = ERX_COEF_ACC_W + 3;

  logic load_req;
  logic hold_any;

  assign load_req = csr_load | seq_load;
  assign hold_any = seq_hold | csr_ctrl[ERX_CTRL_ADAPT_HOLD];

  // ALPHA AND LEVEL FIELDS OF THE BANK
  logic [COPY_W-1:0] bank_fields;

  assign bank_fields[ERX_ALPHA_W-1:0] =
      adp_bank[ERX_K_ALPHA*ERX_COEF_ACC_W+ERX_ALPHA_FRAC+:ERX_ALPHA_W];
  for (genvar level = 0; level < ERX_STATES; level++) begin : g_copy
    assign bank_fields[ERX_ALPHA_W+level*ERX_LVL4_W+:ERX_LVL4_W] =
        adp_bank[(ERX_K_LVL0+level)*ERX_COEF_ACC_W+ERX_LVL4_DROP+:ERX_LVL4_W];
  end

  // HISTORIES
  // The checks start one edge after the reset is released, because a
  // disable on rst_n itself would make it a synchronous signal as well.
  // Bit k of each history holds the value of k + 1 cycles ago.
  logic armed;
  logic [ERX_DISCARD-1:0] epoch_hist;
  logic [ERX_DISCARD-1:0] load_hist;
  logic [5:0] since_rst;
  logic [5:0] since_soft;
  logic mlse_valid_prev;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed <= 1'b0;
      epoch_hist <= '0;
      load_hist <= '0;
      since_rst <= '0;
      since_soft <= '0;
      mlse_valid_prev <= 1'b0;
    end else begin
      armed <= 1'b1;
      epoch_hist <= soft_rst ? '0 : {epoch_hist[ERX_DISCARD-2:0], adp_epoch};
      load_hist <= soft_rst ? '0 : {load_hist[ERX_DISCARD-2:0], load_req};
      since_rst <= (&since_rst) ? since_rst : since_rst + 1'b1;
      since_soft <= soft_rst ? '0 : ((&since_soft) ? since_soft : since_soft + 1'b1);
      mlse_valid_prev <= soft_rst ? 1'b0 : mlse_valid;
    end
  end

  // Values of the previous cycle.
  logic [ERX_BANK_W-1:0] bank_prev;
  logic cause_prev;  // LOAD, update or soft reset at this edge
  logic [ERX_AGC_W-1:0] agc_prev;
  logic agc_cause_prev;
  logic [COPY_W-1:0] copy_hist[COPY_DELAY];

  always_ff @(posedge clk) begin
    bank_prev <= adp_bank;
    cause_prev <= load_req || (|coef_write) || soft_rst;
    agc_prev <= adp_agc;
    agc_cause_prev <= agc_update || soft_rst;
    copy_hist[0] <= bank_fields;
    for (int k = 1; k < COPY_DELAY; k++) copy_hist[k] <= copy_hist[k-1];
  end

  // ONE BANK PER BLOCK
  a_bank_source :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) (adp_bank != bank_prev) |-> cause_prev);

  a_load_wins :
  assert property (@(posedge clk) disable iff (!rst_n || !armed || soft_rst) load_req |-> !(|coef_write));

  a_discard_window :
  assert property (@(posedge clk) disable iff (!rst_n || !armed || soft_rst)
      load_req |=> (!(|coef_write)) [* ERX_DISCARD]);

  // The block written now read the bank of 27 cycles ago, with no LOAD since.
  a_update_epoch :
  assert property (@(posedge clk) disable iff (!rst_n || !armed || soft_rst)
      (|coef_write) |-> (epoch_hist[ERX_DISCARD-1] == adp_epoch) && !(|load_hist));

  a_copy_aligned :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      (since_rst > 6'(COPY_DELAY)) |-> bank_copy_s23 == copy_hist[COPY_DELAY-1]);

  a_epoch_toggle :
  assert property (@(posedge clk) disable iff (!rst_n || !armed || soft_rst)
      load_req |=> adp_epoch != epoch_hist[0]);

  a_capture :
  assert property (@(posedge clk) disable iff (!rst_n || !armed || soft_rst)
      csr_capture |=> adp_snapshot == bank_prev);

  a_valid_matches_mlse :
  assert property (@(posedge clk) disable iff (!rst_n || !armed || soft_rst)
      (since_soft >= 6'(QUIET)) && (since_rst >= 6'(QUIET)) |->
      valid_line[VALID_S25] == (mlse_valid && mlse_valid_prev));

  a_slicer_valid_own :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) slc_valid_own == slc_valid);

  // PIN CONDITION
  // The gate, m and the bounds of tap m - 1 are those of the cycle before, c_(m-1) that of
  // the bank now.
  logic [3:0] pin_tap_prev;
  logic pin_gate_prev;
  logic [ERX_TAP_W-1:0] pin_lo_prev;
  logic [ERX_TAP_W-1:0] pin_hi_prev;
  logic [ERX_TAP_W-1:0] pin_coef;
  logic pin_soft_prev;

  assign pin_coef = adp_bank[int'(pin_tap_prev)*ERX_COEF_ACC_W+ERX_TAP_FRAC+:ERX_TAP_W];

  always_ff @(posedge clk) begin
    pin_tap_prev <= 4'(seq_main_cursor) - 4'd1;
    pin_gate_prev <= csr_ctrl[ERX_CTRL_PIN_EN] && seq_tap_en && !seq_hold &&
        !csr_ctrl[ERX_CTRL_ADAPT_HOLD] && !csr_freeze[int'(seq_main_cursor)-1];
    pin_lo_prev <= csr_bound_lo[(int'(seq_main_cursor)-1)*ERX_TAP_W+:ERX_TAP_W];
    pin_hi_prev <= csr_bound_hi[(int'(seq_main_cursor)-1)*ERX_TAP_W+:ERX_TAP_W];
    pin_soft_prev <= soft_rst;
  end

  a_pin_condition :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      adp_pin_ok == (!pin_soft_prev && pin_gate_prev && (pin_coef != pin_lo_prev) && (pin_coef != pin_hi_prev)));

  // HOLD, FREEZE AND BOUNDS PER COEFFICIENT
  for (genvar k = 0; k < ERX_NCOEF; k++) begin : g_coef
    localparam bit IS_TAP = k < ERX_K_THR0;
    localparam bit IS_ALPHA = k == ERX_K_ALPHA;
    localparam int FIELD_W = IS_TAP ? ERX_TAP_W : (IS_ALPHA ? ERX_ALPHA_W : ERX_LVL_W);
    localparam int FRAC = IS_TAP ? ERX_TAP_FRAC : (IS_ALPHA ? ERX_ALPHA_FRAC : ERX_LVL_FRAC);

    logic group_en;
    logic signed [RAW_W-1:0] lo_acc;
    logic signed [RAW_W-1:0] hi_acc;
    logic signed [RAW_W-1:0] acc;

    assign group_en = IS_TAP ? seq_tap_en : (k < ERX_K_ALPHA) ? seq_thr_en :
        IS_ALPHA ? seq_alpha_en : seq_level_en;

    if (IS_ALPHA) begin : g_alpha
      logic [ERX_ALPHA_W-1:0] lo_field;
      logic [ERX_ALPHA_W-1:0] hi_field;

      assign lo_field = (csr_bound_lo[k*ERX_TAP_W+:ERX_ALPHA_W] > ERX_ALPHA_W'(ERX_ALPHA_MAX)) ?
          ERX_ALPHA_W'(ERX_ALPHA_MAX) : csr_bound_lo[k*ERX_TAP_W+:ERX_ALPHA_W];
      assign hi_field = (csr_bound_hi[k*ERX_TAP_W+:ERX_ALPHA_W] > ERX_ALPHA_W'(ERX_ALPHA_MAX)) ?
          ERX_ALPHA_W'(ERX_ALPHA_MAX) : csr_bound_hi[k*ERX_TAP_W+:ERX_ALPHA_W];
      assign lo_acc = RAW_W'(lo_field) <<< FRAC;
      assign hi_acc = (RAW_W'(hi_field) <<< FRAC) + RAW_W'((1 << FRAC) - 1);
      assign acc = RAW_W'(adp_bank[k*ERX_COEF_ACC_W+:ERX_COEF_ACC_W]);
    end else begin : g_signed
      assign lo_acc = RAW_W'(signed'(csr_bound_lo[k*ERX_TAP_W+:FIELD_W])) <<< FRAC;
      assign hi_acc = (RAW_W'(signed'(csr_bound_hi[k*ERX_TAP_W+:FIELD_W])) <<< FRAC) +
          RAW_W'((1 << FRAC) - 1);
      assign acc = RAW_W'(signed'(adp_bank[k*ERX_COEF_ACC_W+:ERX_COEF_ACC_W]));
    end

    logic still_prev;
    logic write_prev;
    logic signed [RAW_W-1:0] acc_prev;
    logic signed [RAW_W-1:0] lo_prev;
    logic signed [RAW_W-1:0] hi_prev;

    always_ff @(posedge clk) begin
      still_prev <= (hold_any || csr_freeze[k] || !group_en) && !load_req && !soft_rst;
      write_prev <= coef_write[k] && !soft_rst && (lo_acc <= hi_acc);
      acc_prev <= acc;
      lo_prev <= lo_acc;
      hi_prev <= hi_acc;
    end

    a_hold_freeze :
    assert property (@(posedge clk) disable iff (!rst_n || !armed) still_prev |-> acc == acc_prev);

    a_write_enabled :
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        coef_write[k] |-> !hold_any && !csr_freeze[k] && group_en);

    a_within_bounds :
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        write_prev |-> (lo_prev <= acc) && (acc <= hi_prev));
  end

  // VOTE DELAY
  // V is counted here from the resets and the gain set. No vote bit may act
  // before V saturates, and every one acts once it has.
  localparam int VOTE_TAP = 0;
  localparam int VOTE_ALPHA = 1;
  localparam int VOTE_SKIP = 2;

  logic [ERX_VOTE_W-1:0] vote_own;
  logic voting;

  assign voting = seq_gain_track && (vote_own == ERX_VOTE_W'(ERX_VOTE_DELAY));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) vote_own <= '0;
    else if (soft_rst || !seq_gain_track) vote_own <= '0;
    else if (vote_own != ERX_VOTE_W'(ERX_VOTE_DELAY)) vote_own <= vote_own + 1'b1;
  end

  a_vote_delay :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) (|vote_apply) |-> voting);

  a_vote_applied :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      voting |->
      vote_apply[VOTE_TAP] == csr_mu_cfg[ERX_MU_TAP_VOTE_TRK] &&
      vote_apply[VOTE_ALPHA] == csr_mu_cfg[ERX_MU_ALPHA_VOTE_TRK] &&
      (!vote_apply[VOTE_SKIP] || csr_mu_cfg[ERX_MU_ALPHA_SLOW_TRK]));

  // SLOW AND VOTED ALPHA IN TRACKING
  // OFF is counted here from the resets, and alpha may be written only for a
  // block adapted in a cycle with OFF = 0. A voted alpha that changes its code
  // lands in the middle of the new code.
  logic [5:0] off_own;
  logic [1:0] off_zero_line;
  logic alpha_write_prev;
  logic alpha_vote_prev;
  logic [ERX_ALPHA_W-1:0] alpha_field_prev;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) off_own <= '0;
    else if (soft_rst) off_own <= '0;
    else off_own <= off_own + 1'b1;
  end

  always_ff @(posedge clk) begin
    off_zero_line <= {off_zero_line[0], off_own == 6'd0};
    alpha_write_prev <= coef_write[ERX_K_ALPHA] && !soft_rst && !load_req;
    alpha_vote_prev <= voting && csr_mu_cfg[ERX_MU_ALPHA_VOTE_TRK];
    alpha_field_prev <= adp_bank[ERX_K_ALPHA*ERX_COEF_ACC_W+ERX_ALPHA_FRAC+:ERX_ALPHA_W];
  end

  a_alpha_slow :
  assert property (@(posedge clk) disable iff (!rst_n || !armed || soft_rst)
      coef_write[ERX_K_ALPHA] && voting && csr_mu_cfg[ERX_MU_ALPHA_SLOW_TRK] |->
      off_zero_line[1]);

  a_alpha_centred :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      alpha_write_prev && alpha_vote_prev &&
      adp_bank[ERX_K_ALPHA*ERX_COEF_ACC_W+ERX_ALPHA_FRAC+:ERX_ALPHA_W] != alpha_field_prev |->
      adp_bank[ERX_K_ALPHA*ERX_COEF_ACC_W+:ERX_ALPHA_FRAC] == ERX_ALPHA_FRAC'(1 << (ERX_ALPHA_FRAC - 1)));

  // AGC INTEGRATOR
  // The update is computed here without wrap and must land inside 0..65535.
  logic signed [ERX_AGC_W+1:0] agc_step;
  logic signed [ERX_AGC_W+1:0] agc_unbounded;
  logic signed [ERX_AGC_W+1:0] agc_expected;
  logic signed [ERX_AGC_W+1:0] agc_expected_prev;
  logic agc_update_prev;

  always_comb begin
    agc_step = (ERX_AGC_W + 2)'(1) <<< csr_agc_cfg[MU_AGC_LSB+:ERX_MU_W];
    if (adp_agc_count > csr_agc_cfg[AGC_TARGET_LSB+:CFG_W]) begin
      agc_unbounded = (ERX_AGC_W + 2)'(adp_agc) - agc_step;
    end else if (adp_agc_count < csr_agc_cfg[AGC_TARGET_LSB+:CFG_W]) begin
      agc_unbounded = (ERX_AGC_W + 2)'(adp_agc) + agc_step;
    end else begin
      agc_unbounded = (ERX_AGC_W + 2)'(adp_agc);
    end
    if (agc_unbounded < 0) agc_expected = '0;
    else if (agc_unbounded > (ERX_AGC_W + 2)'(16'hffff)) agc_expected = (ERX_AGC_W + 2)'(16'hffff);
    else agc_expected = agc_unbounded;
  end

  always_ff @(posedge clk) begin
    agc_expected_prev <= agc_expected;
    agc_update_prev   <= agc_update && !soft_rst;
  end

  a_agc_source :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) (adp_agc != agc_prev) |-> agc_cause_prev);

  a_agc_range :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      agc_update_prev |-> (ERX_AGC_W + 2)'(adp_agc) == agc_expected_prev);

endmodule
