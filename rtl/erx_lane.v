// PAM4 receiver DSP lane: FFE, MLSE, clock recovery, adaptation, sequencer, monitor and registers.
`default_nettype none

module erx_lane #(
    parameter integer NSYM = 128
) (
    clk,
    rst_n,
    adc_valid,
    adc_data,
    pi_code,
    vga_code,
    rx_valid,
    rx_data,
    rx_lock,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pstrb,
    apb_pprot,
    apb_prdata,
    apb_pready,
    apb_pslverr,
    irq
);

  `include "erx_params.vh"
  `include "erx_regs.vh"

  localparam integer APB_ADDR_W = 12;
  localparam integer APB_DATA_W = 32;
  localparam integer APB_PROT_W = 3;
  localparam integer EVENTS = 7;  // event counters of the monitor
  localparam integer EVENT_COUNT_W = 8;  // per-cycle saturation counts
  localparam integer CLIP_COUNT_W = 5;
  localparam integer COUNT_W = 8;  // AGC samples and adapted positions per block
  localparam integer SNR_SUM_W = ERX_SNR_SUM_W;
  localparam integer LOS_LEVELS_W = 16;  // LOS_MAG and LOS_MIN of CFG_LOS
  localparam integer ERR_THRESHOLD_LSB = 4;  // of CFG_LOCK
  localparam integer ERR_THRESHOLD_W = 8;

  input wire clk;
  input wire rst_n;

  // ADC SAMPLE BUS
  input wire adc_valid;
  input wire [ERX_X_W*NSYM-1:0] adc_data;

  // PHASE INTERPOLATOR AND GAIN CODES
  output wire [ERX_CODE_W-1:0] pi_code;
  output wire [ERX_VGA_W-1:0] vga_code;

  // BIT BUS
  output wire rx_valid;
  output wire [ERX_D_W*NSYM-1:0] rx_data;
  output wire rx_lock;

  // APB4
  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [APB_ADDR_W-1:0] apb_paddr;
  input wire [APB_DATA_W-1:0] apb_pwdata;
  input wire [APB_DATA_W/8-1:0] apb_pstrb;
  input wire [APB_PROT_W-1:0] apb_pprot;
  output wire [APB_DATA_W-1:0] apb_prdata;
  output wire apb_pready;
  output wire apb_pslverr;
  output wire irq;

  // RESETS
  wire                            lane_rst_n;
  wire                            soft_rst;
  wire                            soft_rst_ffe;
  wire                            soft_rst_mlse;
  wire                            soft_rst_cdr;
  wire                            soft_rst_adapt;
  wire                            soft_rst_seq;
  wire                            soft_rst_mon;

  // REGISTER FILE OUTPUTS
  wire [          ERX_CTRL_W-1:0] csr_ctrl;
  wire [           ERX_MAN_W-1:0] csr_manual;
  wire [       ERX_CFG_FFE_W-1:0] csr_ffe_cfg;
  wire [       ERX_CFG_CDR_W-1:0] csr_cdr_cfg;
  wire [       ERX_CFG_PIN_W-1:0] csr_pin_cfg;
  wire [          APB_DATA_W-1:0] csr_mu_cfg;
  wire [       ERX_CFG_AGC_W-1:0] csr_agc_cfg;
  wire [          APB_DATA_W-1:0] csr_los_cfg;
  wire [      ERX_CFG_LOCK_W-1:0] csr_lock_cfg;
  wire [       ERX_ERR_MAX_W-1:0] csr_err_max;
  wire [          APB_DATA_W-1:0] csr_pv_max;
  wire [       ERX_CFG_ACQ_W-1:0] csr_acq_cfg;
  wire [    ERX_CFG_CENTRE_W-1:0] csr_centre_cfg;
  wire [        3*APB_DATA_W-1:0] csr_timeouts;
  wire [         ERX_RETRY_W-1:0] csr_retry_limit;
  wire [           ERX_NCOEF-1:0] csr_freeze;
  wire [       ERX_CFG_MON_W-1:0] csr_mon_cfg;
  wire                            csr_hist_run;
  wire [          APB_DATA_W-1:0] csr_hist_len;
  wire [     ERX_HIST_ADDR_W-1:0] csr_hist_addr;
  wire                            csr_hist_read;
  wire [ ERX_NCOEF*ERX_TAP_W-1:0] csr_shadow;
  wire [ ERX_NCOEF*ERX_TAP_W-1:0] csr_committed;
  wire [ ERX_NCOEF*ERX_TAP_W-1:0] csr_bound_lo;
  wire [ ERX_NCOEF*ERX_TAP_W-1:0] csr_bound_hi;
  wire                            csr_load;
  wire                            csr_capture;
  wire                            csr_restart;
  wire                            csr_cnt_snap;
  wire                            csr_cnt_clr;
  wire                            csr_hist_clear;
  wire                            csr_prbs_resync;

  // FFE AND SLICER
  wire                            cap_valid;
  wire [        ERX_X_W*NSYM-1:0] cap_data;
  wire                            ffe_y_valid;
  wire [        ERX_Y_W*NSYM-1:0] ffe_y;
  wire [       EVENT_COUNT_W-1:0] ffe_sat_count;
  wire                            slc_valid;
  wire [        ERX_D_W*NSYM-1:0] slc_d;
  wire [        ERX_U_W*NSYM-1:0] slc_u;
  wire [             ERX_D_W-1:0] slc_d_last;
  wire [             ERX_U_W-1:0] slc_u_last;

  // MLSE
  wire                            mlse_valid;
  wire [        ERX_D_W*NSYM-1:0] mlse_d;
  wire [        ERX_D_W*NSYM-1:0] mlse_bits;
  wire [       EVENT_COUNT_W-1:0] mlse_bm_sat_count;

  // CDR
  wire [           ERX_PHI_W-1:0] cdr_phase;
  wire [           ERX_INT_W-1:0] cdr_int;
  wire                            cdr_z_valid;
  wire [             ERX_Z_W-1:0] cdr_z;
  wire [         ERX_TRANS_W-1:0] cdr_trans;
  wire [            ERX_PD_W-1:0] cdr_pd;
  wire [             COUNT_W-1:0] cdr_err;
  wire [             ERX_Z_W-1:0] cdr_step;
  wire                            cdr_clamp_event;
  wire                            cdr_bound_event;

  // ADAPTATION
  wire [          ERX_BANK_W-1:0] adp_bank;
  wire                            adp_epoch;
  wire                            adp_pin_ok;
  wire [          ERX_BANK_W-1:0] adp_snapshot;
  wire [           ERX_AGC_W-1:0] adp_agc;
  wire                            adp_agc_eval;
  wire [             COUNT_W-1:0] adp_agc_count;
  wire                            adp_signal;
  wire                            adp_err_valid;
  wire [             COUNT_W-1:0] adp_err_count;
  wire [             COUNT_W-1:0] adp_snr_count;
  wire [           SNR_SUM_W-1:0] adp_snr_err;
  wire [           SNR_SUM_W-1:0] adp_snr_sig;
  wire [        CLIP_COUNT_W-1:0] adp_clip_count;
  wire                            adp_agc_event;

  // SEQUENCER
  wire [         ERX_STATE_W-1:0] seq_state;
  wire                            seq_lock;
  wire                            seq_los;
  wire [         ERX_RETRY_W-1:0] seq_retry_count;
  wire [          ERX_MCUR_W-1:0] seq_main_cursor;
  wire [           ERX_DEC_W-1:0] seq_decimation;
  wire [            ERX_TU_W-1:0] seq_target_u;
  wire                            seq_cdr_run;
  wire                            seq_cdr_integrate;
  wire                            seq_gain_track;
  wire                            seq_int_load;
  wire [           ERX_INT_W-1:0] seq_int_value;
  wire [          ERX_SLEW_W-1:0] seq_slew;
  wire [      ERX_ACQ_STEP_W-1:0] seq_acq_step;
  wire [          ERX_CODE_W-1:0] seq_ctr_phase;
  wire [          ERX_CODE_W-1:0] seq_ctr_pick;
  wire [    ERX_CTR_SMOOTH_W-1:0] seq_ctr_ref;
  wire                            seq_hold;
  wire                            seq_tap_en;
  wire                            seq_alpha_en;
  wire                            seq_level_en;
  wire                            seq_thr_en;
  wire                            seq_mlse_decisions;
  wire                            seq_agc_run;
  wire                            seq_agc_level_hold;
  wire                            seq_load;
  wire                            seq_lock_event;
  wire                            seq_lol_event;
  wire                            seq_los_event;
  wire                            seq_retry_event;

  // MONITOR
  wire                            mon_hist_ready;
  wire [          ERX_HIST_W-1:0] mon_hist_data;
  wire                            mon_hist_busy;
  wire                            mon_hist_done;
  wire [EVENTS*ERX_EVT_CNT_W-1:0] mon_counters;
  wire [      ERX_PRBS_CNT_W-1:0] mon_prbs_bits;
  wire [      ERX_PRBS_CNT_W-1:0] mon_prbs_errs;
  wire                            mon_prbs_sync;
  wire                            mon_prbs_zero_seed;
  wire                            mon_prbs_sat;
  wire                            mon_cnt_sat;
  wire [           ERX_SNR_W-1:0] mon_snr;
  wire [          APB_DATA_W-1:0] mon_mse;
  wire                            mon_prbs_lock_event;
  wire                            mon_prbs_err_event;
  wire                            mon_snr_event;
  wire                            mon_sat_event;

  // RESET SYNCHRONIZER
  erx_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_n_sync(lane_rst_n)
  );

  // REGISTER FILE
  erx_csr #(
      .NSYM(NSYM)
  ) u_csr (
      .clk                (clk),
      .rst_n              (lane_rst_n),
      .apb_psel           (apb_psel),
      .apb_penable        (apb_penable),
      .apb_pwrite         (apb_pwrite),
      .apb_paddr          (apb_paddr),
      .apb_pwdata         (apb_pwdata),
      .apb_pstrb          (apb_pstrb),
      .apb_pprot          (apb_pprot),
      .apb_prdata         (apb_prdata),
      .apb_pready         (apb_pready),
      .apb_pslverr        (apb_pslverr),
      .irq                (irq),
      .soft_rst           (soft_rst),
      .csr_ctrl           (csr_ctrl),
      .csr_manual         (csr_manual),
      .csr_ffe_cfg        (csr_ffe_cfg),
      .csr_cdr_cfg        (csr_cdr_cfg),
      .csr_pin_cfg        (csr_pin_cfg),
      .csr_mu_cfg         (csr_mu_cfg),
      .csr_agc_cfg        (csr_agc_cfg),
      .csr_los_cfg        (csr_los_cfg),
      .csr_lock_cfg       (csr_lock_cfg),
      .csr_err_max        (csr_err_max),
      .csr_pv_max         (csr_pv_max),
      .csr_acq_cfg        (csr_acq_cfg),
      .csr_centre_cfg     (csr_centre_cfg),
      .csr_timeouts       (csr_timeouts),
      .csr_retry_limit    (csr_retry_limit),
      .csr_freeze         (csr_freeze),
      .csr_mon_cfg        (csr_mon_cfg),
      .csr_hist_run       (csr_hist_run),
      .csr_hist_len       (csr_hist_len),
      .csr_hist_addr      (csr_hist_addr),
      .csr_hist_read      (csr_hist_read),
      .csr_shadow         (csr_shadow),
      .csr_committed      (csr_committed),
      .csr_bound_lo       (csr_bound_lo),
      .csr_bound_hi       (csr_bound_hi),
      .csr_load           (csr_load),
      .csr_capture        (csr_capture),
      .csr_restart        (csr_restart),
      .csr_cnt_snap       (csr_cnt_snap),
      .csr_cnt_clr        (csr_cnt_clr),
      .csr_hist_clear     (csr_hist_clear),
      .csr_prbs_resync    (csr_prbs_resync),
      .seq_state          (seq_state),
      .seq_lock           (seq_lock),
      .seq_los            (seq_los),
      .seq_retry_count    (seq_retry_count),
      .seq_lock_event     (seq_lock_event),
      .seq_lol_event      (seq_lol_event),
      .seq_los_event      (seq_los_event),
      .seq_retry_event    (seq_retry_event),
      .adp_bank           (adp_bank),
      .adp_epoch          (adp_epoch),
      .adp_snapshot       (adp_snapshot),
      .adp_agc            (adp_agc),
      .vga_code           (vga_code),
      .cdr_phase          (cdr_phase),
      .cdr_int            (cdr_int),
      .mon_hist_ready     (mon_hist_ready),
      .mon_hist_data      (mon_hist_data),
      .mon_hist_busy      (mon_hist_busy),
      .mon_hist_done      (mon_hist_done),
      .mon_counters       (mon_counters),
      .mon_prbs_bits      (mon_prbs_bits),
      .mon_prbs_errs      (mon_prbs_errs),
      .mon_prbs_sync      (mon_prbs_sync),
      .mon_prbs_zero_seed (mon_prbs_zero_seed),
      .mon_prbs_sat       (mon_prbs_sat),
      .mon_cnt_sat        (mon_cnt_sat),
      .mon_snr            (mon_snr),
      .mon_mse            (mon_mse),
      .mon_prbs_lock_event(mon_prbs_lock_event),
      .mon_prbs_err_event (mon_prbs_err_event),
      .mon_snr_event      (mon_snr_event),
      .mon_sat_event      (mon_sat_event)
  );

  // SOFT RESET COPIES
  // Every datapath register takes the soft reset two edges after the bit.
  // erx_ffe and erx_mlse add the second stage inside, one copy per group.
  erx_soft_rst_pipe #(
      .STAGES(1)
  ) u_soft_rst_ffe (
      .clk         (clk),
      .rst_n       (lane_rst_n),
      .soft_rst_in (soft_rst),
      .soft_rst_out(soft_rst_ffe)
  );

  erx_soft_rst_pipe #(
      .STAGES(1)
  ) u_soft_rst_mlse (
      .clk         (clk),
      .rst_n       (lane_rst_n),
      .soft_rst_in (soft_rst),
      .soft_rst_out(soft_rst_mlse)
  );

  erx_soft_rst_pipe #(
      .STAGES(2)
  ) u_soft_rst_cdr (
      .clk         (clk),
      .rst_n       (lane_rst_n),
      .soft_rst_in (soft_rst),
      .soft_rst_out(soft_rst_cdr)
  );

  erx_soft_rst_pipe #(
      .STAGES(2)
  ) u_soft_rst_adapt (
      .clk         (clk),
      .rst_n       (lane_rst_n),
      .soft_rst_in (soft_rst),
      .soft_rst_out(soft_rst_adapt)
  );

  erx_soft_rst_pipe #(
      .STAGES(2)
  ) u_soft_rst_seq (
      .clk         (clk),
      .rst_n       (lane_rst_n),
      .soft_rst_in (soft_rst),
      .soft_rst_out(soft_rst_seq)
  );

  erx_soft_rst_pipe #(
      .STAGES(2)
  ) u_soft_rst_mon (
      .clk         (clk),
      .rst_n       (lane_rst_n),
      .soft_rst_in (soft_rst),
      .soft_rst_out(soft_rst_mon)
  );

  // FFE AND SLICER
  erx_ffe #(
      .NSYM(NSYM)
  ) u_ffe (
      .clk            (clk),
      .rst_n          (lane_rst_n),
      .soft_rst       (soft_rst_ffe),
      .adc_valid      (adc_valid),
      .adc_data       (adc_data),
      .adp_bank       (adp_bank),
      .seq_main_cursor(seq_main_cursor),
      .cap_valid      (cap_valid),
      .cap_data       (cap_data),
      .ffe_y_valid    (ffe_y_valid),
      .ffe_y          (ffe_y),
      .ffe_sat_count  (ffe_sat_count),
      .slc_valid      (slc_valid),
      .slc_d          (slc_d),
      .slc_u          (slc_u),
      .slc_d_last     (slc_d_last),
      .slc_u_last     (slc_u_last)
  );

  // SEQUENCE DETECTOR
  erx_mlse #(
      .NSYM(NSYM)
  ) u_mlse (
      .clk              (clk),
      .rst_n            (lane_rst_n),
      .soft_rst         (soft_rst_mlse),
      .ffe_y_valid      (ffe_y_valid),
      .ffe_y            (ffe_y),
      .adp_bank         (adp_bank),
      .mlse_valid       (mlse_valid),
      .mlse_d           (mlse_d),
      .mlse_bits        (mlse_bits),
      .mlse_bm_sat_count(mlse_bm_sat_count)
  );

  // CLOCK RECOVERY
  erx_cdr #(
      .NSYM(NSYM)
  ) u_cdr (
      .clk              (clk),
      .rst_n            (lane_rst_n),
      .soft_rst         (soft_rst_cdr),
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
      .csr_err_threshold(csr_lock_cfg[ERR_THRESHOLD_LSB+:ERR_THRESHOLD_W]),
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

  // ADAPTATION AND AGC
  erx_adapt #(
      .NSYM(NSYM)
  ) u_adapt (
      .clk               (clk),
      .rst_n             (lane_rst_n),
      .soft_rst          (soft_rst_adapt),
      .cap_valid         (cap_valid),
      .cap_data          (cap_data),
      .ffe_y_valid       (ffe_y_valid),
      .ffe_y             (ffe_y),
      .slc_valid         (slc_valid),
      .slc_d             (slc_d),
      .slc_d_last        (slc_d_last),
      .mlse_valid        (mlse_valid),
      .mlse_d            (mlse_d),
      .csr_shadow        (csr_shadow),
      .csr_committed     (csr_committed),
      .csr_bound_lo      (csr_bound_lo),
      .csr_bound_hi      (csr_bound_hi),
      .csr_freeze        (csr_freeze),
      .csr_ctrl          (csr_ctrl),
      .csr_mu_cfg        (csr_mu_cfg),
      .csr_agc_cfg       (csr_agc_cfg),
      .csr_los_cfg       (csr_los_cfg[LOS_LEVELS_W-1:0]),
      .csr_err_threshold (csr_lock_cfg[ERR_THRESHOLD_LSB+:ERR_THRESHOLD_W]),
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

  // ACQUISITION SEQUENCER
  erx_seq #(
      .NSYM(NSYM)
  ) u_seq (
      .clk               (clk),
      .rst_n             (lane_rst_n),
      .soft_rst          (soft_rst_seq),
      .csr_ctrl          (csr_ctrl),
      .csr_manual        (csr_manual),
      .csr_ffe_cfg       (csr_ffe_cfg),
      .csr_lock_cfg      (csr_lock_cfg),
      .csr_err_max       (csr_err_max),
      .csr_pv_max        (csr_pv_max),
      .csr_acq_cfg       (csr_acq_cfg),
      .csr_centre_cfg    (csr_centre_cfg),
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
      .cdr_int           (cdr_int),
      .cdr_z_valid       (cdr_z_valid),
      .cdr_pd            (cdr_pd),
      .cdr_err           (cdr_err),
      .cdr_trans         (cdr_trans),
      .adp_alpha         (adp_bank[ERX_K_ALPHA*ERX_COEF_ACC_W+:ERX_COEF_ACC_W]),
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

  // MONITOR
  erx_mon #(
      .NSYM(NSYM)
  ) u_mon (
      .clk                (clk),
      .rst_n              (lane_rst_n),
      .soft_rst           (soft_rst_mon),
      .mlse_valid         (mlse_valid),
      .mlse_bits          (mlse_bits),
      .ffe_y_valid        (ffe_y_valid),
      .ffe_y              (ffe_y),
      .adp_err_valid      (adp_err_valid),
      .adp_snr_count      (adp_snr_count),
      .adp_snr_err        (adp_snr_err),
      .adp_snr_sig        (adp_snr_sig),
      .ffe_sat_count      (ffe_sat_count),
      .mlse_bm_sat_count  (mlse_bm_sat_count),
      .cdr_clamp_event    (cdr_clamp_event),
      .cdr_bound_event    (cdr_bound_event),
      .adp_clip_count     (adp_clip_count),
      .adp_agc_event      (adp_agc_event),
      .csr_mon_cfg        (csr_mon_cfg),
      .csr_hist_run       (csr_hist_run),
      .csr_hist_len       (csr_hist_len),
      .csr_cnt_snap       (csr_cnt_snap),
      .csr_cnt_clr        (csr_cnt_clr),
      .csr_hist_clear     (csr_hist_clear),
      .csr_prbs_resync    (csr_prbs_resync),
      .csr_hist_read      (csr_hist_read),
      .csr_hist_addr      (csr_hist_addr),
      .mon_hist_ready     (mon_hist_ready),
      .mon_hist_data      (mon_hist_data),
      .mon_hist_busy      (mon_hist_busy),
      .mon_hist_done      (mon_hist_done),
      .mon_counters       (mon_counters),
      .mon_prbs_bits      (mon_prbs_bits),
      .mon_prbs_errs      (mon_prbs_errs),
      .mon_prbs_sync      (mon_prbs_sync),
      .mon_prbs_zero_seed (mon_prbs_zero_seed),
      .mon_prbs_sat       (mon_prbs_sat),
      .mon_cnt_sat        (mon_cnt_sat),
      .mon_snr            (mon_snr),
      .mon_mse            (mon_mse),
      .mon_prbs_lock_event(mon_prbs_lock_event),
      .mon_prbs_err_event (mon_prbs_err_event),
      .mon_snr_event      (mon_snr_event),
      .mon_sat_event      (mon_sat_event)
  );

  // BIT BUS
  assign rx_valid = mlse_valid;
  assign rx_data  = mlse_bits;
  assign rx_lock  = seq_lock;

  // TRACE POINTS
  // These wires are read by the testbench by hierarchical name and drive nothing.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                        trc_y_valid = ffe_y_valid;
  wire [    ERX_Y_W*NSYM-1:0] trc_y = ffe_y;
  wire                        trc_slc_valid = slc_valid;
  wire [    ERX_D_W*NSYM-1:0] trc_slc_d = slc_d;
  wire [    ERX_U_W*NSYM-1:0] trc_slc_u = slc_u;
  wire                        trc_pd_valid = cdr_z_valid;
  wire [         ERX_Z_W-1:0] trc_pd_z = cdr_z;
  wire [     ERX_TRANS_W-1:0] trc_pd_trans = cdr_trans;
  wire [       ERX_PHI_W-1:0] trc_cdr_phase = cdr_phase;
  wire [       ERX_INT_W-1:0] trc_cdr_int = cdr_int;
  wire [       ERX_AGC_W-1:0] trc_agc = adp_agc;
  wire                        trc_mlse_valid = mlse_valid;
  wire [    ERX_D_W*NSYM-1:0] trc_mlse_d = mlse_d;
  wire [      ERX_BANK_W-1:0] trc_bank = adp_bank;
  wire                        trc_bank_epoch = adp_epoch;
  wire [     ERX_STATE_W-1:0] trc_seq_state = seq_state;
  wire [  ERX_ACQ_STEP_W-1:0] trc_acq_step = seq_acq_step;
  wire [      ERX_CODE_W-1:0] trc_ctr_phase = seq_ctr_phase;
  wire [      ERX_CODE_W-1:0] trc_ctr_pick = seq_ctr_pick;
  wire [ERX_CTR_SMOOTH_W-1:0] trc_ctr_ref = seq_ctr_ref;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

`default_nettype wire
