// Round sums, discard rules and per-slice estimates, one slice group per round and every pair.
`default_nettype none

module erx_adccal_est #(
    parameter integer NSLICE = 128,
    parameter integer G = 16
) (
    clk,
    rst_n,
    soft_rst,
    adc_valid,
    adc_data,
    csr_round_k,
    csr_los_mag,
    csr_los_min,
    loop_sweep_run,
    est_wr_valid,
    est_wr_slice,
    est_wr_data,
    est_wr_mask,
    est_sweep_done,
    est_round_kept,
    est_discard_invalid,
    est_discard_los,
    est_discard_balance
);

  `include "erx_adccal_params.vh"

  localparam integer SW = $clog2(NSLICE);
  localparam integer GW = $clog2(G);
  localparam integer NGROUP = NSLICE / G;
  localparam integer NG = $clog2(NGROUP);
  localparam integer GROUP_W = (NGROUP > 1) ? NG : 1;
  localparam integer GROUP_LAST_I = NGROUP - 1;
  localparam [GROUP_W-1:0] GROUP_LAST = GROUP_LAST_I[GROUP_W-1:0];
  localparam integer X_W = ERX_ADCCAL_X_W;
  localparam integer DIFF_W = ERX_ADCCAL_DIFF_W;
  localparam integer ABS_W = DIFF_W - 1;  // abs(x - o) <= 127
  localparam integer O_W = ERX_ADCCAL_O_W;
  localparam integer K_W = ERX_ADCCAL_K_W;
  localparam [K_W-1:0] K_MIN = ERX_ADCCAL_K_MIN[K_W-1:0];
  localparam integer K_MAX = ERX_ADCCAL_K_MAX;
  localparam integer N_W = 3;  // n = K - 8
  localparam integer SX_W = X_W + K_MAX;  // sum of x over a round
  localparam integer SA_W = ABS_W + K_MAX;  // sum of abs(d) over a round
  localparam integer CNT_W = K_MAX + 1;  // positive and pair counts
  localparam integer REF_W = ABS_W + SW;  // all-slice abs sum of one word
  localparam integer SREF_W = REF_W + K_MAX;  // all-slice abs sum of a round
  localparam integer GDIFF_W = SA_W + SW + 1;  // NSLICE * S_a - S_ref
  localparam integer PSUM_W = CNT_W + NG;  // pair sum of a sweep
  localparam integer SDIFF_W = PSUM_W + 1;  // M(i-1) - M(i)
  localparam integer EO_W = ERX_ADCCAL_EO_W;
  localparam integer EG_W = ERX_ADCCAL_EG_W;
  localparam integer ES_W = ERX_ADCCAL_ES_W;
  localparam integer EST_W = ERX_ADCCAL_EST_WORD_W;
  localparam integer MAG_W = ERX_ADCCAL_MAG_W;
  localparam integer MIN_W = ERX_ADCCAL_LOS_MIN_W;
  localparam integer TIME_W = K_MAX + 1;  // cycles of a round and its gap
  localparam integer END_OFFSET_I = ERX_ADCCAL_EST_LAT - 1;
  localparam integer GAP_OFFSET_I = ERX_ADCCAL_ROUND_GAP - 1;
  localparam [TIME_W-1:0] END_OFFSET = END_OFFSET_I[TIME_W-1:0];
  localparam [TIME_W-1:0] GAP_OFFSET = GAP_OFFSET_I[TIME_W-1:0];
  localparam integer TREE_NODES = 2 * NSLICE - 1;
  localparam integer TREE_CUT = (SW > 3) ? SW - 3 : 0;  // depth of the registered partial sums
  localparam integer LEFT_W = (GW > 0) ? GW : 1;
  localparam integer LEFT_FIRST_I = G - 1;
  localparam [LEFT_W-1:0] LEFT_FIRST = LEFT_FIRST_I[LEFT_W-1:0];  // writes left after the first
  localparam integer SHIFT_W = 4;  // n + L - 1 <= 13, n + NG <= 10
  localparam integer NG_I = NG;
  localparam [SHIFT_W-1:0] SKEW_SHIFT_BASE = NG_I[SHIFT_W-1:0];
  localparam integer SLICE_LAST_I = NSLICE - 1;
  localparam [SW-1:0] SLICE_LAST = SLICE_LAST_I[SW-1:0];
  localparam integer ES_LSB = ERX_ADCCAL_ES_LSB;
  localparam [EST_W-1:0] SKEW_MASK = {{ES_W{1'b1}}, {ES_LSB{1'b0}}};
  localparam integer GAIN_SHIFT_I = SW - 1;
  localparam [SHIFT_W-1:0] GAIN_SHIFT_BASE = GAIN_SHIFT_I[SHIFT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire soft_rst;
  input wire adc_valid;
  input wire [X_W*NSLICE-1:0] adc_data;
  input wire [K_W-1:0] csr_round_k;
  input wire [MAG_W-1:0] csr_los_mag;
  input wire [MIN_W-1:0] csr_los_min;
  input wire loop_sweep_run;
  output wire est_wr_valid;
  output wire [SW-1:0] est_wr_slice;
  output wire [EST_W-1:0] est_wr_data;
  output wire [EST_W-1:0] est_wr_mask;
  output wire est_sweep_done;
  output wire est_round_kept;
  output wire est_discard_invalid;
  output wire est_discard_los;
  output wire est_discard_balance;

  genvar slice;
  genvar pos;
  genvar group;
  genvar node;

  function integer node_depth;
    input integer index;
    integer level;
    begin
      node_depth = 0;
      for (level = 1; level < 24; level = level + 1) begin
        if (index + 1 >= (1 << level)) node_depth = level;
      end
    end
  endfunction

  // ROUND CONTROL
  // est_time_q counts the cycles of a round from its first word s (time 0) to
  // the cycle before the next round's first word (2^K + 15).
  reg est_run_q;
  reg est_fresh_q;
  reg est_active_q;
  reg [TIME_W-1:0] est_time_q;
  reg [GROUP_W-1:0] est_group_q;
  reg [K_W-1:0] est_k_q;
  reg [MAG_W-1:0] est_mag_q;
  reg [MIN_W-1:0] est_min_q;
  wire est_start;
  wire [TIME_W-1:0] est_round_words;
  wire [N_W-1:0] est_n;
  wire [SHIFT_W-1:0] est_gain_shift;
  wire [SHIFT_W-1:0] est_skew_shift;
  wire est_first_s0;
  wire est_sum_s0;
  wire est_check_s0;
  wire est_outcome;
  wire est_gap_end;
  wire est_keep;
  wire est_last_group;

  assign est_start = loop_sweep_run & ~est_run_q;
  assign est_round_words = {{(TIME_W - 1) {1'b0}}, 1'b1} << est_k_q;
  assign est_n = est_k_q[N_W-1:0];
  assign est_gain_shift = {1'b0, est_n} + GAIN_SHIFT_BASE;
  assign est_skew_shift = {1'b0, est_n} + SKEW_SHIFT_BASE;

  // At time 0 the K of the previous round is still held, which is harmless
  // because time 0 is inside every round.
  assign est_first_s0 = est_active_q & (est_time_q == {TIME_W{1'b0}});
  assign est_sum_s0 = est_active_q & (est_time_q < est_round_words);
  assign est_check_s0 = est_active_q & (est_time_q <= est_round_words);
  assign est_outcome = est_active_q & loop_sweep_run & (est_time_q == est_round_words + END_OFFSET);
  assign est_gap_end = est_time_q == est_round_words + GAP_OFFSET;
  assign est_last_group = est_group_q == GROUP_LAST;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_run_q <= 1'b0;
      est_active_q <= 1'b0;
      est_time_q <= {TIME_W{1'b0}};
      est_group_q <= {GROUP_W{1'b0}};
    end else if (soft_rst) begin
      est_run_q <= 1'b0;
      est_active_q <= 1'b0;
      est_time_q <= {TIME_W{1'b0}};
      est_group_q <= {GROUP_W{1'b0}};
    end else begin
      est_run_q <= loop_sweep_run;
      if (est_start) begin
        est_active_q <= 1'b1;
        est_time_q   <= {TIME_W{1'b0}};
        est_group_q  <= {GROUP_W{1'b0}};
      end else if (!loop_sweep_run) begin
        est_active_q <= 1'b0;
      end else if (est_active_q) begin
        est_time_q <= est_gap_end ? {TIME_W{1'b0}} : est_time_q + 1'b1;
        if (est_outcome && est_keep) begin
          est_group_q <= est_last_group ? {GROUP_W{1'b0}} : est_group_q + 1'b1;
          if (est_last_group) begin
            est_active_q <= 1'b0;
          end
        end
      end
    end
  end

  // ROUND SETTINGS
  // LOS_MAG and LOS_MIN are taken in every round's first cycle, K only in the
  // sweep's first one. The word of that cycle compares with LOS_MAG directly.
  wire [MAG_W-1:0] est_mag_s0;

  assign est_mag_s0 = est_first_s0 ? csr_los_mag : est_mag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_fresh_q <= 1'b0;
      est_k_q     <= K_MIN;
      est_mag_q   <= {MAG_W{1'b0}};
      est_min_q   <= {MIN_W{1'b0}};
    end else if (soft_rst) begin
      est_fresh_q <= 1'b0;
      est_k_q     <= K_MIN;
      est_mag_q   <= {MAG_W{1'b0}};
      est_min_q   <= {MIN_W{1'b0}};
    end else begin
      if (est_start) begin
        est_fresh_q <= 1'b1;
      end else if (est_first_s0) begin
        est_fresh_q <= 1'b0;
      end
      if (est_first_s0 && est_fresh_q) begin
        est_k_q <= (csr_round_k < K_MIN) ? K_MIN : csr_round_k;
      end
      if (est_first_s0) begin
        est_mag_q <= csr_los_mag;
        est_min_q <= csr_los_min;
      end
    end
  end

  // ADC CAPTURE, WORD W IN CYCLE W
  reg est_valid_s0;
  reg [X_W*NSLICE-1:0] est_x_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_valid_s0 <= 1'b0;
    end else begin
      est_valid_s0 <= adc_valid & ~soft_rst;
    end
  end

  always @(posedge clk) begin
    est_x_s0 <= adc_data;
  end

  // WORD TAGS
  reg est_first_s1;
  reg est_sum_s1;
  reg est_check_s1;
  reg est_first_s2;
  reg est_sum_s2;
  reg est_check_s2;
  reg est_first_s3;
  reg est_sum_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_first_s1 <= 1'b0;
      est_sum_s1   <= 1'b0;
      est_check_s1 <= 1'b0;
      est_first_s2 <= 1'b0;
      est_sum_s2   <= 1'b0;
      est_check_s2 <= 1'b0;
      est_first_s3 <= 1'b0;
      est_sum_s3   <= 1'b0;
    end else if (soft_rst) begin
      est_first_s1 <= 1'b0;
      est_sum_s1   <= 1'b0;
      est_check_s1 <= 1'b0;
      est_first_s2 <= 1'b0;
      est_sum_s2   <= 1'b0;
      est_check_s2 <= 1'b0;
      est_first_s3 <= 1'b0;
      est_sum_s3   <= 1'b0;
    end else begin
      est_first_s1 <= est_first_s0;
      est_sum_s1   <= est_sum_s0;
      est_check_s1 <= est_check_s0;
      est_first_s2 <= est_first_s1;
      est_sum_s2   <= est_sum_s1;
      est_check_s2 <= est_check_s1;
      est_first_s3 <= est_first_s2;
      est_sum_s3   <= est_sum_s2;
    end
  end

  // OFFSET-CORRECTED SAMPLES OF EVERY SLICE
  reg [O_W-1:0] est_offset_q[0:NSLICE-1];
  wire [NSLICE-1:0] est_sign_s0;
  reg [ABS_W-1:0] est_abs_s1[0:NSLICE-1];
  reg [NSLICE-1:0] est_sign_s1;
  reg [NSLICE-1:0] est_los_hit_s1;

  generate
    for (slice = 0; slice < NSLICE; slice = slice + 1) begin : g_slice
      wire [X_W-1:0] sample;
      wire [DIFF_W-1:0] diff;
      wire [ABS_W-1:0] diff_abs;
      wire [X_W-1:0] magnitude;

      assign sample = est_x_s0[X_W*slice+:X_W];
      assign diff = {sample[X_W-1], sample} - {est_offset_q[slice][O_W-1], est_offset_q[slice]};
      assign diff_abs = diff[DIFF_W-1] ? ~diff[ABS_W-1:0] + 1'b1 : diff[ABS_W-1:0];
      assign magnitude = sample[X_W-1] ? -sample : sample;
      assign est_sign_s0[slice] = ~diff[DIFF_W-1];

      always @(posedge clk) begin
        est_abs_s1[slice] <= diff_abs;
        est_sign_s1[slice] <= est_sign_s0[slice];
        est_los_hit_s1[slice] <= magnitude >= {1'b0, est_mag_s0};
      end
    end
  endgenerate

  // PAIR AGREEMENT
  // Pair NSLICE - 1 of word w ends at slice 0 of word w + 1, which is in the
  // capture register while word w is in stage 1.
  wire [NSLICE-1:0] est_pair_s1;
  reg  [NSLICE-1:0] est_pair_s2;

  assign est_pair_s1 = ~(est_sign_s1 ^{est_sign_s0[0], est_sign_s1[NSLICE-1:1]});

  always @(posedge clk) begin
    est_pair_s2 <= est_pair_s1;
  end

  // GROUP SELECTION
  // Position j of the group takes slice gG + j.
  reg [X_W-1:0] est_xg_s1[0:G-1];
  reg [X_W-1:0] est_xg_s2[0:G-1];
  reg [ABS_W-1:0] est_absg_s2[0:G-1];
  reg [G-1:0] est_signg_s2;

  generate
    for (pos = 0; pos < G; pos = pos + 1) begin : g_pos
      wire [X_W*NGROUP-1:0] x_choice;
      wire [ABS_W*NGROUP-1:0] abs_choice;
      wire [NGROUP-1:0] sign_choice;

      for (group = 0; group < NGROUP; group = group + 1) begin : g_group
        assign x_choice[X_W*group+:X_W] = est_x_s0[X_W*(group*G+pos)+:X_W];
        assign abs_choice[ABS_W*group+:ABS_W] = est_abs_s1[group*G+pos];
        assign sign_choice[group] = est_sign_s1[group*G+pos];
      end

      always @(posedge clk) begin
        est_xg_s1[pos] <= x_choice[X_W*est_group_q+:X_W];
        est_xg_s2[pos] <= est_xg_s1[pos];
        est_absg_s2[pos] <= abs_choice[ABS_W*est_group_q+:ABS_W];
        est_signg_s2[pos] <= sign_choice[est_group_q];
      end
    end
  endgenerate

  // ALL-SLICE ABS SUM
  // A binary adder tree over the NSLICE abs values, registered at depth
  // TREE_CUT and at the root.
  wire [REF_W-1:0] est_tree[0:TREE_NODES-1];
  reg [REF_W-1:0] est_ref_s3;

  generate
    for (node = 0; node < TREE_NODES; node = node + 1) begin : g_node
      if (node >= NSLICE - 1) begin : g_leaf
        assign est_tree[node] = {{(REF_W - ABS_W) {1'b0}}, est_abs_s1[node-(NSLICE-1)]};
      end else if (node_depth(node) == TREE_CUT) begin : g_cut
        reg [REF_W-1:0] partial_s2;

        always @(posedge clk) begin
          partial_s2 <= est_tree[2*node+1] + est_tree[2*node+2];
        end

        assign est_tree[node] = partial_s2;
      end else begin : g_add
        assign est_tree[node] = est_tree[2*node+1] + est_tree[2*node+2];
      end
    end
  endgenerate

  always @(posedge clk) begin
    est_ref_s3 <= est_tree[0];
  end

  // AMPLITUDE RULE
  wire [MIN_W-1:0] est_los_count_s1;
  reg  [MIN_W-1:0] est_los_count_s2;

  erx_popcount #(
      .N      (NSLICE),
      .COUNT_W(MIN_W)
  ) u_los_count (
      .flags(est_los_hit_s1),
      .count(est_los_count_s1)
  );

  always @(posedge clk) begin
    est_los_count_s2 <= est_los_count_s1;
  end

  // DISCARD FLAGS
  reg est_invalid_q;
  reg est_los_q;
  reg est_balance_q;
  wire [CNT_W-1:0] est_balance_lo;
  wire [CNT_W-1:0] est_balance_hi;
  wire [G-1:0] est_unbalanced;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_invalid_q <= 1'b0;
      est_los_q <= 1'b0;
    end else if (soft_rst) begin
      est_invalid_q <= 1'b0;
      est_los_q <= 1'b0;
    end else begin
      if (est_check_s0) begin
        est_invalid_q <= (est_invalid_q & ~est_first_s0) | ~est_valid_s0;
      end
      if (est_check_s2) begin
        est_los_q <= (est_los_q & ~est_first_s2) | (est_los_count_s2 < est_min_q);
      end
    end
  end

  // ROUND SUMS OF THE GROUP
  reg [SX_W-1:0] est_sum_x_q[0:G-1];
  reg [SA_W-1:0] est_sum_abs_q[0:G-1];
  reg [CNT_W-1:0] est_positive_q[0:G-1];
  reg [CNT_W-1:0] est_agree_q[0:NSLICE-1];
  reg [SREF_W-1:0] est_sum_ref_q;

  generate
    for (pos = 0; pos < G; pos = pos + 1) begin : g_sum
      wire [SX_W-1:0] x_wide;
      wire [SA_W-1:0] abs_wide;

      assign x_wide   = {{(SX_W - X_W) {est_xg_s2[pos][X_W-1]}}, est_xg_s2[pos]};
      assign abs_wide = {{(SA_W - ABS_W) {1'b0}}, est_absg_s2[pos]};

      always @(posedge clk) begin
        if (est_sum_s2) begin
          est_sum_x_q[pos] <= (est_first_s2 ? {SX_W{1'b0}} : est_sum_x_q[pos]) + x_wide;
          est_sum_abs_q[pos] <= (est_first_s2 ? {SA_W{1'b0}} : est_sum_abs_q[pos]) + abs_wide;
          est_positive_q[pos] <= (est_first_s2 ? {CNT_W{1'b0}} : est_positive_q[pos]) +
              {{(CNT_W - 1) {1'b0}}, est_signg_s2[pos]};
        end
      end

      assign est_unbalanced[pos] = (est_positive_q[pos] < est_balance_lo) |
          (est_positive_q[pos] > est_balance_hi);
    end

    for (slice = 0; slice < NSLICE; slice = slice + 1) begin : g_agree
      always @(posedge clk) begin
        if (est_sum_s2) begin
          est_agree_q[slice] <= (est_first_s2 ? {CNT_W{1'b0}} : est_agree_q[slice]) +
              {{(CNT_W - 1) {1'b0}}, est_pair_s2[slice]};
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (est_sum_s3) begin
      est_sum_ref_q <= (est_first_s3 ? {SREF_W{1'b0}} : est_sum_ref_q) +
          {{(SREF_W - REF_W) {1'b0}}, est_ref_s3};
    end
  end

  // BALANCE RULE
  assign est_balance_lo = {{(CNT_W - 2) {1'b0}}, 2'd3} << (est_k_q - 4'd3);
  assign est_balance_hi = {{(CNT_W - 3) {1'b0}}, 3'd5} << (est_k_q - 4'd3);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_balance_q <= 1'b0;
    end else if (soft_rst) begin
      est_balance_q <= 1'b0;
    end else begin
      est_balance_q <= |est_unbalanced;
    end
  end

  // ESTIMATES
  // These stages run every cycle. The round's sums are final by cycle
  // s + 2^K + 3 and stay until the next round's first word reaches them, so the
  // outcome edge s + 2^K + 8 loads settled values.
  reg [GDIFF_W-1:0] est_gain_diff_e1[0:G-1];
  reg [EO_W:0] est_offset_half_e2[0:G-1];
  reg [EG_W:0] est_gain_half_e2[0:G-1];
  wire [EST_W-1:0] est_word[0:G-1];
  wire [O_W-1:0] est_new_offset[0:G-1];

  generate
    for (pos = 0; pos < G; pos = pos + 1) begin : g_est
      wire [SX_W:0] offset_twice;
      wire [EO_W-1:0] offset_est;
      /* verilator lint_off UNUSEDSIGNAL */  // sign copies and the halved-away bits
      wire [SX_W:0] offset_shifted;
      wire [GDIFF_W-1:0] gain_shifted;
      wire [EO_W:0] offset_rounded;
      wire [EG_W:0] gain_rounded;
      wire [EO_W:0] offset_lsb;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        est_gain_diff_e1[pos] <= {1'b0, est_sum_abs_q[pos], {SW{1'b0}}} - {1'b0, est_sum_ref_q};
      end

      // Each value v is shifted to floor(v / 2^(m - 1)) and then rounded by
      // one more halving with +1, which equals (v + 2^(m - 1)) >>> m.
      assign offset_twice   = {est_sum_x_q[pos], 1'b0};
      assign offset_shifted = $signed(offset_twice) >>> est_n;
      assign gain_shifted   = $signed(est_gain_diff_e1[pos]) >>> est_gain_shift;

      always @(posedge clk) begin
        est_offset_half_e2[pos] <= offset_shifted[EO_W:0];
        est_gain_half_e2[pos]   <= gain_shifted[EG_W:0];
      end

      assign offset_rounded = est_offset_half_e2[pos] + 1'b1;
      assign gain_rounded = est_gain_half_e2[pos] + 1'b1;
      assign offset_est = offset_rounded[EO_W:1];

      assign est_word[pos] = {{ES_W{1'b0}}, gain_rounded[EG_W:1], offset_est};

      // o = (e_o + 128) >>> 8
      assign offset_lsb = {offset_est[EO_W-1], offset_est} + 16'd128;
      assign est_new_offset[pos] = offset_lsb[ERX_ADCCAL_EST_FRAC+:O_W];
    end
  endgenerate

  // OUTCOME
  reg est_kept_q;
  reg est_discard_invalid_q;
  reg est_discard_los_q;
  reg est_discard_balance_q;

  assign est_keep = ~est_invalid_q & ~est_los_q & ~est_balance_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_kept_q <= 1'b0;
      est_discard_invalid_q <= 1'b0;
      est_discard_los_q <= 1'b0;
      est_discard_balance_q <= 1'b0;
    end else if (soft_rst) begin
      est_kept_q <= 1'b0;
      est_discard_invalid_q <= 1'b0;
      est_discard_los_q <= 1'b0;
      est_discard_balance_q <= 1'b0;
    end else begin
      est_kept_q <= est_outcome & est_keep;
      est_discard_invalid_q <= est_outcome & est_invalid_q;
      est_discard_los_q <= est_outcome & ~est_invalid_q & est_los_q;
      est_discard_balance_q <= est_outcome & ~est_invalid_q & ~est_los_q & est_balance_q;
    end
  end

  // OFFSET ESTIMATES USED BY THE ROUNDS
  generate
    for (slice = 0; slice < NSLICE; slice = slice + 1) begin : g_offset
      localparam integer SLICE_GROUP_I = slice / G;
      localparam [GROUP_W-1:0] SLICE_GROUP = SLICE_GROUP_I[GROUP_W-1:0];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          est_offset_q[slice] <= {O_W{1'b0}};
        end else if (soft_rst) begin
          est_offset_q[slice] <= {O_W{1'b0}};
        end else if (est_outcome && est_keep && (est_group_q == SLICE_GROUP)) begin
          est_offset_q[slice] <= est_new_offset[slice%G];
        end
      end
    end
  endgenerate

  // PAIR SUMS OF THE SWEEP
  // Group 0's kept round loads them and every later kept round adds to them.
  // In the skew stream they rotate down by one pair per cycle, so the last
  // and the first register always hold M(i - 1) and M(i).
  reg [PSUM_W-1:0] est_pair_sum_q[0:NSLICE-1];
  reg est_stream_q;
  wire est_first_group;

  assign est_first_group = est_group_q == {GROUP_W{1'b0}};

  generate
    for (slice = 0; slice < NSLICE; slice = slice + 1) begin : g_pair_sum
      wire [PSUM_W-1:0] agree_wide;

      if (NG > 0) begin : g_wide
        assign agree_wide = {{NG{1'b0}}, est_agree_q[slice]};
      end else begin : g_same
        assign agree_wide = est_agree_q[slice];
      end

      always @(posedge clk) begin
        if (est_outcome && est_keep) begin
          est_pair_sum_q[slice] <= (est_first_group ? {PSUM_W{1'b0}} : est_pair_sum_q[slice]) + agree_wide;
        end else if (est_stream_q) begin
          est_pair_sum_q[slice] <= est_pair_sum_q[(slice+1)%NSLICE];
        end
      end
    end
  endgenerate

  // SKEW STREAM
  // Slice i is read in cycle c + G + i and written two cycles later.
  reg [SW-1:0] est_stream_slice_q;
  reg est_stream_valid_e1;
  reg est_stream_last_e1;
  reg [SW-1:0] est_stream_slice_e1;
  reg [SDIFF_W-1:0] est_skew_diff_e1;
  reg est_stream_valid_e2;
  reg est_stream_last_e2;
  reg [SW-1:0] est_stream_slice_e2;
  reg [ES_W:0] est_skew_half_e2;
  wire est_stream_go;
  wire [SDIFF_W+4:0] est_skew_scaled;
  /* verilator lint_off UNUSEDSIGNAL */  // sign copies and the halved-away bits
  wire [SDIFF_W+4:0] est_skew_shifted;
  wire [ES_W:0] est_skew_rounded;
  /* verilator lint_on UNUSEDSIGNAL */

  assign est_stream_go = est_stream_q & loop_sweep_run;

  always @(posedge clk) begin
    est_skew_diff_e1 <= {1'b0, est_pair_sum_q[NSLICE-1]} - {1'b0, est_pair_sum_q[0]};
    est_skew_half_e2 <= est_skew_shifted[ES_W:0];
    est_stream_slice_e1 <= est_stream_slice_q;
    est_stream_slice_e2 <= est_stream_slice_e1;
  end

  // e_s = (16 (M(i-1) - M(i)) + 2^(m-1)) >>> m with m = n + NG, by the same
  // halving as the group's estimates
  assign est_skew_scaled  = {est_skew_diff_e1, 5'd0};
  assign est_skew_shifted = $signed(est_skew_scaled) >>> est_skew_shift;
  assign est_skew_rounded = est_skew_half_e2 + 1'b1;

  // ESTIMATE WRITES
  // The group's words are loaded at the outcome edge and shifted out one slice
  // per cycle, because the next round may start summing before the last one
  // is written.
  reg [EST_W-1:0] est_out_q[0:G-1];
  reg est_wr_valid_q;
  reg [SW-1:0] est_wr_slice_q;
  reg [LEFT_W-1:0] est_wr_left_q;
  reg est_wr_last_q;
  reg est_sweep_done_q;
  wire [SW-1:0] est_slice_base;

  generate
    if (NGROUP > 1) begin : g_base
      assign est_slice_base = {est_group_q, {GW{1'b0}}};
    end else begin : g_base_zero
      assign est_slice_base = {SW{1'b0}};
    end

    for (pos = 0; pos < G; pos = pos + 1) begin : g_out
      always @(posedge clk) begin
        if (est_outcome && est_keep) begin
          est_out_q[pos] <= est_word[pos];
        end else if (pos < G - 1) begin
          est_out_q[pos] <= est_out_q[(pos+1)%G];
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_wr_valid_q <= 1'b0;
      est_wr_slice_q <= {SW{1'b0}};
      est_wr_left_q <= {LEFT_W{1'b0}};
      est_wr_last_q <= 1'b0;
      est_stream_q <= 1'b0;
      est_stream_slice_q <= {SW{1'b0}};
      est_stream_valid_e1 <= 1'b0;
      est_stream_last_e1 <= 1'b0;
      est_stream_valid_e2 <= 1'b0;
      est_stream_last_e2 <= 1'b0;
      est_sweep_done_q <= 1'b0;
    end else if (soft_rst) begin
      est_wr_valid_q <= 1'b0;
      est_wr_slice_q <= {SW{1'b0}};
      est_wr_left_q <= {LEFT_W{1'b0}};
      est_wr_last_q <= 1'b0;
      est_stream_q <= 1'b0;
      est_stream_slice_q <= {SW{1'b0}};
      est_stream_valid_e1 <= 1'b0;
      est_stream_last_e1 <= 1'b0;
      est_stream_valid_e2 <= 1'b0;
      est_stream_last_e2 <= 1'b0;
      est_sweep_done_q <= 1'b0;
    end else begin
      // group writes
      if (est_outcome && est_keep) begin
        est_wr_valid_q <= 1'b1;
        est_wr_slice_q <= est_slice_base;
        est_wr_left_q  <= LEFT_FIRST;
        est_wr_last_q  <= est_last_group;
      end else if (est_wr_valid_q) begin
        if (est_wr_left_q == {LEFT_W{1'b0}}) begin
          est_wr_valid_q <= 1'b0;
          est_wr_last_q  <= 1'b0;
        end else begin
          est_wr_slice_q <= est_wr_slice_q + 1'b1;
          est_wr_left_q  <= est_wr_left_q - 1'b1;
        end
      end

      // skew stream after the sweep's last group
      if (est_wr_valid_q && est_wr_left_q == {LEFT_W{1'b0}} && est_wr_last_q) begin
        est_stream_q <= 1'b1;
        est_stream_slice_q <= {SW{1'b0}};
      end else if (!loop_sweep_run || (est_stream_q && est_stream_slice_q == SLICE_LAST)) begin
        est_stream_q <= 1'b0;
      end else if (est_stream_q) begin
        est_stream_slice_q <= est_stream_slice_q + 1'b1;
      end
      est_stream_valid_e1 <= est_stream_go;
      est_stream_last_e1 <= est_stream_go && est_stream_slice_q == SLICE_LAST;
      est_stream_valid_e2 <= est_stream_valid_e1;
      est_stream_last_e2 <= est_stream_last_e1;
      est_sweep_done_q <= est_stream_last_e2;
    end
  end

  // OUTPUTS
  assign est_wr_valid = est_wr_valid_q | est_stream_valid_e2;
  assign est_wr_slice = est_stream_valid_e2 ? est_stream_slice_e2 : est_wr_slice_q;
  assign est_wr_data = est_stream_valid_e2 ? {est_skew_rounded[ES_W:1], {ES_LSB{1'b0}}} : est_out_q[0];
  assign est_wr_mask = est_stream_valid_e2 ? SKEW_MASK : ~SKEW_MASK;
  assign est_sweep_done = est_sweep_done_q;
  assign est_round_kept = est_kept_q;
  assign est_discard_invalid = est_discard_invalid_q;
  assign est_discard_los = est_discard_los_q;
  assign est_discard_balance = est_discard_balance_q;

endmodule

`default_nettype wire
