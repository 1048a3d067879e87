// Carry-save adder row that reduces three addends to a sum and a carry.
`default_nettype none

module erx_cdr_csa #(
    parameter integer WIDTH = 27
) (
    input  wire [WIDTH-1:0] csa_a,
    input  wire [WIDTH-1:0] csa_b,
    input  wire [WIDTH-1:0] csa_c,
    output wire [WIDTH-1:0] csa_sum,
    output wire [WIDTH-1:0] csa_carry
);

  wire [WIDTH-1:0] csa_majority;

  assign csa_sum      = csa_a ^ csa_b ^ csa_c;
  assign csa_majority = (csa_a & csa_b) | (csa_a & csa_c) | (csa_b & csa_c);

  // the carry out of the top bit is dropped, so the tree works modulo 2^WIDTH
  assign csa_carry    = csa_majority << 1;

endmodule

`default_nettype wire
