// Frequency acquisition of the coarse CDR state: measure, pull in and confirm.
`default_nettype none

module erx_seq_acq (
    clk,
    rst_n,
    soft_rst,
    acq_run,
    csr_acq_cfg,
    cdr_int,
    slip_burst,
    slip_over,
    slip_fail_held,
    slip_end,
    slip_up,
    slip_down,
    acq_step_start,
    acq_start,
    acq_measure,
    acq_load,
    acq_value,
    acq_pass
);

  /* verilator lint_off UNUSEDPARAM */  // shared includes, only some constants are used here
  `include "erx_params.vh"
  `include "erx_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer STEP_W = 2;
  localparam [STEP_W-1:0] STEP_MEASURE = 2'd0;
  localparam [STEP_W-1:0] STEP_PULL = 2'd1;
  localparam [STEP_W-1:0] STEP_CONFIRM = 2'd2;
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

  input wire clk;
  input wire rst_n;
  input wire soft_rst;
  input wire acq_run;  // CDR_COARSE
  /* verilator lint_off UNUSEDSIGNAL */  // the detector fields are taken by erx_seq_slip
  input wire [ERX_CFG_ACQ_W-1:0] csr_acq_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [ERX_INT_W-1:0] cdr_int;
  input wire slip_burst;
  input wire slip_over;
  input wire slip_fail_held;
  input wire slip_end;
  input wire slip_up;
  input wire slip_down;
  output wire acq_step_start;  // first edge of a step
  output wire acq_start;  // first edge of a measurement
  output wire acq_measure;  // the loop is open
  output wire acq_load;  // last edge of a measurement, the integral is loaded next
  output wire [ERX_INT_W-1:0] acq_value;
  output wire acq_pass;  // last edge of a confirm without a failure

  reg         [  STEP_W-1:0] acq_step_q;
  reg                        acq_first_q;  // the next edge is the first of a step
  reg         [ TIMER_W-1:0] acq_timer_q;
  reg         [ TIMER_W-1:0] acq_last_q;  // step length less one
  reg         [   WIN_W-1:0] acq_win_q;
  reg         [REPEAT_W-1:0] acq_repeat_q;
  reg signed  [ COUNT_W-1:0] acq_count_q;  // N
  reg                        acq_fail_q;

  reg         [ SHIFT_W-1:0] acq_log;
  wire        [ TIMER_W-1:0] acq_last_now;
  wire                       acq_last;
  wire                       acq_step_end;
  wire signed [ COUNT_W-1:0] acq_sign;
  wire signed [ COUNT_W-1:0] acq_count_d;
  wire        [ COUNT_W-1:0] acq_size;
  wire                       acq_again;
  wire        [ SHIFT_W-1:0] acq_shift;
  wire signed [  LOAD_W-1:0] acq_offset;
  wire signed [   SUM_W-1:0] acq_sum;
  wire                       acq_fail;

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
  assign acq_last = acq_run & ~acq_first_q & (acq_timer_q == acq_last_q);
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
        acq_step_q  <= (acq_step_q == STEP_PULL) ? STEP_CONFIRM :
                       (acq_step_q == STEP_MEASURE) && !acq_again ? STEP_PULL : STEP_MEASURE;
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

  // CONFIRM
  // The decision at the last edge uses the detector's held settings, so that no setting
  // of the register file reaches the next state through the burst logic.
  assign acq_fail = slip_burst | slip_over;
  assign acq_pass = acq_last & (acq_step_q == STEP_CONFIRM) & ~acq_fail_q & ~slip_fail_held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_fail_q <= 1'b0;
    end else if (soft_rst) begin
      acq_fail_q <= 1'b0;
    end else if (acq_run && (acq_step_q == STEP_CONFIRM)) begin
      acq_fail_q <= acq_fail | (acq_fail_q & ~acq_first_q);
    end
  end

  // OUTPUTS
  assign acq_measure = acq_step_q == STEP_MEASURE;

endmodule

`default_nettype wire
