// Delay line holding one symbol position's metrics until its last window.
`default_nettype none

module erx_mlse_delay #(
    parameter integer NREAD = 4,  // windows that read the position
    parameter [NREAD*32-1:0] READ_DEPTHS = {NREAD{32'd1}}  // cycles, read r in integer field r
) (
    clk,
    mlse_bm_in,
    mlse_taps
);
  /* verilator lint_off UNUSEDPARAM */
  // The shared include declares more than one module uses.
  `include "erx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BMV_W = ERX_STATES * ERX_STATES * ERX_BM_W;
  localparam integer DEPTH = max_depth(NREAD);

  input wire clk;
  input wire [BMV_W-1:0] mlse_bm_in;  // cycle b + 6
  output wire [NREAD*BMV_W-1:0] mlse_taps;

  function integer max_depth;
    input integer reads;
    integer r;
    begin
      max_depth = 0;
      for (r = 0; r < reads; r = r + 1) begin
        if (READ_DEPTHS[r*32+:32] > max_depth) begin
          max_depth = READ_DEPTHS[r*32+:32];
        end
      end
    end
  endfunction

  // SHIFT REGISTER
  // Entry d - 1 holds the metrics registered d cycles earlier. The line ends
  // at the deepest read.
  reg [DEPTH*BMV_W-1:0] mlse_line_q;

  genvar r;
  if (DEPTH > 1) begin : gen_shift
    always @(posedge clk) begin
      mlse_line_q <= {mlse_line_q[(DEPTH-1)*BMV_W-1:0], mlse_bm_in};
    end
  end else begin : gen_single
    always @(posedge clk) begin
      mlse_line_q <= mlse_bm_in;
    end
  end

  // TAPS
  for (r = 0; r < NREAD; r = r + 1) begin : gen_tap
    localparam integer D = READ_DEPTHS[r*32+:32];
    if (D == 0) begin : gen_direct
      assign mlse_taps[r*BMV_W+:BMV_W] = mlse_bm_in;
    end else begin : gen_delayed
      assign mlse_taps[r*BMV_W+:BMV_W] = mlse_line_q[(D-1)*BMV_W+:BMV_W];
    end
  end

endmodule

`default_nettype wire
