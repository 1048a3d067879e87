// Registered copy of the soft reset for one unit or group of registers.
`default_nettype none

module erx_soft_rst_pipe #(
    parameter integer STAGES = 1
) (
    clk,
    rst_n,
    soft_rst_in,
    soft_rst_out
);
  input wire clk;
  input wire rst_n;
  input wire soft_rst_in;
  output wire soft_rst_out;

  reg [STAGES-1:0] soft_rst_q;
  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soft_rst_q <= {STAGES{1'b0}};
    end else begin
      soft_rst_q[0] <= soft_rst_in;
      for (stage = 1; stage < STAGES; stage = stage + 1) begin
        soft_rst_q[stage] <= soft_rst_q[stage-1];
      end
    end
  end

  assign soft_rst_out = soft_rst_q[STAGES-1];

endmodule

`default_nettype wire
