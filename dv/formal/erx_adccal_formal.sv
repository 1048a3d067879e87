module erx_adccal_formal (
    input logic        clk,
    input logic        rst_n_in,
    input logic        soft_rst_in,
    input logic        csr_enable_in,
    input logic [ 2:0] csr_kind_en,
    input logic        csr_polarity,
    input logic [14:0] csr_shift,
    input logic [17:0] csr_bound_lo,
    input logic [17:0] csr_bound_hi,
    input logic [15:0] csr_settle_in,
    input logic [ 5:0] csr_conv_step,
    input logic [ 7:0] csr_conv_sweeps,
    input logic        csr_slice_req_in,
    input logic [ 1:0] csr_slice_op,
    input logic [ 1:0] csr_slice_index,
    input logic [ 1:0] csr_slice_kind,
    input logic [ 5:0] csr_slice_code,
    input logic [ 2:0] csr_slice_freeze,
    input logic        est_wr_valid_in,
    input logic [ 1:0] est_wr_slice_in,
    input logic [44:0] est_wr_data,
    input logic [44:0] est_wr_mask_in,
    input logic        est_sweep_done_in,
    input logic        trim_ready_in,
    input logic [19:0] csr_stall_limit
);

  `include "erx_adccal_params.vh"

  localparam int NSLICE = 4;
  localparam int SW = 2;
  localparam int KINDS = 3;
  localparam int ACC_W = 16;
  localparam int CODE_W = 6;
  localparam int SUM_W = ACC_W + SW + 1;

  // INPUTS OF THE DESIGN
  // On the sweep path the control inputs are constants and est is a short
  // counter, so the unrolled control folds away and only the estimates, the
  // bounds and the loop configuration stay free.
  logic first = 1'b1;
  logic rst_n;
  logic soft_rst;
  logic csr_enable;
  logic [15:0] csr_settle;
  logic csr_slice_req;
  logic est_wr_valid;
  logic [1:0] est_wr_slice;
  logic [44:0] est_wr_mask;
  logic est_sweep_done;
  logic trim_ready;
  logic loop_sweep_run;

`ifdef ERX_SWEEP_PATH
  logic [2:0] est_count;

  always_ff @(posedge clk) begin
    if (!loop_sweep_run) est_count <= '0;
    else if (est_count != 3'd7) est_count <= est_count + 1'b1;
  end

  assign rst_n = !first;
  assign soft_rst = 1'b0;
  assign csr_enable = 1'b1;
  assign csr_settle = '0;
  assign csr_slice_req = 1'b0;
  assign trim_ready = 1'b1;
  assign est_wr_valid = loop_sweep_run && est_count < 3'd4;
  assign est_wr_slice = est_count[1:0];
  assign est_wr_mask = '1;
  assign est_sweep_done = loop_sweep_run && est_count == 3'd4;
`else
  assign rst_n = rst_n_in;
  assign soft_rst = soft_rst_in;
  assign csr_enable = csr_enable_in;
  assign csr_settle = csr_settle_in;
  assign csr_slice_req = csr_slice_req_in;
  assign trim_ready = trim_ready_in;
  assign est_wr_valid = est_wr_valid_in;
  assign est_wr_slice = est_wr_slice_in;
  assign est_wr_mask = est_wr_mask_in;
  assign est_sweep_done = est_sweep_done_in;
`endif

  // DESIGN: LOOP, RAM AND TRIM PORT, EST AND CSR LEFT OPEN
  logic loop_slice_ack;
  logic [ERX_ADCCAL_WORD_W-1:0] loop_slice_word;
  logic loop_rec_valid;
  logic trim_rec_ready;
  logic [SW-1:0] loop_rec_slice;
  logic [KINDS*CODE_W-1:0] loop_rec_code;
  logic [KINDS-1:0] loop_rec_pending;
  logic trim_idle;
  logic ram_rd_en;
  logic [SW-1:0] ram_rd_slice;
  logic [ERX_ADCCAL_WORD_W-1:0] ram_rd_data;
  logic ram_est_wr_en;
  logic [SW-1:0] ram_est_wr_slice;
  logic [ERX_ADCCAL_EST_WORD_W-1:0] ram_est_wr_data;
  logic [ERX_ADCCAL_EST_WORD_W-1:0] ram_est_wr_mask;
  logic ram_state_wr_en;
  logic [SW-1:0] ram_state_wr_slice;
  logic [ERX_ADCCAL_STATE_WORD_W-1:0] ram_state_wr_data;
  logic [ERX_ADCCAL_STATE_WORD_W-1:0] ram_state_wr_mask;
  logic [2:0] loop_phase;
  logic loop_converged;
  logic [7:0] loop_conv_count;
  logic [KINDS-1:0] loop_pinned;
  logic loop_sweep_event;
  logic [KINDS-1:0] loop_clip_event;
  logic loop_converged_event;
  logic loop_bound_event;
  logic trim_valid;
  logic [SW-1:0] trim_slice;
  logic [1:0] trim_kind;
  logic [CODE_W-1:0] trim_code;
  logic trim_stall_event;
  logic trim_stalled;

  erx_adccal_loop #(
      .NSLICE(NSLICE)
  ) u_loop (
      .clk                 (clk),
      .rst_n               (rst_n),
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

  erx_adccal_trim #(
      .NSLICE(NSLICE)
  ) u_trim (
      .clk             (clk),
      .rst_n           (rst_n),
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

  // PROTOCOL
  // The block starts in rst_n. Bounds are constant and hold the reset code
  // 0, estimates come only in a sweep, and a software request holds its
  // fields until acknowledged and drops in the cycle after.
  logic [17:0] bound_lo_prev;
  logic [17:0] bound_hi_prev;
  logic req_prev;
  logic ack_prev;
  logic [14:0] request_prev;

  always_ff @(posedge clk) begin
    first         <= 1'b0;
    bound_lo_prev <= csr_bound_lo;
    bound_hi_prev <= csr_bound_hi;
    req_prev      <= csr_slice_req;
    ack_prev      <= loop_slice_ack;
    request_prev  <= {csr_slice_op, csr_slice_index, csr_slice_kind, csr_slice_code, csr_slice_freeze};
  end

  always_comb begin
    if (first) assume (!rst_n);
    if (!first) assume (csr_bound_lo == bound_lo_prev && csr_bound_hi == bound_hi_prev);
    for (int kind = 0; kind < KINDS; kind++) begin
      assume ($signed(csr_bound_lo[kind*CODE_W+:CODE_W]) <= 0);
      assume ($signed(csr_bound_hi[kind*CODE_W+:CODE_W]) >= 0);
    end
    assume (csr_settle <= 16'd3);
    if (!loop_sweep_run) assume (!est_wr_valid && !est_sweep_done);
    if (!first && req_prev && !ack_prev) begin
      assume (csr_slice_req);
      assume ({csr_slice_op, csr_slice_index, csr_slice_kind, csr_slice_code, csr_slice_freeze}
              == request_prev);
    end
    if (!first && ack_prev) assume (!csr_slice_req);
`ifdef ERX_SWEEP_PATH
    // Small gain and skew estimates and one shift keep the sums within reach
    // of the solver. Clamps are still reached through free bounds.
    assume ($signed(est_wr_data[ERX_ADCCAL_EG_LSB+:ERX_ADCCAL_EG_W]) >= -16);
    assume ($signed(est_wr_data[ERX_ADCCAL_EG_LSB+:ERX_ADCCAL_EG_W]) < 16);
    assume ($signed(est_wr_data[ERX_ADCCAL_ES_LSB+:ERX_ADCCAL_ES_W]) >= -16);
    assume ($signed(est_wr_data[ERX_ADCCAL_ES_LSB+:ERX_ADCCAL_ES_W]) < 16);
    assume (csr_shift == {5'd9, 5'd9, 5'd9});
`endif
  end

  // SETTLE
  logic [7:0] since_accept;
  logic walk_q;
  logic [15:0] settle_q;
  logic [15:0] settle_used_q;
  logic [15:0] settle_now;
  logic walk_now;

  assign walk_now = loop_phase == ERX_ADCCAL_PH_INIT || loop_phase == ERX_ADCCAL_PH_WRITE;
  assign settle_now = (walk_q && !walk_now) ? settle_q : settle_used_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_accept  <= '1;
      walk_q        <= 1'b0;
      settle_q      <= '0;
      settle_used_q <= '0;
    end else begin
      if (trim_valid && trim_ready) since_accept <= '0;
      else if (since_accept != '1) since_accept <= since_accept + 1'b1;
      walk_q        <= walk_now;
      settle_q      <= csr_settle;
      settle_used_q <= settle_now;
    end
  end

  // ZERO SUM
  logic signed [SUM_W-1:0] sum_gain;
  logic signed [SUM_W-1:0] sum_skew;
  logic [KINDS-1:0] apply_clipped;
  logic apply_q;
  logic apply_end;

  assign apply_end = apply_q && loop_phase != ERX_ADCCAL_PH_APPLY;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apply_q       <= 1'b0;
      apply_clipped <= '0;
      sum_gain      <= '0;
      sum_skew      <= '0;
    end else begin
      apply_q <= loop_phase == ERX_ADCCAL_PH_APPLY;
      if (loop_phase == ERX_ADCCAL_PH_MEASURE) begin
        apply_clipped <= '0;
        sum_gain      <= '0;
        sum_skew      <= '0;
      end else if (loop_phase == ERX_ADCCAL_PH_APPLY) begin
        apply_clipped <= apply_clipped | loop_clip_event;
        if (ram_state_wr_en) begin
          sum_gain <= sum_gain + SUM_W'($signed(ram_state_wr_data[ACC_W+:ACC_W]));
          sum_skew <= sum_skew + SUM_W'($signed(ram_state_wr_data[2*ACC_W+:ACC_W]));
        end
      end
    end
  end

  // PREVIOUS CYCLE OF THE TRIM PORT
  logic rst_n_prev;
  logic soft_prev;
  logic waiting_prev;
  logic [SW+2+CODE_W-1:0] trim_prev;

  always_ff @(posedge clk) begin
    rst_n_prev   <= rst_n;
    soft_prev    <= soft_rst;
    waiting_prev <= trim_valid && !trim_ready;
    trim_prev    <= {trim_slice, trim_kind, trim_code};
  end

  // PROPERTIES
  logic signed [CODE_W-1:0] lower;
  logic signed [CODE_W-1:0] upper;

  always_comb begin
    case (trim_kind)
      2'd1: begin
        lower = $signed(csr_bound_lo[CODE_W+:CODE_W]);
        upper = $signed(csr_bound_hi[CODE_W+:CODE_W]);
      end
      2'd2: begin
        lower = $signed(csr_bound_lo[2*CODE_W+:CODE_W]);
        upper = $signed(csr_bound_hi[2*CODE_W+:CODE_W]);
      end
      default: begin
        lower = $signed(csr_bound_lo[0+:CODE_W]);
        upper = $signed(csr_bound_hi[0+:CODE_W]);
      end
    endcase
    if (!first && rst_n && !soft_rst) begin
      round_after_settle : assert (!loop_sweep_run || since_accept >= 8'(settle_now));
      no_trim_in_sweep : assert (!loop_sweep_run || !trim_valid);
      trim_within_bounds :
      assert (!trim_valid || ($signed(trim_code) >= lower && $signed(trim_code) <= upper));
`ifdef ERX_SWEEP_PATH
      // Bounded only, on the path through one sweep: the sum relies on MEASURE
      // and APPLY computing one step from one RAM word, which no short
      // induction window contains.
      zero_sum_gain :
      assert (!apply_end || !u_loop.recentre_q[1] || apply_clipped[1]
              || (sum_gain >= -(NSLICE / 2) && sum_gain < NSLICE / 2));
      zero_sum_skew :
      assert (!apply_end || !u_loop.recentre_q[2] || apply_clipped[2]
              || (sum_skew >= -(NSLICE / 2) && sum_skew < NSLICE / 2));
`endif
    end
    if (!first && rst_n) begin
      no_state_collision :
      assert (!(ram_rd_en && ram_state_wr_en) || ram_rd_slice != ram_state_wr_slice);
    end
    if (!first && rst_n && rst_n_prev && !soft_rst && !soft_prev) begin
      trim_request_stable :
      assert (!waiting_prev || (trim_valid && {trim_slice, trim_kind, trim_code} == trim_prev));
    end
  end

  // HELPER INVARIANTS
  // These make the checks above inductive. The walk leaves nothing behind
  // it, the settle count and the time since the last write add up while the
  // loop settles, and every stored trim code lies within its bounds.
  logic [2:0] phase_prev;
  logic walk_prev_ok;
  logic [16:0] settle_sum;

  // The RAM holds anything until the first clear after power-up ends.
  logic ram_cleared;

  always_ff @(posedge clk) begin
    phase_prev <= loop_phase;
    if (first) ram_cleared <= 1'b0;
    else if (rst_n && !soft_rst && loop_phase == ERX_ADCCAL_PH_CLEAR && u_loop.clear_slice_q == 2'd3)
      ram_cleared <= 1'b1;
  end

  assign settle_sum = 17'(since_accept) + 17'(u_loop.settle_left_q);

  function automatic logic codes_in_bounds(input logic [3*ACC_W-1:0] accs);
    logic ok;
    ok = 1'b1;
    for (int kind = 0; kind < KINDS; kind++) begin
      ok = ok && $signed(accs[kind*ACC_W+ACC_W-CODE_W+:CODE_W]) >= $signed(csr_bound_lo[kind*CODE_W+:CODE_W])
          && $signed(accs[kind*ACC_W+ACC_W-CODE_W+:CODE_W]) <= $signed(csr_bound_hi[kind*CODE_W+:CODE_W]);
    end
    return ok;
  endfunction

  function automatic logic record_in_bounds(input logic [3*CODE_W-1:0] codes);
    logic ok;
    ok = 1'b1;
    for (int kind = 0; kind < KINDS; kind++) begin
      ok = ok && $signed(codes[kind*CODE_W+:CODE_W]) >= $signed(csr_bound_lo[kind*CODE_W+:CODE_W])
          && $signed(codes[kind*CODE_W+:CODE_W]) <= $signed(csr_bound_hi[kind*CODE_W+:CODE_W]);
    end
    return ok;
  endfunction

  always_comb begin
    if (!first) begin
      trim_idle_iff_no_request : assert (trim_idle == !trim_valid);
      cleared_before_use : assert (ram_cleared || loop_phase == ERX_ADCCAL_PH_CLEAR);
      walk_leaves_nothing :
      assert (walk_now || (!loop_rec_valid && trim_idle && !u_loop.walk_wait_q));
      walk_q_follows_phase :
      assert (walk_q == (phase_prev == ERX_ADCCAL_PH_INIT || phase_prev == ERX_ADCCAL_PH_WRITE));
      settle_counts_down :
      assert (loop_phase != ERX_ADCCAL_PH_SETTLE || (u_loop.settle_left_q != 16'd0
              && u_loop.settle_left_q <= settle_now && settle_sum >= 17'(settle_now) + 17'd1));
      settle_small : assert (settle_q <= 16'd3 && settle_used_q <= 16'd3);
      sweep_after_settle : assert (loop_phase != ERX_ADCCAL_PH_SWEEP || since_accept >= 8'(settle_now));
      stored_codes_in_bounds :
      assert (!ram_cleared || codes_in_bounds(u_ram.g_model.ram_state_array[0][3*ACC_W-1:0])
              && codes_in_bounds(u_ram.g_model.ram_state_array[1][3*ACC_W-1:0])
              && codes_in_bounds(u_ram.g_model.ram_state_array[2][3*ACC_W-1:0])
              && codes_in_bounds(u_ram.g_model.ram_state_array[3][3*ACC_W-1:0]));
      latched_bounds :
      assert ((u_loop.cfg_lo_q == csr_bound_lo && u_loop.cfg_hi_q == csr_bound_hi)
              || (u_loop.cfg_lo_q == '0 && u_loop.cfg_hi_q == '0));
      pass_bounds :
      assert ((u_loop.pass_lo_q == csr_bound_lo && u_loop.pass_hi_q == csr_bound_hi)
              || (u_loop.pass_lo_q == '0 && u_loop.pass_hi_q == '0));
      record_codes_in_bounds :
      assert (!loop_rec_valid || record_in_bounds(loop_rec_code));
      trim_codes_in_bounds :
      assert (trim_idle || !ram_cleared || record_in_bounds(u_trim.trim_codes_q));
    end
  end

  // REACHABILITY
  always_comb begin
    if (!first && rst_n && !soft_rst) begin
      sweep_applied : cover (apply_end);
      recentred : cover (apply_end && u_loop.recentre_q[1] && u_loop.recentre_q[2]);
      clipped_sweep : cover (apply_end && |apply_clipped);
      written_after_sweep : cover (trim_valid && trim_ready && loop_phase == ERX_ADCCAL_PH_WRITE);
    end
  end

endmodule
