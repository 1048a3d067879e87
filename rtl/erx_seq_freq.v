// Frequency search of the coarse CDR state.

`default_nettype none

module erx_seq_freq (
    clk,
    rst_n,
    soft_rst,
    freq_enter,
    freq_run,
    freq_base,
    cdr_step,
    csr_fs_step,
    csr_fs_spread,
    freq_count,
    freq_dwell,
    freq_pass,
    freq_load,
    freq_value
);

  /* verilator lint_off UNUSEDPARAM */  // shared include, only some constants are used here
  `include "erx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer COUNT_W = 4;
  localparam integer DWELL_W = 4;
  localparam integer SPREAD_FIELD_W = 8;
  localparam integer POINT_W = COUNT_W + 1;  // points 0 .. 2 * FS_COUNT
  localparam integer MAG_W = COUNT_W;
  localparam integer OFFSET_W = ERX_INT_W + MAG_W;
  localparam integer SUM_W = OFFSET_W + 2;
  localparam integer TIMER_W = (1 << DWELL_W) + ERX_FS_DWELL_BASE;
  localparam integer Q_W = 8;  // q = sat(P >>> 2, -127, 127)
  localparam integer CROSS_W = 2 * Q_W;
  localparam integer SQUARE_W = 2 * Q_W - 2;
  localparam integer TERM_W = CROSS_W + 8;
  localparam integer JUDGE_W = TERM_W + TIMER_W - 1;  // at most 2^(TIMER_W - 2) terms
  localparam integer KEEP_W = 3;  // at most ERX_FS_KEEP + 1 dwells at one point
  localparam integer INT_LO_I = -ERX_INT_MAX;
  localparam signed [SUM_W-1:0] INT_HI = ERX_INT_MAX[SUM_W-1:0];
  localparam signed [SUM_W-1:0] INT_LO = INT_LO_I[SUM_W-1:0];
  localparam [TIMER_W-1:0] TIMER_ONE = {{(TIMER_W - 1) {1'b0}}, 1'b1};
  localparam integer SHIFT_W = DWELL_W + 1;
  localparam [SHIFT_W-1:0] DWELL_BASE = ERX_FS_DWELL_BASE[SHIFT_W-1:0];
  localparam [TIMER_W-1:0] TAIL = ERX_FS_TAIL[TIMER_W-1:0];
  localparam integer Q_MAX_I = ERX_FS_Q_MAX;
  localparam integer Q_MIN_I = -ERX_FS_Q_MAX;
  localparam signed [ERX_Z_W-1:0] STEP_HI = Q_MAX_I[ERX_Z_W-1:0];
  localparam signed [ERX_Z_W-1:0] STEP_LO = Q_MIN_I[ERX_Z_W-1:0];
  localparam integer KEEP_LAST_I = ERX_FS_KEEP - 1;
  localparam [KEEP_W-1:0] KEEP_LAST = KEEP_LAST_I[KEEP_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire soft_rst;
  input wire freq_enter;  // CDR_COARSE is entered at the next edge
  input wire freq_run;  // the search steps at the next edge
  input wire [ERX_INT_W-1:0] freq_base;  // base of the search, taken on entry
  input wire [ERX_Z_W-1:0] cdr_step;
  input wire [ERX_INT_W-1:0] csr_fs_step;
  input wire [SPREAD_FIELD_W-1:0] csr_fs_spread;
  input wire [COUNT_W-1:0] freq_count;
  input wire [DWELL_W-1:0] freq_dwell;
  output wire freq_pass;  // the second steady dwell in a row ends
  output wire freq_load;  // a new point starts at the next edge
  output wire [ERX_INT_W-1:0] freq_value;  // integral value of that point

  reg         [       ERX_INT_W-1:0] freq_base_q;
  reg         [       ERX_INT_W-1:0] freq_step_q;
  reg         [  SPREAD_FIELD_W-1:0] freq_spread_q;
  reg         [         COUNT_W-1:0] freq_count_q;
  reg         [         DWELL_W-1:0] freq_dwell_q;
  reg         [         POINT_W-1:0] freq_point_q;
  reg         [          KEEP_W-1:0] freq_dwells_q;
  reg                                freq_steady_last_q;
  reg                                freq_steady_seen_q;
  reg         [         TIMER_W-1:0] freq_timer_q;
  reg  signed [             Q_W-1:0] freq_q_q;
  reg  signed [             Q_W-1:0] freq_q_prev_q;
  reg                                freq_judge1_q;
  reg  signed [         CROSS_W-1:0] freq_cross_q;
  reg         [        SQUARE_W-1:0] freq_square_q;
  reg                                freq_judge2_q;
  reg  signed [          TERM_W-1:0] freq_term_q;
  reg                                freq_judge3_q;
  reg  signed [         JUDGE_W-1:0] freq_sum_q;
  reg         [        OFFSET_W-1:0] freq_offset_q;
  reg                                freq_negative_q;
  reg         [       ERX_INT_W-1:0] freq_next_q;

  wire        [         SHIFT_W-1:0] freq_shift;
  wire        [         TIMER_W-1:0] freq_half;
  wire        [         TIMER_W-1:0] freq_last_count;
  wire                               freq_judged;
  wire                               freq_end;
  wire signed [         ERX_Z_W-1:0] freq_step_scaled;
  wire signed [             Q_W-1:0] freq_q;
  wire signed [          TERM_W-1:0] freq_cross_term;
  /* verilator lint_off UNUSEDSIGNAL */  // q is limited to +-127, so the top two bits are zero
  wire signed [         CROSS_W-1:0] freq_square_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        [          TERM_W-1:0] freq_square_product;
  wire signed [          TERM_W-1:0] freq_square_term;
  wire                               freq_steady;
  wire                               freq_keep;
  wire                               freq_new_point;
  wire                               freq_last_point;
  wire        [         POINT_W-1:0] freq_point_next;
  wire        [           MAG_W-1:0] freq_mag_next;
  wire        [           SUM_W-1:0] freq_sum;

  // SETTINGS
  // Every field is taken with the base, so one search never mixes two settings.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_base_q   <= {ERX_INT_W{1'b0}};
      freq_step_q   <= {ERX_INT_W{1'b0}};
      freq_spread_q <= {SPREAD_FIELD_W{1'b0}};
      freq_count_q  <= {COUNT_W{1'b0}};
      freq_dwell_q  <= {DWELL_W{1'b0}};
    end else if (soft_rst) begin
      freq_base_q   <= {ERX_INT_W{1'b0}};
      freq_step_q   <= {ERX_INT_W{1'b0}};
      freq_spread_q <= {SPREAD_FIELD_W{1'b0}};
      freq_count_q  <= {COUNT_W{1'b0}};
      freq_dwell_q  <= {DWELL_W{1'b0}};
    end else if (freq_enter) begin
      freq_base_q   <= freq_base;
      freq_step_q   <= csr_fs_step;
      freq_spread_q <= csr_fs_spread;
      freq_count_q  <= freq_count;
      freq_dwell_q  <= freq_dwell;
    end
  end

  // DWELL TIMING
  // A dwell of 2^(FS_DWELL + 5) cycles is judged on the steps of cycles L/2 to L - 5.
  assign freq_shift = {1'b0, freq_dwell_q} + DWELL_BASE;
  assign freq_half = TIMER_ONE << (freq_shift - 1'b1);
  assign freq_last_count = (TIMER_ONE << freq_shift) - 1'b1;
  assign freq_judged = freq_run & (freq_timer_q >= freq_half) & (freq_timer_q <= freq_last_count - TAIL);
  assign freq_end = freq_run & (freq_timer_q >= freq_last_count);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_timer_q <= {TIMER_W{1'b0}};
    end else if (soft_rst || freq_enter || freq_end) begin
      freq_timer_q <= {TIMER_W{1'b0}};
    end else if (freq_run) begin
      freq_timer_q <= freq_timer_q + 1'b1;
    end
  end

  // STEP CORRELATION
  // Three register stages from the step to the sum, so the last judged term is in the sum one
  // edge before the dwell ends.
  assign freq_step_scaled = $signed(cdr_step) >>> 2;
  assign freq_q = (freq_step_scaled > STEP_HI) ? STEP_HI[Q_W-1:0] :
                  (freq_step_scaled < STEP_LO) ? STEP_LO[Q_W-1:0] :
                  freq_step_scaled[Q_W-1:0];
  assign freq_cross_term = {freq_cross_q, 8'd0};
  assign freq_square_full = freq_q_q * freq_q_q;
  assign freq_square_product = freq_spread_q * freq_square_q;
  assign freq_square_term = $signed(freq_square_product);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_q_q      <= {Q_W{1'b0}};
      freq_q_prev_q <= {Q_W{1'b0}};
      freq_judge1_q <= 1'b0;
      freq_cross_q  <= {CROSS_W{1'b0}};
      freq_square_q <= {SQUARE_W{1'b0}};
      freq_judge2_q <= 1'b0;
      freq_term_q   <= {TERM_W{1'b0}};
      freq_judge3_q <= 1'b0;
    end else if (soft_rst) begin
      freq_q_q      <= {Q_W{1'b0}};
      freq_q_prev_q <= {Q_W{1'b0}};
      freq_judge1_q <= 1'b0;
      freq_cross_q  <= {CROSS_W{1'b0}};
      freq_square_q <= {SQUARE_W{1'b0}};
      freq_judge2_q <= 1'b0;
      freq_term_q   <= {TERM_W{1'b0}};
      freq_judge3_q <= 1'b0;
    end else begin
      freq_q_q      <= freq_q;
      freq_q_prev_q <= freq_q_q;
      freq_judge1_q <= freq_judged;
      freq_cross_q  <= freq_q_q * freq_q_prev_q;
      freq_square_q <= freq_square_full[SQUARE_W-1:0];
      freq_judge2_q <= freq_judge1_q;
      freq_term_q   <= freq_cross_term - freq_square_term;
      freq_judge3_q <= freq_judge2_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_sum_q <= {JUDGE_W{1'b0}};
    end else if (soft_rst || freq_enter || freq_end) begin
      freq_sum_q <= {JUDGE_W{1'b0}};
    end else if (freq_judge3_q) begin
      freq_sum_q <= freq_sum_q + {{(JUDGE_W - TERM_W) {freq_term_q[TERM_W-1]}}, freq_term_q};
    end
  end

  // JUDGEMENT OF A DWELL
  assign freq_steady = freq_sum_q[JUDGE_W-1] | ~|freq_sum_q;
  assign freq_pass = freq_end & freq_steady & freq_steady_last_q;
  assign freq_keep = freq_end & ~freq_pass &
                     (freq_steady | (freq_steady_seen_q & (freq_dwells_q < KEEP_LAST)));
  assign freq_new_point = freq_end & ~freq_pass & ~freq_keep;
  assign freq_last_point = freq_point_q >= {freq_count_q, 1'b0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_point_q       <= {POINT_W{1'b0}};
      freq_dwells_q      <= {KEEP_W{1'b0}};
      freq_steady_last_q <= 1'b0;
      freq_steady_seen_q <= 1'b0;
    end else if (soft_rst || freq_enter) begin
      freq_point_q       <= {POINT_W{1'b0}};
      freq_dwells_q      <= {KEEP_W{1'b0}};
      freq_steady_last_q <= 1'b0;
      freq_steady_seen_q <= 1'b0;
    end else if (freq_keep) begin
      freq_dwells_q      <= freq_dwells_q + 1'b1;
      freq_steady_last_q <= freq_steady;
      freq_steady_seen_q <= freq_steady_seen_q | freq_steady;
    end else if (freq_new_point) begin
      freq_point_q       <= freq_point_next;
      freq_dwells_q      <= {KEEP_W{1'b0}};
      freq_steady_last_q <= 1'b0;
      freq_steady_seen_q <= 1'b0;
    end
  end

  // NEXT POINT VALUE
  // Point n stands for s = +(n + 1) / 2 when n is odd and -n / 2 when n is even. Two register
  // stages, because a new point starts at least one dwell after the base or the index changed.
  assign freq_point_next = freq_last_point ? {POINT_W{1'b0}} : freq_point_q + 1'b1;
  assign freq_mag_next = freq_point_next[POINT_W-1:1] + {{(MAG_W - 1) {1'b0}}, freq_point_next[0]};
  assign freq_sum = freq_negative_q
      ? {{(SUM_W - ERX_INT_W) {freq_base_q[ERX_INT_W-1]}}, freq_base_q} - {2'b00, freq_offset_q}
      : {{(SUM_W - ERX_INT_W) {freq_base_q[ERX_INT_W-1]}}, freq_base_q} + {2'b00, freq_offset_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_offset_q   <= {OFFSET_W{1'b0}};
      freq_negative_q <= 1'b0;
      freq_next_q     <= {ERX_INT_W{1'b0}};
    end else if (soft_rst) begin
      freq_offset_q   <= {OFFSET_W{1'b0}};
      freq_negative_q <= 1'b0;
      freq_next_q     <= {ERX_INT_W{1'b0}};
    end else begin
      freq_offset_q   <= freq_mag_next * freq_step_q;
      freq_negative_q <= ~freq_point_next[0];
      if ($signed(freq_sum) > INT_HI) begin
        freq_next_q <= INT_HI[ERX_INT_W-1:0];
      end else if ($signed(freq_sum) < INT_LO) begin
        freq_next_q <= INT_LO[ERX_INT_W-1:0];
      end else begin
        freq_next_q <= freq_sum[ERX_INT_W-1:0];
      end
    end
  end

  // LOAD VALUE
  assign freq_load = freq_new_point;
  assign freq_value = freq_next_q;

endmodule

`default_nettype wire
