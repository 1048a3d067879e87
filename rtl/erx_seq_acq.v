// Frequency acquisition of the coarse CDR state: measure, centre, pull in and confirm.
`default_nettype none

module erx_seq_acq (
    clk,
    rst_n,
    soft_rst,
    acq_run,
    csr_acq_cfg,
    csr_centre_cfg,
    cdr_int,
    cdr_z_valid,
    cdr_err,
    slip_burst,
    slip_fail_held,
    slip_end,
    slip_up,
    slip_down,
    acq_step_start,
    acq_start,
    acq_open,
    acq_slew,
    acq_load,
    acq_value,
    acq_pass,
    acq_step,
    acq_ctr_phase,
    acq_ctr_pick,
    acq_ctr_ref
);

  /* verilator lint_off UNUSEDPARAM */  // shared includes, only some constants are used here
  `include "erx_params.vh"
  `include "erx_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer STEP_W = ERX_ACQ_STEP_W;
  localparam [STEP_W-1:0] STEP_MEASURE = 2'd0;
  localparam [STEP_W-1:0] STEP_CENTRE = 2'd1;
  localparam [STEP_W-1:0] STEP_PULL = 2'd2;
  localparam [STEP_W-1:0] STEP_CONFIRM = 2'd3;
  localparam integer WIN_W = ERX_ACQ_WIN_W;
  localparam integer REPEAT_W = ERX_ACQ_REPEAT_W;
  localparam integer LENGTH_W = ERX_ACQ_PULL_W;  // pull-in and confirm fields
  localparam integer TIMER_W = ERX_ACQ_STEP_BASE + (1 << LENGTH_W) - 1;  // longest step 2^21
  localparam integer COUNT_W = ERX_ACQ_WIN_BASE + (1 << WIN_W);  // N of the longest window
  localparam integer SHIFT_W = 5;
  localparam integer LOAD_W = COUNT_W + 1 + ERX_ACQ_LOAD_BASE - ERX_ACQ_WIN_BASE;
  localparam integer SUM_W = LOAD_W + 1;
  localparam integer INT_LO_I = -ERX_INT_MAX;
  localparam [31:0] INT_HI_WORD = ERX_INT_MAX;
  localparam [31:0] INT_LO_WORD = INT_LO_I;
  localparam signed [SUM_W-1:0] INT_HI = {{(SUM_W - 32) {INT_HI_WORD[31]}}, INT_HI_WORD};
  localparam signed [SUM_W-1:0] INT_LO = {{(SUM_W - 32) {INT_LO_WORD[31]}}, INT_LO_WORD};
  localparam integer LOAD_TOP_I = ERX_ACQ_LOAD_BASE - ERX_ACQ_WIN_BASE;
  localparam [SHIFT_W-1:0] LOAD_TOP = LOAD_TOP_I[SHIFT_W-1:0];
  localparam [TIMER_W-1:0] TIMER_ONE = {{(TIMER_W - 1) {1'b0}}, 1'b1};
  localparam [SHIFT_W-1:0] WIN_BASE = ERX_ACQ_WIN_BASE[SHIFT_W-1:0];
  localparam [SHIFT_W-1:0] STEP_BASE = ERX_ACQ_STEP_BASE[SHIFT_W-1:0];
  localparam integer ERR_W = 8;
  localparam integer SLEW_W = ERX_SLEW_W;
  localparam integer PHASE_W = ERX_CODE_W;
  localparam integer REF_W = ERX_CTR_SMOOTH_W;
  localparam integer ERRORS_W = ERX_CTR_CONFIRM_W;
  localparam integer LIMIT_W = ERX_CTR_LIMIT_W;
  localparam integer MARGIN_W = ERX_ACQ_MARGIN_W;
  localparam integer TOL_W = ERX_CTR_TOL_W;
  localparam integer SCALE_W = 6;  // k = ACQ_CONFIRM - CTR_PASSES + log2 S, -3 to 17

  input wire clk;
  input wire rst_n;
  input wire soft_rst;
  input wire acq_run;  // CDR_COARSE
  /* verilator lint_off UNUSEDSIGNAL */  // the detector fields are taken by erx_seq_slip
  input wire [ERX_CFG_ACQ_W-1:0] csr_acq_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [ERX_CFG_CENTRE_W-1:0] csr_centre_cfg;
  input wire [ERX_INT_W-1:0] cdr_int;
  input wire cdr_z_valid;
  input wire [ERR_W-1:0] cdr_err;
  input wire slip_burst;
  input wire slip_fail_held;
  input wire slip_end;
  input wire slip_up;
  input wire slip_down;
  output wire acq_step_start;  // first edge of a step
  output wire acq_start;  // first edge of a measurement
  output wire acq_open;  // the loop is open, in Measure and Centre
  output wire [SLEW_W-1:0] acq_slew;
  output wire acq_load;  // last edge of a measurement, the integral is loaded next
  output wire [ERX_INT_W-1:0] acq_value;
  output wire acq_pass;  // last edge of a confirm without a failure
  output wire [STEP_W-1:0] acq_step;  // step of the coming edge
  output wire [PHASE_W-1:0] acq_ctr_phase;
  output wire [PHASE_W-1:0] acq_ctr_pick;
  output wire [REF_W-1:0] acq_ctr_ref;

  reg         [          STEP_W-1:0] acq_step_q;
  reg                                acq_first_q;  // the next edge is the first of a step
  reg         [         TIMER_W-1:0] acq_timer_q;
  reg         [         TIMER_W-1:0] acq_last_q;  // step length less one
  reg         [           WIN_W-1:0] acq_win_q;
  reg         [        REPEAT_W-1:0] acq_repeat_q;
  reg signed  [         COUNT_W-1:0] acq_count_q;  // N
  reg                                acq_fail_q;

  reg         [         SHIFT_W-1:0] acq_log;
  wire        [         TIMER_W-1:0] acq_last_now;
  wire                               acq_last;
  wire                               acq_step_end;
  wire signed [         COUNT_W-1:0] acq_sign;
  wire signed [         COUNT_W-1:0] acq_count_d;
  wire        [         COUNT_W-1:0] acq_size;
  wire                               acq_again;
  wire        [         SHIFT_W-1:0] acq_shift;
  wire signed [          LOAD_W-1:0] acq_offset;
  wire signed [           SUM_W-1:0] acq_sum;
  wire                               acq_fail;
  wire                               acq_burst;
  wire                               acq_level;
  wire                               acq_ctr_run;
  wire                               acq_ctr_done;
  wire        [  ERX_CTR_SLEW_W-1:0] acq_ctr_shift;
  wire        [ERX_CTR_PASSES_W-1:0] acq_ctr_passes;

  // STEP LENGTH
  // Each step takes its length field at its first edge. That edge is never the last one,
  // because every step is at least 64 edges long.
  always @* begin
    case (acq_step_q)
      STEP_MEASURE:
      acq_log = {{(SHIFT_W - WIN_W) {1'b0}}, csr_acq_cfg[ERX_ACQ_WIN_LSB+:WIN_W]} + WIN_BASE;
      STEP_PULL: acq_log = {1'b0, csr_acq_cfg[ERX_ACQ_PULL_LSB+:LENGTH_W]} + STEP_BASE;
      default: acq_log = {1'b0, csr_acq_cfg[ERX_ACQ_CONFIRM_LSB+:LENGTH_W]} + STEP_BASE;
    endcase
  end

  assign acq_last_now = (TIMER_ONE << acq_log) - 1'b1;
  assign acq_step_start = acq_run & acq_first_q;
  assign acq_start = acq_step_start & (acq_step_q == STEP_MEASURE);
  assign acq_last = acq_run & ~acq_first_q &
      ((acq_step_q == STEP_CENTRE) ? acq_ctr_done : (acq_timer_q == acq_last_q));
  assign acq_step_end = acq_last & ~acq_pass;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_step_q <= STEP_MEASURE;
      acq_first_q <= 1'b1;
      acq_timer_q <= {TIMER_W{1'b0}};
      acq_last_q <= {TIMER_W{1'b0}};
      acq_win_q <= {WIN_W{1'b0}};
      acq_repeat_q <= {REPEAT_W{1'b0}};
    end else if (soft_rst || !acq_run) begin
      acq_step_q <= STEP_MEASURE;
      acq_first_q <= 1'b1;
      acq_timer_q <= {TIMER_W{1'b0}};
      acq_last_q <= {TIMER_W{1'b0}};
      acq_win_q <= {WIN_W{1'b0}};
      acq_repeat_q <= {REPEAT_W{1'b0}};
    end else begin
      acq_first_q <= acq_step_end;
      if (acq_step_end) begin
        case (acq_step_q)
          STEP_MEASURE: acq_step_q <= acq_again ? STEP_MEASURE : STEP_CENTRE;
          STEP_CENTRE:  acq_step_q <= STEP_PULL;
          STEP_PULL:    acq_step_q <= STEP_CONFIRM;
          default:      acq_step_q <= acq_burst ? STEP_MEASURE : STEP_CENTRE;
        endcase
        acq_timer_q <= {TIMER_W{1'b0}};
      end else begin
        acq_timer_q <= acq_timer_q + 1'b1;
      end
      if (acq_first_q) begin
        acq_last_q <= acq_last_now;
      end
      if (acq_start) begin
        acq_win_q    <= csr_acq_cfg[ERX_ACQ_WIN_LSB+:WIN_W];
        acq_repeat_q <= csr_acq_cfg[ERX_ACQ_REPEAT_LSB+:REPEAT_W];
      end
    end
  end

  // SIGNED BURST COUNT
  // |N| is at most W / 2, because a burst lasts at least two edges.
  assign acq_sign = slip_up ? {{(COUNT_W - 1) {1'b0}}, 1'b1} :
                    slip_down ? {COUNT_W{1'b1}} : {COUNT_W{1'b0}};
  assign acq_count_d = acq_count_q + (slip_end ? acq_sign : {COUNT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_count_q <= {COUNT_W{1'b0}};
    end else if (soft_rst) begin
      acq_count_q <= {COUNT_W{1'b0}};
    end else if (acq_start) begin
      acq_count_q <= {COUNT_W{1'b0}};
    end else if (acq_run && (acq_step_q == STEP_MEASURE)) begin
      acq_count_q <= acq_count_d;
    end
  end

  // INTEGRAL LOAD
  // I0 + N 2^(17 - ACQ_WIN), with I0 the integral that the open loop holds, and the burst
  // that ends at the last edge counted.
  assign acq_shift = LOAD_TOP - {{(SHIFT_W - WIN_W) {1'b0}}, acq_win_q};
  assign acq_offset = $signed(
      {{(LOAD_W - COUNT_W) {acq_count_d[COUNT_W-1]}}, acq_count_d}
  ) <<< acq_shift;
  assign acq_sum = $signed(
      {{(SUM_W - ERX_INT_W) {cdr_int[ERX_INT_W-1]}}, cdr_int}
  ) + $signed(
      {acq_offset[LOAD_W-1], acq_offset}
  );
  assign acq_value = (acq_sum > INT_HI) ? INT_HI[ERX_INT_W-1:0] :
                     (acq_sum < INT_LO) ? INT_LO[ERX_INT_W-1:0] : acq_sum[ERX_INT_W-1:0];
  assign acq_load = acq_last & (acq_step_q == STEP_MEASURE);

  // REPEATED MEASUREMENT
  // A large count is measured again at once from the loaded integral, without a pull-in.
  assign acq_size = acq_count_d[COUNT_W-1] ? -acq_count_d : acq_count_d;
  assign acq_again = (acq_repeat_q != {REPEAT_W{1'b0}}) &
      (acq_size >= {{(COUNT_W - REPEAT_W) {1'b0}}, acq_repeat_q});

  // CENTRE
  assign acq_ctr_run = acq_run & (acq_step_q == STEP_CENTRE);

  erx_seq_centre u_centre (
      .clk           (clk),
      .rst_n         (rst_n),
      .soft_rst      (soft_rst),
      .ctr_run       (acq_ctr_run),
      .ctr_first     (acq_first_q),
      .csr_centre_cfg(csr_centre_cfg),
      .cdr_z_valid   (cdr_z_valid),
      .cdr_err       (cdr_err),
      .ctr_slew      (acq_slew),
      .ctr_done      (acq_ctr_done),
      .ctr_phase     (acq_ctr_phase),
      .ctr_pick      (acq_ctr_pick),
      .ctr_ref       (acq_ctr_ref),
      .ctr_shift     (acq_ctr_shift),
      .ctr_passes    (acq_ctr_passes)
  );

  // CONFIRM BURST
  // The decision at the last edge uses the detector's held settings, so that no setting
  // of the register file reaches the next state through the burst logic.
  assign acq_fail  = slip_burst;
  assign acq_burst = acq_fail_q | slip_fail_held;
  assign acq_pass  = acq_last & (acq_step_q == STEP_CONFIRM) & ~acq_burst & ~acq_level;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_fail_q <= 1'b0;
    end else if (soft_rst) begin
      acq_fail_q <= 1'b0;
    end else if (acq_run && (acq_step_q == STEP_CONFIRM)) begin
      acq_fail_q <= acq_fail | (acq_fail_q & ~acq_first_q);
    end
  end

  // CONFIRM LEVEL
  // E sums the counts of the window, and the limit Rc + tol + ACQ_MARGIN Wc is formed from
  // the settings held at c = 0 over the next two edges, long before the last one. Each edge
  // also registers how far E lies below the limit, so the last edge compares only its own
  // count with that gap.
  reg         [LENGTH_W-1:0] acq_confirm_q;  // ACQ_CONFIRM
  reg         [MARGIN_W-1:0] acq_margin_q;
  reg         [   TOL_W-1:0] acq_tol_q;
  reg         [ERRORS_W-1:0] acq_errors_q;  // E
  reg         [ LIMIT_W-1:0] acq_scaled_q;  // Rc
  reg         [ LIMIT_W-1:0] acq_limit_q;
  reg                        acq_over_q;  // E > limit
  reg                        acq_near_q;  // limit - E below 255
  reg         [   ERR_W-1:0] acq_gap_q;  // limit - E
  wire signed [ SCALE_W-1:0] acq_scale;
  wire        [ SCALE_W-1:0] acq_scale_down;
  wire        [ LIMIT_W-1:0] acq_ref_ext;
  wire        [ LIMIT_W-1:0] acq_scaled;
  wire        [ LIMIT_W-1:0] acq_tolerance;
  wire        [ LIMIT_W-1:0] acq_margin_sum;
  wire        [ERRORS_W-1:0] acq_err_ext;
  wire        [ERRORS_W-1:0] acq_errors_base;
  wire        [ERRORS_W-1:0] acq_errors_d;
  wire signed [   LIMIT_W:0] acq_room;
  wire        [   ERR_W-1:0] acq_count_now;

  // verilog_format: off
  assign acq_scale = $signed({2'b00, acq_confirm_q}) - $signed({4'b0000, acq_ctr_passes}) +
      $signed({4'b0000, acq_ctr_shift});
  // verilog_format: on
  assign acq_scale_down = -acq_scale;
  assign acq_ref_ext = {{(LIMIT_W - REF_W) {1'b0}}, acq_ctr_ref};
  assign acq_scaled = acq_scale[SCALE_W-1] ? (acq_ref_ext >> acq_scale_down) : (acq_ref_ext << acq_scale);
  assign acq_tolerance = (acq_tol_q == {TOL_W{1'b0}}) ? {LIMIT_W{1'b0}} :
      (acq_scaled_q >> (2'd3 - acq_tol_q));
  assign acq_margin_sum = {{(LIMIT_W - MARGIN_W) {1'b0}}, acq_margin_q} << ({1'b0, acq_confirm_q} + STEP_BASE);
  assign acq_err_ext = cdr_z_valid ? {{(ERRORS_W - ERR_W) {1'b0}}, cdr_err} : {ERRORS_W{1'b0}};
  assign acq_errors_base = acq_first_q ? {ERRORS_W{1'b0}} : acq_errors_q;
  assign acq_errors_d = acq_errors_base + acq_err_ext;
  // verilog_format: off
  assign acq_room = $signed({1'b0, acq_limit_q}) - $signed({{(LIMIT_W + 1 - ERRORS_W) {1'b0}}, acq_errors_base}) -
      $signed({{(LIMIT_W + 1 - ERRORS_W) {1'b0}}, acq_err_ext});
  // verilog_format: on
  assign acq_count_now = cdr_z_valid ? cdr_err : {ERR_W{1'b0}};
  assign acq_level = acq_over_q | (acq_near_q & (acq_count_now > acq_gap_q));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_confirm_q <= {LENGTH_W{1'b0}};
      acq_margin_q  <= {MARGIN_W{1'b0}};
      acq_tol_q     <= {TOL_W{1'b0}};
      acq_errors_q  <= {ERRORS_W{1'b0}};
      acq_scaled_q  <= {LIMIT_W{1'b0}};
      acq_limit_q   <= {LIMIT_W{1'b0}};
      acq_over_q    <= 1'b0;
      acq_near_q    <= 1'b0;
      acq_gap_q     <= {ERR_W{1'b0}};
    end else if (soft_rst) begin
      acq_confirm_q <= {LENGTH_W{1'b0}};
      acq_margin_q  <= {MARGIN_W{1'b0}};
      acq_tol_q     <= {TOL_W{1'b0}};
      acq_errors_q  <= {ERRORS_W{1'b0}};
      acq_scaled_q  <= {LIMIT_W{1'b0}};
      acq_limit_q   <= {LIMIT_W{1'b0}};
      acq_over_q    <= 1'b0;
      acq_near_q    <= 1'b0;
      acq_gap_q     <= {ERR_W{1'b0}};
    end else if (acq_run && (acq_step_q == STEP_CONFIRM)) begin
      if (acq_first_q) begin
        acq_confirm_q <= csr_acq_cfg[ERX_ACQ_CONFIRM_LSB+:LENGTH_W];
        acq_margin_q  <= csr_acq_cfg[ERX_ACQ_MARGIN_LSB+:MARGIN_W];
        acq_tol_q     <= csr_centre_cfg[ERX_CTR_TOL_LSB+:TOL_W];
      end
      acq_errors_q <= acq_errors_d;
      acq_scaled_q <= acq_scaled;
      acq_limit_q  <= acq_scaled_q + acq_tolerance + acq_margin_sum;
      acq_over_q   <= acq_room < 0;
      acq_near_q   <= (acq_room >= 0) && (acq_room < 255);
      acq_gap_q    <= acq_room[ERR_W-1:0];
    end
  end

  // OUTPUTS
  assign acq_open = (acq_step_q == STEP_MEASURE) | (acq_step_q == STEP_CENTRE);
  assign acq_step = acq_step_q;

endmodule

`default_nettype wire
