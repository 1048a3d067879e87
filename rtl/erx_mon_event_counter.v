// Saturating event counter that adds a per-cycle count.
`default_nettype none

module erx_mon_event_counter #(
    parameter integer INC_W = 8
) (
    clk,
    rst_n,
    soft_rst,
    cnt_clear,
    cnt_increment,
    cnt_value,
    cnt_full,
    cnt_reach
);

  `include "erx_params.vh"

  input wire clk;
  input wire rst_n;
  input wire soft_rst;
  input wire cnt_clear;
  input wire [INC_W-1:0] cnt_increment;
  output reg [ERX_EVT_CNT_W-1:0] cnt_value;
  output wire cnt_full;
  output wire cnt_reach;

  wire [ERX_EVT_CNT_W:0] cnt_sum = {1'b0, cnt_value} +
      {{(ERX_EVT_CNT_W + 1 - INC_W) {1'b0}}, cnt_increment};
  wire cnt_overflow = cnt_sum[ERX_EVT_CNT_W];

  // Events of the clearing cycle count after the clear, so none is lost
  // between a snapshot and a clear.
  assign cnt_full  = &cnt_value;
  assign cnt_reach = ~cnt_clear & ~cnt_full & (cnt_overflow | (&cnt_sum[ERX_EVT_CNT_W-1:0]));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_value <= {ERX_EVT_CNT_W{1'b0}};
    end else if (soft_rst) begin
      cnt_value <= {ERX_EVT_CNT_W{1'b0}};
    end else if (cnt_clear) begin
      cnt_value <= {{(ERX_EVT_CNT_W - INC_W) {1'b0}}, cnt_increment};
    end else if (cnt_overflow) begin
      cnt_value <= {ERX_EVT_CNT_W{1'b1}};
    end else begin
      cnt_value <= cnt_sum[ERX_EVT_CNT_W-1:0];
    end
  end

endmodule

`default_nettype wire
