// Clock recovery with the Mueller-Muller detector, the pin and the loop that drives the phase code.
`default_nettype none

module erx_cdr #(
    parameter integer NSYM = 128
) (
    clk,
    rst_n,
    soft_rst,
    slc_valid,
    slc_d,
    slc_u,
    slc_d_last,
    slc_u_last,
    adp_bank,
    adp_epoch,
    adp_pin_ok,
    seq_main_cursor,
    seq_target_u,
    csr_cdr_cfg,
    csr_err_threshold,
    csr_pin_cfg,
    seq_cdr_run,
    seq_cdr_integrate,
    seq_gain_track,
    seq_int_load,
    seq_int_value,
    seq_slew,
    pi_code,
    cdr_phase,
    cdr_int,
    cdr_z_valid,
    cdr_z,
    cdr_trans,
    cdr_pd,
    cdr_err,
    cdr_step,
    cdr_clamp_event,
    cdr_bound_event
);

  // shared include, most of its names are used by other units
  /* verilator lint_off UNUSEDPARAM */
  `include "erx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // CFG_CDR AND CFG_PIN FIELDS
  localparam integer CDR_CFG_W = 24;
  localparam integer PIN_CFG_W = 27;
  localparam integer GAIN_W = ERX_KP_W;
  localparam integer KP_ACQ_LSB = 0;
  localparam integer KI_ACQ_LSB = 4;
  localparam integer KP_TRK_LSB = 8;
  localparam integer KI_TRK_LSB = 12;
  localparam integer TRANS_MIN_LSB = 16;
  localparam integer PIN_TARGET_LSB = 0;
  localparam integer PIN_TARGET_W = ERX_TAP_W;
  localparam integer PIN_DEADBAND_LSB = 16;
  localparam integer PIN_DEADBAND_W = 8;
  localparam integer PIN_SHIFT_LSB = 24;
  localparam integer PIN_SHIFT_W = 3;
  localparam integer PIN_SHIFTED_W = ERX_PIN_W + (1 << PIN_SHIFT_W) - 1;
  localparam integer PIN_VALUE_W = 6;  // the bounded pin term plus its correction of 4
  localparam integer ERR_THRESHOLD_W = 8;
  localparam integer ERR_COUNT_W = 8;

  input wire clk;
  input wire rst_n;
  input wire soft_rst;
  input wire slc_valid;
  input wire [ERX_D_W*NSYM-1:0] slc_d;
  input wire [ERX_U_W*NSYM-1:0] slc_u;
  input wire [ERX_D_W-1:0] slc_d_last;
  input wire [ERX_U_W-1:0] slc_u_last;
  input wire [ERX_BANK_W-1:0] adp_bank;
  input wire adp_epoch;
  input wire adp_pin_ok;
  input wire [ERX_MCUR_W-1:0] seq_main_cursor;
  input wire [ERX_TU_W-1:0] seq_target_u;
  input wire [CDR_CFG_W-1:0] csr_cdr_cfg;
  input wire [ERR_THRESHOLD_W-1:0] csr_err_threshold;
  // CFG_PIN bits 15:10 are reserved
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PIN_CFG_W-1:0] csr_pin_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire seq_cdr_run;
  input wire seq_cdr_integrate;
  input wire seq_gain_track;
  input wire seq_int_load;
  input wire [ERX_INT_W-1:0] seq_int_value;
  input wire [ERX_SLEW_W-1:0] seq_slew;
  output wire [ERX_CODE_W-1:0] pi_code;
  output wire [ERX_PHI_W-1:0] cdr_phase;
  output wire [ERX_INT_W-1:0] cdr_int;
  output wire cdr_z_valid;
  output wire [ERX_Z_W-1:0] cdr_z;
  output wire [ERX_TRANS_W-1:0] cdr_trans;
  output wire [ERX_PD_W-1:0] cdr_pd;
  output wire [ERR_COUNT_W-1:0] cdr_err;
  output wire [ERX_Z_W-1:0] cdr_step;
  output wire cdr_clamp_event;
  output wire cdr_bound_event;

  // PIN VALUE
  wire [PIN_VALUE_W-1:0] cdr_pin_value_s7;
  wire [PIN_VALUE_W-1:0] cdr_pin_corrected_s7;

  erx_cdr_pin #(
      .TARGET_W     (PIN_TARGET_W),
      .DEADBAND_W   (PIN_DEADBAND_W),
      .SHIFT_W      (PIN_SHIFT_W),
      .PIN_SHIFTED_W(PIN_SHIFTED_W),
      .PIN_VALUE_W  (PIN_VALUE_W)
  ) u_pin (
      .clk                 (clk),
      .rst_n               (rst_n),
      .soft_rst            (soft_rst),
      .adp_bank            (adp_bank),
      .adp_epoch           (adp_epoch),
      .adp_pin_ok          (adp_pin_ok),
      .seq_main_cursor     (seq_main_cursor),
      .cdr_pin_target      (csr_pin_cfg[PIN_TARGET_LSB+:PIN_TARGET_W]),
      .cdr_pin_deadband    (csr_pin_cfg[PIN_DEADBAND_LSB+:PIN_DEADBAND_W]),
      .cdr_pin_shift       (csr_pin_cfg[PIN_SHIFT_LSB+:PIN_SHIFT_W]),
      .cdr_pin_value_s7    (cdr_pin_value_s7),
      .cdr_pin_corrected_s7(cdr_pin_corrected_s7)
  );

  // PHASE DETECTOR
  wire cdr_z_valid_s8;
  wire [ERX_Z_W-1:0] cdr_z_s8;
  wire [ERX_PD_W-1:0] cdr_pd_s8;
  wire [ERX_TRANS_W-1:0] cdr_trans_s8;

  erx_cdr_pd #(
      .NSYM       (NSYM),
      .PIN_VALUE_W(PIN_VALUE_W)
  ) u_pd (
      .clk                 (clk),
      .rst_n               (rst_n),
      .soft_rst            (soft_rst),
      .slc_valid           (slc_valid),
      .slc_d               (slc_d),
      .slc_u               (slc_u),
      .slc_d_last          (slc_d_last),
      .slc_u_last          (slc_u_last),
      .cdr_pin_value_s7    (cdr_pin_value_s7),
      .cdr_pin_corrected_s7(cdr_pin_corrected_s7),
      .cdr_z_valid_s8      (cdr_z_valid_s8),
      .cdr_z_s8            (cdr_z_s8),
      .cdr_pd_s8           (cdr_pd_s8),
      .cdr_trans_s8        (cdr_trans_s8)
  );

  // SLICER ERROR COUNT
  // Kept apart from the detector tree, which has little slack, and registered with it.
  wire [ERR_COUNT_W-1:0] cdr_err_s8;

  erx_cdr_err #(
      .NSYM(NSYM)
  ) u_err (
      .clk              (clk),
      .slc_d            (slc_d),
      .slc_u            (slc_u),
      .seq_target_u     (seq_target_u),
      .csr_err_threshold(csr_err_threshold),
      .cdr_err_s8       (cdr_err_s8)
  );

  // LOOP FILTER
  wire [ERX_PHI_W-1:0] cdr_phase_s9;
  wire [ERX_INT_W-1:0] cdr_int_s9;
  wire [ERX_Z_W-1:0] cdr_step_s9;
  wire cdr_clamp_event_s9;
  wire cdr_bound_event_s9;

  erx_cdr_loop #(
      .GAIN_W(GAIN_W)
  ) u_loop (
      .clk               (clk),
      .rst_n             (rst_n),
      .soft_rst          (soft_rst),
      .cdr_z_valid_s8    (cdr_z_valid_s8),
      .cdr_z_s8          (cdr_z_s8),
      .cdr_trans_s8      (cdr_trans_s8),
      .cdr_kp_acq        (csr_cdr_cfg[KP_ACQ_LSB+:GAIN_W]),
      .cdr_ki_acq        (csr_cdr_cfg[KI_ACQ_LSB+:GAIN_W]),
      .cdr_kp_trk        (csr_cdr_cfg[KP_TRK_LSB+:GAIN_W]),
      .cdr_ki_trk        (csr_cdr_cfg[KI_TRK_LSB+:GAIN_W]),
      .cdr_trans_min     (csr_cdr_cfg[TRANS_MIN_LSB+:ERX_TRANS_W]),
      .seq_cdr_run       (seq_cdr_run),
      .seq_cdr_integrate (seq_cdr_integrate),
      .seq_gain_track    (seq_gain_track),
      .seq_int_load      (seq_int_load),
      .seq_int_value     (seq_int_value),
      .seq_slew          (seq_slew),
      .cdr_phase_s9      (cdr_phase_s9),
      .cdr_int_s9        (cdr_int_s9),
      .cdr_step_s9       (cdr_step_s9),
      .cdr_clamp_event_s9(cdr_clamp_event_s9),
      .cdr_bound_event_s9(cdr_bound_event_s9)
  );

  // OUTPUTS
  assign pi_code         = cdr_phase_s9[ERX_PHI_W-1:ERX_PHI_FRAC];
  assign cdr_phase       = cdr_phase_s9;
  assign cdr_int         = cdr_int_s9;
  assign cdr_z_valid     = cdr_z_valid_s8;
  assign cdr_z           = cdr_z_s8;
  assign cdr_trans       = cdr_trans_s8;
  assign cdr_pd          = cdr_pd_s8;
  assign cdr_err         = cdr_err_s8;
  assign cdr_step        = cdr_step_s9;
  assign cdr_clamp_event = cdr_clamp_event_s9;
  assign cdr_bound_event = cdr_bound_event_s9;

endmodule

`default_nettype wire
