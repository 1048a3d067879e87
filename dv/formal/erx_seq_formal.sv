module erx_seq_formal #(
    parameter int NSYM = 4
) (
    input logic        clk,
    input logic        rst_n,
    input logic        soft_rst,
    input logic [ 5:0] csr_ctrl,
    input logic [ 9:0] csr_manual,
    input logic [17:0] csr_ffe_cfg,
    input logic [19:0] csr_lock_cfg,
    input logic [15:0] csr_err_max,
    input logic [31:0] csr_pv_max,
    input logic [31:0] csr_acq_cfg,
    input logic [13:0] csr_centre_cfg,
    input logic [95:0] csr_timeouts,
    input logic [ 7:0] csr_retry_limit,
    input logic [31:0] csr_los_cfg,
    input logic [29:0] csr_agc_cfg,
    input logic        csr_restart,
    input logic        csr_load,
    input logic        adp_signal,
    input logic        adp_agc_eval,
    input logic [ 7:0] adp_agc_count,
    input logic        adp_err_valid,
    input logic [ 7:0] adp_err_count,
    input logic [26:0] cdr_step,
    input logic [21:0] cdr_int,
    input logic        cdr_z_valid,
    input logic [19:0] cdr_pd,
    input logic [ 7:0] cdr_err,
    input logic [ 7:0] cdr_trans,
    input logic [15:0] adp_alpha
);

  `include "erx_params.vh"
  `include "erx_regs.vh"

  localparam int AGC_FRAME_SHIFT = $clog2(ERX_AGC_FRAME / NSYM);
  localparam int MLSE_SHIFT_MAX = (1 << ERX_DEC_W) - 2;
  localparam int ELAPSED_W = ERX_TIMEOUT_W + ERX_TIMEOUT_UNIT +
      ((AGC_FRAME_SHIFT > MLSE_SHIFT_MAX) ? AGC_FRAME_SHIFT : MLSE_SHIFT_MAX) + 1;

  logic [ERX_STATE_W-1:0] seq_state;
  logic seq_lock;
  logic seq_los;
  logic [7:0] seq_retry_count;
  logic [ERX_MCUR_W-1:0] seq_main_cursor;
  logic [ERX_DEC_W-1:0] seq_decimation;
  logic [ERX_TU_W-1:0] seq_target_u;
  logic seq_cdr_run;
  logic seq_cdr_integrate;
  logic seq_gain_track;
  logic seq_int_load;
  logic [ERX_INT_W-1:0] seq_int_value;
  logic [ERX_SLEW_W-1:0] seq_slew;
  logic [ERX_ACQ_STEP_W-1:0] seq_acq_step;
  logic [ERX_CODE_W-1:0] seq_ctr_phase;
  logic [ERX_CODE_W-1:0] seq_ctr_pick;
  logic [14:0] seq_ctr_ref;
  logic seq_hold;
  logic seq_tap_en;
  logic seq_alpha_en;
  logic seq_level_en;
  logic seq_thr_en;
  logic seq_mlse_decisions;
  logic seq_agc_run;
  logic seq_agc_level_hold;
  logic seq_load;
  logic seq_lock_event;
  logic seq_lol_event;
  logic seq_los_event;
  logic seq_retry_event;

  // COVER INPUTS
  // The cover build wires an idle CDR and a constant alpha and holds CFG_ACQ and
  // CFG_CENTRE at reset. This is done by wiring and not by assumption, so that synthesis
  // removes the Centre bins, the compare tree and the confirm count (1,338 state bits down
  // to 687). Left free, they keep the search short of the CDR_COARSE timeout within its
  // time limit.
  logic [31:0] acq_cfg;
  logic [13:0] centre_cfg;
  logic [21:0] int_value;
  logic        z_valid;
  logic [19:0] phase_detect;
  logic [ 7:0] slicer_err;
  logic [ 7:0] transitions;
  logic [15:0] alpha;

