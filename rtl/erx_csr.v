// APB4 register file of the lane.

`default_nettype none

module erx_csr #(
    parameter integer NSYM = 128
) (
    clk,
    rst_n,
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
    irq,
    soft_rst,
    seq_state,
    seq_lock,
    seq_los,
    seq_retry_count,
    seq_lock_event,
    seq_lol_event,
    seq_los_event,
    seq_retry_event,
    adp_bank,
    adp_epoch,
    adp_snapshot,
    adp_agc,
    vga_code,
    cdr_phase,
    cdr_int,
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
    mon_sat_event,
    csr_ctrl,
    csr_manual,
    csr_ffe_cfg,
    csr_cdr_cfg,
    csr_pin_cfg,
    csr_mu_cfg,
    csr_agc_cfg,
    csr_los_cfg,
    csr_lock_cfg,
    csr_err_max,
    csr_pv_max,
    csr_acq_cfg,
    csr_centre_cfg,
    csr_timeouts,
    csr_retry_limit,
    csr_freeze,
    csr_shadow,
    csr_committed,
    csr_bound_lo,
    csr_bound_hi,
    csr_mon_cfg,
    csr_hist_run,
    csr_hist_len,
    csr_hist_read,
    csr_hist_addr,
    csr_load,
    csr_capture,
    csr_restart,
    csr_cnt_snap,
    csr_cnt_clr,
    csr_hist_clear,
    csr_prbs_resync
);

  /* verilator lint_off UNUSEDPARAM */  // shared includes, only some constants are used here
  `include "erx_params.vh"
  `include "erx_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // WIDTHS
  localparam integer DATA_W = 32;
  localparam integer ADDR_W = 12;
  localparam integer STRB_W = DATA_W / 8;
  localparam integer PROT_W = 3;
  localparam integer COEF_BUS_W = ERX_NCOEF * ERX_TAP_W;
  localparam integer NUM_EVT_CNT = 7;
  localparam integer INDEX_W = 5;  // coefficient index in a bank window
  localparam [INDEX_W-1:0] NCOEF_V = ERX_NCOEF[INDEX_W-1:0];
  localparam integer SNR_W = ERX_SNR_W;
  localparam integer PARAM_FIELD_W = 8;
  localparam integer SOFT_TREE = 2;  // register stages from CTRL.SOFT_RESET to the datapath

  // IMPLEMENTED BITS
  localparam [DATA_W-1:0] CTRL_MASK = 32'h0000_003F;
  localparam [DATA_W-1:0] CFG_FFE_MASK = 32'h0003_3F07;
  localparam [DATA_W-1:0] CFG_CDR_MASK = 32'h00FF_FFFF;
  localparam [DATA_W-1:0] CFG_PIN_MASK = 32'h07FF_03FF;
  localparam [DATA_W-1:0] CFG_MU_MASK = 32'h7FFF_7777;
  localparam [DATA_W-1:0] CFG_AGC_MASK = 32'h3FF7_FF3F;
  localparam [DATA_W-1:0] CFG_LOS_MASK = 32'hFFFF_FF3F;
  localparam [DATA_W-1:0] CFG_LOCK_MASK = 32'h000F_FFFF;
  localparam [DATA_W-1:0] ERR_MAX_MASK = 32'h0000_FFFF;
  localparam [DATA_W-1:0] CFG_ACQ_MASK = 32'hFFFF_7FF7;
  localparam [DATA_W-1:0] CFG_CENTRE_MASK = 32'h0000_3337;
  localparam [DATA_W-1:0] RETRY_LIMIT_MASK = 32'h0000_00FF;
  localparam [DATA_W-1:0] MANUAL_MASK = 32'h0000_03FF;
  localparam [DATA_W-1:0] FREEZE_MASK = 32'h00FF_FFFF;
  localparam [DATA_W-1:0] CFG_MON_MASK = 32'h0FFF_11F1;
  localparam [DATA_W-1:0] HIST_ADDR_MASK = 32'h0000_01FF;

  // FIELDS WITHOUT A SHARED NAME
  localparam integer HIST_RUN = 0;

  // BANK WINDOWS
  localparam [3:0] BANK_SHADOW = ERX_REG_SHADOW0[11:8];
  localparam [3:0] BANK_BOUND = ERX_REG_BOUND0[11:8];
  localparam [3:0] BANK_DP = ERX_REG_ACTIVE0[11:8];  // ACTIVE and SNAPSHOT share it

  // BUILD PARAMETERS
  localparam integer SEG = (NSYM == 4) ? 4 : 8;
  localparam [DATA_W-1:0] PARAM_VALUE = {
    {(DATA_W - 3 * PARAM_FIELD_W) {1'b0}},
    ERX_LEAD[PARAM_FIELD_W-1:0],
    SEG[PARAM_FIELD_W-1:0],
    NSYM[PARAM_FIELD_W-1:0]
  };

  input wire clk;
  input wire rst_n;

  // APB
  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  /* verilator lint_off UNUSEDSIGNAL */  // PADDR[1:0] are ignored
  input wire [ADDR_W-1:0] apb_paddr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [DATA_W-1:0] apb_pwdata;
  input wire [STRB_W-1:0] apb_pstrb;
  /* verilator lint_off UNUSEDSIGNAL */  // PPROT is accepted and ignored
  input wire [PROT_W-1:0] apb_pprot;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [DATA_W-1:0] apb_prdata;
  output wire apb_pready;
  output wire apb_pslverr;
  output wire irq;
  output wire soft_rst;

  // STATUS FROM THE UNITS
  input wire [ERX_STATE_W-1:0] seq_state;
  input wire seq_lock;
  input wire seq_los;
  input wire [ERX_RETRY_W-1:0] seq_retry_count;
  input wire seq_lock_event;
  input wire seq_lol_event;
  input wire seq_los_event;
  input wire seq_retry_event;
  input wire [ERX_BANK_W-1:0] adp_bank;
  input wire adp_epoch;
  input wire [ERX_BANK_W-1:0] adp_snapshot;
  input wire [ERX_AGC_W-1:0] adp_agc;
  input wire [ERX_VGA_W-1:0] vga_code;
  input wire [ERX_PHI_W-1:0] cdr_phase;
  input wire [ERX_INT_W-1:0] cdr_int;
  input wire mon_hist_ready;
  input wire [ERX_HIST_W-1:0] mon_hist_data;
  input wire mon_hist_busy;
  input wire mon_hist_done;
  input wire [NUM_EVT_CNT*ERX_EVT_CNT_W-1:0] mon_counters;
  input wire [ERX_PRBS_CNT_W-1:0] mon_prbs_bits;
  input wire [ERX_PRBS_CNT_W-1:0] mon_prbs_errs;
  input wire mon_prbs_sync;
  input wire mon_prbs_zero_seed;
  input wire mon_prbs_sat;
  input wire mon_cnt_sat;
  input wire [SNR_W-1:0] mon_snr;
  input wire [DATA_W-1:0] mon_mse;
  input wire mon_prbs_lock_event;
  input wire mon_prbs_err_event;
  input wire mon_snr_event;
  input wire mon_sat_event;

  // CONFIGURATION
  output wire [ERX_CTRL_W-1:0] csr_ctrl;
  output wire [ERX_MAN_W-1:0] csr_manual;
  output wire [ERX_CFG_FFE_W-1:0] csr_ffe_cfg;
  output wire [ERX_CFG_CDR_W-1:0] csr_cdr_cfg;
  output wire [ERX_CFG_PIN_W-1:0] csr_pin_cfg;
  output wire [DATA_W-1:0] csr_mu_cfg;
  output wire [ERX_CFG_AGC_W-1:0] csr_agc_cfg;
  output wire [DATA_W-1:0] csr_los_cfg;
  output wire [ERX_CFG_LOCK_W-1:0] csr_lock_cfg;
  output wire [ERX_ERR_MAX_W-1:0] csr_err_max;
  output wire [DATA_W-1:0] csr_pv_max;
  output wire [ERX_CFG_ACQ_W-1:0] csr_acq_cfg;
  output wire [ERX_CFG_CENTRE_W-1:0] csr_centre_cfg;
  output wire [3*DATA_W-1:0] csr_timeouts;
  output wire [ERX_RETRY_W-1:0] csr_retry_limit;
  output wire [ERX_NCOEF-1:0] csr_freeze;
  output wire [COEF_BUS_W-1:0] csr_shadow;
  output wire [COEF_BUS_W-1:0] csr_committed;
  output wire [COEF_BUS_W-1:0] csr_bound_lo;
  output wire [COEF_BUS_W-1:0] csr_bound_hi;
  output wire [ERX_CFG_MON_W-1:0] csr_mon_cfg;
  output wire csr_hist_run;
  output wire [DATA_W-1:0] csr_hist_len;
  output wire csr_hist_read;
  output wire [ERX_HIST_ADDR_W-1:0] csr_hist_addr;

  // COMMANDS
  output wire csr_load;
  output wire csr_capture;
  output wire csr_restart;
  output wire csr_cnt_snap;
  output wire csr_cnt_clr;
  output wire csr_hist_clear;
  output wire csr_prbs_resync;

  // access in progress
  wire [   ADDR_W-1:0] csr_addr_q;
  wire                 csr_hist_read_q;

  // registers
  reg  [   DATA_W-1:0] csr_ctrl_q;
  reg  [   DATA_W-1:0] csr_ffe_cfg_q;
  reg  [   DATA_W-1:0] csr_cdr_cfg_q;
  reg  [   DATA_W-1:0] csr_pin_cfg_q;
  reg  [   DATA_W-1:0] csr_mu_cfg_q;
  reg  [   DATA_W-1:0] csr_agc_cfg_q;
  reg  [   DATA_W-1:0] csr_los_cfg_q;
  reg  [   DATA_W-1:0] csr_lock_cfg_q;
  reg  [   DATA_W-1:0] csr_err_max_q;
  reg  [   DATA_W-1:0] csr_pv_max_q;
  reg  [   DATA_W-1:0] csr_acq_cfg_q;
  reg  [   DATA_W-1:0] csr_centre_cfg_q;
  reg  [   DATA_W-1:0] csr_timeout0_q;
  reg  [   DATA_W-1:0] csr_timeout1_q;
  reg  [   DATA_W-1:0] csr_timeout2_q;
  reg  [   DATA_W-1:0] csr_retry_limit_q;
  reg  [   DATA_W-1:0] csr_manual_q;
  reg  [   DATA_W-1:0] csr_freeze_q;
  reg  [   DATA_W-1:0] csr_mon_cfg_q;
  reg                  csr_hist_run_q;
  reg  [   DATA_W-1:0] csr_hist_len_q;
  reg  [   DATA_W-1:0] csr_hist_addr_q;
  reg  [ERX_CMD_W-1:0] csr_cmd_q;
  reg  [SOFT_TREE-1:0] csr_soft_tail_q;
  wire                 csr_soft_busy;

  // setup-phase decode
  reg                  dec_hit;
  reg                  dec_read_only;
  reg                  dec_datapath;
  reg                  dec_hist;
  reg  [   DATA_W-1:0] dec_rdata;
  wire [   ADDR_W-1:0] dec_addr;
  wire [  INDEX_W-1:0] dec_index;
  wire                 dec_index_ok;
  wire                 dec_error;

  // write path
  wire                 wr_commit;
  wire [   DATA_W-1:0] wr_mask;
  wire                 wr_cmd;
  wire [ERX_CMD_W-1:0] wr_cmd_bits;
  wire [ERX_IRQ_W-1:0] wr_irq_clear;
  wire [ERX_IRQ_W-1:0] wr_irq_enable;
  wire [ERX_IRQ_W-1:0] irq_set;
  wire [ERX_IRQ_W-1:0] irq_raw;
  wire [ERX_IRQ_W-1:0] irq_enable;

  // bank read values
  wire [   DATA_W-1:0] shadow_read       [0:ERX_NCOEF-1];
  wire [   DATA_W-1:0] bound_read        [0:ERX_NCOEF-1];
  wire [   DATA_W-1:0] active_read       [0:ERX_NCOEF-1];
  wire [   DATA_W-1:0] snapshot_read     [0:ERX_NCOEF-1];
  wire [   DATA_W-1:0] status_read;

  function [DATA_W-1:0] merge;
    input [DATA_W-1:0] old_value;
    input [DATA_W-1:0] new_value;
    input [DATA_W-1:0] lane_mask;
    begin
      merge = (old_value & ~lane_mask) | (new_value & lane_mask);
    end
  endfunction

  // APB FRONT END
  erx_apb_slave #(
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W)
  ) u_apb (
      .clk        (clk),
      .rst_n      (rst_n),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_pstrb  (apb_pstrb),
      .apb_prdata (apb_prdata),
      .apb_pready (apb_pready),
      .apb_pslverr(apb_pslverr),
      .dec_addr   (dec_addr),
      .dec_error  (dec_error),
      .dec_wait   (dec_hist),
      .dec_rdata  (dec_rdata),
      .wait_done  (mon_hist_ready),
      .wait_rdata ({{(DATA_W - ERX_HIST_W) {1'b0}}, mon_hist_data}),
      .apb_wait   (csr_hist_read_q),
      .apb_addr   (csr_addr_q),
      .wr_commit  (wr_commit),
      .wr_mask    (wr_mask)
  );

  // STATUS WORD
  assign status_read = {
    8'd0,
    seq_retry_count,
    4'd0,
    mon_cnt_sat,
    mon_prbs_sat,
    mon_prbs_zero_seed,
    mon_prbs_sync,
    mon_hist_busy,
    adp_epoch,
    seq_los,
    seq_lock,
    1'b0,
    seq_state
  };

  // BANK READ VALUES
  genvar k;
  generate
    for (k = 0; k < ERX_NCOEF; k = k + 1) begin : g_read
      if (k == ERX_K_ALPHA) begin : g_unsigned
        assign active_read[k] = {
          {(DATA_W - ERX_COEF_ACC_W) {1'b0}}, adp_bank[k*ERX_COEF_ACC_W+:ERX_COEF_ACC_W]
        };
        assign snapshot_read[k] = {
          {(DATA_W - ERX_COEF_ACC_W) {1'b0}}, adp_snapshot[k*ERX_COEF_ACC_W+:ERX_COEF_ACC_W]
        };
      end else begin : g_signed
        assign active_read[k] = {
          {(DATA_W - ERX_COEF_ACC_W) {adp_bank[k*ERX_COEF_ACC_W+ERX_COEF_ACC_W-1]}},
          adp_bank[k*ERX_COEF_ACC_W+:ERX_COEF_ACC_W]
        };
        assign snapshot_read[k] = {
          {(DATA_W - ERX_COEF_ACC_W) {adp_snapshot[k*ERX_COEF_ACC_W+ERX_COEF_ACC_W-1]}},
          adp_snapshot[k*ERX_COEF_ACC_W+:ERX_COEF_ACC_W]
        };
      end
    end
  endgenerate

  // SETUP DECODE
  assign dec_addr = {apb_paddr[ADDR_W-1:2], 2'b00};
  assign dec_index = dec_addr[INDEX_W+1:2];
  assign dec_index_ok = (dec_addr[7:INDEX_W+2] == 1'b0) && (dec_index < NCOEF_V);

  always @* begin
    dec_hit       = 1'b1;
    dec_read_only = 1'b0;
    dec_datapath  = 1'b0;
    dec_hist      = 1'b0;
    dec_rdata     = {DATA_W{1'b0}};
    case (dec_addr)
      ERX_REG_ID: begin
        dec_read_only = 1'b1;
        dec_rdata     = ERX_ID_VALUE;
      end
      ERX_REG_PARAM: begin
        dec_read_only = 1'b1;
        dec_rdata     = PARAM_VALUE;
      end
      ERX_REG_CTRL:        dec_rdata = csr_ctrl_q;
      ERX_REG_CMD:         dec_datapath = 1'b1;
      ERX_REG_STATUS: begin
        dec_read_only = 1'b1;
        dec_datapath  = 1'b1;
        dec_rdata     = status_read;
      end
      ERX_REG_IRQ_RAW:     dec_rdata = {{(DATA_W - ERX_IRQ_W) {1'b0}}, irq_raw};
      ERX_REG_IRQ_ENABLE:  dec_rdata = {{(DATA_W - ERX_IRQ_W) {1'b0}}, irq_enable};
      ERX_REG_IRQ_STATUS: begin
        dec_read_only = 1'b1;
        dec_rdata     = {{(DATA_W - ERX_IRQ_W) {1'b0}}, irq_raw & irq_enable};
      end
      ERX_REG_CFG_FFE:     dec_rdata = csr_ffe_cfg_q;
      ERX_REG_CFG_CDR:     dec_rdata = csr_cdr_cfg_q;
      ERX_REG_CFG_PIN:     dec_rdata = csr_pin_cfg_q;
      ERX_REG_CFG_MU:      dec_rdata = csr_mu_cfg_q;
      ERX_REG_CFG_AGC:     dec_rdata = csr_agc_cfg_q;
      ERX_REG_CFG_LOS:     dec_rdata = csr_los_cfg_q;
      ERX_REG_CFG_LOCK:    dec_rdata = csr_lock_cfg_q;
      ERX_REG_ERR_MAX:     dec_rdata = csr_err_max_q;
      ERX_REG_PV_MAX:      dec_rdata = csr_pv_max_q;
      ERX_REG_CFG_ACQ:     dec_rdata = csr_acq_cfg_q;
      ERX_REG_CFG_CENTRE:  dec_rdata = csr_centre_cfg_q;
      ERX_REG_TIMEOUT0:    dec_rdata = csr_timeout0_q;
      ERX_REG_TIMEOUT1:    dec_rdata = csr_timeout1_q;
      ERX_REG_TIMEOUT2:    dec_rdata = csr_timeout2_q;
      ERX_REG_RETRY_LIMIT: dec_rdata = csr_retry_limit_q;
      ERX_REG_MANUAL:      dec_rdata = csr_manual_q;
      ERX_REG_FREEZE:      dec_rdata = csr_freeze_q;
      ERX_REG_CFG_MON:     dec_rdata = csr_mon_cfg_q;
      ERX_REG_HIST_CTRL:   dec_rdata = {{(DATA_W - 1) {1'b0}}, csr_hist_run_q};
      ERX_REG_HIST_LEN:    dec_rdata = csr_hist_len_q;
      ERX_REG_HIST_ADDR:   dec_rdata = csr_hist_addr_q;
      ERX_REG_HIST_DATA: begin
        dec_read_only = 1'b1;
        dec_datapath  = 1'b1;
        dec_hist      = 1'b1;
      end
      ERX_REG_CDR_PHASE: begin
        dec_read_only = 1'b1;
        dec_datapath  = 1'b1;
        dec_rdata     = {{(DATA_W - ERX_PHI_W) {1'b0}}, cdr_phase};
      end
      ERX_REG_CDR_INT: begin
        dec_read_only = 1'b1;
        dec_datapath  = 1'b1;
        dec_rdata     = {{(DATA_W - ERX_INT_W) {cdr_int[ERX_INT_W-1]}}, cdr_int};
      end
      ERX_REG_AGC_STATUS: begin
        dec_read_only = 1'b1;
        dec_datapath = 1'b1;
        dec_rdata = {{(DATA_W - ERX_AGC_W - ERX_VGA_W) {1'b0}}, vga_code, adp_agc};
      end
      ERX_REG_SNR: begin
        dec_read_only = 1'b1;
        dec_datapath  = 1'b1;
        dec_rdata     = {{(DATA_W - SNR_W) {mon_snr[SNR_W-1]}}, mon_snr};
      end
      ERX_REG_MSE: begin
        dec_read_only = 1'b1;
        dec_datapath  = 1'b1;
        dec_rdata     = mon_mse;
      end
      ERX_REG_CNT_FFE_SAT,
      ERX_REG_CNT_BM_SAT,
      ERX_REG_CNT_CDR_CLAMP,
      ERX_REG_CNT_INT_BOUND,
      ERX_REG_CNT_COEF_CLIP,
      ERX_REG_CNT_AGC_LIMIT,
      ERX_REG_CNT_HIST_SAT: begin
        dec_read_only = 1'b1;
        dec_datapath  = 1'b1;
        dec_rdata     = mon_counters[dec_addr[4:2]*ERX_EVT_CNT_W+:ERX_EVT_CNT_W];
      end
      ERX_REG_PRBS_BITS_LO: begin
        dec_read_only = 1'b1;
        dec_datapath  = 1'b1;
        dec_rdata     = mon_prbs_bits[DATA_W-1:0];
      end
      ERX_REG_PRBS_BITS_HI: begin
        dec_read_only = 1'b1;
        dec_datapath = 1'b1;
        dec_rdata = {
          {(2 * DATA_W - ERX_PRBS_CNT_W) {1'b0}}, mon_prbs_bits[ERX_PRBS_CNT_W-1:DATA_W]
        };
      end
      ERX_REG_PRBS_ERRS_LO: begin
        dec_read_only = 1'b1;
        dec_datapath  = 1'b1;
        dec_rdata     = mon_prbs_errs[DATA_W-1:0];
      end
      ERX_REG_PRBS_ERRS_HI: begin
        dec_read_only = 1'b1;
        dec_datapath = 1'b1;
        dec_rdata = {
          {(2 * DATA_W - ERX_PRBS_CNT_W) {1'b0}}, mon_prbs_errs[ERX_PRBS_CNT_W-1:DATA_W]
        };
      end
      default: begin
        dec_hit = 1'b0;
        if (dec_index_ok) begin
          if (dec_addr[11:8] == BANK_SHADOW) begin
            dec_hit   = 1'b1;
            dec_rdata = shadow_read[dec_index];
          end else if (dec_addr[11:8] == BANK_BOUND) begin
            dec_hit   = 1'b1;
            dec_rdata = bound_read[dec_index];
          end
        end
        if ((dec_addr[11:8] == BANK_DP) && (dec_index < NCOEF_V)) begin
          dec_hit       = 1'b1;
          dec_read_only = 1'b1;
          dec_datapath  = 1'b1;
          dec_rdata     = dec_addr[7] ? snapshot_read[dec_index] : active_read[dec_index];
        end
      end
    endcase
  end

  assign dec_error = ~dec_hit
                   | (apb_pwrite & dec_read_only)
                   | (dec_datapath & csr_soft_busy)
                   | (dec_hist & csr_hist_run_q);

  // SOFT RESET WINDOW
  // The datapath registers take the soft reset SOFT_TREE edges after the bit,
  // so their accesses are refused for as many cycles after it clears.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_soft_tail_q <= {SOFT_TREE{1'b0}};
    end else begin
      csr_soft_tail_q <= {csr_soft_tail_q[SOFT_TREE-2:0], csr_ctrl_q[ERX_CTRL_SOFT_RESET]};
    end
  end

  assign csr_soft_busy = csr_ctrl_q[ERX_CTRL_SOFT_RESET] | (|csr_soft_tail_q);

  // REGISTER WRITES
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_ctrl_q        <= {DATA_W{1'b0}};
      csr_ffe_cfg_q     <= ERX_RST_CFG_FFE;
      csr_cdr_cfg_q     <= ERX_RST_CFG_CDR;
      csr_pin_cfg_q     <= ERX_RST_CFG_PIN;
      csr_mu_cfg_q      <= ERX_RST_CFG_MU;
      csr_agc_cfg_q     <= ERX_RST_CFG_AGC;
      csr_los_cfg_q     <= ERX_RST_CFG_LOS;
      csr_lock_cfg_q    <= ERX_RST_CFG_LOCK;
      csr_err_max_q     <= ERX_RST_ERR_MAX;
      csr_pv_max_q      <= ERX_RST_PV_MAX;
      csr_acq_cfg_q     <= ERX_RST_CFG_ACQ;
      csr_centre_cfg_q  <= ERX_RST_CFG_CENTRE;
      csr_timeout0_q    <= ERX_RST_TIMEOUT0;
      csr_timeout1_q    <= ERX_RST_TIMEOUT1;
      csr_timeout2_q    <= ERX_RST_TIMEOUT2;
      csr_retry_limit_q <= ERX_RST_RETRY_LIMIT;
      csr_manual_q      <= {DATA_W{1'b0}};
      csr_freeze_q      <= {DATA_W{1'b0}};
      csr_mon_cfg_q     <= ERX_RST_CFG_MON;
      csr_hist_len_q    <= {DATA_W{1'b0}};
      csr_hist_addr_q   <= {DATA_W{1'b0}};
    end else if (wr_commit) begin
      case (csr_addr_q)
        ERX_REG_CTRL: csr_ctrl_q <= merge(csr_ctrl_q, apb_pwdata, wr_mask) & CTRL_MASK;
        ERX_REG_CFG_FFE: csr_ffe_cfg_q <= merge(csr_ffe_cfg_q, apb_pwdata, wr_mask) & CFG_FFE_MASK;
        ERX_REG_CFG_CDR: csr_cdr_cfg_q <= merge(csr_cdr_cfg_q, apb_pwdata, wr_mask) & CFG_CDR_MASK;
        ERX_REG_CFG_PIN: csr_pin_cfg_q <= merge(csr_pin_cfg_q, apb_pwdata, wr_mask) & CFG_PIN_MASK;
        ERX_REG_CFG_MU: csr_mu_cfg_q <= merge(csr_mu_cfg_q, apb_pwdata, wr_mask) & CFG_MU_MASK;
        ERX_REG_CFG_AGC: csr_agc_cfg_q <= merge(csr_agc_cfg_q, apb_pwdata, wr_mask) & CFG_AGC_MASK;
        ERX_REG_CFG_LOS: csr_los_cfg_q <= merge(csr_los_cfg_q, apb_pwdata, wr_mask) & CFG_LOS_MASK;
        ERX_REG_CFG_LOCK:
        csr_lock_cfg_q <= merge(csr_lock_cfg_q, apb_pwdata, wr_mask) & CFG_LOCK_MASK;
        ERX_REG_ERR_MAX: csr_err_max_q <= merge(csr_err_max_q, apb_pwdata, wr_mask) & ERR_MAX_MASK;
        ERX_REG_PV_MAX: csr_pv_max_q <= merge(csr_pv_max_q, apb_pwdata, wr_mask);
        ERX_REG_CFG_ACQ: csr_acq_cfg_q <= merge(csr_acq_cfg_q, apb_pwdata, wr_mask) & CFG_ACQ_MASK;
        ERX_REG_CFG_CENTRE:
        csr_centre_cfg_q <= merge(csr_centre_cfg_q, apb_pwdata, wr_mask) & CFG_CENTRE_MASK;
        ERX_REG_TIMEOUT0: csr_timeout0_q <= merge(csr_timeout0_q, apb_pwdata, wr_mask);
        ERX_REG_TIMEOUT1: csr_timeout1_q <= merge(csr_timeout1_q, apb_pwdata, wr_mask);
        ERX_REG_TIMEOUT2: csr_timeout2_q <= merge(csr_timeout2_q, apb_pwdata, wr_mask);
        ERX_REG_RETRY_LIMIT:
        csr_retry_limit_q <= merge(csr_retry_limit_q, apb_pwdata, wr_mask) & RETRY_LIMIT_MASK;
        ERX_REG_MANUAL: csr_manual_q <= merge(csr_manual_q, apb_pwdata, wr_mask) & MANUAL_MASK;
        ERX_REG_FREEZE: csr_freeze_q <= merge(csr_freeze_q, apb_pwdata, wr_mask) & FREEZE_MASK;
        ERX_REG_CFG_MON: csr_mon_cfg_q <= merge(csr_mon_cfg_q, apb_pwdata, wr_mask) & CFG_MON_MASK;
        ERX_REG_HIST_LEN: csr_hist_len_q <= merge(csr_hist_len_q, apb_pwdata, wr_mask);
        ERX_REG_HIST_ADDR:
        csr_hist_addr_q <= merge(csr_hist_addr_q, apb_pwdata, wr_mask) & HIST_ADDR_MASK;
        default: ;
      endcase
    end
  end

  // COMMANDS
  // Bits in a lane with PSTRB clear do nothing. The pulse follows the completing edge.
  assign wr_cmd = wr_commit & (csr_addr_q == ERX_REG_CMD);
  assign wr_cmd_bits = apb_pwdata[ERX_CMD_W-1:0] & {ERX_CMD_W{apb_pstrb[0]}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_cmd_q <= {ERX_CMD_W{1'b0}};
    end else begin
      csr_cmd_q <= wr_cmd ? wr_cmd_bits : {ERX_CMD_W{1'b0}};
    end
  end

  // HISTOGRAM RUN
  // A write of RUN wins over the stop from the monitor at the same edge. HIST_CLEAR stops
  // a run at the edge after its pulse, like every other command.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_hist_run_q <= 1'b0;
    end else if (wr_commit && (csr_addr_q == ERX_REG_HIST_CTRL) && apb_pstrb[0]) begin
      csr_hist_run_q <= apb_pwdata[HIST_RUN];
    end else if (mon_hist_done || csr_cmd_q[ERX_CMD_HIST_CLEAR]) begin
      csr_hist_run_q <= 1'b0;
    end
  end

  // INTERRUPTS
  assign wr_irq_clear = (wr_commit && (csr_addr_q == ERX_REG_IRQ_RAW)) ?
      apb_pwdata[ERX_IRQ_W-1:0] & wr_mask[ERX_IRQ_W-1:0] : {ERX_IRQ_W{1'b0}};

  assign wr_irq_enable = (irq_enable & ~wr_mask[ERX_IRQ_W-1:0])
                       | (apb_pwdata[ERX_IRQ_W-1:0] & wr_mask[ERX_IRQ_W-1:0]);

  assign irq_set[ERX_IRQ_LOCK] = seq_lock_event;
  assign irq_set[ERX_IRQ_LOL] = seq_lol_event;
  assign irq_set[ERX_IRQ_LOS] = seq_los_event;
  assign irq_set[ERX_IRQ_RETRY_LIMIT] = seq_retry_event;
  assign irq_set[ERX_IRQ_PRBS_LOCK] = mon_prbs_lock_event;
  assign irq_set[ERX_IRQ_PRBS_ERR] = mon_prbs_err_event;
  assign irq_set[ERX_IRQ_HIST_DONE] = mon_hist_done;
  assign irq_set[ERX_IRQ_SNR_DONE] = mon_snr_event;
  assign irq_set[ERX_IRQ_CNT_SAT] = mon_sat_event;

  erx_irq_reg #(
      .IRQ_W(ERX_IRQ_W)
  ) u_irq (
      .clk             (clk),
      .rst_n           (rst_n),
      .irq_set         (irq_set),
      .irq_clear       (wr_irq_clear),
      .irq_enable_write(wr_commit && (csr_addr_q == ERX_REG_IRQ_ENABLE)),
      .irq_enable_data (wr_irq_enable),
      .irq_raw         (irq_raw),
      .irq_enable      (irq_enable),
      .irq             (irq)
  );

  // COEFFICIENT BANKS
  generate
    for (k = 0; k < ERX_NCOEF; k = k + 1) begin : g_coef
      localparam [ADDR_W-1:0] SHADOW_ADDR = ERX_REG_SHADOW0 + 4 * k;
      localparam [ADDR_W-1:0] BOUND_ADDR = ERX_REG_BOUND0 + 4 * k;

      erx_csr_coef #(
          .COEF_W      (coef_width(k)),
          .COEF_SIGNED ((k != ERX_K_ALPHA) ? 1 : 0),
          .SHADOW_RESET(shadow_reset(k)),
          .LO_RESET    (lo_reset(k)),
          .HI_RESET    (hi_reset(k))
      ) u_coef (
          .clk              (clk),
          .rst_n            (rst_n),
          .coef_shadow_write(wr_commit && (csr_addr_q == SHADOW_ADDR)),
          .coef_bound_write (wr_commit && (csr_addr_q == BOUND_ADDR)),
          .coef_write_data  (apb_pwdata),
          .coef_write_mask  (wr_mask),
          .coef_edit        (csr_ctrl_q[ERX_CTRL_SHADOW_EDIT]),
          .coef_shadow      (csr_shadow[k*ERX_TAP_W+:ERX_TAP_W]),
          .coef_committed   (csr_committed[k*ERX_TAP_W+:ERX_TAP_W]),
          .coef_lo          (csr_bound_lo[k*ERX_TAP_W+:ERX_TAP_W]),
          .coef_hi          (csr_bound_hi[k*ERX_TAP_W+:ERX_TAP_W]),
          .coef_shadow_read (shadow_read[k]),
          .coef_bound_read  (bound_read[k])
      );
    end
  endgenerate

  function integer coef_width;
    input integer index;
    begin
      if (index < ERX_K_THR0) coef_width = ERX_TAP_W;
      else if (index == ERX_K_ALPHA) coef_width = ERX_ALPHA_W;
      else coef_width = ERX_LVL_W;
    end
  endfunction

  function integer shadow_reset;
    input integer index;
    begin
      case (index)
        ERX_PRESET_MAIN_TAP: shadow_reset = ERX_PRESET_MAIN_VAL;
        ERX_K_THR0:          shadow_reset = ERX_PRESET_THR0;
        ERX_K_THR0 + 1:      shadow_reset = ERX_PRESET_THR1;
        ERX_K_THR0 + 2:      shadow_reset = ERX_PRESET_THR2;
        ERX_K_LVL0:          shadow_reset = ERX_PRESET_LVL0;
        ERX_K_LVL0 + 1:      shadow_reset = ERX_PRESET_LVL1;
        ERX_K_LVL0 + 2:      shadow_reset = ERX_PRESET_LVL2;
        ERX_K_LVL0 + 3:      shadow_reset = ERX_PRESET_LVL3;
        default:             shadow_reset = 0;
      endcase
    end
  endfunction

  function integer lo_reset;
    input integer index;
    begin
      if (index < ERX_K_THR0) lo_reset = ERX_BOUND_TAP_LO;
      else if (index == ERX_K_ALPHA) lo_reset = ERX_BOUND_ALPHA_LO;
      else lo_reset = ERX_BOUND_LVL_LO;
    end
  endfunction

  function integer hi_reset;
    input integer index;
    begin
      if (index < ERX_K_THR0) hi_reset = ERX_BOUND_TAP_HI;
      else if (index == ERX_K_ALPHA) hi_reset = ERX_BOUND_ALPHA_HI;
      else hi_reset = ERX_BOUND_LVL_HI;
    end
  endfunction

  // OUTPUTS
  assign soft_rst = csr_ctrl_q[ERX_CTRL_SOFT_RESET];

  assign csr_ctrl = csr_ctrl_q[ERX_CTRL_W-1:0];
  assign csr_manual = csr_manual_q[ERX_MAN_W-1:0];
  assign csr_ffe_cfg = csr_ffe_cfg_q[ERX_CFG_FFE_W-1:0];
  assign csr_cdr_cfg = csr_cdr_cfg_q[ERX_CFG_CDR_W-1:0];
  assign csr_pin_cfg = csr_pin_cfg_q[ERX_CFG_PIN_W-1:0];
  assign csr_mu_cfg = csr_mu_cfg_q;
  assign csr_agc_cfg = csr_agc_cfg_q[ERX_CFG_AGC_W-1:0];
  assign csr_los_cfg = csr_los_cfg_q;
  assign csr_lock_cfg = csr_lock_cfg_q[ERX_CFG_LOCK_W-1:0];
  assign csr_err_max = csr_err_max_q[ERX_ERR_MAX_W-1:0];
  assign csr_pv_max = csr_pv_max_q;
  assign csr_acq_cfg = csr_acq_cfg_q[ERX_CFG_ACQ_W-1:0];
  assign csr_centre_cfg = csr_centre_cfg_q[ERX_CFG_CENTRE_W-1:0];
  assign csr_timeouts = {csr_timeout2_q, csr_timeout1_q, csr_timeout0_q};
  assign csr_retry_limit = csr_retry_limit_q[ERX_RETRY_W-1:0];
  assign csr_freeze = csr_freeze_q[ERX_NCOEF-1:0];
  assign csr_mon_cfg = csr_mon_cfg_q[ERX_CFG_MON_W-1:0];
  assign csr_hist_run = csr_hist_run_q;
  assign csr_hist_len = csr_hist_len_q;
  assign csr_hist_read = csr_hist_read_q;
  assign csr_hist_addr = csr_hist_addr_q[ERX_HIST_ADDR_W-1:0];

  assign csr_load = csr_cmd_q[ERX_CMD_LOAD];
  assign csr_capture = csr_cmd_q[ERX_CMD_CAPTURE];
  assign csr_restart = csr_cmd_q[ERX_CMD_RESTART];
  assign csr_cnt_snap = csr_cmd_q[ERX_CMD_CNT_SNAP];
  assign csr_cnt_clr = csr_cmd_q[ERX_CMD_CNT_CLR];
  assign csr_hist_clear = csr_cmd_q[ERX_CMD_HIST_CLEAR];
  assign csr_prbs_resync = csr_cmd_q[ERX_CMD_PRBS_RESYNC];

endmodule

`default_nettype wire
