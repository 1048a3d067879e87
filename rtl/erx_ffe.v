// ADC capture, 16-tap FFE and slicer of the lane.
`default_nettype none

module erx_ffe #(
    parameter integer NSYM = 128
) (
    clk,
    rst_n,
    soft_rst,
    adc_valid,
    adc_data,
    adp_bank,
    seq_main_cursor,
    cap_valid,
    cap_data,
    ffe_y_valid,
    ffe_y,
    ffe_sat_count,
    slc_valid,
    slc_d,
    slc_u,
    slc_d_last,
    slc_u_last
);
  /* verilator lint_off UNUSEDPARAM */
  // Shared header, most of its names belong to other units.
  `include "erx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer FFE_COUNT_W = 8;
  localparam integer FFE_GROUP = (NSYM < 16) ? NSYM : 16;  // symbols per tap copy
  localparam integer FFE_GROUPS = NSYM / FFE_GROUP;
  localparam integer FFE_HIST = (ERX_TAPS - 1 + NSYM - 1) / NSYM;  // HFFE
  localparam integer FFE_ALIGNS = ERX_MCUR_MAX - ERX_MCUR_MIN + 1;
  localparam integer FFE_ALIGN_W = $clog2(FFE_ALIGNS);
  localparam integer FFE_SPAN = ERX_TAPS + FFE_ALIGNS - 1;
  localparam integer FFE_TAIL = ERX_TAPS - 1 - ERX_MCUR_MIN;  // samples before the block
  localparam integer FFE_AHEAD = ERX_MCUR_MAX;  // samples after the block
  localparam integer FFE_LINE = FFE_TAIL + NSYM + FFE_AHEAD;
  localparam integer FFE_TAPS_W = ERX_TAPS * ERX_TAP_W;
  localparam integer FFE_SAT_W = $clog2(NSYM) + 1;
  localparam integer SLC_THRS = ERX_STATES - 1;

  input wire clk;
  input wire rst_n;
  input wire soft_rst;  // one edge before the registers take it
  input wire adc_valid;
  input wire [NSYM*ERX_X_W-1:0] adc_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the coefficient fields of the accumulators are read.
  input wire [ERX_BANK_W-1:0] adp_bank;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [ERX_MCUR_W-1:0] seq_main_cursor;
  output reg cap_valid;
  output wire [NSYM*ERX_X_W-1:0] cap_data;
  output reg ffe_y_valid;
  output wire [NSYM*ERX_Y_W-1:0] ffe_y;
  output reg [FFE_COUNT_W-1:0] ffe_sat_count;
  output wire slc_valid;
  output wire [NSYM*ERX_D_W-1:0] slc_d;
  output wire [NSYM*ERX_U_W-1:0] slc_u;
  output wire [ERX_D_W-1:0] slc_d_last;
  output wire [ERX_U_W-1:0] slc_u_last;

  genvar group;
  genvar sym;
  genvar index;

  // SOFT RESET COPIES
  // Each group of symbols has its own copy for its capture slice and tap
  // copy, and the rest of the unit shares one. Every copy lags soft_rst by
  // one edge, so the whole unit resets at the same edges.
  wire ffe_soft_rst;
  wire [FFE_GROUPS-1:0] ffe_soft_rst_group;

  erx_soft_rst_pipe #(
      .STAGES(1)
  ) u_soft_rst (
      .clk         (clk),
      .rst_n       (rst_n),
      .soft_rst_in (soft_rst),
      .soft_rst_out(ffe_soft_rst)
  );

  generate
    for (group = 0; group < FFE_GROUPS; group = group + 1) begin : g_soft_rst
      erx_soft_rst_pipe #(
          .STAGES(1)
      ) u_soft_rst (
          .clk         (clk),
          .rst_n       (rst_n),
          .soft_rst_in (soft_rst),
          .soft_rst_out(ffe_soft_rst_group[group])
      );
    end
  endgenerate

  // CAPTURE
  // Invalid words are captured as zero, including those under the soft reset.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_valid <= 1'b0;
    end else if (ffe_soft_rst || !adc_valid) begin
      cap_valid <= 1'b0;
    end else begin
      cap_valid <= 1'b1;
    end
  end

  generate
    for (group = 0; group < FFE_GROUPS; group = group + 1) begin : g_capture
      reg [FFE_GROUP*ERX_X_W-1:0] cap_group_data;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cap_group_data <= {FFE_GROUP * ERX_X_W{1'b0}};
        end else if (ffe_soft_rst_group[group] || !adc_valid) begin
          cap_group_data <= {FFE_GROUP * ERX_X_W{1'b0}};
        end else begin
          cap_group_data <= adc_data[group*FFE_GROUP*ERX_X_W+:FFE_GROUP*ERX_X_W];
        end
      end

      assign cap_data[group*FFE_GROUP*ERX_X_W+:FFE_GROUP*ERX_X_W] = cap_group_data;
    end
  endgenerate

  // SAMPLE HISTORY
  // In cycle b + 1 the FFE reads word b + 1 from the capture register, word b
  // and the last FFE_TAIL samples before it.
  reg [NSYM*ERX_X_W-1:0] ffe_word_s1;
  reg [FFE_TAIL*ERX_X_W-1:0] ffe_tail_s1;
  wire [FFE_LINE*ERX_X_W-1:0] ffe_line_s1;

  always @(posedge clk) begin
    ffe_word_s1 <= cap_data;
  end

  generate
    if (NSYM >= FFE_TAIL) begin : g_tail_word
      always @(posedge clk) begin
        ffe_tail_s1 <= ffe_word_s1[(NSYM-FFE_TAIL)*ERX_X_W+:FFE_TAIL*ERX_X_W];
      end
    end else begin : g_tail_shift
      always @(posedge clk) begin
        ffe_tail_s1 <= {ffe_word_s1, ffe_tail_s1[FFE_TAIL*ERX_X_W-1:NSYM*ERX_X_W]};
      end
    end

    // At NSYM = 4 the last sample of the line lies two words ahead. Only
    // m = 5 reads it, and the sequencer limits m to 4 there.
    if (NSYM >= FFE_AHEAD) begin : g_line_word
      assign ffe_line_s1 = {cap_data[FFE_AHEAD*ERX_X_W-1:0], ffe_word_s1, ffe_tail_s1};
    end else begin : g_line_pad
      assign ffe_line_s1 = {
        {(FFE_AHEAD - NSYM) * ERX_X_W{1'b0}}, cap_data, ffe_word_s1, ffe_tail_s1
      };
    end
  endgenerate

  // VALIDITY
  // y-block b reads words b - HFFE .. b + 1.
  reg [FFE_HIST:0] ffe_hist_valid_s1;
  reg ffe_valid_s2;
  reg ffe_valid_s3;
  reg ffe_valid_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ffe_hist_valid_s1 <= {(FFE_HIST + 1) {1'b0}};
      ffe_valid_s2 <= 1'b0;
      ffe_valid_s3 <= 1'b0;
      ffe_valid_s4 <= 1'b0;
      ffe_y_valid <= 1'b0;
    end else if (ffe_soft_rst) begin
      ffe_hist_valid_s1 <= {(FFE_HIST + 1) {1'b0}};
      ffe_valid_s2 <= 1'b0;
      ffe_valid_s3 <= 1'b0;
      ffe_valid_s4 <= 1'b0;
      ffe_y_valid <= 1'b0;
    end else begin
      ffe_hist_valid_s1 <= {ffe_hist_valid_s1[FFE_HIST-1:0], cap_valid};
      ffe_valid_s2 <= cap_valid & (&ffe_hist_valid_s1);
      ffe_valid_s3 <= ffe_valid_s2;
      ffe_valid_s4 <= ffe_valid_s3;
      ffe_y_valid <= ffe_valid_s4;
    end
  end

  // BANK FIELDS
  wire [FFE_TAPS_W-1:0] ffe_bank_taps;
  wire [SLC_THRS*ERX_LVL_W-1:0] slc_bank_thr;
  wire [ERX_ALPHA_W-1:0] slc_bank_alpha;
  wire [ERX_STATES*ERX_LVL_W-1:0] slc_bank_lvl;

  generate
    for (index = 0; index < ERX_TAPS; index = index + 1) begin : g_bank_tap
      assign ffe_bank_taps[index*ERX_TAP_W+:ERX_TAP_W] =
          adp_bank[(ERX_K_TAP0+index)*ERX_COEF_ACC_W+ERX_TAP_FRAC+:ERX_TAP_W];
    end

    for (index = 0; index < SLC_THRS; index = index + 1) begin : g_bank_thr
      assign slc_bank_thr[index*ERX_LVL_W+:ERX_LVL_W] =
          adp_bank[(ERX_K_THR0+index)*ERX_COEF_ACC_W+ERX_LVL_FRAC+:ERX_LVL_W];
    end

    for (index = 0; index < ERX_STATES; index = index + 1) begin : g_bank_lvl
      assign slc_bank_lvl[index*ERX_LVL_W+:ERX_LVL_W] =
          adp_bank[(ERX_K_LVL0+index)*ERX_COEF_ACC_W+ERX_LVL_FRAC+:ERX_LVL_W];
    end
  endgenerate

  assign slc_bank_alpha = adp_bank[ERX_K_ALPHA*ERX_COEF_ACC_W+ERX_ALPHA_FRAC+:ERX_ALPHA_W];

  // TAP AND CURSOR COPIES
  // Every copy loads A[b] at edge b + 1, so the products of block b in cycle
  // b + 1 use one bank. The main cursor is static outside IDLE, and block b
  // uses the value of cycle b.
  /* verilator lint_off UNUSEDSIGNAL */
  // m - 2 is 0..3 for every legal m.
  wire [ERX_MCUR_W-1:0] ffe_align_full_s0;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [FFE_ALIGN_W-1:0] ffe_align_s0;
  wire [FFE_GROUPS*FFE_TAPS_W-1:0] ffe_taps_s1;
  wire [FFE_GROUPS*FFE_ALIGN_W-1:0] ffe_align_s1;

  assign ffe_align_full_s0 = seq_main_cursor - ERX_MCUR_MIN[ERX_MCUR_W-1:0];
  assign ffe_align_s0 = ffe_align_full_s0[FFE_ALIGN_W-1:0];

  generate
    for (group = 0; group < FFE_GROUPS; group = group + 1) begin : g_replica
      erx_ffe_tap_replica u_replica (
          .clk          (clk),
          .rst_n        (rst_n),
          .soft_rst     (ffe_soft_rst_group[group]),
          .ffe_bank_taps(ffe_bank_taps),
          .ffe_align_s0 (ffe_align_s0),
          .ffe_taps_s1  (ffe_taps_s1[group*FFE_TAPS_W+:FFE_TAPS_W]),
          .ffe_align_s1 (ffe_align_s1[group*FFE_ALIGN_W+:FFE_ALIGN_W])
      );
    end
  endgenerate

  // SYMBOL SLICES
  wire [NSYM-1:0] ffe_sat_s4;

  generate
    for (sym = 0; sym < NSYM; sym = sym + 1) begin : g_symbol
      erx_ffe_symbol u_symbol (
          .clk         (clk),
          .ffe_span_s1 (ffe_line_s1[sym*ERX_X_W+:FFE_SPAN*ERX_X_W]),
          .ffe_align_s1(ffe_align_s1[(sym/FFE_GROUP)*FFE_ALIGN_W+:FFE_ALIGN_W]),
          .ffe_taps_s1 (ffe_taps_s1[(sym/FFE_GROUP)*FFE_TAPS_W+:FFE_TAPS_W]),
          .ffe_y_s5    (ffe_y[sym*ERX_Y_W+:ERX_Y_W]),
          .ffe_sat_s4  (ffe_sat_s4[sym])
      );
    end
  endgenerate

  // SATURATION COUNT
  wire [FFE_SAT_W-1:0] ffe_sat_sum_s4;

  erx_popcount #(
      .N      (NSYM),
      .COUNT_W(FFE_SAT_W)
  ) u_sat_count (
      .flags(ffe_sat_s4),
      .count(ffe_sat_sum_s4)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ffe_sat_count <= {FFE_COUNT_W{1'b0}};
    end else if (ffe_soft_rst || !ffe_valid_s4) begin
      ffe_sat_count <= {FFE_COUNT_W{1'b0}};
    end else begin
      ffe_sat_count <= {{(FFE_COUNT_W - FFE_SAT_W) {1'b0}}, ffe_sat_sum_s4};
    end
  end

  // SLICER
  erx_ffe_slicer #(
      .NSYM (NSYM),
      .GROUP(FFE_GROUP)
  ) u_slicer (
      .clk           (clk),
      .rst_n         (rst_n),
      .soft_rst      (ffe_soft_rst),
      .slc_bank_thr  (slc_bank_thr),
      .slc_bank_alpha(slc_bank_alpha),
      .slc_bank_lvl  (slc_bank_lvl),
      .ffe_y_valid   (ffe_y_valid),
      .ffe_y         (ffe_y),
      .slc_valid     (slc_valid),
      .slc_d         (slc_d),
      .slc_u         (slc_u),
      .slc_d_last    (slc_d_last),
      .slc_u_last    (slc_u_last)
  );

endmodule

`default_nettype wire