`ifdef SEQ_COVER
  assign acq_cfg      = ERX_RST_CFG_ACQ;
  assign centre_cfg   = ERX_RST_CFG_CENTRE[13:0];
  assign int_value    = '0;
  assign z_valid      = 1'b0;
  assign phase_detect = '0;
  assign slicer_err   = '0;
  assign transitions  = '0;
  assign alpha        = '0;
`else
  assign acq_cfg      = csr_acq_cfg;
  assign centre_cfg   = csr_centre_cfg;
  assign int_value    = cdr_int;
  assign z_valid      = cdr_z_valid;
  assign phase_detect = cdr_pd;
  assign slicer_err   = cdr_err;
  assign transitions  = cdr_trans;
  assign alpha        = adp_alpha;
`endif

  erx_seq #(
      .NSYM(NSYM)
  ) u_seq (
      .clk               (clk),
      .rst_n             (rst_n),
      .soft_rst          (soft_rst),
      .csr_ctrl          (csr_ctrl),
      .csr_manual        (csr_manual),
      .csr_ffe_cfg       (csr_ffe_cfg),
      .csr_lock_cfg      (csr_lock_cfg),
      .csr_err_max       (csr_err_max),
      .csr_pv_max        (csr_pv_max),
      .csr_acq_cfg       (acq_cfg),
      .csr_centre_cfg    (centre_cfg),
      .csr_timeouts      (csr_timeouts),
      .csr_retry_limit   (csr_retry_limit),
      .csr_los_cfg       (csr_los_cfg),
      .csr_agc_cfg       (csr_agc_cfg),
      .csr_restart       (csr_restart),
      .csr_load          (csr_load),
      .adp_signal        (adp_signal),
      .adp_agc_eval      (adp_agc_eval),
      .adp_agc_count     (adp_agc_count),
      .adp_err_valid     (adp_err_valid),
      .adp_err_count     (adp_err_count),
      .cdr_step          (cdr_step),
      .cdr_int           (int_value),
      .cdr_z_valid       (z_valid),
      .cdr_pd            (phase_detect),
      .cdr_err           (slicer_err),
      .cdr_trans         (transitions),
      .adp_alpha         (alpha),
      .seq_state         (seq_state),
      .seq_lock          (seq_lock),
      .seq_los           (seq_los),
      .seq_retry_count   (seq_retry_count),
      .seq_main_cursor   (seq_main_cursor),
      .seq_decimation    (seq_decimation),
      .seq_target_u      (seq_target_u),
      .seq_cdr_run       (seq_cdr_run),
      .seq_cdr_integrate (seq_cdr_integrate),
      .seq_gain_track    (seq_gain_track),
      .seq_int_load      (seq_int_load),
      .seq_int_value     (seq_int_value),
      .seq_slew          (seq_slew),
      .seq_acq_step      (seq_acq_step),
      .seq_ctr_phase     (seq_ctr_phase),
      .seq_ctr_pick      (seq_ctr_pick),
      .seq_ctr_ref       (seq_ctr_ref),
      .seq_hold          (seq_hold),
      .seq_tap_en        (seq_tap_en),
      .seq_alpha_en      (seq_alpha_en),
      .seq_level_en      (seq_level_en),
      .seq_thr_en        (seq_thr_en),
      .seq_mlse_decisions(seq_mlse_decisions),
      .seq_agc_run       (seq_agc_run),
      .seq_agc_level_hold(seq_agc_level_hold),
      .seq_load          (seq_load),
      .seq_lock_event    (seq_lock_event),
      .seq_lol_event     (seq_lol_event),
      .seq_los_event     (seq_los_event),
      .seq_retry_event   (seq_retry_event)
  );

  // PROTOCOL
  // The lane starts in rst_n. Every other input may change in any cycle, the
  // timeouts included, and the timeouts are not limited, because the helper
  // below keeps the proof short for any value.
  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  always_comb begin
    if (first) assume (!rst_n);
  end

  // TIME IN STATE
  // A state is entered when the state code changes, and SIGNAL_DETECT is
  // entered again by a restart, which always brings an automatic LOAD.
  logic [ERX_STATE_W-1:0] state_prev;
  logic                   entry;
  logic [  ELAPSED_W-1:0] elapsed;  // cycles since the entry edge
  logic [  ELAPSED_W-1:0] elapsed_now;

  assign entry = (seq_state != state_prev) || (seq_int_load && (seq_state == ERX_ST_SIGNAL));
  assign elapsed_now = entry ? '0 : (&elapsed) ? elapsed : elapsed + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst) begin
      state_prev <= ERX_ST_IDLE;
      elapsed    <= '0;
    end else begin
      state_prev <= seq_state;
      elapsed    <= elapsed_now;
    end
  end

  // TIMEOUT OF THE CURRENT STATE
  logic                     timed;
  logic [ERX_TIMEOUT_W-1:0] timeout;
  logic [    ELAPSED_W-1:0] timeout_cycles;
  logic [              1:0] mlse_shift;  // X of the MLSE window

  assign mlse_shift = (seq_decimation == 2'd0) ? 2'd0 : seq_decimation - 2'd1;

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
    timeout_cycles = ELAPSED_W'((timeout == '0) ? 1 : timeout) << ERX_TIMEOUT_UNIT;
    if (seq_state == ERX_ST_AGC) timeout_cycles = timeout_cycles << AGC_FRAME_SHIFT;
    if (seq_state == ERX_ST_MLSE) timeout_cycles = timeout_cycles << mlse_shift;
  end

  // PROGRESS
  // In the last cycle that the current timeout allows, the state must be
  // left or entered again at the next edge. Each acquisition state has its
  // own assertion.
  logic                   expired_prev;
  logic [ERX_STATE_W-1:0] expired_state;
  logic                   early_prev;

  always_ff @(posedge clk) begin
    expired_prev  <= rst_n && !soft_rst && timed && (elapsed_now >= timeout_cycles - 1'b1);
    expired_state <= seq_state;
    early_prev    <= rst_n && !soft_rst && timed && (elapsed_now < timeout_cycles - 1'b1) && !csr_restart;
  end

  logic expired_signal;
  logic expired_agc;
  logic expired_coarse;
  logic expired_slicer;
  logic expired_mlse;
  logic expired_hold;

  assign expired_signal = !first && rst_n && expired_prev && expired_state == ERX_ST_SIGNAL;
  assign expired_agc    = !first && rst_n && expired_prev && expired_state == ERX_ST_AGC;
  assign expired_coarse = !first && rst_n && expired_prev && expired_state == ERX_ST_CDR_COARSE;
  assign expired_slicer = !first && rst_n && expired_prev && expired_state == ERX_ST_FFE_SLICER;
  assign expired_mlse   = !first && rst_n && expired_prev && expired_state == ERX_ST_MLSE;
  assign expired_hold   = !first && rst_n && expired_prev && expired_state == ERX_ST_LOS_HOLD;

  always_comb begin
    if (expired_signal) signal_detect_left : assert (entry);
    if (expired_agc) agc_left : assert (entry);
    if (expired_coarse) cdr_coarse_left : assert (entry);
    if (expired_slicer) ffe_slicer_left : assert (entry);
    if (expired_mlse) mlse_left : assert (entry);
    if (expired_hold) los_hold_left : assert (entry);
  end

  // Before its timeout edge a state restarts only on CMD.RESTART. Loss of lock
  // restarts TRACK, which has no timeout.
  logic restart;

  assign restart = seq_int_load && (seq_state == ERX_ST_SIGNAL) && (state_prev != ERX_ST_IDLE);

  always_comb begin
    if (!first && rst_n && early_prev) timeout_not_early : assert (!restart);
  end

  // A timeout must be reachable, or its check says nothing. FFE_SLICER and
  // MLSE are entered at the earliest after a lock window of 64 cycles, so
  // their timeouts lie past 160 cycles, beyond the cover search. The AGC
  // timeout is at least 64 frames of 128 / NSYM cycles, so the cover search
  // runs the NSYM = 128 build, where a frame is one cycle.
  always_comb begin
    signal_detect_timeout : cover (expired_signal);
    agc_timeout : cover (expired_agc);
    cdr_coarse_timeout : cover (expired_coarse);
    los_hold_timeout : cover (expired_hold);
  end

  // INDUCTION HELPER
  // The state timer counts the same cycles, which keeps the induction short.
  always_comb begin
    if (!first && rst_n && timed) begin
      timer_matches_entry : assert (elapsed_now + 1'b1 == ELAPSED_W'(u_seq.seq_timer_q));
    end
  end

endmodule
