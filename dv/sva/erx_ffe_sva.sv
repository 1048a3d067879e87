module erx_ffe_sva #(
    parameter int NSYM = 128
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
    slc_u_last,
    ffe_taps_s1
);
  /* verilator lint_off UNUSEDPARAM */
  // Shared header, most of its names belong to other units.
  `include "erx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int FFE_GROUPS = (NSYM < 16) ? 1 : NSYM / 16;
  localparam int FFE_HIST = (ERX_TAPS - 1 + NSYM - 1) / NSYM;
  localparam int TAPS_W = ERX_TAPS * ERX_TAP_W;
  localparam int MCUR_TOP = (NSYM < ERX_MCUR_MAX) ? NSYM : ERX_MCUR_MAX;
  localparam int DEPTH = FFE_HIST + 8;  // cycles of history the checks read
  localparam int WORDS = FFE_HIST + 2;

  input logic clk;
  input logic rst_n;
  input logic soft_rst;
  input logic adc_valid;
  input logic [NSYM*ERX_X_W-1:0] adc_data;
  input logic [ERX_BANK_W-1:0] adp_bank;
  input logic [ERX_MCUR_W-1:0] seq_main_cursor;
  input logic cap_valid;
  input logic [NSYM*ERX_X_W-1:0] cap_data;
  input logic ffe_y_valid;
  input logic [NSYM*ERX_Y_W-1:0] ffe_y;
  input logic [7:0] ffe_sat_count;
  input logic slc_valid;
  input logic [NSYM*ERX_D_W-1:0] slc_d;
  input logic [NSYM*ERX_U_W-1:0] slc_u;
  input logic [ERX_D_W-1:0] slc_d_last;
  input logic [ERX_U_W-1:0] slc_u_last;
  input logic [FFE_GROUPS*TAPS_W-1:0] ffe_taps_s1;

  // HISTORY
  // hist[d] holds the value of cycle c - 1 - d.
  logic [NSYM*ERX_X_W-1:0] cap_data_hist                                    [DEPTH];
  logic                    cap_valid_hist                                   [DEPTH];
  logic [  ERX_BANK_W-1:0] bank_hist                                        [DEPTH];
  logic [  ERX_MCUR_W-1:0] mcur_hist                                        [DEPTH];
  logic [NSYM*ERX_Y_W-1:0] y_hist                                           [DEPTH];
  logic                    y_valid_hist                                     [DEPTH];
  logic [     ERX_D_W-1:0] slc_d_prev;  // last symbol of the previous cycle
  logic [     ERX_U_W-1:0] slc_u_prev;
  logic [NSYM*ERX_X_W-1:0] adc_data_hist;
  logic                    adc_valid_hist;
  int                      settled;  // cycles since the last reset edge

  always_ff @(posedge clk) begin
    cap_data_hist[0] <= cap_data;
    cap_valid_hist[0] <= cap_valid;
    bank_hist[0] <= adp_bank;
    mcur_hist[0] <= seq_main_cursor;
    y_hist[0] <= ffe_y;
    y_valid_hist[0] <= ffe_y_valid;
    slc_d_prev <= slc_d[(NSYM-1)*ERX_D_W+:ERX_D_W];
    slc_u_prev <= slc_u[(NSYM-1)*ERX_U_W+:ERX_U_W];
    adc_data_hist <= adc_data;
    adc_valid_hist <= adc_valid;
    for (int d = 1; d < DEPTH; d++) begin
      cap_data_hist[d] <= cap_data_hist[d-1];
      cap_valid_hist[d] <= cap_valid_hist[d-1];
      bank_hist[d] <= bank_hist[d-1];
      mcur_hist[d] <= mcur_hist[d-1];
      y_hist[d] <= y_hist[d-1];
      y_valid_hist[d] <= y_valid_hist[d-1];
    end
  end

  // The checks run from the first edge after rst_n rises. A copy of rst_n is
  // used for disable iff, so rst_n only drives asynchronous resets.
  logic live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live <= 1'b0;
    else live <= 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) settled <= 0;
    else if (soft_rst) settled <= 0;
    else if (settled < DEPTH) settled <= settled + 1;
  end

  // BANK FIELDS
  /* verilator lint_off UNUSEDSIGNAL */
  // Each accessor reads one field of the bank.
  function automatic logic signed [ERX_TAP_W-1:0] bank_tap(logic [ERX_BANK_W-1:0] bank, int j);
    return bank[(ERX_K_TAP0+j)*ERX_COEF_ACC_W+ERX_TAP_FRAC+:ERX_TAP_W];
  endfunction

  function automatic logic signed [ERX_LVL_W-1:0] bank_thr(logic [ERX_BANK_W-1:0] bank, int j);
    return bank[(ERX_K_THR0+j)*ERX_COEF_ACC_W+ERX_LVL_FRAC+:ERX_LVL_W];
  endfunction

  function automatic logic signed [ERX_LVL_W-1:0] bank_lvl(logic [ERX_BANK_W-1:0] bank, int j);
    return bank[(ERX_K_LVL0+j)*ERX_COEF_ACC_W+ERX_LVL_FRAC+:ERX_LVL_W];
  endfunction

  function automatic int bank_alpha(logic [ERX_BANK_W-1:0] bank);
    return int'(bank[ERX_K_ALPHA*ERX_COEF_ACC_W+ERX_ALPHA_FRAC+:ERX_ALPHA_W]);
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // REFERENCE FFE
  // In cycle b + 5: word b + 1 is cap_data_hist[3], word b - h is
  // cap_data_hist[4 + h], A[b] is bank_hist[4] and m of cycle b, which the
  // FFE's own copy holds in cycle b + 1, is mcur_hist[4].
  logic [NSYM*ERX_Y_W-1:0] y_ref;
  int                      sat_ref;
  logic                    y_valid_ref;

  always_comb begin
    logic signed [ERX_X_W-1:0] samples[WORDS*NSYM];
    int m;
    y_ref   = '0;
    sat_ref = 0;
    for (int w = 0; w < WORDS; w++) begin
      for (int i = 0; i < NSYM; i++) begin
        samples[w*NSYM+i] = cap_data_hist[4+FFE_HIST-w][i*ERX_X_W+:ERX_X_W];
      end
    end
    m = int'(mcur_hist[4]);
    for (int i = 0; i < NSYM; i++) begin
      int acc;
      int y;
      acc = 0;
      for (int j = 0; j < ERX_TAPS; j++) begin
        int pos;
        pos = FFE_HIST * NSYM + i + m - j;
        if (pos < WORDS * NSYM) begin
          acc += int'(samples[pos]) * int'(bank_tap(bank_hist[4], j));
        end
      end
      y = (acc + (1 << (ERX_FFE_SHIFT - 1))) >>> ERX_FFE_SHIFT;
      if (y > ERX_Y_MAX) begin
        y = ERX_Y_MAX;
        sat_ref++;
      end else if (y < ERX_Y_MIN) begin
        y = ERX_Y_MIN;
        sat_ref++;
      end
      y_ref[i*ERX_Y_W+:ERX_Y_W] = ERX_Y_W'(y);
    end
    y_valid_ref = 1'b1;
    for (int w = 0; w < WORDS; w++) y_valid_ref &= cap_valid_hist[3+w];
  end

  // REFERENCE SLICER
  // Plain symbol-by-symbol slicing of y-block b in cycle b + 7, with A[b]
  // from bank_hist[6] and the carry from slc_d_last and slc_u_last.
  logic [NSYM*ERX_D_W-1:0] slc_d_ref;
  logic [NSYM*ERX_U_W-1:0] slc_u_ref;

  always_comb begin
    int alpha;
    int al[ERX_STATES];
    logic [ERX_D_W-1:0] prev;
    alpha = bank_alpha(bank_hist[6]);
    for (int p = 0; p < ERX_STATES; p++) begin
      al[p] = (alpha * int'(bank_lvl(bank_hist[6], p)) + (1 << (ERX_ALPHA_SH - 1))) >>>
          ERX_ALPHA_SH;
    end
    prev = slc_d_last;
    slc_d_ref = '0;
    slc_u_ref = '0;
    for (int i = 0; i < NSYM; i++) begin
      int y;
      int d;
      y = int'($signed(y_hist[1][i*ERX_Y_W+:ERX_Y_W]));
      d = 0;
      for (int j = 0; j < ERX_STATES - 1; j++) begin
        if (y >= int'(bank_thr(bank_hist[6], j)) + al[prev]) d++;
      end
      slc_d_ref[i*ERX_D_W+:ERX_D_W] = ERX_D_W'(d);
      slc_u_ref[i*ERX_U_W+:ERX_U_W] = ERX_U_W'(y - al[prev]);
      prev = ERX_D_W'(d);
    end
  end

  // CAPTURE
  a_cap_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !live) !cap_valid |-> cap_data == '0);

  a_cap_word :
  assert property (@(posedge clk) disable iff (!rst_n || !live) (settled >= 1 && cap_valid) |->
      cap_data == adc_data_hist && adc_valid_hist);

  a_cap_taken :
  assert property (@(posedge clk) disable iff (!rst_n || !live) (settled >= 1 && adc_valid_hist) |->
      cap_valid);

  a_main_cursor :
  assert property (@(posedge clk) disable iff (!rst_n || !live)
      int'(seq_main_cursor) >= ERX_MCUR_MIN && int'(seq_main_cursor) <= MCUR_TOP);

  // TAP COPIES
  for (genvar g = 1; g < FFE_GROUPS; g++) begin : g_copy
    a_copy_equal :
    assert property (@(posedge clk) disable iff (!rst_n || !live)
        ffe_taps_s1[g*TAPS_W+:TAPS_W] == ffe_taps_s1[0+:TAPS_W]);
  end

  for (genvar j = 0; j < ERX_TAPS; j++) begin : g_copy_bank
    logic signed [ERX_TAP_W-1:0] copy_tap;

    assign copy_tap = ffe_taps_s1[j*ERX_TAP_W+:ERX_TAP_W];

    a_copy_bank :
    assert property (@(posedge clk) disable iff (!rst_n || !live) settled >= 1 |-> copy_tap == bank_tap(
        bank_hist[0], j
    ));
  end

  // FFE OUTPUT
  a_y_valid_inputs :
  assert property (@(posedge clk) disable iff (!rst_n || !live) ffe_y_valid |-> y_valid_ref);

  a_y_valid_settled :
  assert property (@(posedge clk) disable iff (!rst_n || !live) settled >= DEPTH |->
      ffe_y_valid == y_valid_ref);

  a_y_value :
  assert property (@(posedge clk) disable iff (!rst_n || !live) ffe_y_valid |-> ffe_y == y_ref);

  for (genvar i = 0; i < NSYM; i++) begin : g_y_range
    logic signed [ERX_Y_W-1:0] y_symbol;

    assign y_symbol = ffe_y[i*ERX_Y_W+:ERX_Y_W];

    a_y_range :
    assert property (@(posedge clk) disable iff (!rst_n || !live)
        int'(y_symbol) >= ERX_Y_MIN && int'(y_symbol) <= ERX_Y_MAX);
  end

  a_sat_count :
  assert property (@(posedge clk) disable iff (!rst_n || !live)
      int'(ffe_sat_count) == (ffe_y_valid ? sat_ref : 0));

  // SLICER
  a_slc_valid_inputs :
  assert property (@(posedge clk) disable iff (!rst_n || !live) slc_valid |->
      y_valid_hist[1] && y_valid_hist[2]);

  a_slc_valid_settled :
  assert property (@(posedge clk) disable iff (!rst_n || !live) settled >= DEPTH |->
      slc_valid == (y_valid_hist[1] && y_valid_hist[2]));

  a_slc_carry_d :
  assert property (@(posedge clk) disable iff (!rst_n || !live) settled >= DEPTH |->
      slc_d_last == (y_valid_hist[2] ? slc_d_prev : '0));

  a_slc_carry_u :
  assert property (@(posedge clk) disable iff (!rst_n || !live) settled >= DEPTH |->
      slc_u_last == (y_valid_hist[2] ? slc_u_prev : '0));

  a_slc_carry_invalid :
  assert property (@(posedge clk) disable iff (!rst_n || !live) !y_valid_hist[2] |->
      slc_d_last == '0 && slc_u_last == '0);

  a_slc_decision :
  assert property (@(posedge clk) disable iff (!rst_n || !live) slc_valid |-> slc_d == slc_d_ref);

  a_slc_u :
  assert property (@(posedge clk) disable iff (!rst_n || !live) slc_valid |-> slc_u == slc_u_ref);

endmodule
