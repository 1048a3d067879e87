// Bound checker of the lane invariants that the proofs of dv/formal also cover.
module erx_lane_sva #(
    parameter int NSYM = 128
) (
    input logic         clk,
    input logic         rst_n,
    input logic         soft_rst,
    input logic [383:0] adp_bank,
    input logic         adp_epoch,
    input logic         ffe_y_valid,
    input logic         slc_valid,
    input logic         adp_err_valid,
    input logic [159:0] ffe_taps,           // tap copy of the first FFE group
    input logic [119:0] slc_spec,           // T_j + AL_p in the first slicer group
    input logic [ 35:0] slc_al,             // AL_p for u in the first slicer group
    input logic [191:0] mlse_expected,      // E4(p, c) of the branch metrics
    input logic [191:0] adapt_expected,     // E4(p, c) of the adaptation errors
    input logic [  5:0] adapt_alpha,        // alpha of the adaptation targets
    input logic [ 23:0] coef_write,         // update written at the next edge
    input logic [  6:0] pi_code,
    input logic [ 21:0] cdr_int,
    input logic         seq_cdr_run,
    input logic         seq_cdr_integrate,
    input logic         seq_int_load,
    input logic [  2:0] seq_slew,
    input logic [  2:0] seq_state,
    input logic [  1:0] seq_decimation,
    input logic         seq_load,
    input logic         csr_restart,
    input logic [ 95:0] csr_timeouts
);

  /* verilator lint_off UNUSEDPARAM */
  `include "erx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int THRS = ERX_STATES - 1;

  // FIELDS OF THE BANK
  // The checker keeps alpha, the thresholds and the levels of each cycle for
  // as long as the slowest unit takes to read them.
  localparam int DEPTH = ERX_UPDATE_LAT;

  typedef struct packed {
    logic [ERX_STATES-1:0][ERX_LVL4_W-1:0] levels;  // L4, with two fraction bits
    logic [THRS-1:0][ERX_LVL_W-1:0] thresholds;
    logic [ERX_ALPHA_W-1:0] alpha;
  } coef_t;

  coef_t coef_now;
  logic [ERX_TAPS*ERX_TAP_W-1:0] taps_now;

  always_comb begin
    coef_now.alpha = adp_bank[ERX_K_ALPHA*ERX_COEF_ACC_W+ERX_ALPHA_FRAC+:ERX_ALPHA_W];
    for (int j = 0; j < THRS; j++) begin
      coef_now.thresholds[j] = adp_bank[(ERX_K_THR0+j)*ERX_COEF_ACC_W+ERX_LVL_FRAC+:ERX_LVL_W];
    end
    for (int i = 0; i < ERX_STATES; i++) begin
      coef_now.levels[i] = adp_bank[(ERX_K_LVL0+i)*ERX_COEF_ACC_W+ERX_LVL4_DROP+:ERX_LVL4_W];
    end
    for (int j = 0; j < ERX_TAPS; j++) begin
      taps_now[j*ERX_TAP_W+:ERX_TAP_W] =
          adp_bank[(ERX_K_TAP0+j)*ERX_COEF_ACC_W+ERX_TAP_FRAC+:ERX_TAP_W];
    end
  end

  // entry a holds the values of a + 1 cycles ago
  coef_t coef_hist[DEPTH];
  logic [ERX_TAPS*ERX_TAP_W-1:0] taps_hist[ERX_LAT_Y];
  logic epoch_hist[DEPTH];

  always_ff @(posedge clk) begin
    coef_hist[0]  <= coef_now;
    epoch_hist[0] <= adp_epoch;
    taps_hist[0]  <= taps_now;
    for (int a = 1; a < DEPTH; a++) begin
      coef_hist[a]  <= coef_hist[a-1];
      epoch_hist[a] <= epoch_hist[a-1];
    end
    for (int a = 1; a < ERX_LAT_Y; a++) taps_hist[a] <= taps_hist[a-1];
  end

  // DERIVED VALUES, PACKED AS EACH UNIT HOLDS THEM
  // AL_p = round(alpha L_p / 64) on the whole level L_p = L4_p >>> 2
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int al(coef_t coef, int p);
    return (int'(coef.alpha) * (int'($signed(coef.levels[p])) >>> ERX_FINE_W) +
            (1 << (ERX_ALPHA_SH - 1))) >>> ERX_ALPHA_SH;
  endfunction

  // AL4_p = (alpha L4_p + 32) >>> 6
  function automatic int al4(coef_t coef, int p);
    return (int'(coef.alpha) * int'($signed(coef.levels[p])) + (1 << (ERX_ALPHA_SH - 1))) >>>
        ERX_ALPHA_SH;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [THRS*ERX_STATES*ERX_U_W-1:0] spec_of(coef_t coef);
    for (int j = 0; j < THRS; j++) begin
      for (int p = 0; p < ERX_STATES; p++) begin
        spec_of[(j*ERX_STATES+p)*ERX_U_W+:ERX_U_W] =
            ERX_U_W'(int'($signed(coef.thresholds[j])) + al(coef, p));
      end
    end
  endfunction

  function automatic logic [ERX_STATES*ERX_AL_W-1:0] al_of(coef_t coef);
    for (int p = 0; p < ERX_STATES; p++) al_of[p*ERX_AL_W+:ERX_AL_W] = ERX_AL_W'(al(coef, p));
  endfunction

  // E4(p, c) = L4_c + AL4_p, at index 4c + p in erx_mlse and 4p + c in erx_adapt
  function automatic logic [ERX_STATES*ERX_STATES*ERX_E4_W-1:0] expected_of(coef_t coef,
                                                                            bit previous_major);
    for (int c = 0; c < ERX_STATES; c++) begin
      for (int p = 0; p < ERX_STATES; p++) begin
        int index;
        index = previous_major ? ERX_STATES * p + c : ERX_STATES * c + p;
        expected_of[index*ERX_E4_W+:ERX_E4_W] =
            ERX_E4_W'(int'($signed(coef.levels[c])) + al4(coef, p));
      end
    end
  endfunction

  // The checks run from the first edge after the first reset ends, because
  // the valid bits are unknown before it. A copy of rst_n is used for
  // disable iff, so rst_n only drives an asynchronous reset.
  logic live;
  /* verilator lint_off PROCASSINIT */  // the flag starts clear and the first reset sets it
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= 1'b0;
      reset_seen <= 1'b1;
    end else begin
      live <= reset_seen;
    end
  end

  // COPIES AS THE UNITS READ THEM
  // Each copy is kept from the cycle its unit reads it for block b until the
  // block is known to be valid at that unit's output.
  logic [ERX_LAT_Y-2:0][ERX_TAPS*ERX_TAP_W-1:0] ffe_taps_line;  // entry a: a + 1 cycles ago
  logic [1:0][THRS*ERX_STATES*ERX_U_W-1:0] slc_spec_line;
  logic [ERX_STATES*ERX_AL_W-1:0] slc_al_prev;
  logic [1:0][ERX_STATES*ERX_STATES*ERX_E4_W-1:0] adapt_expected_line;
  logic [1:0][ERX_ALPHA_W-1:0] adapt_alpha_line;

  always_ff @(posedge clk) begin
    ffe_taps_line <= {ffe_taps_line[ERX_LAT_Y-3:0], ffe_taps};
    slc_spec_line <= {slc_spec_line[0], slc_spec};
    slc_al_prev <= slc_al;
    adapt_expected_line <= {adapt_expected_line[0], adapt_expected};
    adapt_alpha_line <= {adapt_alpha_line[0], adapt_alpha};
  end

  logic ffe_ok;
  logic slicer_ok;
  logic mlse_ok;
  logic adapt_ok;

  always_comb begin
    ffe_ok = ffe_taps_line[ERX_LAT_Y-2] == taps_hist[ERX_LAT_Y-1];
    slicer_ok = slc_spec_line[1] == spec_of(coef_hist[ERX_LAT_SLICER-1]) &&
        slc_al_prev == al_of(coef_hist[ERX_LAT_SLICER-1]);
    mlse_ok = mlse_expected == expected_of(coef_hist[ERX_LAT_Y-1], 1'b0);
    adapt_ok = adapt_expected_line[1] == expected_of(coef_hist[ERX_LAT_SUM-1], 1'b1) &&
        adapt_alpha_line[1] == coef_hist[ERX_LAT_SUM-1].alpha;
  end

  // ONE BANK PER BLOCK
  // Block b reads A[b], the bank of cycle b, in every unit.
  a_ffe_taps_of_block :
  assert property (@(posedge clk) disable iff (!live || !reset_seen) ffe_y_valid |-> ffe_ok)
  else $error("FFE taps of the block are not A[b]");

  a_slicer_of_block :
  assert property (@(posedge clk) disable iff (!live || !reset_seen) slc_valid |-> slicer_ok)
  else $error("slicer thresholds or AL of the block are not from A[b]");

  a_mlse_levels_of_block :
  assert property (@(posedge clk) disable iff (!live || !reset_seen) ffe_y_valid |-> mlse_ok)
  else $error("branch-metric levels of the block are not from A[b]");

  a_adapt_levels_of_block :
  assert property (@(posedge clk) disable iff (!live || !reset_seen) adp_err_valid |-> adapt_ok)
  else $error("adaptation levels of the block are not from A[b]");

  // The update of block b is written at edge b + 28 into the bank of the
  // block's own epoch.
  a_update_of_block_epoch :
  assert property (@(posedge clk) disable iff (!live || !reset_seen)
      (|coef_write) |-> epoch_hist[ERX_UPDATE_LAT-2] == adp_epoch)
  else $error("update written into a bank of another epoch");

  // PHASE CODE STEP AND FROZEN INTEGRAL
  localparam int CODES = 1 << ERX_CODE_W;
  localparam int STEP_CODES = ERX_STEP_MAX >> ERX_PHI_FRAC;

  logic [ERX_CODE_W-1:0] code_prev;
  logic [ERX_CODE_W-1:0] code_delta;
  logic                  frozen;

  always_ff @(posedge clk) code_prev <= pi_code;

  assign code_delta = pi_code - code_prev;
  assign frozen = (!seq_cdr_run || !seq_cdr_integrate) && !seq_int_load && !soft_rst;

  a_code_step_bounded :
  assert property (@(posedge clk) disable iff (!live || !reset_seen)
      int'(code_delta) <= STEP_CODES || int'(code_delta) >= CODES - STEP_CODES)
  else $error("a_code_step_bounded: phase code moved from %0d to %0d", code_prev, pi_code);

  a_frozen_integral_holds :
  assert property (@(posedge clk) disable iff (!live || !reset_seen) frozen |=> $stable(cdr_int))
  else $error("a_frozen_integral_holds: integral moved while frozen");

  // The Centre step slews only the open loop, in CDR_COARSE.
  a_slew_open_loop :
  assert property (@(posedge clk) disable iff (!live || !reset_seen)
      (seq_slew != 3'd0) |-> !seq_cdr_run && !seq_cdr_integrate && (seq_state == ERX_ST_CDR_COARSE))
  else $error("a_slew_open_loop: slew %0d with the loop closed or in state %0d", seq_slew, seq_state);

  // PATH-METRIC SPREAD
  // Path metrics have no reset. Stage j of a window starts from metrics of a
  // real window at edge j + 1, from any initial state, so every stage is
  // checked once the whole window has been flushed.
  localparam int SEG = (NSYM == 4) ? 4 : 8;
  localparam int NWIN = NSYM / SEG;
  localparam int NSTG = (2 * ERX_LEAD + SEG) / 2;
  localparam int PMV_W = ERX_STATES * ERX_PM_W;
  localparam int PM_SPREAD = ERX_BM_MAX;
  localparam int CAND_SPREAD = 2 * ERX_BM_MAX;
  localparam int HALF = 1 << (ERX_PM_W - 1);

  int unsigned flushed = 0;
  always_ff @(posedge clk) if (flushed <= NSTG) flushed <= flushed + 1;

  // Every two metrics lie within PM_SPREAD of each other, modulo 256.
  function automatic logic metrics_close(input logic [PMV_W-1:0] v);
    metrics_close = 1'b1;
    for (int p = 0; p < ERX_STATES; p++) begin
      for (int q = 0; q < ERX_STATES; q++) begin
        if (ERX_PM_W'(v[q*ERX_PM_W+:ERX_PM_W] - v[p*ERX_PM_W+:ERX_PM_W]) > PM_SPREAD &&
            ERX_PM_W'(v[p*ERX_PM_W+:ERX_PM_W] - v[q*ERX_PM_W+:ERX_PM_W]) > PM_SPREAD) begin
          metrics_close = 1'b0;
        end
      end
    end
  endfunction

  // All candidates lie in [cand_p, cand_p + CAND_SPREAD] for some p, and the
  // survivor metric is one of them with none preceding it.
  function automatic logic step_ordered(input logic [PMV_W-1:0] cand,
                                        input logic [ERX_PM_W-1:0] metric);
    logic any_base;
    logic found;
    logic below;
    any_base = 1'b0;
    found = 1'b0;
    below = 1'b0;
    for (int p = 0; p < ERX_STATES; p++) begin
      logic base_ok;
      base_ok = 1'b1;
      for (int q = 0; q < ERX_STATES; q++) begin
        if (ERX_PM_W'(cand[q*ERX_PM_W+:ERX_PM_W] - cand[p*ERX_PM_W+:ERX_PM_W]) > CAND_SPREAD)
          base_ok = 1'b0;
      end
      any_base = any_base | base_ok;
      if (cand[p*ERX_PM_W+:ERX_PM_W] == metric) found = 1'b1;
      if (ERX_PM_W'(cand[p*ERX_PM_W+:ERX_PM_W] - metric) >= HALF) below = 1'b1;
    end
    return any_base && found && !below;
  endfunction

  for (genvar w = 0; w < NWIN; w++) begin : g_window
    for (genvar j = 0; j < NSTG; j++) begin : g_stage
      logic [PMV_W-1:0] pm_in;
      logic [PMV_W-1:0] pm_mid;
      logic [PMV_W-1:0] pm_next;
      logic [ERX_STATES-1:0] first_ok;
      logic [ERX_STATES-1:0] second_ok;
      logic stage_ok;

      assign pm_in   = u_mlse.gen_window[w].u_window.gen_stage[j].u_stage.mlse_pm_in;
      assign pm_mid  = u_mlse.gen_window[w].u_window.gen_stage[j].u_stage.mlse_pm_mid;
      assign pm_next = u_mlse.gen_window[w].u_window.gen_stage[j].u_stage.mlse_pm_next;

      for (genvar c = 0; c < ERX_STATES; c++) begin : g_state
        assign first_ok[c] = step_ordered(
            u_mlse.gen_window[w].u_window.gen_stage[j].u_stage.gen_state[c].u_acs_first.mlse_cand,
            pm_mid[c*ERX_PM_W+:ERX_PM_W]
        );
        assign second_ok[c] = step_ordered(
            u_mlse.gen_window[w].u_window.gen_stage[j].u_stage.gen_state[c].u_acs_second.mlse_cand,
            pm_next[c*ERX_PM_W+:ERX_PM_W]
        );
      end

      assign stage_ok = metrics_close(
          pm_in
      ) && metrics_close(
          pm_mid
      ) && metrics_close(
          pm_next
      ) && (&first_ok) && (&second_ok);

      a_metric_spread :
      assert property (@(posedge clk) flushed > NSTG |-> stage_ok)
      else $error("a_metric_spread: window %0d stage %0d out of the modulo ordering range", w, j);
    end
  end

  // SEQUENCER PROGRESS
  // A state is entered when the state code changes, and SIGNAL_DETECT is
  // entered again by a restart, which always brings an automatic LOAD.
  localparam int AGC_FRAME_SHIFT = $clog2(ERX_AGC_FRAME / NSYM);
  localparam int MLSE_SHIFT_MAX = (1 << ERX_DEC_W) - 2;
  localparam int ELAPSED_W = ERX_TIMEOUT_W + ERX_TIMEOUT_UNIT +
      ((AGC_FRAME_SHIFT > MLSE_SHIFT_MAX) ? AGC_FRAME_SHIFT : MLSE_SHIFT_MAX) + 1;

  logic [  ERX_STATE_W-1:0] state_prev;
  logic                     entry;
  logic [    ELAPSED_W-1:0] elapsed;
  logic [    ELAPSED_W-1:0] elapsed_now;
  logic                     timed;
  logic [ERX_TIMEOUT_W-1:0] timeout;
  logic [    ELAPSED_W-1:0] timeout_cycles;
  logic                     expired_prev;
  logic                     early_prev;
  logic                     restart;
  logic [              1:0] mlse_shift;

  assign mlse_shift = (seq_decimation == 2'd0) ? 2'd0 : seq_decimation - 2'd1;
  assign entry = (seq_state != state_prev) || (seq_int_load && (seq_state == ERX_ST_SIGNAL));
  assign restart = seq_int_load && (seq_state == ERX_ST_SIGNAL) && (state_prev != ERX_ST_IDLE);
  assign elapsed_now = entry ? '0 : (&elapsed) ? elapsed : elapsed + 1'b1;

  always_comb begin
    timed = 1'b1;
    case (seq_state)
      ERX_ST_SIGNAL:     timeout = csr_timeouts[0*ERX_TIMEOUT_W+:ERX_TIMEOUT_W];
      ERX_ST_AGC:        timeout = csr_timeouts[1*ERX_TIMEOUT_W+:ERX_TIMEOUT_W];
      ERX_ST_CDR_COARSE: timeout = csr_timeouts[2*ERX_TIMEOUT_W+:ERX_TIMEOUT_W];
      ERX_ST_FFE_SLICER: timeout = csr_timeouts[3*ERX_TIMEOUT_W+:ERX_TIMEOUT_W];
      ERX_ST_MLSE:       timeout = csr_timeouts[4*ERX_TIMEOUT_W+:ERX_TIMEOUT_W];
      ERX_ST_LOS_HOLD:   timeout = csr_timeouts[5*ERX_TIMEOUT_W+:ERX_TIMEOUT_W];
      default: begin
        timed   = 1'b0;
        timeout = '0;
      end
    endcase
    // AGC counts its timeout in frames of 128 / NSYM cycles, MLSE in units of 2^X cycles.
    timeout_cycles = ELAPSED_W'((timeout == '0) ? 1 : timeout) << ERX_TIMEOUT_UNIT;
    if (seq_state == ERX_ST_AGC) timeout_cycles = timeout_cycles << AGC_FRAME_SHIFT;
    if (seq_state == ERX_ST_MLSE) timeout_cycles = timeout_cycles << mlse_shift;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst) begin
      state_prev   <= ERX_ST_IDLE;
      elapsed      <= '0;
      expired_prev <= 1'b0;
      early_prev   <= 1'b0;
    end else begin
      state_prev   <= seq_state;
      elapsed      <= elapsed_now;
      expired_prev <= timed && (elapsed_now >= timeout_cycles - 1'b1);
      early_prev   <= timed && (elapsed_now < timeout_cycles - 1'b1) && !csr_restart;
    end
  end

  // In the last cycle that its timeout allows, a state is left or entered
  // again at the next edge.
  a_state_left_by_timeout :
  assert property (@(posedge clk) disable iff (!live || !reset_seen) expired_prev |-> entry)
  else $error("a_state_left_by_timeout: state %0d outlived its timeout", state_prev);

  // A state with a timeout restarts only on CMD.RESTART or at its timeout edge, because
  // loss of lock restarts TRACK alone.
  a_state_kept_to_timeout :
  assert property (@(posedge clk) disable iff (!live || !reset_seen) early_prev |-> !restart)
  else $error("a_state_kept_to_timeout: state %0d restarted before its timeout", state_prev);

endmodule
