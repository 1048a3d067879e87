// Calibration loop: sweep sequencer, slice RAM access, per-slice steps and trim write passes.
`default_nettype none

module erx_adccal_loop #(
    parameter integer NSLICE = 128
) (
    clk,
    rst_n,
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
    csr_slice_req,
    csr_slice_op,
    csr_slice_index,
    csr_slice_kind,
    csr_slice_code,
    csr_slice_freeze,
    loop_slice_ack,
    loop_slice_word,
    est_wr_valid,
    est_wr_slice,
    est_wr_data,
    est_wr_mask,
    est_sweep_done,
    loop_sweep_run,
    loop_rec_valid,
    trim_rec_ready,
    loop_rec_slice,
    loop_rec_code,
    loop_rec_pending,
    trim_idle,
    ram_rd_en,
    ram_rd_slice,
    ram_rd_data,
    ram_est_wr_en,
    ram_est_wr_slice,
    ram_est_wr_data,
    ram_est_wr_mask,
    ram_state_wr_en,
    ram_state_wr_slice,
    ram_state_wr_data,
    ram_state_wr_mask,
    loop_phase,
    loop_converged,
    loop_conv_count,
    loop_pinned,
    loop_sweep_event,
    loop_clip_event,
    loop_converged_event,
    loop_bound_event
);

  `include "erx_adccal_params.vh"

  localparam integer SW = $clog2(NSLICE);
  localparam integer KINDS = ERX_ADCCAL_KINDS;
  localparam integer ACC_W = ERX_ADCCAL_ACC_W;
  localparam integer CODE_W = ERX_ADCCAL_CODE_W;
  localparam integer FRAC = ERX_ADCCAL_ACC_FRAC;
  localparam integer SHIFT_W = ERX_ADCCAL_SHIFT_W;
  localparam integer EST_W = ERX_ADCCAL_EST_WORD_W;
  localparam integer STATE_W = ERX_ADCCAL_STATE_WORD_W;
  localparam integer WORD_W = ERX_ADCCAL_WORD_W;
  localparam integer PHASE_W = ERX_ADCCAL_PHASE_W;
  localparam integer SUM_W = ACC_W + SW;  // sum of one kind over every slice
  localparam integer DEPTH = 7;  // RAM data to write-back, stages t1..t7
  localparam integer PASS_CYCLES = NSLICE + DEPTH + 1;
  localparam integer COUNT_W = $clog2(PASS_CYCLES + 1);
  localparam integer CONV_W = ERX_ADCCAL_CONV_COUNT_W;
  localparam [CONV_W-1:0] CONV_MAX = {CONV_W{1'b1}};
  localparam integer LAST_VALUE = PASS_CYCLES - 1;
  localparam integer SLICE_LAST_VALUE = NSLICE - 1;
  localparam integer HALF_VALUE = NSLICE / 2;
  localparam [COUNT_W-1:0] PASS_LAST = LAST_VALUE[COUNT_W-1:0];
  localparam [COUNT_W-1:0] PASS_READS = NSLICE[COUNT_W-1:0];
  localparam [SW:0] WALK_END = NSLICE[SW:0];
  localparam [SW-1:0] SLICE_LAST = SLICE_LAST_VALUE[SW-1:0];
  localparam [SUM_W-1:0] SUM_HALF = HALF_VALUE[SUM_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire soft_rst;

  // CONFIGURATION
  input wire csr_enable;
  input wire [KINDS-1:0] csr_kind_en;
  input wire csr_polarity;
  input wire [KINDS*SHIFT_W-1:0] csr_shift;
  input wire [KINDS*CODE_W-1:0] csr_bound_lo;
  input wire [KINDS*CODE_W-1:0] csr_bound_hi;
  input wire [ERX_ADCCAL_SETTLE_W-1:0] csr_settle;
  input wire [ERX_ADCCAL_CONV_STEP_W-1:0] csr_conv_step;
  input wire [CONV_W-1:0] csr_conv_sweeps;

  // SOFTWARE SLICE REQUESTS
  input wire csr_slice_req;
  input wire [ERX_ADCCAL_OP_W-1:0] csr_slice_op;
  input wire [SW-1:0] csr_slice_index;
  input wire [ERX_ADCCAL_KIND_W-1:0] csr_slice_kind;
  input wire [CODE_W-1:0] csr_slice_code;
  input wire [KINDS-1:0] csr_slice_freeze;
  output reg loop_slice_ack;
  output reg [WORD_W-1:0] loop_slice_word;

  // ESTIMATION
  input wire est_wr_valid;
  input wire [SW-1:0] est_wr_slice;
  input wire [EST_W-1:0] est_wr_data;
  input wire [EST_W-1:0] est_wr_mask;
  input wire est_sweep_done;
  output wire loop_sweep_run;

  // WRITE-PASS RECORDS
  output reg loop_rec_valid;
  input wire trim_rec_ready;
  output reg [SW-1:0] loop_rec_slice;
  output reg [KINDS*CODE_W-1:0] loop_rec_code;
  output reg [KINDS-1:0] loop_rec_pending;
  input wire trim_idle;

  // SLICE RAM
  output reg ram_rd_en;
  output reg [SW-1:0] ram_rd_slice;
  input wire [WORD_W-1:0] ram_rd_data;
  output reg ram_est_wr_en;
  output reg [SW-1:0] ram_est_wr_slice;
  output reg [EST_W-1:0] ram_est_wr_data;
  output reg [EST_W-1:0] ram_est_wr_mask;
  output reg ram_state_wr_en;
  output reg [SW-1:0] ram_state_wr_slice;
  output reg [STATE_W-1:0] ram_state_wr_data;
  output reg [STATE_W-1:0] ram_state_wr_mask;

  // STATUS AND EVENTS
  output wire [PHASE_W-1:0] loop_phase;
  output reg loop_converged;
  output reg [CONV_W-1:0] loop_conv_count;
  output wire [KINDS-1:0] loop_pinned;
  output reg loop_sweep_event;
  output reg [KINDS-1:0] loop_clip_event;
  output reg loop_converged_event;
  output reg loop_bound_event;

  // PHASE
  reg [PHASE_W-1:0] phase_q;
  reg [SW-1:0] clear_slice_q;
  reg [COUNT_W-1:0] pass_count_q;
  reg [ERX_ADCCAL_SETTLE_W-1:0] settle_left_q;
  wire phase_clear;
  wire phase_measure;
  wire phase_apply;
  wire phase_walk;
  wire pass_last;
  wire walk_done;

  assign phase_clear = phase_q == ERX_ADCCAL_PH_CLEAR;
  assign phase_measure = phase_q == ERX_ADCCAL_PH_MEASURE;
  assign phase_apply = phase_q == ERX_ADCCAL_PH_APPLY;
  assign phase_walk = (phase_q == ERX_ADCCAL_PH_INIT) || (phase_q == ERX_ADCCAL_PH_WRITE);
  assign pass_last = pass_count_q == PASS_LAST;
  assign loop_phase = phase_q;
  assign loop_sweep_run = phase_q == ERX_ADCCAL_PH_SWEEP;

  // After a write pass the sweep waits the settle time, which may be zero.
  wire [PHASE_W-1:0] phase_after_walk;

  assign phase_after_walk = !csr_enable ? ERX_ADCCAL_PH_IDLE
      : (csr_settle == {ERX_ADCCAL_SETTLE_W{1'b0}}) ? ERX_ADCCAL_PH_SWEEP : ERX_ADCCAL_PH_SETTLE;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q       <= ERX_ADCCAL_PH_CLEAR;
      clear_slice_q <= {SW{1'b0}};
      pass_count_q  <= {COUNT_W{1'b0}};
      settle_left_q <= {ERX_ADCCAL_SETTLE_W{1'b0}};
    end else if (soft_rst) begin
      phase_q       <= ERX_ADCCAL_PH_CLEAR;
      clear_slice_q <= {SW{1'b0}};
      pass_count_q  <= {COUNT_W{1'b0}};
      settle_left_q <= {ERX_ADCCAL_SETTLE_W{1'b0}};
    end else begin
      case (phase_q)
        ERX_ADCCAL_PH_CLEAR: begin
          clear_slice_q <= clear_slice_q + 1'b1;
          if (clear_slice_q == SLICE_LAST) begin
            phase_q <= ERX_ADCCAL_PH_INIT;
          end
        end
        ERX_ADCCAL_PH_IDLE: begin
          if (csr_enable) begin
            phase_q <= ERX_ADCCAL_PH_INIT;
          end
        end
        ERX_ADCCAL_PH_SETTLE: begin
          settle_left_q <= settle_left_q - 1'b1;
          if (!csr_enable) begin
            phase_q <= ERX_ADCCAL_PH_IDLE;
          end else if (settle_left_q == {{(ERX_ADCCAL_SETTLE_W - 1) {1'b0}}, 1'b1}) begin
            phase_q <= ERX_ADCCAL_PH_SWEEP;
          end
        end
        ERX_ADCCAL_PH_SWEEP: begin
          if (!csr_enable) begin
            phase_q <= ERX_ADCCAL_PH_IDLE;
          end else if (est_sweep_done) begin
            phase_q <= ERX_ADCCAL_PH_MEASURE;
          end
        end
        ERX_ADCCAL_PH_MEASURE: begin
          pass_count_q <= pass_last ? {COUNT_W{1'b0}} : pass_count_q + 1'b1;
          if (pass_last) begin
            phase_q <= ERX_ADCCAL_PH_APPLY;
          end
        end
        ERX_ADCCAL_PH_APPLY: begin
          pass_count_q <= pass_last ? {COUNT_W{1'b0}} : pass_count_q + 1'b1;
          if (pass_last) begin
            phase_q <= ERX_ADCCAL_PH_WRITE;
          end
        end
        default: begin
          if (walk_done) begin
            phase_q       <= phase_after_walk;
            settle_left_q <= csr_settle;
          end
        end
      endcase
    end
  end

  // SWEEP CONFIGURATION
  reg [KINDS-1:0] cfg_kind_en_q;
  reg cfg_polarity_q;
  reg [KINDS*SHIFT_W-1:0] cfg_shift_q;
  reg [KINDS*CODE_W-1:0] cfg_lo_q;
  reg [KINDS*CODE_W-1:0] cfg_hi_q;
  reg [ERX_ADCCAL_CONV_STEP_W-1:0] cfg_conv_step_q;
  reg [CONV_W-1:0] cfg_conv_sweeps_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_kind_en_q     <= {KINDS{1'b0}};
      cfg_polarity_q    <= 1'b0;
      cfg_shift_q       <= {(KINDS * SHIFT_W) {1'b0}};
      cfg_lo_q          <= {(KINDS * CODE_W) {1'b0}};
      cfg_hi_q          <= {(KINDS * CODE_W) {1'b0}};
      cfg_conv_step_q   <= {ERX_ADCCAL_CONV_STEP_W{1'b0}};
      cfg_conv_sweeps_q <= {CONV_W{1'b0}};
    end else if (phase_measure && pass_count_q == {COUNT_W{1'b0}}) begin
      cfg_kind_en_q     <= csr_kind_en;
      cfg_polarity_q    <= csr_polarity;
      cfg_shift_q       <= csr_shift;
      cfg_lo_q          <= csr_bound_lo;
      cfg_hi_q          <= csr_bound_hi;
      cfg_conv_step_q   <= csr_conv_step;
      cfg_conv_sweeps_q <= csr_conv_sweeps;
    end
  end

  // The pass uses the configuration of the first MEASURE cycle from its
  // first step on, before the registers above hold it.
  wire pass_first;
  wire [KINDS-1:0] pass_kind_en;
  wire pass_polarity;
  wire [KINDS*SHIFT_W-1:0] pass_shift;
  wire [KINDS*CODE_W-1:0] pass_lo;
  wire [KINDS*CODE_W-1:0] pass_hi;

  assign pass_first = phase_measure && pass_count_q == {COUNT_W{1'b0}};
  assign pass_kind_en = pass_first ? csr_kind_en : cfg_kind_en_q;
  assign pass_polarity = pass_first ? csr_polarity : cfg_polarity_q;
  assign pass_shift = pass_first ? csr_shift : cfg_shift_q;
  assign pass_lo = pass_first ? csr_bound_lo : cfg_lo_q;
  assign pass_hi = pass_first ? csr_bound_hi : cfg_hi_q;

  // PASS READS AND VALID PIPELINE
  reg [DEPTH:1] pass_valid_q;  // stage t_n holds slice data
  reg [SW-1:0] pass_slice_q[1:DEPTH];
  reg [KINDS-1:0] pass_pending_q[2:DEPTH];
  wire pass_read;

  assign pass_read = (phase_measure || phase_apply) && pass_count_q < PASS_READS;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_valid_q <= {DEPTH{1'b0}};
    end else if (soft_rst) begin
      pass_valid_q <= {DEPTH{1'b0}};
    end else begin
      pass_valid_q <= {pass_valid_q[DEPTH-1:1], pass_read};
    end
  end

  integer stage;

  always @(posedge clk) begin
    pass_slice_q[1]   <= pass_count_q[SW-1:0];
    pass_pending_q[2] <= ram_rd_data[EST_W+ERX_ADCCAL_PENDING_LSB+:KINDS];
    for (stage = 2; stage <= DEPTH; stage = stage + 1) begin
      pass_slice_q[stage] <= pass_slice_q[stage-1];
    end
    for (stage = 3; stage <= DEPTH; stage = stage + 1) begin
      pass_pending_q[stage] <= pass_pending_q[stage-1];
    end
  end

  // Stage t1 uses the configuration as the pass read it one cycle earlier.
  reg [KINDS-1:0] pass_kind_en_q;
  reg pass_polarity_q;
  reg [KINDS*SHIFT_W-1:0] pass_shift_q;
  reg [KINDS*CODE_W-1:0] pass_lo_q;
  reg [KINDS*CODE_W-1:0] pass_hi_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_kind_en_q  <= {KINDS{1'b0}};
      pass_polarity_q <= 1'b0;
      pass_shift_q    <= {(KINDS * SHIFT_W) {1'b0}};
      pass_lo_q       <= {(KINDS * CODE_W) {1'b0}};
      pass_hi_q       <= {(KINDS * CODE_W) {1'b0}};
    end else begin
      pass_kind_en_q  <= pass_kind_en;
      pass_polarity_q <= pass_polarity;
      pass_shift_q    <= pass_shift;
      pass_lo_q       <= pass_lo;
      pass_hi_q       <= pass_hi;
    end
  end

  // STEPS
  wire [EST_W-1:0] rd_estimates;
  wire [STATE_W-1:0] rd_state;
  wire [KINDS*ACC_W-1:0] step_estimate;
  wire [KINDS-1:0] rd_freeze;
  reg [KINDS-1:0] recentre_q;
  reg [KINDS*ACC_W-1:0] mean_q;
  wire [KINDS*ACC_W-1:0] step_stepped;
  wire [KINDS-1:0] step_pinned;
  wire [KINDS*ACC_W-1:0] step_result;
  wire [KINDS-1:0] step_clip;
  wire [KINDS-1:0] step_at_bound;
  wire [KINDS-1:0] step_changed;
  wire [KINDS*CODE_W-1:0] step_code_step;
  wire signed [ERX_ADCCAL_ES_W:0] rd_skew_negated;

  assign rd_estimates = ram_rd_data[EST_W-1:0];
  assign rd_state = ram_rd_data[WORD_W-1:EST_W];
  assign rd_freeze = rd_state[ERX_ADCCAL_FREEZE_LSB+:KINDS];
  assign rd_skew_negated = -{rd_estimates[EST_W-1], rd_estimates[ERX_ADCCAL_ES_LSB+:ERX_ADCCAL_ES_W]};

  assign step_estimate[0+:ACC_W] = {
    rd_estimates[ERX_ADCCAL_EG_LSB-1], rd_estimates[ERX_ADCCAL_EO_LSB+:ERX_ADCCAL_EO_W]
  };
  assign step_estimate[ACC_W+:ACC_W] = rd_estimates[ERX_ADCCAL_EG_LSB+:ERX_ADCCAL_EG_W];
  assign step_estimate[2*ACC_W+:ACC_W] = pass_polarity_q ?
      {{(ACC_W - ERX_ADCCAL_ES_W - 1) {rd_skew_negated[ERX_ADCCAL_ES_W]}}, rd_skew_negated}
      : {{(ACC_W - ERX_ADCCAL_ES_W) {rd_estimates[EST_W-1]}}, rd_estimates[ERX_ADCCAL_ES_LSB+:ERX_ADCCAL_ES_W]};

  genvar kind;

  generate
    for (kind = 0; kind < KINDS; kind = kind + 1) begin : g_kind
      erx_adccal_step u_step (
          .clk           (clk),
          .step_estimate (step_estimate[kind*ACC_W+:ACC_W]),
          .step_acc      (rd_state[ERX_ADCCAL_ACC_LSB+kind*ACC_W+:ACC_W]),
          .step_hold     (!pass_kind_en_q[kind] || rd_freeze[kind]),
          .step_frozen   (rd_freeze[kind]),
          .step_shift    (pass_shift_q[kind*SHIFT_W+:SHIFT_W]),
          .step_lo       (pass_lo_q[kind*CODE_W+:CODE_W]),
          .step_hi       (pass_hi_q[kind*CODE_W+:CODE_W]),
          .step_recentre (recentre_q[kind] && phase_apply),
          .step_mean     (mean_q[kind*ACC_W+:ACC_W]),
          .step_stepped  (step_stepped[kind*ACC_W+:ACC_W]),
          .step_pinned   (step_pinned[kind]),
          .step_result   (step_result[kind*ACC_W+:ACC_W]),
          .step_clip     (step_clip[kind]),
          .step_at_bound (step_at_bound[kind]),
          .step_changed  (step_changed[kind]),
          .step_code_step(step_code_step[kind*CODE_W+:CODE_W])
      );
    end
  endgenerate

  // MEASURE: SUMS AND PINNED SLICES
  reg signed [SUM_W-1:0] sum_gain_q;
  reg signed [SUM_W-1:0] sum_skew_q;
  reg [KINDS-1:0] pinned_q;
  wire measure_step;
  wire signed [SUM_W-1:0] sum_gain_half;
  wire signed [SUM_W-1:0] sum_skew_half;
  /* verilator lint_off UNUSEDSIGNAL */
  // A mean of 16-bit values fits 16 bits.
  wire signed [SUM_W-1:0] mean_gain_wide;
  wire signed [SUM_W-1:0] mean_skew_wide;
  /* verilator lint_on UNUSEDSIGNAL */

  assign measure_step   = phase_measure && pass_valid_q[5];
  assign sum_gain_half  = sum_gain_q + SUM_HALF;
  assign sum_skew_half  = sum_skew_q + SUM_HALF;
  assign mean_gain_wide = sum_gain_half >>> SW;
  assign mean_skew_wide = sum_skew_half >>> SW;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_gain_q <= {SUM_W{1'b0}};
      sum_skew_q <= {SUM_W{1'b0}};
      pinned_q   <= {KINDS{1'b0}};
      recentre_q <= {KINDS{1'b0}};
      mean_q     <= {(KINDS * ACC_W) {1'b0}};
    end else if (soft_rst) begin
      sum_gain_q <= {SUM_W{1'b0}};
      sum_skew_q <= {SUM_W{1'b0}};
      pinned_q   <= {KINDS{1'b0}};
      recentre_q <= {KINDS{1'b0}};
      mean_q     <= {(KINDS * ACC_W) {1'b0}};
    end else if (pass_first) begin
      sum_gain_q <= {SUM_W{1'b0}};
      sum_skew_q <= {SUM_W{1'b0}};
      pinned_q   <= {KINDS{1'b0}};
    end else if (measure_step) begin
      sum_gain_q <= sum_gain_q + {{SW{step_stepped[2*ACC_W-1]}}, step_stepped[ACC_W+:ACC_W]};
      sum_skew_q <= sum_skew_q + {{SW{step_stepped[3*ACC_W-1]}}, step_stepped[2*ACC_W+:ACC_W]};
      pinned_q   <= pinned_q | (step_pinned & cfg_kind_en_q);
    end else if (phase_measure && pass_last) begin
      recentre_q <= {cfg_kind_en_q[2] & ~pinned_q[2], cfg_kind_en_q[1] & ~pinned_q[1], 1'b0};
      mean_q <= {mean_skew_wide[ACC_W-1:0], mean_gain_wide[ACC_W-1:0], {ACC_W{1'b0}}};
    end
  end

  assign loop_pinned = pinned_q;

  // APPLY: WRITE-BACK, CONVERGENCE AND BOUNDS
  wire apply_write;
  wire [STATE_W-1:0] apply_data;
  wire [STATE_W-1:0] apply_mask;
  wire [KINDS-1:0] apply_big;
  reg apply_big_q;
  reg apply_bound_q;

  assign apply_write = phase_apply && pass_valid_q[DEPTH];
  assign apply_data = {
    {KINDS{1'b0}}, pass_pending_q[DEPTH] | (step_changed & cfg_kind_en_q), step_result
  };
  assign apply_mask = {{KINDS{1'b0}}, {KINDS{1'b1}}, {(KINDS * ACC_W) {1'b1}}};

  generate
    for (kind = 0; kind < KINDS; kind = kind + 1) begin : g_big
      assign apply_big[kind] = cfg_kind_en_q[kind]
          && (step_code_step[kind*CODE_W+:CODE_W] > cfg_conv_step_q);
    end
  endgenerate

  wire [CONV_W-1:0] conv_count_next;
  wire [CONV_W-1:0] conv_needed;

  assign conv_count_next = apply_big_q ? {CONV_W{1'b0}}
      : (loop_conv_count == CONV_MAX) ? CONV_MAX : loop_conv_count + 1'b1;
  assign conv_needed = (cfg_conv_sweeps_q == {CONV_W{1'b0}}) ? {{(CONV_W - 1) {1'b0}}, 1'b1}
      : cfg_conv_sweeps_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_big_q          <= 1'b0;
      apply_bound_q        <= 1'b0;
      loop_conv_count      <= {CONV_W{1'b0}};
      loop_converged       <= 1'b0;
      loop_sweep_event     <= 1'b0;
      loop_converged_event <= 1'b0;
      loop_bound_event     <= 1'b0;
    end else if (soft_rst) begin
      apply_big_q          <= 1'b0;
      apply_bound_q        <= 1'b0;
      loop_conv_count      <= {CONV_W{1'b0}};
      loop_converged       <= 1'b0;
      loop_sweep_event     <= 1'b0;
      loop_converged_event <= 1'b0;
      loop_bound_event     <= 1'b0;
    end else begin
      loop_sweep_event     <= 1'b0;
      loop_converged_event <= 1'b0;
      loop_bound_event     <= 1'b0;
      if (phase_q == ERX_ADCCAL_PH_INIT) begin
        loop_conv_count <= {CONV_W{1'b0}};
        loop_converged  <= 1'b0;
      end
      if (phase_apply && pass_last) begin
        apply_big_q          <= 1'b0;
        apply_bound_q        <= 1'b0;
        loop_conv_count      <= conv_count_next;
        loop_converged       <= conv_count_next >= conv_needed;
        loop_sweep_event     <= 1'b1;
        loop_converged_event <= !loop_converged && (conv_count_next >= conv_needed);
        loop_bound_event     <= apply_bound_q;
      end else if (apply_write) begin
        apply_big_q   <= apply_big_q || |apply_big;
        apply_bound_q <= apply_bound_q || |(step_at_bound & cfg_kind_en_q);
      end
    end
  end

  // SLICE OF THE READ DATA
  reg [SW-1:0] ram_rd_slice_q;  // slice of the data in this cycle

  always @(posedge clk) begin
    if (ram_rd_en) begin
      ram_rd_slice_q <= ram_rd_slice;
    end
  end

  // WRITE-PASS WALK
  // One read is in flight at a time unless the slice before it had nothing
  // to write, so a pass with nothing pending reads one slice per cycle.
  reg [SW:0] walk_slice_q;
  reg walk_wait_q;
  reg walk_all_q;
  wire [KINDS-1:0] walk_pending;
  wire walk_work;
  wire walk_read;

  assign walk_pending = walk_all_q ? {KINDS{1'b1}} : rd_state[ERX_ADCCAL_PENDING_LSB+:KINDS];
  assign walk_work = walk_wait_q && |walk_pending;
  assign walk_read = phase_walk && walk_slice_q != WALK_END && !walk_work
      && (!loop_rec_valid || trim_rec_ready);
  assign walk_done = phase_walk && walk_slice_q == WALK_END && !walk_wait_q && !loop_rec_valid
      && trim_idle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_slice_q     <= {(SW + 1) {1'b0}};
      walk_wait_q      <= 1'b0;
      walk_all_q       <= 1'b1;
      loop_rec_valid   <= 1'b0;
      loop_rec_slice   <= {SW{1'b0}};
      loop_rec_code    <= {(KINDS * CODE_W) {1'b0}};
      loop_rec_pending <= {KINDS{1'b0}};
    end else if (soft_rst) begin
      walk_slice_q     <= {(SW + 1) {1'b0}};
      walk_wait_q      <= 1'b0;
      walk_all_q       <= 1'b1;
      loop_rec_valid   <= 1'b0;
      loop_rec_slice   <= {SW{1'b0}};
      loop_rec_code    <= {(KINDS * CODE_W) {1'b0}};
      loop_rec_pending <= {KINDS{1'b0}};
    end else begin
      if (!phase_walk) begin
        walk_slice_q <= {(SW + 1) {1'b0}};
        walk_all_q   <= phase_clear || phase_q == ERX_ADCCAL_PH_IDLE;
      end else if (walk_read) begin
        walk_slice_q <= walk_slice_q + 1'b1;
      end
      walk_wait_q <= walk_read;
      if (walk_work) begin
        loop_rec_valid <= 1'b1;
        loop_rec_slice <= ram_rd_slice_q;
        loop_rec_code <= {
          rd_state[2*ACC_W+FRAC+:CODE_W], rd_state[ACC_W+FRAC+:CODE_W], rd_state[FRAC+:CODE_W]
        };
        loop_rec_pending <= walk_pending;
      end else if (trim_rec_ready) begin
        loop_rec_valid <= 1'b0;
      end
    end
  end

  // SOFTWARE REQUESTS
  // A request is served when the RAM port it needs is free. A write waits
  // while the pass reads its slice at the same edge, because the macro's
  // result is undefined then, and a read waits while an estimate of its
  // slice is written.
  reg  slice_busy_q;
  reg  slice_read_q;
  wire slice_ops_allowed;
  wire slice_is_read;
  wire slice_read_go;
  wire slice_write_go;
  wire walk_clear;

  assign walk_clear = walk_work;
  assign slice_ops_allowed = csr_slice_req && !slice_busy_q && !phase_clear && !phase_measure
      && !phase_apply;
  assign slice_is_read = csr_slice_op == ERX_ADCCAL_OP_READ;
  assign slice_read_go = slice_ops_allowed && slice_is_read && !walk_read && !walk_clear
      && !(est_wr_valid && est_wr_slice == csr_slice_index);
  assign slice_write_go = slice_ops_allowed && !slice_is_read && !walk_clear
      && !(walk_read && walk_slice_q[SW-1:0] == csr_slice_index);

  // Software trim code, clamped to the bounds in force
  reg [CODE_W-1:0] slice_lo;
  reg [CODE_W-1:0] slice_hi;
  wire [CODE_W-1:0] slice_raised;
  wire [CODE_W-1:0] slice_code;
  wire slice_clamped;

  always @(*) begin
    case (csr_slice_kind)
      ERX_ADCCAL_KIND_GAIN: begin
        slice_lo = csr_bound_lo[CODE_W+:CODE_W];
        slice_hi = csr_bound_hi[CODE_W+:CODE_W];
      end
      ERX_ADCCAL_KIND_SKEW: begin
        slice_lo = csr_bound_lo[2*CODE_W+:CODE_W];
        slice_hi = csr_bound_hi[2*CODE_W+:CODE_W];
      end
      default: begin
        slice_lo = csr_bound_lo[0+:CODE_W];
        slice_hi = csr_bound_hi[0+:CODE_W];
      end
    endcase
  end

  assign slice_raised = ($signed(csr_slice_code) < $signed(slice_lo)) ? slice_lo : csr_slice_code;
  assign slice_code = ($signed(slice_raised) > $signed(slice_hi)) ? slice_hi : slice_raised;
  assign slice_clamped = slice_code != csr_slice_code;

  wire slice_is_freeze;
  wire [KINDS-1:0] slice_kind_hit;
  wire [KINDS*ACC_W-1:0] slice_acc_data;
  wire [KINDS*ACC_W-1:0] slice_acc_mask;
  wire [STATE_W-1:0] slice_data;
  wire [STATE_W-1:0] slice_mask;
  wire [KINDS-1:0] slice_clip;

  assign slice_is_freeze = csr_slice_op == ERX_ADCCAL_OP_FREEZE;

  generate
    for (kind = 0; kind < KINDS; kind = kind + 1) begin : g_slice_kind
      assign slice_kind_hit[kind] = !slice_is_freeze && csr_slice_kind == kind;
      assign slice_acc_data[kind*ACC_W+:ACC_W] = {slice_code, {FRAC{1'b0}}};
      assign slice_acc_mask[kind*ACC_W+:ACC_W] = {ACC_W{slice_kind_hit[kind]}};
    end
  endgenerate

  assign slice_data = {csr_slice_freeze, slice_kind_hit, slice_acc_data};
  assign slice_mask = {{KINDS{slice_is_freeze}}, slice_kind_hit, slice_acc_mask};
  assign slice_clip = slice_kind_hit & {KINDS{slice_clamped}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_busy_q    <= 1'b0;
      slice_read_q    <= 1'b0;
      loop_slice_ack  <= 1'b0;
      loop_clip_event <= {KINDS{1'b0}};
    end else if (soft_rst) begin
      slice_busy_q    <= 1'b0;
      slice_read_q    <= 1'b0;
      loop_slice_ack  <= 1'b0;
      loop_clip_event <= {KINDS{1'b0}};
    end else begin
      slice_read_q <= slice_read_go;
      loop_slice_ack <= slice_write_go || slice_read_q;
      slice_busy_q <= (slice_busy_q && !loop_slice_ack) || slice_read_go || slice_write_go;
      loop_clip_event <= (apply_write ? step_clip & cfg_kind_en_q : {KINDS{1'b0}})
          | (slice_write_go ? slice_clip : {KINDS{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (slice_read_q) begin
      loop_slice_word <= ram_rd_data;
    end
  end

  // RAM PORTS
  always @(*) begin
    ram_rd_en    = 1'b0;
    ram_rd_slice = csr_slice_index;
    if (pass_read) begin
      ram_rd_en    = 1'b1;
      ram_rd_slice = pass_count_q[SW-1:0];
    end else if (walk_read) begin
      ram_rd_en    = 1'b1;
      ram_rd_slice = walk_slice_q[SW-1:0];
    end else if (slice_read_go) begin
      ram_rd_en = 1'b1;
    end
  end

  always @(*) begin
    ram_est_wr_en    = est_wr_valid;
    ram_est_wr_slice = est_wr_slice;
    ram_est_wr_data  = est_wr_data;
    ram_est_wr_mask  = est_wr_mask;
    if (phase_clear) begin
      ram_est_wr_en    = 1'b1;
      ram_est_wr_slice = clear_slice_q;
      ram_est_wr_data  = {EST_W{1'b0}};
      ram_est_wr_mask  = {EST_W{1'b1}};
    end
  end

  always @(*) begin
    ram_state_wr_en    = 1'b0;
    ram_state_wr_slice = csr_slice_index;
    ram_state_wr_data  = slice_data;
    ram_state_wr_mask  = slice_mask;
    if (phase_clear) begin
      ram_state_wr_en    = 1'b1;
      ram_state_wr_slice = clear_slice_q;
      ram_state_wr_data  = {STATE_W{1'b0}};
      ram_state_wr_mask  = {STATE_W{1'b1}};
    end else if (apply_write) begin
      ram_state_wr_en    = 1'b1;
      ram_state_wr_slice = pass_slice_q[DEPTH];
      ram_state_wr_data  = apply_data;
      ram_state_wr_mask  = apply_mask;
    end else if (walk_clear) begin
      ram_state_wr_en    = 1'b1;
      ram_state_wr_slice = ram_rd_slice_q;
      ram_state_wr_data  = {STATE_W{1'b0}};
      ram_state_wr_mask  = {{KINDS{1'b0}}, {KINDS{1'b1}}, {(KINDS * ACC_W) {1'b0}}};
    end else if (slice_write_go) begin
      ram_state_wr_en = 1'b1;
    end
  end

endmodule

`default_nettype wire
