// Frequency search of the coarse CDR state.

`default_nettype none

module erx_seq_freq (
    clk,
    rst_n,
    soft_rst,
    freq_enter,
    freq_run,
    cdr_int,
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
  localparam integer SPREAD_W = ERX_INT_W + 1;
  localparam integer TIMER_W = (1 << DWELL_W) + ERX_FS_DWELL_BASE;
  localparam integer INT_LO_I = -ERX_INT_MAX;
  localparam signed [SUM_W-1:0] INT_HI = ERX_INT_MAX[SUM_W-1:0];
  localparam signed [SUM_W-1:0] INT_LO = INT_LO_I[SUM_W-1:0];
  localparam [TIMER_W-1:0] TIMER_ONE = {{(TIMER_W - 1) {1'b0}}, 1'b1};
  localparam integer SHIFT_W = DWELL_W + 1;
  localparam [SHIFT_W-1:0] DWELL_BASE = ERX_FS_DWELL_BASE[SHIFT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire soft_rst;
  input wire freq_enter;  // CDR_COARSE is entered at the next edge
  input wire freq_run;  // the search steps at the next edge
  input wire [ERX_INT_W-1:0] cdr_int;
  input wire [ERX_INT_W-1:0] csr_fs_step;
  input wire [SPREAD_FIELD_W-1:0] csr_fs_spread;
  input wire [COUNT_W-1:0] freq_count;
  input wire [DWELL_W-1:0] freq_dwell;
  output wire freq_pass;  // the confirming dwell ends steady
  output wire freq_load;  // a new point starts at the next edge
  output wire [ERX_INT_W-1:0] freq_value;  // integral value of that point

  reg  [       ERX_INT_W-1:0] freq_base_q;
  reg  [       ERX_INT_W-1:0] freq_step_q;
  reg  [         COUNT_W-1:0] freq_count_q;
  reg  [         POINT_W-1:0] freq_point_q;
  reg                         freq_confirm_q;
  reg  [         TIMER_W-1:0] freq_timer_q;
  reg  [       ERX_INT_W-1:0] freq_high_q;
  reg  [       ERX_INT_W-1:0] freq_low_q;
  reg  [        SPREAD_W-1:0] freq_spread_q;
  reg                         freq_best_valid_q;
  reg  [        SPREAD_W-1:0] freq_best_spread_q;
  reg  [       ERX_INT_W-1:0] freq_best_end_q;
  reg  [        OFFSET_W-1:0] freq_offset_q;
  reg                         freq_negative_q;
  reg  [       ERX_INT_W-1:0] freq_next_q;

  wire [         SHIFT_W-1:0] freq_shift;
  wire [         TIMER_W-1:0] freq_half;
  wire [         TIMER_W-1:0] freq_last_count;
  wire                        freq_at_half;
  wire                        freq_past_half;
  wire                        freq_end;
  wire                        freq_above;
  wire                        freq_below;
  wire [        SPREAD_W-1:0] freq_limit;
  wire                        freq_steady;
  wire                        freq_better;
  wire                        freq_last_point;
  wire                        freq_best_found;
  wire [       ERX_INT_W-1:0] freq_best_end;
  wire                        freq_search_end;
  wire                        freq_advance;
  wire                        freq_confirm_start;
  wire                        freq_restart;
  wire                        freq_new_point;
  wire [         POINT_W-1:0] freq_point_next;
  wire [           MAG_W-1:0] freq_mag_next;
  wire [           SUM_W-1:0] freq_sum;

  // DWELL TIMING
  // A dwell of 2^(FS_DWELL + 5) cycles is measured over its second half.
  assign freq_shift = {1'b0, freq_dwell} + DWELL_BASE;
  assign freq_half = TIMER_ONE << (freq_shift - 1'b1);
  assign freq_last_count = (TIMER_ONE << freq_shift) - 1'b1;
  assign freq_at_half = freq_timer_q == freq_half;
  assign freq_past_half = freq_timer_q > freq_half;
  assign freq_end = freq_run & (freq_timer_q >= freq_last_count);

  // INTEGRAL RANGE
  assign freq_above = $signed(cdr_int) > $signed(freq_high_q);
  assign freq_below = $signed(cdr_int) < $signed(freq_low_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_timer_q  <= {TIMER_W{1'b0}};
      freq_high_q   <= {ERX_INT_W{1'b0}};
      freq_low_q    <= {ERX_INT_W{1'b0}};
      freq_spread_q <= {SPREAD_W{1'b0}};
    end else if (soft_rst || freq_enter || freq_new_point) begin
      freq_timer_q  <= {TIMER_W{1'b0}};
      freq_high_q   <= {ERX_INT_W{1'b0}};
      freq_low_q    <= {ERX_INT_W{1'b0}};
      freq_spread_q <= {SPREAD_W{1'b0}};
    end else if (freq_run) begin
      freq_timer_q  <= freq_timer_q + 1'b1;
      freq_spread_q <= {freq_high_q[ERX_INT_W-1], freq_high_q} - {freq_low_q[ERX_INT_W-1], freq_low_q};
      if (freq_at_half) begin
        freq_high_q <= cdr_int;
        freq_low_q  <= cdr_int;
      end else if (freq_past_half) begin
        if (freq_above) freq_high_q <= cdr_int;
        if (freq_below) freq_low_q <= cdr_int;
      end
    end
  end

  // JUDGEMENT OF A DWELL
  assign freq_limit = {{(SPREAD_W - SPREAD_FIELD_W - ERX_FS_SPREAD_SHIFT) {1'b0}}, csr_fs_spread,
                       {ERX_FS_SPREAD_SHIFT{1'b0}}};
  assign freq_steady = freq_spread_q <= freq_limit;
  assign freq_better = freq_steady & (~freq_best_valid_q | (freq_spread_q < freq_best_spread_q));
  assign freq_last_point = freq_point_q >= {freq_count_q, 1'b0};
  assign freq_best_found = freq_best_valid_q | freq_better;
  assign freq_best_end = freq_better ? cdr_int : freq_best_end_q;

  assign freq_search_end = freq_end & ~freq_confirm_q;
  assign freq_pass = freq_end & freq_confirm_q & freq_steady;
  assign freq_advance = freq_search_end & ~freq_last_point;
  assign freq_confirm_start = freq_search_end & freq_last_point & freq_best_found;
  assign freq_restart = (freq_end & freq_confirm_q & ~freq_steady) |
                        (freq_search_end & freq_last_point & ~freq_best_found);
  assign freq_new_point = freq_advance | freq_confirm_start | freq_restart;

  // FS_STEP and FS_COUNT are taken with the base, so one search never mixes
  // two settings.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_step_q  <= {ERX_INT_W{1'b0}};
      freq_count_q <= {COUNT_W{1'b0}};
    end else if (soft_rst) begin
      freq_step_q  <= {ERX_INT_W{1'b0}};
      freq_count_q <= {COUNT_W{1'b0}};
    end else if (freq_enter) begin
      freq_step_q  <= csr_fs_step;
      freq_count_q <= freq_count;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_base_q        <= {ERX_INT_W{1'b0}};
      freq_point_q       <= {POINT_W{1'b0}};
      freq_confirm_q     <= 1'b0;
      freq_best_valid_q  <= 1'b0;
      freq_best_spread_q <= {SPREAD_W{1'b0}};
      freq_best_end_q    <= {ERX_INT_W{1'b0}};
    end else if (soft_rst) begin
      freq_base_q        <= {ERX_INT_W{1'b0}};
      freq_point_q       <= {POINT_W{1'b0}};
      freq_confirm_q     <= 1'b0;
      freq_best_valid_q  <= 1'b0;
      freq_best_spread_q <= {SPREAD_W{1'b0}};
      freq_best_end_q    <= {ERX_INT_W{1'b0}};
    end else if (freq_enter || freq_restart) begin
      if (freq_enter) freq_base_q <= cdr_int;
      freq_point_q       <= {POINT_W{1'b0}};
      freq_confirm_q     <= 1'b0;
      freq_best_valid_q  <= 1'b0;
      freq_best_spread_q <= {SPREAD_W{1'b0}};
      freq_best_end_q    <= {ERX_INT_W{1'b0}};
    end else if (freq_search_end) begin
      if (freq_better) begin
        freq_best_valid_q  <= 1'b1;
        freq_best_spread_q <= freq_spread_q;
        freq_best_end_q    <= cdr_int;
      end
      if (freq_advance) freq_point_q <= freq_point_next;
      if (freq_confirm_start) freq_confirm_q <= 1'b1;
    end
  end

  // NEXT POINT VALUE
  // Point n stands for s = +(n + 1) / 2 when n is odd and -n / 2 when n is even. Two register
  // stages, because a new point starts at least one dwell after the base or the index changed.
  assign freq_point_next = freq_point_q + 1'b1;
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
  assign freq_value = freq_advance ? freq_next_q : freq_confirm_start ? freq_best_end : freq_base_q;

endmodule

`default_nettype wire
