// Register delay line for pipeline data, without reset.
`default_nettype none

module erx_adapt_delay #(
    parameter integer WIDTH = 1,
    parameter integer DEPTH = 1   // at least 1
) (
    clk,
    delay_in,
    delay_out
);
  input wire clk;
  input wire [WIDTH-1:0] delay_in;
  output wire [WIDTH-1:0] delay_out;

  reg [WIDTH*DEPTH-1:0] delay_line;

  generate
    if (DEPTH == 1) begin : g_single
      always @(posedge clk) begin
        delay_line <= delay_in;
      end
    end else begin : g_chain
      always @(posedge clk) begin
        delay_line <= {delay_line[WIDTH*(DEPTH-1)-1:0], delay_in};
      end
    end
  endgenerate

  assign delay_out = delay_line[WIDTH*DEPTH-1-:WIDTH];

endmodule

`default_nettype wire
