// Interrupt raw, enable and output registers of a register file.

`default_nettype none

module erx_irq_reg #(
    parameter integer IRQ_W = 3
) (
    clk,
    rst_n,
    irq_set,
    irq_clear,
    irq_enable_write,
    irq_enable_data,
    irq_raw,
    irq_enable,
    irq
);

  input wire clk;
  input wire rst_n;
  input wire [IRQ_W-1:0] irq_set;  // event pulses
  input wire [IRQ_W-1:0] irq_clear;  // W1C bits of a completed write
  input wire irq_enable_write;
  input wire [IRQ_W-1:0] irq_enable_data;
  output wire [IRQ_W-1:0] irq_raw;
  output wire [IRQ_W-1:0] irq_enable;
  output wire irq;

  reg  [IRQ_W-1:0] irq_raw_q;
  reg  [IRQ_W-1:0] irq_enable_q;
  reg              irq_q;

  wire [IRQ_W-1:0] irq_raw_d;
  wire [IRQ_W-1:0] irq_enable_d;

  // A set wins over a clear at the same edge, so no event is lost.
  assign irq_raw_d = (irq_raw_q & ~irq_clear) | irq_set;
  assign irq_enable_d = irq_enable_write ? irq_enable_data : irq_enable_q;

  // irq is loaded from the next raw and enable values, so it equals the OR of IRQ_STATUS
  // in every cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_raw_q    <= {IRQ_W{1'b0}};
      irq_enable_q <= {IRQ_W{1'b0}};
      irq_q        <= 1'b0;
    end else begin
      irq_raw_q    <= irq_raw_d;
      irq_enable_q <= irq_enable_d;
      irq_q        <= |(irq_raw_d & irq_enable_d);
    end
  end

  assign irq_raw = irq_raw_q;
  assign irq_enable = irq_enable_q;
  assign irq = irq_q;

endmodule

`default_nettype wire
