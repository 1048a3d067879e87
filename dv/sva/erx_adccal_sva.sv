// Checker for the calibration block's settle, bound, zero-sum and trim-port invariants.
module erx_adccal_sva #(
    parameter int NSLICE = 128
) (
    clk,
    rst_n,
    soft_rst,
    loop_phase,
    loop_sweep_run,
    loop_recentre,
    loop_clip_event,
    csr_settle,
    csr_bound_lo,
    csr_bound_hi,
    trim_valid,
    trim_ready,
    trim_slice,
    trim_kind,
    trim_code,
    ram_rd_en,
    ram_rd_slice,
    ram_est_wr_en,
    ram_est_wr_slice,
    ram_state_wr_en,
    ram_state_wr_slice,
    ram_state_wr_data,
    ram_state_wr_mask
);

  // shared include, most of its names are used by other units
  /* verilator lint_off UNUSEDPARAM */
  `include "erx_adccal_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int SW = $clog2(NSLICE);
  localparam int KINDS = ERX_ADCCAL_KINDS;
  localparam int ACC_W = ERX_ADCCAL_ACC_W;
  localparam int CODE_W = ERX_ADCCAL_CODE_W;
  localparam int SUM_W = ACC_W + SW + 1;
  localparam int SINCE_W = 24;

  input logic clk;
  input logic rst_n;
  input logic soft_rst;
  input logic [ERX_ADCCAL_PHASE_W-1:0] loop_phase;
  input logic loop_sweep_run;
  /* verilator lint_off UNUSEDSIGNAL */
  // The offset kind never re-centres, and APPLY leaves the freeze bits alone.
  input logic [KINDS-1:0] loop_recentre;
  input logic [KINDS-1:0] loop_clip_event;
  input logic [ERX_ADCCAL_SETTLE_W-1:0] csr_settle;
  input logic [KINDS*CODE_W-1:0] csr_bound_lo;
  input logic [KINDS*CODE_W-1:0] csr_bound_hi;
  input logic trim_valid;
  input logic trim_ready;
  input logic [SW-1:0] trim_slice;
  input logic [ERX_ADCCAL_KIND_W-1:0] trim_kind;
  input logic [CODE_W-1:0] trim_code;
  input logic ram_rd_en;
  input logic [SW-1:0] ram_rd_slice;
  input logic ram_est_wr_en;
  input logic [SW-1:0] ram_est_wr_slice;
  input logic ram_state_wr_en;
  input logic [SW-1:0] ram_state_wr_slice;
  input logic [ERX_ADCCAL_STATE_WORD_W-1:0] ram_state_wr_data;
  input logic [ERX_ADCCAL_STATE_WORD_W-1:0] ram_state_wr_mask;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic bit walk_phase(logic [ERX_ADCCAL_PHASE_W-1:0] phase);
    return phase == ERX_ADCCAL_PH_INIT || phase == ERX_ADCCAL_PH_WRITE;
  endfunction

  // SETTLE TIME
  // The settle length is the CFG_SETTLE of the write pass's last cycle.
  logic [SINCE_W-1:0] since_accept;
  logic walk_q;
  logic [ERX_ADCCAL_SETTLE_W-1:0] settle_q;
  logic [ERX_ADCCAL_SETTLE_W-1:0] settle_used_q;
  logic [ERX_ADCCAL_SETTLE_W-1:0] settle_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_accept  <= '1;
      walk_q        <= 1'b0;
      settle_q      <= '0;
      settle_used_q <= '0;
    end else begin
      if (trim_valid && trim_ready) begin
        since_accept <= '0;
      end else if (since_accept != '1) begin
        since_accept <= since_accept + 1'b1;
      end
      walk_q        <= walk_phase(loop_phase);
      settle_q      <= csr_settle;
      settle_used_q <= settle_now;
    end
  end

  assign settle_now = (walk_q && !walk_phase(loop_phase)) ? settle_q : settle_used_q;

  round_after_settle :
  assert property (@(posedge clk) disable iff (!rst_n || soft_rst)
      loop_sweep_run |-> since_accept >= SINCE_W'(settle_now))
  else $error("sweep running %0d cycles after a trim write, settle time %0d", since_accept, settle_now);

  no_trim_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n || soft_rst) loop_sweep_run |-> !trim_valid)
  else $error("trim request during a sweep");

  // TRIM BOUNDS
  // Checked in the write passes after sweeps while the bounds have not
  // changed since the loop was last in IDLE or CLEAR, because a new bound acts
  // at the next update. INIT writes every pending trim after those phases, so
  // a later pending code was clamped by APPLY or by a software write under
  // the same bounds. Counted from reset, only the reset bounds would be
  // checked, and they span every code.
  logic bounds_changed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bounds_changed_q <= 1'b0;
    end else if (loop_phase == ERX_ADCCAL_PH_IDLE || loop_phase == ERX_ADCCAL_PH_CLEAR) begin
      bounds_changed_q <= 1'b0;
    end else if ($changed(csr_bound_lo) || $changed(csr_bound_hi)) begin
      bounds_changed_q <= 1'b1;
    end
  end

  function automatic bit code_in_bounds(logic [ERX_ADCCAL_KIND_W-1:0] kind, logic [CODE_W-1:0] code);
    logic signed [CODE_W-1:0] lower;
    logic signed [CODE_W-1:0] upper;
    lower = csr_bound_lo[kind*CODE_W+:CODE_W];
    upper = csr_bound_hi[kind*CODE_W+:CODE_W];
    return lower > upper ? $signed(code) == upper : ($signed(code) >= lower && $signed(code) <= upper);
  endfunction

  trim_within_bounds :
  assert property (@(posedge clk) disable iff (!rst_n || soft_rst)
      trim_valid && trim_ready && loop_phase == ERX_ADCCAL_PH_WRITE && !bounds_changed_q
      && !$changed(csr_bound_lo) && !$changed(csr_bound_hi) |-> code_in_bounds(trim_kind, trim_code))
  else $error("trim code %0d of kind %0d outside its bounds", $signed(trim_code), trim_kind);

  // ZERO SUM OF RE-CENTRED KINDS
  logic signed [SUM_W-1:0] apply_sum[KINDS];
  logic [KINDS-1:0] apply_clipped;
  logic apply_q;
  logic apply_end;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apply_q       <= 1'b0;
      apply_clipped <= '0;
      for (int kind = 0; kind < KINDS; kind++) apply_sum[kind] <= '0;
    end else begin
      apply_q <= loop_phase == ERX_ADCCAL_PH_APPLY;
      if (loop_phase == ERX_ADCCAL_PH_MEASURE) begin
        apply_clipped <= '0;
        for (int kind = 0; kind < KINDS; kind++) apply_sum[kind] <= '0;
      end else if (loop_phase == ERX_ADCCAL_PH_APPLY) begin
        apply_clipped <= apply_clipped | loop_clip_event;
        if (ram_state_wr_en) begin
          for (int kind = 0; kind < KINDS; kind++) begin
            apply_sum[kind] <= apply_sum[kind]
                + SUM_W'($signed(ram_state_wr_data[ERX_ADCCAL_ACC_LSB+kind*ACC_W+:ACC_W]));
          end
        end
      end
    end
  end

  assign apply_end = apply_q && loop_phase != ERX_ADCCAL_PH_APPLY;

  for (genvar kind = 1; kind < KINDS; kind++) begin : g_sum
    zero_sum_after_recentring :
    assert property (@(posedge clk) disable iff (!rst_n || soft_rst)
        apply_end && loop_recentre[kind] && !apply_clipped[kind]
        |-> int'(apply_sum[kind]) >= -(NSLICE / 2) && int'(apply_sum[kind]) < NSLICE / 2)
    else $error("kind %0d sums to %0d after re-centring", kind, apply_sum[kind]);
  end

  apply_writes_whole_slices :
  assert property (@(posedge clk) disable iff (!rst_n || soft_rst)
      loop_phase == ERX_ADCCAL_PH_APPLY && ram_state_wr_en
      |-> &ram_state_wr_mask[ERX_ADCCAL_ACC_LSB+:KINDS*ACC_W])
  else $error("APPLY wrote part of a slice's accumulators");

  // TRIM PORT
  trim_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n || soft_rst)
      trim_valid && !trim_ready |=> trim_valid && $stable(
      {trim_slice, trim_kind, trim_code}
  ))
  else $error("trim request changed before it was accepted");

  // SLICE RAM
  // The macro leaves a read and a write of one word at one edge undefined.
  // Only a walk may meet an estimate write, and it does not use the estimates.
  no_state_read_write_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_rd_en && ram_state_wr_en |-> ram_rd_slice != ram_state_wr_slice)
  else $error("read and write of slice %0d state at one edge", ram_rd_slice);

  no_estimate_read_write_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_rd_en && ram_est_wr_en && !walk_phase(loop_phase) |-> ram_rd_slice != ram_est_wr_slice)
  else $error("read and write of slice %0d estimates at one edge", ram_rd_slice);

  // COVERAGE
  sweep_seen :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst) apply_end);

  recentred_seen :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst) apply_end && loop_recentre[1]);

  suspended_seen :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst)
      apply_end && !loop_recentre[1] && !loop_recentre[2]);

  stalled_request_seen :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst)
      trim_valid && !trim_ready ##1 trim_valid && !trim_ready);

endmodule
