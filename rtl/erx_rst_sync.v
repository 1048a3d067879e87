// Reset synchronizer: asserts asynchronously, releases on the second clock edge.
`default_nettype none

module erx_rst_sync (
    input  wire clk,
    input  wire rst_n,
    output wire rst_n_sync
);

  reg meta_q;
  reg release_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_q    <= 1'b0;
      release_q <= 1'b0;
    end else begin
      meta_q    <= 1'b1;
      release_q <= meta_q;
    end
  end

  assign rst_n_sync = release_q;

endmodule

`default_nettype wire
