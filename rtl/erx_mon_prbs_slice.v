// PRBS compare and error count over a slice of symbols.
`default_nettype none

module erx_mon_prbs_slice #(
    parameter integer SYMBOLS = 4
) (
    clk,
    rx_bits,
    expected_bits,
    prbs_errors_s1
);

  localparam integer BITS = 2 * SYMBOLS;
  localparam integer COUNT_W = $clog2(BITS + 1);

  input wire clk;
  input wire [BITS-1:0] rx_bits;
  input wire [BITS-1:0] expected_bits;
  output reg [COUNT_W-1:0] prbs_errors_s1;

  wire [BITS-1:0] error_bits = rx_bits ^ expected_bits;

  // POPULATION COUNT
  reg [COUNT_W-1:0] error_count;
  integer bit_index;

  always @* begin
    error_count = {COUNT_W{1'b0}};
    for (bit_index = 0; bit_index < BITS; bit_index = bit_index + 1) begin
      error_count = error_count + {{(COUNT_W - 1) {1'b0}}, error_bits[bit_index]};
    end
  end

  always @(posedge clk) begin
    prbs_errors_s1 <= error_count;
  end

endmodule

`default_nettype wire
