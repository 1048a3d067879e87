// Lane monitor with PRBS checker, event counters, SNR estimate and histogram.
`default_nettype none

module erx_mon #(
    parameter integer NSYM = 128
) (
    clk,
    rst_n,
    soft_rst,
    mlse_valid,
    mlse_bits,
    ffe_y_valid,
    ffe_y,
    adp_err_valid,
    adp_snr_count,
    adp_snr_err,
    adp_snr_sig,
    ffe_sat_count,
    mlse_bm_sat_count,
    cdr_clamp_event,
    cdr_bound_event,
    adp_clip_count,
    adp_agc_event,
    csr_mon_cfg,
    csr_hist_run,
    csr_hist_len,
    csr_cnt_snap,
    csr_cnt_clr,
    csr_hist_clear,
    csr_prbs_resync,
    csr_hist_read,
    csr_hist_addr,
    mon_hist_ready,
    mon_hist_data,
    mon_hist_busy,
    mon_hist_done,
    mon_counters,
    mon_prbs_bits,
    mon_prbs_errs,
    mon_prbs_sync,
    mon_prbs_zero_seed,
    mon_prbs_sat,
    mon_cnt_sat,
    mon_snr,
    mon_mse,
    mon_prbs_lock_event,
    mon_prbs_err_event,
    mon_snr_event,
    mon_sat_event
);

  `include "erx_params.vh"
  `include "erx_regs.vh"

  localparam integer EVENTS = 7;
  localparam integer EVT_IN_W = 8;
  localparam integer CLIP_W = 5;
  localparam integer SNR_POS_W = 8;
  localparam integer SNR_SUM_W = ERX_SNR_SUM_W;
  localparam integer MSE_W = 32;
  localparam integer HIST_LEN_W = 32;
  localparam integer BIN_W = $clog2(ERX_HIST_BINS);

  input wire clk;
  input wire rst_n;
  input wire soft_rst;
  input wire mlse_valid;
  input wire [2*NSYM-1:0] mlse_bits;
  input wire ffe_y_valid;
  input wire [ERX_Y_W*NSYM-1:0] ffe_y;
  input wire adp_err_valid;
  input wire [SNR_POS_W-1:0] adp_snr_count;
  input wire [SNR_SUM_W-1:0] adp_snr_err;
  input wire [SNR_SUM_W-1:0] adp_snr_sig;
  input wire [EVT_IN_W-1:0] ffe_sat_count;
  input wire [EVT_IN_W-1:0] mlse_bm_sat_count;
  input wire cdr_clamp_event;
  input wire cdr_bound_event;
  input wire [CLIP_W-1:0] adp_clip_count;
  input wire adp_agc_event;
  input wire [ERX_CFG_MON_W-1:0] csr_mon_cfg;
  input wire csr_hist_run;
  input wire [HIST_LEN_W-1:0] csr_hist_len;
  input wire csr_cnt_snap;
  input wire csr_cnt_clr;
  input wire csr_hist_clear;
  input wire csr_prbs_resync;
  input wire csr_hist_read;
  input wire [BIN_W-1:0] csr_hist_addr;
  output wire mon_hist_ready;
  output wire [ERX_HIST_W-1:0] mon_hist_data;
  output wire mon_hist_busy;
  output wire mon_hist_done;
  output wire [EVENTS*ERX_EVT_CNT_W-1:0] mon_counters;
  output wire [ERX_PRBS_CNT_W-1:0] mon_prbs_bits;
  output wire [ERX_PRBS_CNT_W-1:0] mon_prbs_errs;
  output wire mon_prbs_sync;
  output wire mon_prbs_zero_seed;
  output wire mon_prbs_sat;
  output wire mon_cnt_sat;
  output wire [ERX_SNR_W-1:0] mon_snr;
  output wire [MSE_W-1:0] mon_mse;
  output wire mon_prbs_lock_event;
  output wire mon_prbs_err_event;
  output wire mon_snr_event;
  output wire mon_sat_event;

  // Bits [3:1], [11:9] and [15:13] of CFG_MON are not fields
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ERX_CFG_MON_W-1:0] mon_cfg = csr_mon_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  // PRBS CHECKER
  wire [ERX_PRBS_CNT_W-1:0] mon_prbs_bit_count;
  wire [ERX_PRBS_CNT_W-1:0] mon_prbs_err_count;
  wire mon_prbs_sat_reach;

  erx_mon_prbs #(
      .NSYM(NSYM)
  ) u_prbs (
      .clk                (clk),
      .rst_n              (rst_n),
      .soft_rst           (soft_rst),
      .mlse_valid         (mlse_valid),
      .mlse_bits          (mlse_bits),
      .prbs_enable        (mon_cfg[ERX_MON_PRBS_EN]),
      .prbs_threshold     (mon_cfg[ERX_MON_PRBS_THR_LSB+:ERX_MON_PRBS_THR_W]),
      .csr_prbs_resync    (csr_prbs_resync),
      .csr_cnt_clr        (csr_cnt_clr),
      .prbs_bit_count     (mon_prbs_bit_count),
      .prbs_err_count     (mon_prbs_err_count),
      .prbs_sat_reach     (mon_prbs_sat_reach),
      .mon_prbs_sync      (mon_prbs_sync),
      .mon_prbs_zero_seed (mon_prbs_zero_seed),
      .mon_prbs_sat       (mon_prbs_sat),
      .mon_prbs_lock_event(mon_prbs_lock_event),
      .mon_prbs_err_event (mon_prbs_err_event)
  );

  // HISTOGRAM
  wire mon_hist_sat_event;

  erx_mon_hist #(
      .NSYM(NSYM)
  ) u_hist (
      .clk           (clk),
      .rst_n         (rst_n),
      .soft_rst      (soft_rst),
      .ffe_y_valid   (ffe_y_valid),
      .ffe_y         (ffe_y),
      .csr_hist_run  (csr_hist_run),
      .csr_hist_len  (csr_hist_len),
      .csr_hist_clear(csr_hist_clear),
      .csr_hist_read (csr_hist_read),
      .csr_hist_addr (csr_hist_addr),
      .hist_sat_event(mon_hist_sat_event),
      .mon_hist_ready(mon_hist_ready),
      .mon_hist_data (mon_hist_data),
      .mon_hist_busy (mon_hist_busy),
      .mon_hist_done (mon_hist_done)
  );

  // EVENT COUNTERS
  erx_mon_counters u_counters (
      .clk              (clk),
      .rst_n            (rst_n),
      .soft_rst         (soft_rst),
      .csr_cnt_snap     (csr_cnt_snap),
      .csr_cnt_clr      (csr_cnt_clr),
      .ffe_sat_count    (ffe_sat_count),
      .mlse_bm_sat_count(mlse_bm_sat_count),
      .cdr_clamp_event  (cdr_clamp_event),
      .cdr_bound_event  (cdr_bound_event),
      .adp_clip_count   (adp_clip_count),
      .adp_agc_event    (adp_agc_event),
      .hist_sat_event   (mon_hist_sat_event),
      .prbs_bit_count   (mon_prbs_bit_count),
      .prbs_err_count   (mon_prbs_err_count),
      .prbs_sat_reach   (mon_prbs_sat_reach),
      .mon_counters     (mon_counters),
      .mon_prbs_bits    (mon_prbs_bits),
      .mon_prbs_errs    (mon_prbs_errs),
      .mon_cnt_sat      (mon_cnt_sat),
      .mon_sat_event    (mon_sat_event)
  );

  // SNR ESTIMATE
  erx_mon_snr u_snr (
      .clk          (clk),
      .rst_n        (rst_n),
      .soft_rst     (soft_rst),
      .adp_err_valid(adp_err_valid),
      .adp_snr_count(adp_snr_count),
      .adp_snr_err  (adp_snr_err),
      .adp_snr_sig  (adp_snr_sig),
      .snr_enable   (mon_cfg[ERX_MON_SNR_EN]),
      .snr_log2     (mon_cfg[ERX_MON_SNR_LOG2_LSB+:ERX_MON_SNR_LOG2_W]),
      .mon_snr      (mon_snr),
      .mon_mse      (mon_mse),
      .mon_snr_event(mon_snr_event)
  );

endmodule

`default_nettype wire
