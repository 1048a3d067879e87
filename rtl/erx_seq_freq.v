// Frequency search points of the coarse CDR state.

`default_nettype none

module erx_seq_freq (
    clk,
    rst_n,
    soft_rst,
    freq_enter,
    freq_advance,
    freq_window_fail,
    cdr_int,
    csr_fs_step,
    freq_count,
    freq_dwell,
    freq_point_done,
    freq_last,
    freq_value
);

  /* verilator lint_off UNUSEDPARAM */  // shared include, only some constants are used here
  `include "erx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer COUNT_W = 3;
  localparam integer DWELL_W = 4;
  localparam integer POINT_W = COUNT_W + 1;  // points 0 .. 2 * FS_COUNT
  localparam integer MAG_W = COUNT_W + 1;
  localparam integer OFFSET_W = ERX_INT_W + MAG_W;
  localparam integer SUM_W = OFFSET_W + 2;
  localparam integer INT_LO_I = -ERX_INT_MAX;
  localparam signed [SUM_W-1:0] INT_HI = ERX_INT_MAX[SUM_W-1:0];
  localparam signed [SUM_W-1:0] INT_LO = INT_LO_I[SUM_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire soft_rst;
  input wire freq_enter;  // CDR_COARSE is entered at the next edge
  input wire freq_advance;  // the next point starts at the next edge
  input wire freq_window_fail;  // a window at the current point ends without a pass
  input wire [ERX_INT_W-1:0] cdr_int;
  input wire [ERX_INT_W-1:0] csr_fs_step;
  input wire [COUNT_W-1:0] freq_count;
  input wire [DWELL_W-1:0] freq_dwell;
  output wire freq_point_done;  // the failing window was the last one of its point
  output wire freq_last;  // the current point is the last one
  output wire [ERX_INT_W-1:0] freq_value;  // integral value of the next point

  reg  [ERX_INT_W-1:0] freq_base_q;
  reg  [ERX_INT_W-1:0] freq_step_q;
  reg  [  COUNT_W-1:0] freq_count_q;
  reg  [  POINT_W-1:0] freq_point_q;
  reg  [  DWELL_W-1:0] freq_dwell_q;
  reg  [ OFFSET_W-1:0] freq_offset_q;
  reg                  freq_negative_q;
  reg  [ERX_INT_W-1:0] freq_value_q;

  wire [  POINT_W-1:0] freq_point_next;
  wire [    MAG_W-1:0] freq_mag_next;
  wire [    SUM_W-1:0] freq_sum;
  wire [    DWELL_W:0] freq_dwell_inc;

  // POINT ORDER
  // Point n stands for s = +(n + 1) / 2 when n is odd and -n / 2 when n is even.
  assign freq_point_next = freq_point_q + 1'b1;
  assign freq_mag_next = freq_point_next[POINT_W-1:1] + {{(MAG_W - 1) {1'b0}}, freq_point_next[0]};
  assign freq_last = freq_point_q >= {freq_count_q, 1'b0};

  assign freq_dwell_inc = {1'b0, freq_dwell_q} + 1'b1;
  assign freq_point_done = freq_window_fail & (freq_dwell_inc >= {1'b0, freq_dwell});

  // FS_STEP and FS_COUNT are taken with the base, so one search never mixes
  // two settings.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_base_q  <= {ERX_INT_W{1'b0}};
      freq_step_q  <= {ERX_INT_W{1'b0}};
      freq_count_q <= {COUNT_W{1'b0}};
      freq_point_q <= {POINT_W{1'b0}};
      freq_dwell_q <= {DWELL_W{1'b0}};
    end else if (soft_rst) begin
      freq_base_q  <= {ERX_INT_W{1'b0}};
      freq_step_q  <= {ERX_INT_W{1'b0}};
      freq_count_q <= {COUNT_W{1'b0}};
      freq_point_q <= {POINT_W{1'b0}};
      freq_dwell_q <= {DWELL_W{1'b0}};
    end else if (freq_enter) begin
      freq_base_q  <= cdr_int;
      freq_step_q  <= csr_fs_step;
      freq_count_q <= freq_count;
      freq_point_q <= {POINT_W{1'b0}};
      freq_dwell_q <= {DWELL_W{1'b0}};
    end else if (freq_advance) begin
      freq_point_q <= freq_point_next;
      freq_dwell_q <= {DWELL_W{1'b0}};
    end else if (freq_window_fail && !freq_dwell_inc[DWELL_W]) begin
      freq_dwell_q <= freq_dwell_inc[DWELL_W-1:0];
    end
  end

  // NEXT POINT VALUE
  // Two register stages, because a new point starts at least one window after the base
  // or the index changed.
  assign freq_sum = freq_negative_q
      ? {{(SUM_W - ERX_INT_W) {freq_base_q[ERX_INT_W-1]}}, freq_base_q} - {2'b00, freq_offset_q}
      : {{(SUM_W - ERX_INT_W) {freq_base_q[ERX_INT_W-1]}}, freq_base_q} + {2'b00, freq_offset_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_offset_q   <= {OFFSET_W{1'b0}};
      freq_negative_q <= 1'b0;
      freq_value_q    <= {ERX_INT_W{1'b0}};
    end else if (soft_rst) begin
      freq_offset_q   <= {OFFSET_W{1'b0}};
      freq_negative_q <= 1'b0;
      freq_value_q    <= {ERX_INT_W{1'b0}};
    end else begin
      freq_offset_q   <= freq_mag_next * freq_step_q;
      freq_negative_q <= ~freq_point_next[0];
      if ($signed(freq_sum) > INT_HI) begin
        freq_value_q <= INT_HI[ERX_INT_W-1:0];
      end else if ($signed(freq_sum) < INT_LO) begin
        freq_value_q <= INT_LO[ERX_INT_W-1:0];
      end else begin
        freq_value_q <= freq_sum[ERX_INT_W-1:0];
      end
    end
  end

  assign freq_value = freq_value_q;

endmodule

`default_nettype wire
