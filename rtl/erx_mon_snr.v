// MSE and SNR estimate from the detection error sums of the adaptation.
`default_nettype none

module erx_mon_snr (
    clk,
    rst_n,
    soft_rst,
    adp_err_valid,
    adp_snr_count,
    adp_snr_err,
    adp_snr_sig,
    snr_enable,
    snr_log2,
    mon_snr,
    mon_mse,
    mon_snr_event
);
  `include "erx_params.vh"
  `include "erx_regs.vh"

  localparam integer POS_IN_W = 8;
  localparam integer SUM_IN_W = ERX_SNR_SUM_W;
  localparam integer LOG2_CFG_W = ERX_MON_SNR_LOG2_W;
  localparam integer LOG2_MIN = ERX_MON_SNR_LOG2_MIN;
  localparam integer LOG2_MAX = ERX_MON_SNR_LOG2_MAX;
  localparam integer POS_W = LOG2_MAX + 2;
  localparam integer ACC_W = 44;  // e4^2 < 2^24 over at most 2^20 + 15 positions
  localparam integer LG_W = $clog2(ACC_W) + 6;
  localparam integer DIFF_W = LG_W + 1;
  localparam integer PROD_W = DIFF_W + 9;
  localparam integer MSE_W = 32;
  localparam integer SHIFT_W = $clog2(LOG2_MAX + 1);
  localparam integer SNR_ROUND = 128;
  localparam integer SNR_SHIFT = 8;
  localparam signed [ERX_SNR_W-1:0] SNR_TOP = {1'b0, {(ERX_SNR_W - 1) {1'b1}}};
  localparam signed [ERX_SNR_W-1:0] SNR_BOTTOM = {1'b1, {(ERX_SNR_W - 1) {1'b0}}};

  input wire clk;
  input wire rst_n;
  input wire soft_rst;
  input wire adp_err_valid;
  input wire [POS_IN_W-1:0] adp_snr_count;
  input wire [SUM_IN_W-1:0] adp_snr_err;
  input wire [SUM_IN_W-1:0] adp_snr_sig;
  input wire snr_enable;
  input wire [LOG2_CFG_W-1:0] snr_log2;
  output reg [ERX_SNR_W-1:0] mon_snr;
  output reg [MSE_W-1:0] mon_mse;
  output reg mon_snr_event;

  // MEASUREMENT LENGTH
  wire [SHIFT_W-1:0] snr_length = (snr_log2 < LOG2_MIN[LOG2_CFG_W-1:0]) ? LOG2_MIN[SHIFT_W-1:0] :
      (snr_log2 > LOG2_MAX[LOG2_CFG_W-1:0]) ? LOG2_MAX[SHIFT_W-1:0] : snr_log2[SHIFT_W-1:0];

  // ACCUMULATION
  reg [POS_W-1:0] snr_positions;
  reg [ACC_W-1:0] snr_err_acc;
  reg [ACC_W-1:0] snr_sig_acc;

  wire snr_take = snr_enable & adp_err_valid;
  wire [POS_W-1:0] snr_positions_next = snr_positions + {{(POS_W - POS_IN_W) {1'b0}}, adp_snr_count};
  wire [ACC_W-1:0] snr_err_next = snr_err_acc + {{(ACC_W - SUM_IN_W) {1'b0}}, adp_snr_err};
  wire [ACC_W-1:0] snr_sig_next = snr_sig_acc + {{(ACC_W - SUM_IN_W) {1'b0}}, adp_snr_sig};
  wire [POS_W-1:0] snr_length_mask = {POS_W{1'b1}} << snr_length;
  wire snr_finish = snr_take & (|(snr_positions_next & snr_length_mask));

  reg snr_done_s1;
  reg [ACC_W-1:0] snr_err_s1;
  reg [ACC_W-1:0] snr_sig_s1;
  reg [SHIFT_W-1:0] snr_length_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snr_positions <= {POS_W{1'b0}};
      snr_err_acc   <= {ACC_W{1'b0}};
      snr_sig_acc   <= {ACC_W{1'b0}};
      snr_done_s1   <= 1'b0;
    end else if (soft_rst || !snr_enable || snr_finish) begin
      snr_positions <= {POS_W{1'b0}};
      snr_err_acc   <= {ACC_W{1'b0}};
      snr_sig_acc   <= {ACC_W{1'b0}};
      snr_done_s1   <= snr_finish & ~soft_rst;
    end else begin
      snr_done_s1 <= 1'b0;
      if (snr_take) begin
        snr_positions <= snr_positions_next;
        snr_err_acc   <= snr_err_next;
        snr_sig_acc   <= snr_sig_next;
      end
    end
  end

  always @(posedge clk) begin
    if (snr_finish) begin
      snr_err_s1    <= snr_err_next;
      snr_sig_s1    <= snr_sig_next;
      snr_length_s1 <= snr_length;
    end
  end

  // LOGARITHMS AND MEAN SQUARED ERROR
  wire [LG_W-1:0] snr_err_log;
  wire [LG_W-1:0] snr_sig_log;
  wire snr_err_zero;
  wire snr_sig_zero;

  erx_mon_log2 #(
      .VALUE_W(ACC_W)
  ) u_err_log (
      .value     (snr_err_s1),
      .log_value (snr_err_log),
      .value_zero(snr_err_zero)
  );

  erx_mon_log2 #(
      .VALUE_W(ACC_W)
  ) u_sig_log (
      .value     (snr_sig_s1),
      .log_value (snr_sig_log),
      .value_zero(snr_sig_zero)
  );

  wire [ACC_W-1:0] snr_mse_wide = snr_err_s1 >> snr_length_s1;
  wire [MSE_W-1:0] snr_mse = (|snr_mse_wide[ACC_W-1:MSE_W]) ? {MSE_W{1'b1}} :
      snr_mse_wide[MSE_W-1:0];

  reg snr_done_s2;
  reg [LG_W-1:0] snr_err_log_s2;
  reg [LG_W-1:0] snr_sig_log_s2;
  reg snr_err_zero_s2;
  reg snr_sig_zero_s2;
  reg [MSE_W-1:0] snr_mse_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snr_done_s2 <= 1'b0;
    end else if (soft_rst) begin
      snr_done_s2 <= 1'b0;
    end else begin
      snr_done_s2 <= snr_done_s1;
    end
  end

  always @(posedge clk) begin
    snr_err_log_s2  <= snr_err_log;
    snr_sig_log_s2  <= snr_sig_log;
    snr_err_zero_s2 <= snr_err_zero;
    snr_sig_zero_s2 <= snr_sig_zero;
    snr_mse_s2      <= snr_mse;
  end

  // SNR IN 1/16 dB
  // 193 / 256 stands for 10 log10(2) / 4 on logarithms in 1/64 octaves.
  wire signed [DIFF_W-1:0] snr_log_diff = $signed(
      {1'b0, snr_sig_log_s2}
  ) - $signed(
      {1'b0, snr_err_log_s2}
  );
  wire signed [PROD_W-1:0] snr_scaled = $signed(
      ERX_SNR_MUL[PROD_W-1:0]
  ) * snr_log_diff + $signed(
      SNR_ROUND[PROD_W-1:0]
  );
  /* verilator lint_off UNUSEDSIGNAL */
  // S stays below 2^42, and N below 2^42 while S is 1, so the value lies in
  // -2026..2026 and its upper bits only repeat the sign.
  wire signed [PROD_W-1:0] snr_value = snr_scaled >>> SNR_SHIFT;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_snr       <= {ERX_SNR_W{1'b0}};
      mon_mse       <= {MSE_W{1'b0}};
      mon_snr_event <= 1'b0;
    end else if (soft_rst) begin
      mon_snr       <= {ERX_SNR_W{1'b0}};
      mon_mse       <= {MSE_W{1'b0}};
      mon_snr_event <= 1'b0;
    end else begin
      mon_snr_event <= snr_done_s2;
      if (snr_done_s2) begin
        mon_mse <= snr_mse_s2;
        if (snr_err_zero_s2) begin
          mon_snr <= SNR_TOP;
        end else if (snr_sig_zero_s2) begin
          mon_snr <= SNR_BOTTOM;
        end else begin
          mon_snr <= snr_value[ERX_SNR_W-1:0];
        end
      end
    end
  end

endmodule

`default_nettype wire
