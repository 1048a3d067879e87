// TI-ADC background calibration: per-slice offset, gain and skew trims from mission traffic.
`default_nettype none

module erx_adccal #(
    parameter integer NSLICE = 128,
    parameter integer G = 16
) (
    clk,
    rst_n,
    adc_valid,
    adc_data,
    trim_valid,
    trim_ready,
    trim_slice,
    trim_kind,
    trim_code,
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

  `include "erx_adccal_params.vh"

  localparam integer SW = $clog2(NSLICE);
  localparam integer KINDS = ERX_ADCCAL_KINDS;
  localparam integer CODE_W = ERX_ADCCAL_CODE_W;
  localparam integer APB_ADDR_W = 12;
  localparam integer APB_DATA_W = 32;
  localparam integer APB_PROT_W = 3;

  input wire clk;
  input wire rst_n;

  // ADC SAMPLE BUS
  input wire adc_valid;
  input wire [ERX_ADCCAL_X_W*NSLICE-1:0] adc_data;

  // TRIM PORT
  output wire trim_valid;
  input wire trim_ready;
  output wire [SW-1:0] trim_slice;
  output wire [ERX_ADCCAL_KIND_W-1:0] trim_kind;
  output wire [CODE_W-1:0] trim_code;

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
  wire cal_rst_n;
  wire soft_rst;

  // REGISTER FILE OUTPUTS
  wire csr_enable;
  wire [KINDS-1:0] csr_kind_en;
  wire csr_polarity;
  wire [KINDS*ERX_ADCCAL_SHIFT_W-1:0] csr_shift;
  wire [KINDS*CODE_W-1:0] csr_bound_lo;
  wire [KINDS*CODE_W-1:0] csr_bound_hi;
  wire [ERX_ADCCAL_SETTLE_W-1:0] csr_settle;
  wire [ERX_ADCCAL_CONV_STEP_W-1:0] csr_conv_step;
  wire [ERX_ADCCAL_CONV_COUNT_W-1:0] csr_conv_sweeps;
  wire [ERX_ADCCAL_K_W-1:0] csr_round_k;
  wire [ERX_ADCCAL_MAG_W-1:0] csr_los_mag;
  wire [ERX_ADCCAL_LOS_MIN_W-1:0] csr_los_min;
  wire [ERX_ADCCAL_STALL_W-1:0] csr_stall_limit;
  wire csr_slice_req;
  wire [ERX_ADCCAL_OP_W-1:0] csr_slice_op;
  wire [SW-1:0] csr_slice_index;
  wire [ERX_ADCCAL_KIND_W-1:0] csr_slice_kind;
  wire [CODE_W-1:0] csr_slice_code;
  wire [KINDS-1:0] csr_slice_freeze;

  // ESTIMATION
  wire est_wr_valid;
  wire [SW-1:0] est_wr_slice;
  wire [ERX_ADCCAL_EST_WORD_W-1:0] est_wr_data;
  wire [ERX_ADCCAL_EST_WORD_W-1:0] est_wr_mask;
  wire est_sweep_done;
  wire est_round_kept;
  wire est_discard_invalid;
  wire est_discard_los;
  wire est_discard_balance;

  // LOOP
  wire loop_sweep_run;
  wire loop_slice_ack;
  wire [ERX_ADCCAL_WORD_W-1:0] loop_slice_word;
  wire loop_rec_valid;
  wire [SW-1:0] loop_rec_slice;
  wire [KINDS*CODE_W-1:0] loop_rec_code;
  wire [KINDS-1:0] loop_rec_pending;
  wire [ERX_ADCCAL_PHASE_W-1:0] loop_phase;
  wire loop_converged;
  wire [ERX_ADCCAL_CONV_COUNT_W-1:0] loop_conv_count;
  wire [KINDS-1:0] loop_pinned;
  wire loop_sweep_event;
  wire [KINDS-1:0] loop_clip_event;
  wire loop_converged_event;
  wire loop_bound_event;

  // TRIM WRITES
  wire trim_rec_ready;
  wire trim_idle;
  wire trim_stall_event;
  wire trim_stalled;

  // SLICE RAM
  wire ram_rd_en;
  wire [SW-1:0] ram_rd_slice;
  wire [ERX_ADCCAL_WORD_W-1:0] ram_rd_data;
  wire ram_est_wr_en;
  wire [SW-1:0] ram_est_wr_slice;
  wire [ERX_ADCCAL_EST_WORD_W-1:0] ram_est_wr_data;
  wire [ERX_ADCCAL_EST_WORD_W-1:0] ram_est_wr_mask;
  wire ram_state_wr_en;
  wire [SW-1:0] ram_state_wr_slice;
  wire [ERX_ADCCAL_STATE_WORD_W-1:0] ram_state_wr_data;
  wire [ERX_ADCCAL_STATE_WORD_W-1:0] ram_state_wr_mask;

  // RESET SYNCHRONIZER
  erx_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_n_sync(cal_rst_n)
  );

  // ESTIMATION
  erx_adccal_est #(
      .NSLICE(NSLICE),
      .G     (G)
  ) u_est (
      .clk                (clk),
      .rst_n              (cal_rst_n),
      .soft_rst           (soft_rst),
      .adc_valid          (adc_valid),
      .adc_data           (adc_data),
      .csr_round_k        (csr_round_k),
      .csr_los_mag        (csr_los_mag),
      .csr_los_min        (csr_los_min),
      .loop_sweep_run     (loop_sweep_run),
      .est_wr_valid       (est_wr_valid),
      .est_wr_slice       (est_wr_slice),
      .est_wr_data        (est_wr_data),
      .est_wr_mask        (est_wr_mask),
      .est_sweep_done     (est_sweep_done),
      .est_round_kept     (est_round_kept),
      .est_discard_invalid(est_discard_invalid),
      .est_discard_los    (est_discard_los),
      .est_discard_balance(est_discard_balance)
  );

  // LOOP
  erx_adccal_loop #(
      .NSLICE(NSLICE)
  ) u_loop (
      .clk                 (clk),
      .rst_n               (cal_rst_n),
      .soft_rst            (soft_rst),
      .csr_enable          (csr_enable),
      .csr_kind_en         (csr_kind_en),
      .csr_polarity        (csr_polarity),
      .csr_shift           (csr_shift),
      .csr_bound_lo        (csr_bound_lo),
      .csr_bound_hi        (csr_bound_hi),
      .csr_settle          (csr_settle),
      .csr_conv_step       (csr_conv_step),
      .csr_conv_sweeps     (csr_conv_sweeps),
      .csr_slice_req       (csr_slice_req),
      .csr_slice_op        (csr_slice_op),
      .csr_slice_index     (csr_slice_index),
      .csr_slice_kind      (csr_slice_kind),
      .csr_slice_code      (csr_slice_code),
      .csr_slice_freeze    (csr_slice_freeze),
      .loop_slice_ack      (loop_slice_ack),
      .loop_slice_word     (loop_slice_word),
      .est_wr_valid        (est_wr_valid),
      .est_wr_slice        (est_wr_slice),
      .est_wr_data         (est_wr_data),
      .est_wr_mask         (est_wr_mask),
      .est_sweep_done      (est_sweep_done),
      .loop_sweep_run      (loop_sweep_run),
      .loop_rec_valid      (loop_rec_valid),
      .trim_rec_ready      (trim_rec_ready),
      .loop_rec_slice      (loop_rec_slice),
      .loop_rec_code       (loop_rec_code),
      .loop_rec_pending    (loop_rec_pending),
      .trim_idle           (trim_idle),
      .ram_rd_en           (ram_rd_en),
      .ram_rd_slice        (ram_rd_slice),
      .ram_rd_data         (ram_rd_data),
      .ram_est_wr_en       (ram_est_wr_en),
      .ram_est_wr_slice    (ram_est_wr_slice),
      .ram_est_wr_data     (ram_est_wr_data),
      .ram_est_wr_mask     (ram_est_wr_mask),
      .ram_state_wr_en     (ram_state_wr_en),
      .ram_state_wr_slice  (ram_state_wr_slice),
      .ram_state_wr_data   (ram_state_wr_data),
      .ram_state_wr_mask   (ram_state_wr_mask),
      .loop_phase          (loop_phase),
      .loop_converged      (loop_converged),
      .loop_conv_count     (loop_conv_count),
      .loop_pinned         (loop_pinned),
      .loop_sweep_event    (loop_sweep_event),
      .loop_clip_event     (loop_clip_event),
      .loop_converged_event(loop_converged_event),
      .loop_bound_event    (loop_bound_event)
  );

  // SLICE RAM
  erx_adccal_ram #(
      .NSLICE(NSLICE)
  ) u_ram (
      .clk           (clk),
      .rd_en         (ram_rd_en),
      .rd_slice      (ram_rd_slice),
      .rd_data       (ram_rd_data),
      .est_wr_en     (ram_est_wr_en),
      .est_wr_slice  (ram_est_wr_slice),
      .est_wr_data   (ram_est_wr_data),
      .est_wr_mask   (ram_est_wr_mask),
      .state_wr_en   (ram_state_wr_en),
      .state_wr_slice(ram_state_wr_slice),
      .state_wr_data (ram_state_wr_data),
      .state_wr_mask (ram_state_wr_mask)
  );

  // TRIM WRITES
  erx_adccal_trim #(
      .NSLICE(NSLICE)
  ) u_trim (
      .clk             (clk),
      .rst_n           (cal_rst_n),
      .soft_rst        (soft_rst),
      .loop_rec_valid  (loop_rec_valid),
      .loop_rec_slice  (loop_rec_slice),
      .loop_rec_code   (loop_rec_code),
      .loop_rec_pending(loop_rec_pending),
      .trim_rec_ready  (trim_rec_ready),
      .trim_idle       (trim_idle),
      .trim_valid      (trim_valid),
      .trim_slice      (trim_slice),
      .trim_kind       (trim_kind),
      .trim_code       (trim_code),
      .trim_ready      (trim_ready),
      .csr_stall_limit (csr_stall_limit),
      .trim_stall_event(trim_stall_event),
      .trim_stalled    (trim_stalled)
  );

  // REGISTER FILE
  erx_adccal_csr #(
      .NSLICE(NSLICE),
      .G     (G)
  ) u_csr (
      .clk                 (clk),
      .rst_n               (cal_rst_n),
      .apb_psel            (apb_psel),
      .apb_penable         (apb_penable),
      .apb_pwrite          (apb_pwrite),
      .apb_paddr           (apb_paddr),
      .apb_pwdata          (apb_pwdata),
      .apb_pstrb           (apb_pstrb),
      .apb_pprot           (apb_pprot),
      .apb_prdata          (apb_prdata),
      .apb_pready          (apb_pready),
      .apb_pslverr         (apb_pslverr),
      .irq                 (irq),
      .soft_rst            (soft_rst),
      .csr_enable          (csr_enable),
      .csr_kind_en         (csr_kind_en),
      .csr_polarity        (csr_polarity),
      .csr_shift           (csr_shift),
      .csr_bound_lo        (csr_bound_lo),
      .csr_bound_hi        (csr_bound_hi),
      .csr_settle          (csr_settle),
      .csr_conv_step       (csr_conv_step),
      .csr_conv_sweeps     (csr_conv_sweeps),
      .csr_round_k         (csr_round_k),
      .csr_los_mag         (csr_los_mag),
      .csr_los_min         (csr_los_min),
      .csr_stall_limit     (csr_stall_limit),
      .csr_slice_req       (csr_slice_req),
      .csr_slice_op        (csr_slice_op),
      .csr_slice_index     (csr_slice_index),
      .csr_slice_kind      (csr_slice_kind),
      .csr_slice_code      (csr_slice_code),
      .csr_slice_freeze    (csr_slice_freeze),
      .loop_slice_ack      (loop_slice_ack),
      .loop_slice_word     (loop_slice_word),
      .loop_phase          (loop_phase),
      .loop_converged      (loop_converged),
      .loop_conv_count     (loop_conv_count),
      .loop_pinned         (loop_pinned),
      .loop_sweep_event    (loop_sweep_event),
      .loop_clip_event     (loop_clip_event),
      .loop_converged_event(loop_converged_event),
      .loop_bound_event    (loop_bound_event),
      .trim_stall_event    (trim_stall_event),
      .trim_stalled        (trim_stalled),
      .est_discard_invalid (est_discard_invalid),
      .est_discard_los     (est_discard_los),
      .est_discard_balance (est_discard_balance)
  );

  // TRACE POINTS
  /* verilator lint_off UNUSEDSIGNAL */
  // Observed by the testbench only.
  wire [ERX_ADCCAL_PHASE_W-1:0] trc_phase;
  wire trc_sweep_run;
  wire trc_est_wr_valid;
  wire [SW-1:0] trc_est_wr_slice;
  wire [ERX_ADCCAL_EST_WORD_W-1:0] trc_est_wr_data;
  wire [ERX_ADCCAL_EST_WORD_W-1:0] trc_est_wr_mask;
  wire trc_round_kept;
  wire [2:0] trc_round_discard;
  wire trc_state_wr_en;
  wire [SW-1:0] trc_state_wr_slice;
  wire [ERX_ADCCAL_STATE_WORD_W-1:0] trc_state_wr_data;
  wire [ERX_ADCCAL_STATE_WORD_W-1:0] trc_state_wr_mask;
  /* verilator lint_on UNUSEDSIGNAL */

  assign trc_phase = loop_phase;
  assign trc_sweep_run = loop_sweep_run;
  assign trc_est_wr_valid = est_wr_valid;
  assign trc_est_wr_slice = est_wr_slice;
  assign trc_est_wr_data = est_wr_data;
  assign trc_est_wr_mask = est_wr_mask;
  assign trc_round_kept = est_round_kept;
  assign trc_round_discard = {est_discard_balance, est_discard_los, est_discard_invalid};
  assign trc_state_wr_en = ram_state_wr_en;
  assign trc_state_wr_slice = ram_state_wr_slice;
  assign trc_state_wr_data = ram_state_wr_data;
  assign trc_state_wr_mask = ram_state_wr_mask;

endmodule

`default_nettype wire
