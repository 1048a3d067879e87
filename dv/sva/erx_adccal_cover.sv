// Cover points of the verification plan, bound to the calibration block top.

module erx_adccal_cover #(
    parameter int NSLICE = 16,
    parameter int G      = 16
) (
    input logic        clk,
    input logic        rst_n,
    input logic        soft_rst,
    input logic [ 2:0] loop_phase,
    input logic        csr_enable,
    // rounds
    input logic        est_round_kept,
    input logic        est_discard_invalid,
    input logic        est_discard_los,
    input logic        est_discard_balance,
    // estimate writes
    input logic        est_wr_valid,
    input logic [ 6:0] est_wr_slice,
    input logic [13:0] est_wr_skew,
    input logic        est_wr_round,  // mask over e_o and e_g
    input logic        est_wr_stream,  // mask over e_s
    input logic        sweep_run,
    // software trims
    input logic        csr_slice_req,
    input logic [ 1:0] csr_slice_op,
    input logic        slice_write_go,
    input logic        slice_clamped,
    input logic        apb_decode,
    input logic [11:0] dec_addr,
    input logic        dec_kind_bad,
    input logic        apb_psel,
    input logic        apb_penable,
    input logic        apb_pwrite,
    input logic [ 3:0] apb_pstrb,
    // loop
    input logic [ 2:0] loop_pinned,
    input logic [ 2:0] loop_clip_event,
    // trim port
    input logic        trim_valid,
    input logic        trim_ready,
    input logic        trim_stall_event,
    input logic        trim_stalled
);

  /* verilator lint_off UNUSEDPARAM */  // shared includes, only the phase, kind, op and address codes are used here
  `include "erx_adccal_params.vh"
  `include "erx_adccal_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int HELD_CYCLES = 20000;
  localparam int NGROUP = NSLICE / G;

  // HISTORY
  logic [ 2:0] phase_prev_q;
  logic        valid_prev_q;
  logic        enable_prev_q;
  logic        after_invalid_q;
  logic        after_los_q;
  logic        after_balance_q;
  logic [15:0] held_q;
  logic        walk;
  logic        trim_write;
  logic [ 6:0] last_group_q;
  logic        group_seen_q;
  logic [ 7:0] group_first;  // first slice of a group written
  logic [ 7:0] boundary_moved;  // its boundary pair counted apart from the next pair

  assign walk = loop_phase == ERX_ADCCAL_PH_INIT || loop_phase == ERX_ADCCAL_PH_WRITE;
  assign trim_write = csr_slice_req && csr_slice_op == ERX_ADCCAL_OP_TRIM;

  // The phase and valid of the last edge stay unreset, so that an
  // asynchronous reset can be seen against the phase it cut short.
  always_ff @(posedge clk) begin
    phase_prev_q  <= loop_phase;
    valid_prev_q  <= trim_valid;
    enable_prev_q <= csr_enable;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      after_invalid_q <= 1'b0;
      after_los_q     <= 1'b0;
      after_balance_q <= 1'b0;
      held_q          <= '0;
    end else if (soft_rst) begin
      after_invalid_q <= 1'b0;
      after_los_q     <= 1'b0;
      after_balance_q <= 1'b0;
      held_q          <= '0;
    end else begin
      if (est_discard_invalid) after_invalid_q <= 1'b1;
      else if (est_round_kept) after_invalid_q <= 1'b0;
      if (est_discard_los) after_los_q <= 1'b1;
      else if (est_round_kept) after_los_q <= 1'b0;
      if (est_discard_balance) after_balance_q <= 1'b1;
      else if (est_round_kept) after_balance_q <= 1'b0;
      if (!(trim_valid && !trim_ready)) held_q <= '0;
      else if (held_q != '1) held_q <= held_q + 1'b1;
    end
  end

  // GROUPS
  // The offset and gain write of a group's first slice marks its kept round,
  // and a nonzero e_s of that slice in the skew stream shows that pair gG-1
  // was summed apart from pair gG. For group 0 that is the pair from slice
  // NSLICE-1 into the next word.
  for (genvar g = 0; g < 8; g++) begin : gen_group
    if (g < NGROUP) begin : gen_used
      assign group_first[g] = est_wr_valid && est_wr_round && 32'(est_wr_slice) == g * G;
      assign boundary_moved[g] = est_wr_valid && est_wr_stream && 32'(est_wr_slice) == g * G && est_wr_skew != '0;
    end else begin : gen_unused
      assign group_first[g] = 1'b0;
      assign boundary_moved[g] = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_group_q <= '0;
      group_seen_q <= 1'b0;
    end else if (soft_rst) begin
      last_group_q <= '0;
      group_seen_q <= 1'b0;
    end else if (est_wr_valid && est_wr_round) begin
      last_group_q <= 7'(32'(est_wr_slice) / G);
      group_seen_q <= 1'b1;
    end
  end

  c_group_0 :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst) group_first[0]);
  c_group_1 :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst) group_first[1]);
  c_group_2 :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst) group_first[2]);
  c_group_3 :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst) group_first[3]);
  c_group_4 :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst) group_first[4]);
  c_group_5 :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst) group_first[5]);
  c_group_6 :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst) group_first[6]);
  c_group_7 :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst) group_first[7]);
  c_group_wrap :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst)
      NGROUP > 1 && group_first[0] && group_seen_q && 32'(last_group_q) == NGROUP - 1);
  c_boundary_0 :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst) boundary_moved[0]);
  c_boundary_1 :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst) boundary_moved[1]);
  c_boundary_2 :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst) boundary_moved[2]);
  c_boundary_3 :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst) boundary_moved[3]);
  c_boundary_4 :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst) boundary_moved[4]);
  c_boundary_5 :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst) boundary_moved[5]);
  c_boundary_6 :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst) boundary_moved[6]);
  c_boundary_7 :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst) boundary_moved[7]);

  // A stream write after loop_sweep_run fell means ENABLE cut the stream short
  c_skew_stream_cut :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst) est_wr_valid && est_wr_stream && !sweep_run);

  // ROUND DISCARDS
  c_discard_invalid :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst) est_discard_invalid);
  c_discard_los :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst) est_discard_los);
  c_discard_balance :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst) est_discard_balance);
  c_kept_after_invalid :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst) after_invalid_q && est_round_kept);
  c_kept_after_los :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst) after_los_q && est_round_kept);
  c_kept_after_balance :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst) after_balance_q && est_round_kept);

  // SOFTWARE TRIM WRITES
  c_trim_write_idle :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst)
      trim_write && slice_write_go && loop_phase == ERX_ADCCAL_PH_IDLE);
  c_trim_write_sweep :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst)
      trim_write && slice_write_go && loop_phase == ERX_ADCCAL_PH_SWEEP);
  c_trim_write_measure :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst)
      trim_write && loop_phase == ERX_ADCCAL_PH_MEASURE);
  c_trim_write_walk :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst) trim_write && slice_write_go && walk);
  c_trim_write_clamped :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst) trim_write && slice_write_go && slice_clamped);
  c_trim_write_kind_3 :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst)
      apb_decode && apb_pwrite && dec_addr == ERX_ADCCAL_REG_TRIM_WRITE && dec_kind_bad);
  c_apb_partial_strobe :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_psel && apb_penable && apb_pwrite && apb_pstrb != 4'hf);

  // PINNED SLICES AND CLIPS
  c_pinned_gain :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst) loop_pinned[ERX_ADCCAL_KIND_GAIN]);
  c_pinned_skew :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst) loop_pinned[ERX_ADCCAL_KIND_SKEW]);
  c_clip :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst) |loop_clip_event);

  // STALLS
  c_stall_event :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst) trim_stall_event);
  c_stalled :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst) trim_stalled);
  c_trim_held_20000 :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst) held_q == 16'(HELD_CYCLES));

  // RESETS
  c_soft_reset_in_sweep :
  cover property (@(posedge clk) disable iff (!rst_n) soft_rst && loop_phase == ERX_ADCCAL_PH_SWEEP);
  c_soft_reset_in_walk_pending :
  cover property (@(posedge clk) disable iff (!rst_n) soft_rst && walk && trim_valid);
  c_reset_in_sweep :
  cover property (@(posedge clk) !rst_n && phase_prev_q == ERX_ADCCAL_PH_SWEEP);
  c_reset_in_walk_pending :
  cover property (@(posedge clk)
      !rst_n && valid_prev_q && (phase_prev_q == ERX_ADCCAL_PH_INIT || phase_prev_q == ERX_ADCCAL_PH_WRITE));

  // ENABLE
  c_enable_clear_in_sweep :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst)
      !csr_enable && loop_phase == ERX_ADCCAL_PH_SWEEP);
  c_enable_set_in_apply :
  cover property (@(posedge clk) disable iff (!rst_n || soft_rst)
      csr_enable && !enable_prev_q && phase_prev_q == ERX_ADCCAL_PH_APPLY && loop_phase == ERX_ADCCAL_PH_APPLY);

endmodule
