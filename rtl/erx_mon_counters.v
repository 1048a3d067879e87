// Event counters of the lane and the counter snapshot registers.
`default_nettype none

module erx_mon_counters (
    clk,
    rst_n,
    soft_rst,
    csr_cnt_snap,
    csr_cnt_clr,
    ffe_sat_count,
    mlse_bm_sat_count,
    cdr_clamp_event,
    cdr_bound_event,
    adp_clip_count,
    adp_agc_event,
    hist_sat_event,
    prbs_bit_count,
    prbs_err_count,
    prbs_sat_reach,
    mon_counters,
    mon_prbs_bits,
    mon_prbs_errs,
    mon_cnt_sat,
    mon_sat_event
);
  `include "erx_params.vh"

  localparam integer EVENTS = 7;
  localparam integer INC_W = 8;  // widest per-cycle count
  localparam integer CLIP_W = 5;

  // Register order
  localparam integer EVT_FFE_SAT = 0;
  localparam integer EVT_BM_SAT = 1;
  localparam integer EVT_CDR_CLAMP = 2;
  localparam integer EVT_INT_BOUND = 3;
  localparam integer EVT_COEF_CLIP = 4;
  localparam integer EVT_AGC_LIMIT = 5;
  localparam integer EVT_HIST_SAT = 6;

  input wire clk;
  input wire rst_n;
  input wire soft_rst;
  input wire csr_cnt_snap;
  input wire csr_cnt_clr;
  input wire [INC_W-1:0] ffe_sat_count;
  input wire [INC_W-1:0] mlse_bm_sat_count;
  input wire cdr_clamp_event;
  input wire cdr_bound_event;
  input wire [CLIP_W-1:0] adp_clip_count;
  input wire adp_agc_event;
  input wire hist_sat_event;
  input wire [ERX_PRBS_CNT_W-1:0] prbs_bit_count;
  input wire [ERX_PRBS_CNT_W-1:0] prbs_err_count;
  input wire prbs_sat_reach;
  output reg [EVENTS*ERX_EVT_CNT_W-1:0] mon_counters;
  output reg [ERX_PRBS_CNT_W-1:0] mon_prbs_bits;
  output reg [ERX_PRBS_CNT_W-1:0] mon_prbs_errs;
  output reg mon_cnt_sat;
  output reg mon_sat_event;

  // EVENT INPUTS
  wire [EVENTS*INC_W-1:0] cnt_increment;

  assign cnt_increment[EVT_FFE_SAT*INC_W+:INC_W]   = ffe_sat_count;
  assign cnt_increment[EVT_BM_SAT*INC_W+:INC_W]    = mlse_bm_sat_count;
  assign cnt_increment[EVT_CDR_CLAMP*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, cdr_clamp_event};
  assign cnt_increment[EVT_INT_BOUND*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, cdr_bound_event};
  assign cnt_increment[EVT_COEF_CLIP*INC_W+:INC_W] = {{(INC_W - CLIP_W) {1'b0}}, adp_clip_count};
  assign cnt_increment[EVT_AGC_LIMIT*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, adp_agc_event};
  assign cnt_increment[EVT_HIST_SAT*INC_W+:INC_W]  = {{(INC_W - 1) {1'b0}}, hist_sat_event};

  // LIVE COUNTERS
  wire [EVENTS*ERX_EVT_CNT_W-1:0] cnt_live;
  wire [EVENTS-1:0] cnt_full;
  wire [EVENTS-1:0] cnt_reach;

  genvar event_index;
  generate
    for (event_index = 0; event_index < EVENTS; event_index = event_index + 1) begin : g_event
      erx_mon_event_counter #(
          .INC_W(INC_W)
      ) u_counter (
          .clk          (clk),
          .rst_n        (rst_n),
          .soft_rst     (soft_rst),
          .cnt_clear    (csr_cnt_clr),
          .cnt_increment(cnt_increment[event_index*INC_W+:INC_W]),
          .cnt_value    (cnt_live[event_index*ERX_EVT_CNT_W+:ERX_EVT_CNT_W]),
          .cnt_full     (cnt_full[event_index]),
          .cnt_reach    (cnt_reach[event_index])
      );
    end
  endgenerate

  // SATURATION STATUS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_cnt_sat   <= 1'b0;
      mon_sat_event <= 1'b0;
    end else if (soft_rst) begin
      mon_cnt_sat   <= 1'b0;
      mon_sat_event <= 1'b0;
    end else begin
      mon_cnt_sat   <= ~csr_cnt_clr & (|(cnt_full | cnt_reach));
      mon_sat_event <= (|cnt_reach) | prbs_sat_reach;
    end
  end

  // SNAPSHOT
  // The snapshot copies the counts of the current cycle, so a clear in the
  // same cycle acts after it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_counters  <= {(EVENTS * ERX_EVT_CNT_W) {1'b0}};
      mon_prbs_bits <= {ERX_PRBS_CNT_W{1'b0}};
      mon_prbs_errs <= {ERX_PRBS_CNT_W{1'b0}};
    end else if (soft_rst) begin
      mon_counters  <= {(EVENTS * ERX_EVT_CNT_W) {1'b0}};
      mon_prbs_bits <= {ERX_PRBS_CNT_W{1'b0}};
      mon_prbs_errs <= {ERX_PRBS_CNT_W{1'b0}};
    end else if (csr_cnt_snap) begin
      mon_counters  <= cnt_live;
      mon_prbs_bits <= prbs_bit_count;
      mon_prbs_errs <= prbs_err_count;
    end
  end

endmodule

`default_nettype wire
