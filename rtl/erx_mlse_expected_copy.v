// One copy of the expected-level register, shared by a group of branch-metric slices.
`default_nettype none

module erx_mlse_expected_copy (
    clk,
    mlse_expected_s4,
    mlse_expected_s5
);
  /* verilator lint_off UNUSEDPARAM */
  // The shared include declares more than one module uses.
  `include "erx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BRANCHES = ERX_STATES * ERX_STATES;

  input wire clk;
  input wire [BRANCHES*ERX_E4_W-1:0] mlse_expected_s4;
  output reg [BRANCHES*ERX_E4_W-1:0] mlse_expected_s5;

  always @(posedge clk) begin
    mlse_expected_s5 <= mlse_expected_s4;
  end

endmodule

`default_nettype wire
