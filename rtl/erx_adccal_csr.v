// APB4 register file of the ADC calibration block.
`default_nettype none

module erx_adccal_csr #(
    parameter integer NSLICE = 128,
    parameter integer G = 16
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
    csr_enable,
    csr_kind_en,
    csr_polarity,
    csr_shift,
    csr_bound_lo,
    csr_bound_hi,
    csr_settle,
    csr_conv_step,
    csr_conv_sweeps,
    csr_round_k,
    csr_los_mag,
    csr_los_min,
    csr_stall_limit,
    csr_slice_req,
    csr_slice_op,
    csr_slice_index,
    csr_slice_kind,
    csr_slice_code,
    csr_slice_freeze,
    loop_slice_ack,
    loop_slice_word,
    loop_phase,
    loop_converged,
    loop_conv_count,
    loop_pinned,
    loop_sweep_event,
    loop_clip_event,
    loop_converged_event,
    loop_bound_event,
    trim_stall_event,
    trim_stalled,
    est_discard_invalid,
    est_discard_los,
    est_discard_balance
);

  `include "erx_adccal_params.vh"
  `include "erx_adccal_regs.vh"

  // WIDTHS
  localparam integer SW = $clog2(NSLICE);
  localparam integer DATA_W = 32;
  localparam integer ADDR_W = 12;
  localparam integer STRB_W = DATA_W / 8;
  localparam integer PROT_W = 3;
  localparam integer KINDS = ERX_ADCCAL_KINDS;
  localparam integer KIND_W = ERX_ADCCAL_KIND_W;
  localparam integer CODE_W = ERX_ADCCAL_CODE_W;
  localparam integer SHIFT_W = ERX_ADCCAL_SHIFT_W;
  localparam integer OP_W = ERX_ADCCAL_OP_W;
  localparam integer IRQ_W = ERX_ADCCAL_IRQ_W;
  localparam integer CNT_W = ERX_ADCCAL_CNT_W;
  localparam integer SWEEP_W = ERX_ADCCAL_SWEEP_CNT_W;
  localparam integer WORD_W = ERX_ADCCAL_WORD_W;
  localparam integer STATE_LSB = ERX_ADCCAL_EST_WORD_W;  // state half in the slice word
  localparam integer ACC_W = ERX_ADCCAL_ACC_W;
  localparam integer EO_W = ERX_ADCCAL_EO_W;
  localparam integer EG_W = ERX_ADCCAL_EG_W;
  localparam integer ES_W = ERX_ADCCAL_ES_W;
  localparam integer PARAM_FIELD_W = 8;
  localparam integer DISCARDS = 3;

  // IMPLEMENTED BITS
  localparam [DATA_W-1:0] CTRL_MASK = 32'h0000_0173;
  localparam [DATA_W-1:0] CFG_ROUND_MASK = 32'h00FF_3F0F;
  localparam [DATA_W-1:0] CFG_SHIFT_MASK = 32'h001F_1F1F;
  localparam [DATA_W-1:0] BOUND_MASK = 32'h0000_3F3F;
  localparam [DATA_W-1:0] CFG_SETTLE_MASK = 32'h0000_FFFF;
  localparam [DATA_W-1:0] CFG_STALL_MASK = 32'h000F_FFFF;
  localparam [DATA_W-1:0] CFG_CONV_MASK = 32'h0000_FF3F;
  localparam [DATA_W-1:0] IRQ_MASK = 32'h0000_0007;

  // BUILD PARAMETERS
  localparam [DATA_W-1:0] PARAM_VALUE = {
    {(DATA_W - 2 * PARAM_FIELD_W) {1'b0}}, G[PARAM_FIELD_W-1:0], NSLICE[PARAM_FIELD_W-1:0]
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

  // CONFIGURATION
  output wire csr_enable;
  output wire [KINDS-1:0] csr_kind_en;
  output wire csr_polarity;
  output wire [KINDS*SHIFT_W-1:0] csr_shift;
  output wire [KINDS*CODE_W-1:0] csr_bound_lo;
  output wire [KINDS*CODE_W-1:0] csr_bound_hi;
  output wire [ERX_ADCCAL_SETTLE_W-1:0] csr_settle;
  output wire [ERX_ADCCAL_CONV_STEP_W-1:0] csr_conv_step;
  output wire [ERX_ADCCAL_CONV_COUNT_W-1:0] csr_conv_sweeps;
  output wire [ERX_ADCCAL_K_W-1:0] csr_round_k;
  output wire [ERX_ADCCAL_MAG_W-1:0] csr_los_mag;
  output wire [ERX_ADCCAL_LOS_MIN_W-1:0] csr_los_min;
  output wire [ERX_ADCCAL_STALL_W-1:0] csr_stall_limit;

  // SLICE REQUESTS
  output wire csr_slice_req;
  output wire [OP_W-1:0] csr_slice_op;
  output wire [SW-1:0] csr_slice_index;
  output wire [KIND_W-1:0] csr_slice_kind;
  output wire [CODE_W-1:0] csr_slice_code;
  output wire [KINDS-1:0] csr_slice_freeze;
  input wire loop_slice_ack;
  input wire [WORD_W-1:0] loop_slice_word;

  // STATUS AND EVENTS
  input wire [ERX_ADCCAL_PHASE_W-1:0] loop_phase;
  input wire loop_converged;
  input wire [ERX_ADCCAL_CONV_COUNT_W-1:0] loop_conv_count;
  input wire [KINDS-1:0] loop_pinned;
  input wire loop_sweep_event;
  input wire [KINDS-1:0] loop_clip_event;
  input wire loop_converged_event;
  input wire loop_bound_event;
  input wire trim_stall_event;
  input wire trim_stalled;
  input wire est_discard_invalid;
  input wire est_discard_los;
  input wire est_discard_balance;

  // access in progress
  wire [ADDR_W-1:0] csr_addr_q;
  wire csr_slice_wait_q;

  // registers
  reg [DATA_W-1:0] csr_ctrl_q;
  reg [DATA_W-1:0] csr_round_q;
  reg [DATA_W-1:0] csr_shift_q;
  reg [DATA_W-1:0] csr_bound_q[0:KINDS-1];
  reg [DATA_W-1:0] csr_settle_q;
  reg [DATA_W-1:0] csr_stall_q;
  reg [DATA_W-1:0] csr_conv_q;
  wire [IRQ_W-1:0] irq_raw;
  wire [IRQ_W-1:0] irq_enable;

  // slice request
  reg csr_slice_req_q;
  reg [OP_W-1:0] csr_slice_op_q;
  reg [SW-1:0] csr_slice_index_q;
  reg [KIND_W-1:0] csr_slice_kind_q;
  reg [CODE_W-1:0] csr_slice_code_q;
  reg [KINDS-1:0] csr_slice_freeze_q;
  reg [WORD_W-1:0] csr_readback_q;

  // counters
  reg [SWEEP_W-1:0] csr_sweep_count_q;
  reg [CNT_W-1:0] csr_clip_count_q[0:KINDS-1];
  reg [CNT_W-1:0] csr_discard_count_q[0:DISCARDS-1];

  // setup-phase decode
  reg dec_hit;
  reg dec_read_only;
  reg dec_write_only;
  reg dec_datapath;
  reg dec_slice;
  reg [DATA_W-1:0] dec_rdata;
  wire [ADDR_W-1:0] dec_addr;
  wire dec_kind_bad;
  wire dec_error;

  // write path
  wire wr_commit;
  wire [DATA_W-1:0] wr_mask;
  wire wr_cnt_clear;
  wire [IRQ_W-1:0] irq_set;
  wire [IRQ_W-1:0] irq_clear;
  /* verilator lint_off UNUSEDSIGNAL */  // IRQ_ENABLE has IRQ_W bits
  wire [DATA_W-1:0] irq_enable_written;
  /* verilator lint_on UNUSEDSIGNAL */

  // read values
  wire [DATA_W-1:0] status_read;
  wire [DATA_W-1:0] rb_est_offset;
  wire [DATA_W-1:0] rb_est_gain;
  wire [DATA_W-1:0] rb_est_skew;
  wire [DATA_W-1:0] rb_acc[0:KINDS-1];
  wire [DATA_W-1:0] rb_state;
  wire csr_cnt_sat;

  genvar kind;
  genvar reason;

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
      .dec_wait   (dec_slice),
      .dec_rdata  (dec_rdata),
      .wait_done  (loop_slice_ack),
      .wait_rdata ({DATA_W{1'b0}}),
      .apb_wait   (csr_slice_wait_q),
      .apb_addr   (csr_addr_q),
      .wr_commit  (wr_commit),
      .wr_mask    (wr_mask)
  );

  // STATUS WORD
  assign status_read = {
    {(DATA_W - ERX_ADCCAL_STATUS_CONV_LSB - ERX_ADCCAL_CONV_COUNT_W) {1'b0}},
    loop_conv_count,
    {(ERX_ADCCAL_STATUS_CONV_LSB - ERX_ADCCAL_STATUS_PINNED_LSB - KINDS) {1'b0}},
    loop_pinned,
    1'b0,
    csr_cnt_sat,
    trim_stalled,
    loop_converged,
    1'b0,
    loop_phase
  };

  // READBACK VALUES
  assign rb_est_offset = {
    {(DATA_W - EO_W) {csr_readback_q[ERX_ADCCAL_EO_LSB+EO_W-1]}},
    csr_readback_q[ERX_ADCCAL_EO_LSB+:EO_W]
  };
  assign rb_est_gain = {
    {(DATA_W - EG_W) {csr_readback_q[ERX_ADCCAL_EG_LSB+EG_W-1]}},
    csr_readback_q[ERX_ADCCAL_EG_LSB+:EG_W]
  };
  assign rb_est_skew = {
    {(DATA_W - ES_W) {csr_readback_q[ERX_ADCCAL_ES_LSB+ES_W-1]}},
    csr_readback_q[ERX_ADCCAL_ES_LSB+:ES_W]
  };

  generate
    for (kind = 0; kind < KINDS; kind = kind + 1) begin : g_rb_acc
      localparam integer ACC_LSB = STATE_LSB + ERX_ADCCAL_ACC_LSB + ACC_W * kind;

      assign rb_acc[kind] = {
        {(DATA_W - ACC_W) {csr_readback_q[ACC_LSB+ACC_W-1]}}, csr_readback_q[ACC_LSB+:ACC_W]
      };
    end
  endgenerate

  assign rb_state = {
    {(DATA_W - ERX_ADCCAL_RB_FREEZE_LSB - KINDS) {1'b0}},
    csr_readback_q[STATE_LSB+ERX_ADCCAL_FREEZE_LSB+:KINDS],
    {(ERX_ADCCAL_RB_FREEZE_LSB - ERX_ADCCAL_RB_PENDING_LSB - KINDS) {1'b0}},
    csr_readback_q[STATE_LSB+ERX_ADCCAL_PENDING_LSB+:KINDS]
  };

  // SETUP DECODE
  assign dec_addr = {apb_paddr[ADDR_W-1:2], 2'b00};

  // KIND 3 is refused only when its byte lane is written.
  assign dec_kind_bad = apb_pstrb[1] & (&apb_pwdata[ERX_ADCCAL_TRIM_KIND_LSB+:KIND_W]);

  always @* begin
    dec_hit        = 1'b1;
    dec_read_only  = 1'b0;
    dec_write_only = 1'b0;
    dec_datapath   = 1'b0;
    dec_slice      = 1'b0;
    dec_rdata      = {DATA_W{1'b0}};
    case (dec_addr)
      ERX_ADCCAL_REG_ID: begin
        dec_read_only = 1'b1;
        dec_rdata     = ERX_ADCCAL_ID_VALUE;
      end
      ERX_ADCCAL_REG_PARAM: begin
        dec_read_only = 1'b1;
        dec_rdata     = PARAM_VALUE;
      end
      ERX_ADCCAL_REG_CTRL:         dec_rdata = csr_ctrl_q;
      ERX_ADCCAL_REG_CMD:          dec_write_only = 1'b1;
      ERX_ADCCAL_REG_STATUS: begin
        dec_read_only = 1'b1;
        dec_datapath  = 1'b1;
        dec_rdata     = status_read;
      end
      ERX_ADCCAL_REG_IRQ_RAW:      dec_rdata = {{(DATA_W - IRQ_W) {1'b0}}, irq_raw};
      ERX_ADCCAL_REG_IRQ_ENABLE:   dec_rdata = {{(DATA_W - IRQ_W) {1'b0}}, irq_enable};
      ERX_ADCCAL_REG_IRQ_STATUS: begin
        dec_read_only = 1'b1;
        dec_rdata     = {{(DATA_W - IRQ_W) {1'b0}}, irq_raw & irq_enable};
      end
      ERX_ADCCAL_REG_CFG_ROUND:    dec_rdata = csr_round_q;
      ERX_ADCCAL_REG_CFG_SHIFT:    dec_rdata = csr_shift_q;
      ERX_ADCCAL_REG_BOUND_OFFSET: dec_rdata = csr_bound_q[ERX_ADCCAL_KIND_OFFSET];
      ERX_ADCCAL_REG_BOUND_GAIN:   dec_rdata = csr_bound_q[ERX_ADCCAL_KIND_GAIN];
      ERX_ADCCAL_REG_BOUND_SKEW:   dec_rdata = csr_bound_q[ERX_ADCCAL_KIND_SKEW];
      ERX_ADCCAL_REG_CFG_SETTLE:   dec_rdata = csr_settle_q;
      ERX_ADCCAL_REG_CFG_STALL:    dec_rdata = csr_stall_q;
      ERX_ADCCAL_REG_CFG_CONV:     dec_rdata = csr_conv_q;
      ERX_ADCCAL_REG_SWEEP_COUNT: begin
        dec_read_only = 1'b1;
        dec_rdata     = csr_sweep_count_q;
      end
      ERX_ADCCAL_REG_CNT_CLIP_OFFSET: begin
        dec_read_only = 1'b1;
        dec_rdata     = {{(DATA_W - CNT_W) {1'b0}}, csr_clip_count_q[ERX_ADCCAL_KIND_OFFSET]};
      end
      ERX_ADCCAL_REG_CNT_CLIP_GAIN: begin
        dec_read_only = 1'b1;
        dec_rdata     = {{(DATA_W - CNT_W) {1'b0}}, csr_clip_count_q[ERX_ADCCAL_KIND_GAIN]};
      end
      ERX_ADCCAL_REG_CNT_CLIP_SKEW: begin
        dec_read_only = 1'b1;
        dec_rdata     = {{(DATA_W - CNT_W) {1'b0}}, csr_clip_count_q[ERX_ADCCAL_KIND_SKEW]};
      end
      ERX_ADCCAL_REG_CNT_DISCARD_INVALID: begin
        dec_read_only = 1'b1;
        dec_rdata     = {{(DATA_W - CNT_W) {1'b0}}, csr_discard_count_q[0]};
      end
      ERX_ADCCAL_REG_CNT_DISCARD_LOS: begin
        dec_read_only = 1'b1;
        dec_rdata     = {{(DATA_W - CNT_W) {1'b0}}, csr_discard_count_q[1]};
      end
      ERX_ADCCAL_REG_CNT_DISCARD_BALANCE: begin
        dec_read_only = 1'b1;
        dec_rdata     = {{(DATA_W - CNT_W) {1'b0}}, csr_discard_count_q[2]};
      end
      ERX_ADCCAL_REG_SLICE_INDEX: begin
        dec_datapath = 1'b1;
        dec_slice    = apb_pwrite;
        dec_rdata    = {{(DATA_W - SW) {1'b0}}, csr_slice_index_q};
      end
      ERX_ADCCAL_REG_TRIM_WRITE: begin
        dec_write_only = 1'b1;
        dec_datapath   = 1'b1;
        dec_slice      = apb_pwrite & (&apb_pstrb[1:0]);
      end
      ERX_ADCCAL_REG_FREEZE_WRITE: begin
        dec_write_only = 1'b1;
        dec_datapath   = 1'b1;
        dec_slice      = apb_pwrite & apb_pstrb[0];
      end
      ERX_ADCCAL_REG_RB_EST_OFFSET: begin
        dec_read_only = 1'b1;
        dec_datapath  = 1'b1;
        dec_rdata     = rb_est_offset;
      end
      ERX_ADCCAL_REG_RB_EST_GAIN: begin
        dec_read_only = 1'b1;
        dec_datapath  = 1'b1;
        dec_rdata     = rb_est_gain;
      end
      ERX_ADCCAL_REG_RB_EST_SKEW: begin
        dec_read_only = 1'b1;
        dec_datapath  = 1'b1;
        dec_rdata     = rb_est_skew;
      end
      ERX_ADCCAL_REG_RB_ACC_OFFSET: begin
        dec_read_only = 1'b1;
        dec_datapath  = 1'b1;
        dec_rdata     = rb_acc[ERX_ADCCAL_KIND_OFFSET];
      end
      ERX_ADCCAL_REG_RB_ACC_GAIN: begin
        dec_read_only = 1'b1;
        dec_datapath  = 1'b1;
        dec_rdata     = rb_acc[ERX_ADCCAL_KIND_GAIN];
      end
      ERX_ADCCAL_REG_RB_ACC_SKEW: begin
        dec_read_only = 1'b1;
        dec_datapath  = 1'b1;
        dec_rdata     = rb_acc[ERX_ADCCAL_KIND_SKEW];
      end
      ERX_ADCCAL_REG_RB_STATE: begin
        dec_read_only = 1'b1;
        dec_datapath  = 1'b1;
        dec_rdata     = rb_state;
      end
      default:                     dec_hit = 1'b0;
    endcase
  end

  assign dec_error = ~dec_hit
                   | (apb_pwrite & dec_read_only)
                   | (~apb_pwrite & dec_write_only)
                   | (dec_datapath & csr_ctrl_q[ERX_ADCCAL_CTRL_SOFT_RESET])
                   | (apb_pwrite & (dec_addr == ERX_ADCCAL_REG_TRIM_WRITE) & dec_kind_bad);

  // SLICE REQUEST
  // The request rises in the cycle after the access phase begins and holds its
  // fields until the loop acknowledges it. SLICE_INDEX takes its new value
  // with the request, which is before the access completes, but no access can
  // read it in between.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_slice_req_q    <= 1'b0;
      csr_slice_op_q     <= ERX_ADCCAL_OP_READ;
      csr_slice_index_q  <= {SW{1'b0}};
      csr_slice_kind_q   <= {KIND_W{1'b0}};
      csr_slice_code_q   <= {CODE_W{1'b0}};
      csr_slice_freeze_q <= {KINDS{1'b0}};
    end else if (csr_slice_req_q) begin
      if (loop_slice_ack) begin
        csr_slice_req_q <= 1'b0;
      end
    end else if (csr_slice_wait_q && !apb_pready) begin
      csr_slice_req_q <= 1'b1;
      case (csr_addr_q)
        ERX_ADCCAL_REG_SLICE_INDEX: begin
          csr_slice_op_q <= ERX_ADCCAL_OP_READ;
          if (apb_pstrb[0]) begin
            csr_slice_index_q <= apb_pwdata[SW-1:0];
          end
        end
        ERX_ADCCAL_REG_TRIM_WRITE: begin
          csr_slice_op_q   <= ERX_ADCCAL_OP_TRIM;
          csr_slice_kind_q <= apb_pwdata[ERX_ADCCAL_TRIM_KIND_LSB+:KIND_W];
          csr_slice_code_q <= apb_pwdata[ERX_ADCCAL_TRIM_CODE_LSB+:CODE_W];
        end
        default: begin
          csr_slice_op_q     <= ERX_ADCCAL_OP_FREEZE;
          csr_slice_freeze_q <= apb_pwdata[KINDS-1:0];
        end
      endcase
    end
  end

  // READBACK REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_readback_q <= {WORD_W{1'b0}};
    end else if (csr_slice_req_q && loop_slice_ack && (csr_slice_op_q == ERX_ADCCAL_OP_READ)) begin
      csr_readback_q <= loop_slice_word;
    end
  end

  // REGISTER WRITES
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_ctrl_q <= ERX_ADCCAL_RST_CTRL;
      csr_round_q <= ERX_ADCCAL_RST_CFG_ROUND;
      csr_shift_q <= ERX_ADCCAL_RST_CFG_SHIFT;
      csr_bound_q[ERX_ADCCAL_KIND_OFFSET] <= ERX_ADCCAL_RST_BOUND;
      csr_bound_q[ERX_ADCCAL_KIND_GAIN] <= ERX_ADCCAL_RST_BOUND;
      csr_bound_q[ERX_ADCCAL_KIND_SKEW] <= ERX_ADCCAL_RST_BOUND;
      csr_settle_q <= ERX_ADCCAL_RST_CFG_SETTLE;
      csr_stall_q <= ERX_ADCCAL_RST_CFG_STALL;
      csr_conv_q <= ERX_ADCCAL_RST_CFG_CONV;
    end else if (wr_commit) begin
      case (csr_addr_q)
        ERX_ADCCAL_REG_CTRL: csr_ctrl_q <= merge(csr_ctrl_q, apb_pwdata, wr_mask) & CTRL_MASK;
        ERX_ADCCAL_REG_CFG_ROUND:
        csr_round_q <= merge(csr_round_q, apb_pwdata, wr_mask) & CFG_ROUND_MASK;
        ERX_ADCCAL_REG_CFG_SHIFT:
        csr_shift_q <= merge(csr_shift_q, apb_pwdata, wr_mask) & CFG_SHIFT_MASK;
        ERX_ADCCAL_REG_BOUND_OFFSET:
        csr_bound_q[ERX_ADCCAL_KIND_OFFSET] <= merge(
            csr_bound_q[ERX_ADCCAL_KIND_OFFSET], apb_pwdata, wr_mask
        ) & BOUND_MASK;
        ERX_ADCCAL_REG_BOUND_GAIN:
        csr_bound_q[ERX_ADCCAL_KIND_GAIN] <= merge(
            csr_bound_q[ERX_ADCCAL_KIND_GAIN], apb_pwdata, wr_mask
        ) & BOUND_MASK;
        ERX_ADCCAL_REG_BOUND_SKEW:
        csr_bound_q[ERX_ADCCAL_KIND_SKEW] <= merge(
            csr_bound_q[ERX_ADCCAL_KIND_SKEW], apb_pwdata, wr_mask
        ) & BOUND_MASK;
        ERX_ADCCAL_REG_CFG_SETTLE:
        csr_settle_q <= merge(csr_settle_q, apb_pwdata, wr_mask) & CFG_SETTLE_MASK;
        ERX_ADCCAL_REG_CFG_STALL:
        csr_stall_q <= merge(csr_stall_q, apb_pwdata, wr_mask) & CFG_STALL_MASK;
        ERX_ADCCAL_REG_CFG_CONV:
        csr_conv_q <= merge(csr_conv_q, apb_pwdata, wr_mask) & CFG_CONV_MASK;
        default: ;
      endcase
    end
  end

  // COUNTERS
  // CNT_CLR acts at the edge that completes its write, and an event counted at
  // that same edge is lost, so the counter reads 0 afterwards.
  wire [DISCARDS-1:0] discard_event;

  assign wr_cnt_clear = wr_commit & (csr_addr_q == ERX_ADCCAL_REG_CMD) & apb_pstrb[0] &
      apb_pwdata[ERX_ADCCAL_CMD_CNT_CLR];
  assign discard_event = {est_discard_balance, est_discard_los, est_discard_invalid};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_sweep_count_q <= {SWEEP_W{1'b0}};
    end else if (wr_cnt_clear) begin
      csr_sweep_count_q <= {SWEEP_W{1'b0}};
    end else if (loop_sweep_event && !(&csr_sweep_count_q)) begin
      csr_sweep_count_q <= csr_sweep_count_q + 1'b1;
    end
  end

  generate
    for (kind = 0; kind < KINDS; kind = kind + 1) begin : g_clip
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          csr_clip_count_q[kind] <= {CNT_W{1'b0}};
        end else if (wr_cnt_clear) begin
          csr_clip_count_q[kind] <= {CNT_W{1'b0}};
        end else if (loop_clip_event[kind] && !(&csr_clip_count_q[kind])) begin
          csr_clip_count_q[kind] <= csr_clip_count_q[kind] + 1'b1;
        end
      end
    end

    for (reason = 0; reason < DISCARDS; reason = reason + 1) begin : g_discard
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          csr_discard_count_q[reason] <= {CNT_W{1'b0}};
        end else if (wr_cnt_clear) begin
          csr_discard_count_q[reason] <= {CNT_W{1'b0}};
        end else if (discard_event[reason] && !(&csr_discard_count_q[reason])) begin
          csr_discard_count_q[reason] <= csr_discard_count_q[reason] + 1'b1;
        end
      end
    end
  endgenerate

  assign csr_cnt_sat = (&csr_sweep_count_q) |
      (&csr_clip_count_q[ERX_ADCCAL_KIND_OFFSET]) |
      (&csr_clip_count_q[ERX_ADCCAL_KIND_GAIN]) |
      (&csr_clip_count_q[ERX_ADCCAL_KIND_SKEW]) |
      (&csr_discard_count_q[0]) |
      (&csr_discard_count_q[1]) |
      (&csr_discard_count_q[2]);

  // INTERRUPTS
  assign irq_set[ERX_ADCCAL_IRQ_CONVERGED] = loop_converged_event;
  assign irq_set[ERX_ADCCAL_IRQ_BOUND] = loop_bound_event;
  assign irq_set[ERX_ADCCAL_IRQ_STALL] = trim_stall_event;

  assign irq_clear = (wr_commit && (csr_addr_q == ERX_ADCCAL_REG_IRQ_RAW)) ?
      apb_pwdata[IRQ_W-1:0] & wr_mask[IRQ_W-1:0] : {IRQ_W{1'b0}};

  assign irq_enable_written = merge(
      {{(DATA_W - IRQ_W) {1'b0}}, irq_enable}, apb_pwdata, wr_mask & IRQ_MASK
  );

  erx_irq_reg #(
      .IRQ_W(IRQ_W)
  ) u_irq (
      .clk             (clk),
      .rst_n           (rst_n),
      .irq_set         (irq_set),
      .irq_clear       (irq_clear),
      .irq_enable_write(wr_commit && (csr_addr_q == ERX_ADCCAL_REG_IRQ_ENABLE)),
      .irq_enable_data (irq_enable_written[IRQ_W-1:0]),
      .irq_raw         (irq_raw),
      .irq_enable      (irq_enable),
      .irq             (irq)
  );

  // OUTPUTS
  assign soft_rst = csr_ctrl_q[ERX_ADCCAL_CTRL_SOFT_RESET];

  assign csr_enable = csr_ctrl_q[ERX_ADCCAL_CTRL_ENABLE];
  assign csr_kind_en = csr_ctrl_q[ERX_ADCCAL_CTRL_KIND_EN_LSB+:KINDS];
  assign csr_polarity = csr_ctrl_q[ERX_ADCCAL_CTRL_POLARITY];
  assign csr_round_k = csr_round_q[ERX_ADCCAL_ROUND_K_LSB+:ERX_ADCCAL_K_W];
  assign csr_los_mag = csr_round_q[ERX_ADCCAL_ROUND_MAG_LSB+:ERX_ADCCAL_MAG_W];
  assign csr_los_min = csr_round_q[ERX_ADCCAL_ROUND_MIN_LSB+:ERX_ADCCAL_LOS_MIN_W];
  assign csr_settle = csr_settle_q[ERX_ADCCAL_SETTLE_W-1:0];
  assign csr_stall_limit = csr_stall_q[ERX_ADCCAL_STALL_W-1:0];
  assign csr_conv_step = csr_conv_q[ERX_ADCCAL_CONV_STEP_LSB+:ERX_ADCCAL_CONV_STEP_W];
  assign csr_conv_sweeps = csr_conv_q[ERX_ADCCAL_CONV_SWEEPS_LSB+:ERX_ADCCAL_CONV_COUNT_W];

  generate
    for (kind = 0; kind < KINDS; kind = kind + 1) begin : g_kind
      assign csr_shift[SHIFT_W*kind+:SHIFT_W] = csr_shift_q[ERX_ADCCAL_SHIFT_STRIDE*kind+:SHIFT_W];
      assign csr_bound_lo[CODE_W*kind+:CODE_W] = csr_bound_q[kind][ERX_ADCCAL_BOUND_LO_LSB+:CODE_W];
      assign csr_bound_hi[CODE_W*kind+:CODE_W] = csr_bound_q[kind][ERX_ADCCAL_BOUND_HI_LSB+:CODE_W];
    end
  endgenerate

  assign csr_slice_req = csr_slice_req_q;
  assign csr_slice_op = csr_slice_op_q;
  assign csr_slice_index = csr_slice_index_q;
  assign csr_slice_kind = csr_slice_kind_q;
  assign csr_slice_code = csr_slice_code_q;
  assign csr_slice_freeze = csr_slice_freeze_q;

endmodule

`default_nettype wire
