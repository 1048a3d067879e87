// Branch metrics, their delay line, validity and output register of the MLSE.
`default_nettype none

module erx_mlse_metric #(
    parameter integer NSYM = 128
) (
    clk,
    rst_n,
    soft_rst,
    ffe_y_valid,
    ffe_y,
    adp_bank,
    mlse_d_s24,
    mlse_window_bm,
    mlse_valid,
    mlse_d,
    mlse_bits,
    mlse_bm_sat_count
);
  /* verilator lint_off UNUSEDPARAM */
  // The shared include declares more than one module uses.
  `include "erx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // BUILD
  localparam integer SEG = (NSYM == 4) ? 4 : 8;
  localparam integer NWIN = NSYM / SEG;
  localparam integer STEPS = 2 * ERX_LEAD + SEG;
  localparam integer NSTG = STEPS / 2;
  localparam integer WLO = (ERX_LEAD + NSYM - 1) / NSYM;
  localparam integer NREAD = STEPS / SEG;  // windows that read each symbol

  // The first stage of the window of block b takes its inputs in cycle
  // b + START, so that the output register is loaded at edge b + 25 in every
  // build. At NSYM = 8 this is one cycle before the metrics of block b + 2 are
  // present, which is safe because block b + 2 is first read by step 28.
  localparam integer START = ERX_LAT_BITS - 2 - NSTG;

  localparam integer BRANCHES = ERX_STATES * ERX_STATES;
  localparam integer BMV_W = BRANCHES * ERX_BM_W;
  localparam integer COEF_W = ERX_ALPHA_W + ERX_STATES * ERX_LVL4_W;  // alpha and L4
  localparam integer BANK_DELAY = ERX_LAT_Y - 1;
  localparam integer PRODUCT_W = ERX_ALPHA_W + 1 + ERX_LVL4_W;
  localparam integer VALID_DELAY = ERX_LAT_BITS - ERX_LAT_Y - WLO;
  localparam integer COUNT_W = 8;
  localparam integer BM_GROUP = (NSYM < 16) ? NSYM : 16;  // symbols per E copy
  localparam integer BM_GROUPS = NSYM / BM_GROUP;

  input wire clk;
  input wire rst_n;
  input wire soft_rst;
  input wire ffe_y_valid;  // cycle b + 5
  input wire [ERX_Y_W*NSYM-1:0] ffe_y;  // cycle b + 5
  /* verilator lint_off UNUSEDSIGNAL */
  // Only alpha and the four levels are read, alpha without its fraction.
  input wire [ERX_BANK_W-1:0] adp_bank;  // A[c]
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [ERX_D_W*NSYM-1:0] mlse_d_s24;  // segment decisions, cycle b + 24
  output wire [NWIN*STEPS*BMV_W-1:0] mlse_window_bm;  // metrics of step s of window w in field w * STEPS + s
  output wire mlse_valid;  // cycle b + 25
  output reg [ERX_D_W*NSYM-1:0] mlse_d;  // cycle b + 25
  output reg [ERX_D_W*NSYM-1:0] mlse_bits;  // cycle b + 25
  output reg [COUNT_W-1:0] mlse_bm_sat_count;  // cycle b + 6

  // READ MAP
  // Step s of window w reads one symbol of y-block b + read_block(w, s), at
  // slice read_slice(w, s), read_depth(w, s) cycles after its metrics were
  // registered. The r-th window to read a slice does so at a step s with
  // s / SEG = r.
  function integer read_block;
    input integer w;
    input integer s;
    begin
      read_block = (SEG * w - ERX_LEAD + s + WLO * NSYM) / NSYM - WLO;
    end
  endfunction

  function integer read_slice;
    input integer w;
    input integer s;
    begin
      read_slice = SEG * w - ERX_LEAD + s - NSYM * read_block(w, s);
    end
  endfunction

  function integer read_depth;
    input integer w;
    input integer s;
    begin
      read_depth = START + s / 2 - read_block(w, s) - ERX_LAT_BM;
    end
  endfunction

  function [NREAD*32-1:0] slice_depths;
    input integer i;
    integer r;
    integer s;
    integer w;
    begin
      slice_depths = {NREAD * 32{1'b0}};
      for (r = 0; r < NREAD; r = r + 1) begin
        s = (i + ERX_LEAD) % SEG + r * SEG;
        for (w = 0; w < NWIN; w = w + 1) begin
          if (read_slice(w, s) == i) begin
            slice_depths[r*32+:32] = read_depth(w, s);
          end
        end
      end
    end
  endfunction

  // BANK DELAY
  // A[b] reaches cycle b + 4, where the expected levels of block b are formed.
  wire [COEF_W-1:0] mlse_coef_s0;
  reg [BANK_DELAY*COEF_W-1:0] mlse_coef_q;
  wire [COEF_W-1:0] mlse_coef_s4 = mlse_coef_q[(BANK_DELAY-1)*COEF_W+:COEF_W];

  assign mlse_coef_s0[ERX_ALPHA_W-1:0] =
      adp_bank[ERX_K_ALPHA*ERX_COEF_ACC_W+ERX_ALPHA_FRAC+:ERX_ALPHA_W];

  genvar i;
  genvar p;
  genvar c;
  genvar w;
  genvar s;
  genvar g;
  for (i = 0; i < ERX_STATES; i = i + 1) begin : gen_level
    assign mlse_coef_s0[ERX_ALPHA_W+i*ERX_LVL4_W+:ERX_LVL4_W] =
        adp_bank[(ERX_K_LVL0+i)*ERX_COEF_ACC_W+ERX_LVL4_DROP+:ERX_LVL4_W];
  end

  always @(posedge clk) begin
    mlse_coef_q <= {mlse_coef_q[(BANK_DELAY-1)*COEF_W-1:0], mlse_coef_s0};
  end

  // EXPECTED LEVELS
  // AL4_p = (alpha * L4_p + 32) >>> 6 and E4(p, c) = L4_c + AL4_p, in 1/4 y
  // units, formed in cycle b + 4.
  wire [ERX_ALPHA_W-1:0] mlse_alpha_s4 = mlse_coef_s4[ERX_ALPHA_W-1:0];
  wire [ERX_STATES*ERX_E4_W-1:0] mlse_al_s4;
  wire [BRANCHES*ERX_E4_W-1:0] mlse_expected_s4;

  for (p = 0; p < ERX_STATES; p = p + 1) begin : gen_al
    wire signed [ERX_LVL4_W-1:0] mlse_level = mlse_coef_s4[ERX_ALPHA_W+p*ERX_LVL4_W+:ERX_LVL4_W];
    wire signed [PRODUCT_W-1:0] mlse_product = $signed({1'b0, mlse_alpha_s4}) * mlse_level;
    /* verilator lint_off UNUSEDSIGNAL */
    // The bits below the rounding point are dropped.
    wire [PRODUCT_W-1:0] mlse_rounded = mlse_product + (1 << (ERX_ALPHA_SH - 1));
    /* verilator lint_on UNUSEDSIGNAL */
    assign mlse_al_s4[p*ERX_E4_W+:ERX_E4_W] = mlse_rounded[PRODUCT_W-1:ERX_ALPHA_SH];
  end

  for (c = 0; c < ERX_STATES; c = c + 1) begin : gen_expected_state
    wire [ERX_LVL4_W-1:0] mlse_level = mlse_coef_s4[ERX_ALPHA_W+c*ERX_LVL4_W+:ERX_LVL4_W];
    for (p = 0; p < ERX_STATES; p = p + 1) begin : gen_expected
      assign mlse_expected_s4[(c*ERX_STATES+p)*ERX_E4_W+:ERX_E4_W] =
          {mlse_level[ERX_LVL4_W-1], mlse_level} + mlse_al_s4[p*ERX_E4_W+:ERX_E4_W];
    end
  end

  // EXPECTED LEVEL COPIES
  // Every E bit feeds a subtractor in each symbol, so the register is
  // replicated per group of symbols to bound its fan-out.
  wire [BM_GROUPS*BRANCHES*ERX_E4_W-1:0] mlse_expected_s5;

  for (g = 0; g < BM_GROUPS; g = g + 1) begin : gen_expected_copy
    erx_mlse_expected_copy u_copy (
        .clk             (clk),
        .mlse_expected_s4(mlse_expected_s4),
        .mlse_expected_s5(mlse_expected_s5[g*BRANCHES*ERX_E4_W+:BRANCHES*ERX_E4_W])
    );
  end

  // BRANCH METRICS
  wire [NSYM*BMV_W-1:0] mlse_bm_s6;
  wire [NSYM-1:0] mlse_sat_s5;

  for (i = 0; i < NSYM; i = i + 1) begin : gen_bm
    erx_mlse_bm u_bm (
        .clk          (clk),
        .mlse_y       (ffe_y[i*ERX_Y_W+:ERX_Y_W]),
        .mlse_expected(mlse_expected_s5[(i/BM_GROUP)*BRANCHES*ERX_E4_W+:BRANCHES*ERX_E4_W]),
        .mlse_bm_q    (mlse_bm_s6[i*BMV_W+:BMV_W]),
        .mlse_bm_sat  (mlse_sat_s5[i])
    );
  end

  // SATURATION COUNT
  wire [COUNT_W-1:0] mlse_sat_sum_s5;

  erx_popcount #(
      .N      (NSYM),
      .COUNT_W(COUNT_W)
  ) u_sat_count (
      .flags(mlse_sat_s5),
      .count(mlse_sat_sum_s5)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mlse_bm_sat_count <= {COUNT_W{1'b0}};
    end else if (soft_rst || !ffe_y_valid) begin
      mlse_bm_sat_count <= {COUNT_W{1'b0}};
    end else begin
      mlse_bm_sat_count <= mlse_sat_sum_s5;
    end
  end

  // METRIC DELAY LINE
  wire [NSYM*NREAD*BMV_W-1:0] mlse_taps;

  for (i = 0; i < NSYM; i = i + 1) begin : gen_delay
    erx_mlse_delay #(
        .NREAD      (NREAD),
        .READ_DEPTHS(slice_depths(i))
    ) u_delay (
        .clk       (clk),
        .mlse_bm_in(mlse_bm_s6[i*BMV_W+:BMV_W]),
        .mlse_taps (mlse_taps[i*NREAD*BMV_W+:NREAD*BMV_W])
    );
  end

  // WINDOW TAPS
  for (w = 0; w < NWIN; w = w + 1) begin : gen_window_taps
    for (s = 0; s < STEPS; s = s + 1) begin : gen_step
      localparam integer TAP = read_slice(w, s) * NREAD + s / SEG;
      assign mlse_window_bm[(w*STEPS+s)*BMV_W+:BMV_W] = mlse_taps[TAP*BMV_W+:BMV_W];
    end
  end

  // VALIDITY
  // Block b is valid when y-blocks b - WLO .. b + WLO are, known in cycle
  // b + WLO + 5.
  reg [2*WLO-1:0] mlse_y_valid_hist;
  reg [VALID_DELAY-1:0] mlse_valid_pipe;
  wire mlse_block_valid = ffe_y_valid & (&mlse_y_valid_hist);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mlse_y_valid_hist <= {2 * WLO{1'b0}};
      mlse_valid_pipe   <= {VALID_DELAY{1'b0}};
    end else if (soft_rst) begin
      mlse_y_valid_hist <= {2 * WLO{1'b0}};
      mlse_valid_pipe   <= {VALID_DELAY{1'b0}};
    end else begin
      mlse_y_valid_hist <= {mlse_y_valid_hist[2*WLO-2:0], ffe_y_valid};
      mlse_valid_pipe   <= {mlse_valid_pipe[VALID_DELAY-2:0], mlse_block_valid};
    end
  end

  assign mlse_valid = mlse_valid_pipe[VALID_DELAY-1];

  // OUTPUT REGISTER
  // Gray code: index 0, 1, 2, 3 gives 00, 01, 11, 10, first bit at bus bit 2i.
  for (i = 0; i < NSYM; i = i + 1) begin : gen_output
    wire [ERX_D_W-1:0] mlse_symbol = mlse_d_s24[i*ERX_D_W+:ERX_D_W];
    always @(posedge clk) begin
      mlse_d[i*ERX_D_W+:ERX_D_W] <= mlse_symbol;
      mlse_bits[i*ERX_D_W]       <= mlse_symbol[1];
      mlse_bits[i*ERX_D_W+1]     <= mlse_symbol[1] ^ mlse_symbol[0];
    end
  end

endmodule

`default_nettype wire
