// Centre step of the coarse CDR state: slew phase, error bins and the pick of the eye centre.
`default_nettype none

module erx_seq_centre (
    clk,
    rst_n,
    soft_rst,
    ctr_run,
    ctr_first,
    csr_centre_cfg,
    cdr_z_valid,
    cdr_err,
    ctr_slew,
    ctr_done,
    ctr_phase,
    ctr_pick,
    ctr_ref,
    ctr_shift,
    ctr_passes
);

  /* verilator lint_off UNUSEDPARAM */  // shared includes, only some constants are used here
  `include "erx_params.vh"
  `include "erx_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BINS = ERX_CTR_BINS;
  localparam integer BIN_W = ERX_CTR_BIN_W;
  localparam integer M_W = ERX_CTR_SMOOTH_W;
  localparam integer INDEX_W = 4;
  localparam integer GROUPS = BINS / 4;
  localparam integer RUN_W = INDEX_W + 1;  // run length 0..16
  localparam integer PHASE_W = ERX_CODE_W;
  localparam integer SLEW_W = ERX_SLEW_W;
  localparam integer SHIFT_W = ERX_CTR_SLEW_W;
  localparam integer PASSES_W = ERX_CTR_PASSES_W;
  localparam integer LEXT_W = ERX_CTR_LEXT_W;
  localparam integer COUNT_W = 11;  // C_F + 8 + 128 of the longest step
  localparam integer PIPE = ERX_CTR_PICK_LAT;
  localparam integer ERR_W = 8;
  localparam integer LOOP_DELAY = 10;
  localparam [BIN_W-1:0] BIN_MAX = {BIN_W{1'b1}};
  localparam [COUNT_W-1:0] COUNT_ONE = {{(COUNT_W - 1) {1'b0}}, 1'b1};
  localparam [COUNT_W-1:0] DELAY_BASE = LOOP_DELAY[COUNT_W-1:0];
  localparam [RUN_W-1:0] RUN_FULL = BINS[RUN_W-1:0];
  localparam [SHIFT_W-1:0] SLEW_RESET = ERX_RST_CFG_CENTRE[ERX_CTR_SLEW_LSB+:SHIFT_W];

  input wire clk;
  input wire rst_n;
  input wire soft_rst;
  input wire ctr_run;  // an edge of the Centre step
  input wire ctr_first;  // its first edge, c = 0
  /* verilator lint_off UNUSEDSIGNAL */  // CTR_TOL is taken by the confirm
  input wire [ERX_CFG_CENTRE_W-1:0] csr_centre_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire cdr_z_valid;
  input wire [ERR_W-1:0] cdr_err;
  output wire [SLEW_W-1:0] ctr_slew;  // S of the coming edge
  output wire ctr_done;  // last edge of the step, SP' = T
  output wire [PHASE_W-1:0] ctr_phase;  // SP
  output wire [PHASE_W-1:0] ctr_pick;  // T
  output wire [M_W-1:0] ctr_ref;  // R
  output wire [SHIFT_W-1:0] ctr_shift;  // log2 S of the last step
  output wire [PASSES_W-1:0] ctr_passes;  // CTR_PASSES of the last step

  // SETTINGS OF THE STEP
  reg  [ SHIFT_W-1:0] ctr_shift_q;
  reg  [PASSES_W-1:0] ctr_passes_q;
  reg  [  LEXT_W-1:0] ctr_lext_q;
  reg  [ SHIFT_W-1:0] ctr_field_slew_q;  // CTR_SLEW of the cycle before
  wire [ SHIFT_W-1:0] ctr_shift_now;
  wire [  SLEW_W-1:0] ctr_slew_now;
  wire [  SLEW_W-1:0] ctr_slew_held;

  // The slew of c = 0 leaves the unit in the cycle before that edge, so S is taken from
  // a copy of CTR_SLEW one cycle older than the other fields. A CTR_SLEW of 3 acts as 2.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctr_field_slew_q <= SLEW_RESET;
    end else begin
      ctr_field_slew_q <= csr_centre_cfg[ERX_CTR_SLEW_LSB+:SHIFT_W];
    end
  end

  assign ctr_shift_now = ctr_field_slew_q[1] ? 2'd2 : ctr_field_slew_q;
  assign ctr_slew_now = {{(SLEW_W - 1) {1'b0}}, 1'b1} << ctr_shift_now;
  assign ctr_slew_held = {{(SLEW_W - 1) {1'b0}}, 1'b1} << ctr_shift_q;
  assign ctr_slew = !ctr_run ? {SLEW_W{1'b0}} : ctr_first ? ctr_slew_now : ctr_slew_held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctr_shift_q  <= {SHIFT_W{1'b0}};
      ctr_passes_q <= {PASSES_W{1'b0}};
      ctr_lext_q   <= {LEXT_W{1'b0}};
    end else if (soft_rst) begin
      ctr_shift_q  <= {SHIFT_W{1'b0}};
      ctr_passes_q <= {PASSES_W{1'b0}};
      ctr_lext_q   <= {LEXT_W{1'b0}};
    end else if (ctr_run && ctr_first) begin
      ctr_shift_q  <= ctr_shift_now;
      ctr_passes_q <= csr_centre_cfg[ERX_CTR_PASSES_LSB+:PASSES_W];
      ctr_lext_q   <= csr_centre_cfg[ERX_CTR_LEXT_LSB+:LEXT_W];
    end
  end

  // STEP COUNT AND BIN WINDOW
  // Bins take the counts of edges D to C_F, with D = 10 + L_EXT and
  // C_F = D + 2^(CTR_PASSES + 7) / S - 1. The settings are only taken at c = 0, and
  // c is at least 10 before they are used.
  reg  [COUNT_W-1:0] ctr_count_q;  // c of the coming edge
  wire [COUNT_W-1:0] ctr_delay;
  wire [COUNT_W-1:0] ctr_span;
  wire [COUNT_W-1:0] ctr_fill_last;
  wire               ctr_fill;
  wire               ctr_filled;

  assign ctr_delay = DELAY_BASE + {{(COUNT_W - LEXT_W) {1'b0}}, ctr_lext_q};
  assign ctr_span = COUNT_ONE << ({2'b00, ctr_passes_q} + 4'd7 - {2'b00, ctr_shift_q});
  assign ctr_fill_last = ctr_delay + ctr_span - 1'b1;
  assign ctr_fill = ctr_run & ~ctr_first & (ctr_count_q >= ctr_delay) & (ctr_count_q <= ctr_fill_last);
  assign ctr_filled = ctr_run & ~ctr_first & (ctr_count_q == ctr_fill_last);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctr_count_q <= {COUNT_W{1'b0}};
    end else if (soft_rst || !ctr_run) begin
      ctr_count_q <= {COUNT_W{1'b0}};
    end else if (ctr_first) begin
      ctr_count_q <= COUNT_ONE;
    end else if (ctr_count_q != {COUNT_W{1'b1}}) begin
      ctr_count_q <= ctr_count_q + 1'b1;
    end
  end

  // SLEW PHASE
  // SP moves with the slew alone. Q, the slew phase that sampled the block of the
  // coming bin edge, runs D edges behind it.
  reg  [PHASE_W-1:0] ctr_phase_q;
  reg  [PHASE_W-1:0] ctr_bin_phase_q;  // Q of the coming bin edge
  wire [PHASE_W-1:0] ctr_phase_next;
  wire [PHASE_W-1:0] ctr_slew_ext;

  assign ctr_slew_ext   = {{(PHASE_W - SLEW_W) {1'b0}}, ctr_slew};
  assign ctr_phase_next = ctr_first ? ctr_slew_ext : ctr_phase_q + ctr_slew_ext;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctr_phase_q     <= {PHASE_W{1'b0}};
      ctr_bin_phase_q <= {PHASE_W{1'b0}};
    end else if (soft_rst) begin
      ctr_phase_q     <= {PHASE_W{1'b0}};
      ctr_bin_phase_q <= {PHASE_W{1'b0}};
    end else if (ctr_run) begin
      ctr_phase_q <= ctr_phase_next;
      if (ctr_first) begin
        ctr_bin_phase_q <= ctr_slew_ext;
      end else if (ctr_fill) begin
        ctr_bin_phase_q <= ctr_bin_phase_q + ctr_slew_ext;
      end
    end
  end

  // BINS
  wire [  BIN_W-1:0] ctr_err_ext;
  wire [INDEX_W-1:0] ctr_bin_index;
  reg  [  BIN_W-1:0] ctr_bin_q     [0:BINS-1];

  assign ctr_err_ext   = cdr_z_valid ? {{(BIN_W - ERR_W) {1'b0}}, cdr_err} : {BIN_W{1'b0}};
  assign ctr_bin_index = ctr_bin_phase_q[PHASE_W-1-:INDEX_W];

  genvar j;
  generate
    for (j = 0; j < BINS; j = j + 1) begin : g_bin
      wire [BIN_W:0] ctr_bin_sum = {1'b0, ctr_bin_q[j]} + {1'b0, ctr_err_ext};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ctr_bin_q[j] <= {BIN_W{1'b0}};
        end else if (soft_rst) begin
          ctr_bin_q[j] <= {BIN_W{1'b0}};
        end else if (ctr_run && ctr_first) begin
          ctr_bin_q[j] <= {BIN_W{1'b0}};
        end else if (ctr_fill && (ctr_bin_index == j)) begin
          ctr_bin_q[j] <= ctr_bin_sum[BIN_W] ? BIN_MAX : ctr_bin_sum[BIN_W-1:0];
        end
      end
    end
  endgenerate

  // PICK PIPELINE
  // Stage k registers its result at edge C_F + k, so a step dropped in mid-pick leaves
  // the later stages, R and T as they were.
  reg  [PIPE-1:0] ctr_pipe_q;
  wire [PIPE-1:0] ctr_stage;

  assign ctr_stage = {PIPE{ctr_run}} & ctr_pipe_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctr_pipe_q <= {PIPE{1'b0}};
    end else if (soft_rst) begin
      ctr_pipe_q <= {PIPE{1'b0}};
    end else begin
      ctr_pipe_q <= {ctr_stage[PIPE-2:0], ctr_filled};
    end
  end

  // SMOOTHED BINS, C_F + 1
  reg [M_W-1:0] ctr_m_q[0:BINS-1];

  generate
    for (j = 0; j < BINS; j = j + 1) begin : g_smooth
      wire [M_W-1:0] ctr_far_lo = {{(M_W - BIN_W) {1'b0}}, ctr_bin_q[(j+BINS-2)%BINS]};
      wire [M_W-1:0] ctr_near_lo = {{(M_W - BIN_W) {1'b0}}, ctr_bin_q[(j+BINS-1)%BINS]};
      wire [M_W-1:0] ctr_mid = {{(M_W - BIN_W) {1'b0}}, ctr_bin_q[j]};
      wire [M_W-1:0] ctr_near_hi = {{(M_W - BIN_W) {1'b0}}, ctr_bin_q[(j+1)%BINS]};
      wire [M_W-1:0] ctr_far_hi = {{(M_W - BIN_W) {1'b0}}, ctr_bin_q[(j+2)%BINS]};
      wire [M_W-1:0] ctr_smooth = ctr_far_lo + ctr_far_hi + ((ctr_near_lo + ctr_mid + ctr_near_hi) << 1);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ctr_m_q[j] <= {M_W{1'b0}};
        end else if (soft_rst) begin
          ctr_m_q[j] <= {M_W{1'b0}};
        end else if (ctr_stage[0]) begin
          ctr_m_q[j] <= ctr_smooth;
        end
      end
    end
  endgenerate

  // MINIMUM, C_F + 2 AND C_F + 3
  // The minimum is also the confirm reference R.
  reg  [M_W-1:0] ctr_group_min_q[0:GROUPS-1];
  reg  [M_W-1:0] ctr_min_q;
  wire [M_W-1:0] ctr_pair_min   [0:BINS/2-1];
  wire [M_W-1:0] ctr_group_pair [0:GROUPS/2-1];
  wire [M_W-1:0] ctr_min_d;

  generate
    for (j = 0; j < BINS / 2; j = j + 1) begin : g_pair_min
      assign ctr_pair_min[j] = (ctr_m_q[2*j+1] < ctr_m_q[2*j]) ? ctr_m_q[2*j+1] : ctr_m_q[2*j];
    end

    for (j = 0; j < GROUPS; j = j + 1) begin : g_group_min
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ctr_group_min_q[j] <= {M_W{1'b0}};
        end else if (soft_rst) begin
          ctr_group_min_q[j] <= {M_W{1'b0}};
        end else if (ctr_stage[1]) begin
          ctr_group_min_q[j] <= (ctr_pair_min[2*j+1] < ctr_pair_min[2*j]) ? ctr_pair_min[2*j+1] :
              ctr_pair_min[2*j];
        end
      end
    end

    for (j = 0; j < GROUPS / 2; j = j + 1) begin : g_group_pair
      assign ctr_group_pair[j] = (ctr_group_min_q[2*j+1] < ctr_group_min_q[2*j]) ?
          ctr_group_min_q[2*j+1] : ctr_group_min_q[2*j];
    end
  endgenerate

  assign ctr_min_d = (ctr_group_pair[1] < ctr_group_pair[0]) ? ctr_group_pair[1] : ctr_group_pair[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctr_min_q <= {M_W{1'b0}};
    end else if (soft_rst) begin
      ctr_min_q <= {M_W{1'b0}};
    end else if (ctr_stage[2]) begin
      ctr_min_q <= ctr_min_d;
    end
  end

  // FLAGS AT THE MINIMUM, C_F + 4
  reg [BINS-1:0] ctr_flag_q;

  always @(posedge clk or negedge rst_n) begin : p_flag
    integer k;
    if (!rst_n) begin
      ctr_flag_q <= {BINS{1'b0}};
    end else if (soft_rst) begin
      ctr_flag_q <= {BINS{1'b0}};
    end else if (ctr_stage[3]) begin
      for (k = 0; k < BINS; k = k + 1) begin
        ctr_flag_q[k] <= ctr_m_q[k] == ctr_min_q;
      end
    end
  end

  // RUN LENGTHS, C_F + 5
  // A start is a set flag whose left neighbour is clear. Its run ends at the first clear
  // flag after it. Without any clear flag the run is taken from bin 0 over all 16.
  reg  [ RUN_W-1:0] ctr_run_q      [0:BINS-1];
  wire [2*BINS-2:0] ctr_flag_twice;
  wire              ctr_flag_all;

  assign ctr_flag_twice = {ctr_flag_q[BINS-2:0], ctr_flag_q};
  assign ctr_flag_all   = &ctr_flag_q;

  generate
    for (j = 0; j < BINS; j = j + 1) begin : g_run
      wire [BINS-1:0] ctr_from = ctr_flag_twice[j+:BINS];
      wire ctr_start = ctr_flag_q[j] & ~ctr_flag_q[(j+BINS-1)%BINS];
      reg [RUN_W-1:0] ctr_length;

      always @* begin : p_length
        integer k;
        ctr_length = RUN_FULL;
        for (k = BINS - 1; k >= 0; k = k - 1) begin
          if (!ctr_from[k]) ctr_length = k[RUN_W-1:0];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ctr_run_q[j] <= {RUN_W{1'b0}};
        end else if (soft_rst) begin
          ctr_run_q[j] <= {RUN_W{1'b0}};
        end else if (ctr_stage[4]) begin
          if (ctr_start) begin
            ctr_run_q[j] <= ctr_length;
          end else if (j == 0 && ctr_flag_all) begin
            ctr_run_q[j] <= RUN_FULL;
          end else begin
            ctr_run_q[j] <= {RUN_W{1'b0}};
          end
        end
      end
    end
  endgenerate

  // LONGEST RUN, C_F + 6 AND C_F + 7
  // The higher index wins a compare only with a longer run, so ties go to the lowest start.
  reg  [  RUN_W-1:0] ctr_group_run_q  [  0:GROUPS-1];
  reg  [INDEX_W-1:0] ctr_group_start_q[  0:GROUPS-1];
  reg  [  RUN_W-1:0] ctr_best_run_q;
  reg  [INDEX_W-1:0] ctr_best_start_q;
  wire [  RUN_W-1:0] ctr_pair_run     [  0:BINS/2-1];
  wire [INDEX_W-1:0] ctr_pair_start   [  0:BINS/2-1];
  wire [  RUN_W-1:0] ctr_half_run     [0:GROUPS/2-1];
  wire [INDEX_W-1:0] ctr_half_start   [0:GROUPS/2-1];
  wire               ctr_best_upper;

  generate
    for (j = 0; j < BINS / 2; j = j + 1) begin : g_pair_run
      wire ctr_upper = ctr_run_q[2*j+1] > ctr_run_q[2*j];
      localparam [INDEX_W-1:0] LOWER = 2 * j;
      localparam [INDEX_W-1:0] UPPER = 2 * j + 1;
      assign ctr_pair_run[j]   = ctr_upper ? ctr_run_q[2*j+1] : ctr_run_q[2*j];
      assign ctr_pair_start[j] = ctr_upper ? UPPER : LOWER;
    end

    for (j = 0; j < GROUPS; j = j + 1) begin : g_group_run
      wire ctr_upper = ctr_pair_run[2*j+1] > ctr_pair_run[2*j];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ctr_group_run_q[j]   <= {RUN_W{1'b0}};
          ctr_group_start_q[j] <= {INDEX_W{1'b0}};
        end else if (soft_rst) begin
          ctr_group_run_q[j]   <= {RUN_W{1'b0}};
          ctr_group_start_q[j] <= {INDEX_W{1'b0}};
        end else if (ctr_stage[5]) begin
          ctr_group_run_q[j]   <= ctr_upper ? ctr_pair_run[2*j+1] : ctr_pair_run[2*j];
          ctr_group_start_q[j] <= ctr_upper ? ctr_pair_start[2*j+1] : ctr_pair_start[2*j];
        end
      end
    end

    for (j = 0; j < GROUPS / 2; j = j + 1) begin : g_half_run
      wire ctr_upper = ctr_group_run_q[2*j+1] > ctr_group_run_q[2*j];
      assign ctr_half_run[j]   = ctr_upper ? ctr_group_run_q[2*j+1] : ctr_group_run_q[2*j];
      assign ctr_half_start[j] = ctr_upper ? ctr_group_start_q[2*j+1] : ctr_group_start_q[2*j];
    end
  endgenerate

  assign ctr_best_upper = ctr_half_run[1] > ctr_half_run[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctr_best_run_q   <= {RUN_W{1'b0}};
      ctr_best_start_q <= {INDEX_W{1'b0}};
    end else if (soft_rst) begin
      ctr_best_run_q   <= {RUN_W{1'b0}};
      ctr_best_start_q <= {INDEX_W{1'b0}};
    end else if (ctr_stage[6]) begin
      ctr_best_run_q   <= ctr_best_upper ? ctr_half_run[1] : ctr_half_run[0];
      ctr_best_start_q <= ctr_best_upper ? ctr_half_start[1] : ctr_half_start[0];
    end
  end

  // TARGET, C_F + 8
  // T = 4 ((2 j0 + L) mod 32), the middle of the run in slew-phase codes.
  reg  [PHASE_W-1:0] ctr_pick_q;
  reg                ctr_pick_valid_q;
  wire [  RUN_W-1:0] ctr_middle;

  assign ctr_middle = {ctr_best_start_q, 1'b0} + ctr_best_run_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctr_pick_q       <= {PHASE_W{1'b0}};
      ctr_pick_valid_q <= 1'b0;
    end else if (soft_rst) begin
      ctr_pick_q       <= {PHASE_W{1'b0}};
      ctr_pick_valid_q <= 1'b0;
    end else begin
      if (ctr_stage[7]) begin
        ctr_pick_q <= {ctr_middle, 2'b00};
      end
      ctr_pick_valid_q <= ctr_run & ~ctr_first & (ctr_pick_valid_q | ctr_stage[7]);
    end
  end

  // END OF THE STEP
  assign ctr_done = ctr_run & ~ctr_first & ctr_pick_valid_q & (ctr_phase_next == ctr_pick_q);

  // OUTPUTS
  assign ctr_phase  = ctr_phase_q;
  assign ctr_pick   = ctr_pick_q;
  assign ctr_ref    = ctr_min_q;
  assign ctr_shift  = ctr_shift_q;
  assign ctr_passes = ctr_passes_q;

endmodule

`default_nettype wire
