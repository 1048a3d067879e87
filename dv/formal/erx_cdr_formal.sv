module erx_cdr_formal (
    input logic         clk,
    input logic         rst_n,
    input logic         soft_rst,
    input logic         slc_valid,
    input logic [  7:0] slc_d,
    input logic [ 39:0] slc_u,
    input logic [  1:0] slc_d_last,
    input logic [  9:0] slc_u_last,
    input logic [383:0] adp_bank,
    input logic         adp_epoch,
    input logic         adp_pin_ok,
    input logic [  2:0] seq_main_cursor,
    input logic [  5:0] seq_target_u,
    input logic [ 23:0] csr_cdr_cfg,
    input logic [  7:0] csr_err_threshold,
    input logic [ 26:0] csr_pin_cfg,
    input logic         seq_cdr_run,
    input logic         seq_cdr_integrate,
    input logic         seq_gain_track,
    input logic         seq_int_load,
    input logic [ 21:0] seq_int_value,
    input logic [  2:0] seq_slew
);

  `include "erx_params.vh"

  localparam int NSYM = 4;
  localparam int CODES = 1 << ERX_CODE_W;
  localparam int STEP_CODES = ERX_STEP_MAX >> ERX_PHI_FRAC;

  logic [ERX_CODE_W-1:0] pi_code;
  logic [ERX_PHI_W-1:0] cdr_phase;
  logic [ERX_INT_W-1:0] cdr_int;
  logic cdr_z_valid;
  logic [ERX_Z_W-1:0] cdr_z;
  logic [ERX_TRANS_W-1:0] cdr_trans;
  logic [ERX_PD_W-1:0] cdr_pd;
  logic [7:0] cdr_err;
  logic [ERX_Z_W-1:0] cdr_step;
  logic cdr_clamp_event;
  logic cdr_bound_event;

  erx_cdr #(
      .NSYM(NSYM)
  ) u_cdr (
      .clk              (clk),
      .rst_n            (rst_n),
      .soft_rst         (soft_rst),
      .slc_valid        (slc_valid),
      .slc_d            (slc_d),
      .slc_u            (slc_u),
      .slc_d_last       (slc_d_last),
      .slc_u_last       (slc_u_last),
      .adp_bank         (adp_bank),
      .adp_epoch        (adp_epoch),
      .adp_pin_ok       (adp_pin_ok),
      .seq_main_cursor  (seq_main_cursor),
      .seq_target_u     (seq_target_u),
      .csr_cdr_cfg      (csr_cdr_cfg),
      .csr_err_threshold(csr_err_threshold),
      .csr_pin_cfg      (csr_pin_cfg),
      .seq_cdr_run      (seq_cdr_run),
      .seq_cdr_integrate(seq_cdr_integrate),
      .seq_gain_track   (seq_gain_track),
      .seq_int_load     (seq_int_load),
      .seq_int_value    (seq_int_value),
      .seq_slew         (seq_slew),
      .pi_code          (pi_code),
      .cdr_phase        (cdr_phase),
      .cdr_int          (cdr_int),
      .cdr_z_valid      (cdr_z_valid),
      .cdr_z            (cdr_z),
      .cdr_trans        (cdr_trans),
      .cdr_pd           (cdr_pd),
      .cdr_err          (cdr_err),
      .cdr_step         (cdr_step),
      .cdr_clamp_event  (cdr_clamp_event),
      .cdr_bound_event  (cdr_bound_event)
  );

  // PROTOCOL
  // The lane starts in rst_n, and the sequencer limits m to 2..4 at NSYM = 4. The slew is
  // 0, 1, 2 or 4 codes and comes only with the loop open.
  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  always_comb begin
    if (first) assume (!rst_n);
    assume (seq_main_cursor >= 3'd2 && seq_main_cursor <= 3'd4);
    assume (seq_slew == 3'd0 || seq_slew == 3'd1 || seq_slew == 3'd2 || seq_slew == 3'd4);
    assume (seq_slew == 3'd0 || !seq_cdr_run);
  end

  // PREVIOUS CYCLE
  logic                  rst_n_prev;
  logic [ERX_CODE_W-1:0] code_prev;
  logic [ ERX_PHI_W-1:0] phase_prev;
  logic [ ERX_INT_W-1:0] int_prev;
  logic                  frozen_prev;  // integral must hold at this edge
  logic                  closed_prev;  // proportional path closed at this edge
  logic                  soft_prev;
  logic [           2:0] slew_prev;

  always_ff @(posedge clk) begin
    rst_n_prev  <= rst_n;
    code_prev   <= pi_code;
    phase_prev  <= cdr_phase;
    int_prev    <= cdr_int;
    frozen_prev <= (!seq_cdr_run || !seq_cdr_integrate) && !seq_int_load && !soft_rst;
    closed_prev <= !seq_cdr_run;
    soft_prev   <= soft_rst;
    slew_prev   <= seq_slew;
  end

  // A frozen loop still adds I >>> 8 and the slew, clamped to 8 codes.
  logic signed [ERX_INC_W-1:0] rate_prev;
  logic signed [ERX_INC_W-1:0] held_inc;
  logic [ERX_CODE_W-1:0] code_delta;

  always_comb begin
    rate_prev = ERX_INC_W'($signed(int_prev) >>> ERX_INT_SHIFT) + (ERX_INC_W'(slew_prev) << ERX_PHI_FRAC);
    if (rate_prev > ERX_INC_W'(ERX_STEP_MAX)) held_inc = ERX_INC_W'(ERX_STEP_MAX);
    else if (rate_prev < -ERX_INC_W'(ERX_STEP_MAX)) held_inc = -ERX_INC_W'(ERX_STEP_MAX);
    else held_inc = rate_prev;
    code_delta = pi_code - code_prev;
  end

  // PROPERTIES
  // Both cycles must be outside rst_n. The soft reset is not excluded.
  always_comb begin
    if (!first && rst_n && rst_n_prev) begin
      code_step_bounded :
      assert (int'(code_delta) <= STEP_CODES || int'(code_delta) >= CODES - STEP_CODES);

      frozen_integral_holds : assert (!frozen_prev || cdr_int == int_prev);

      closed_path_has_no_step : assert (!closed_prev || soft_prev || cdr_step == '0);

      frozen_phase_keeps_frequency :
      assert (!closed_prev || soft_prev || cdr_phase == phase_prev + ERX_PHI_W'(held_inc));
    end
  end

  // The cases that matter must be reachable, or the checks above say nothing.
  always_comb begin
    if (!first && rst_n && rst_n_prev) begin
      frozen_with_integral : cover (frozen_prev && int_prev != '0);
      code_wraps_up : cover (code_prev >= 7'd121 && pi_code <= 7'd6);
      soft_reset_at_code : cover (soft_prev && code_prev != '0);
      slew_at_clamp : cover (closed_prev && !soft_prev && slew_prev == 3'd4 && code_delta == 7'd8);
    end
  end

endmodule
