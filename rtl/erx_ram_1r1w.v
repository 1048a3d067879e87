// Histogram RAM wrapper with one read and one write port on the lane clock.
`default_nettype none

module erx_ram_1r1w (
    clk,
    rd_en,
    rd_addr,
    rd_data,
    wr_en,
    wr_addr,
    wr_data
);
  `include "erx_params.vh"

  localparam integer ADDR_W = $clog2(ERX_HIST_WORDS);

  input wire clk;
  input wire rd_en;
  input wire [ADDR_W-1:0] rd_addr;
  output wire [ERX_HIST_RAM_W-1:0] rd_data;
  input wire wr_en;
  input wire [ADDR_W-1:0] wr_addr;
  input wire [ERX_HIST_RAM_W-1:0] wr_data;

`ifdef ERX_ASAP7_MACRO

  // ASAP7 REGISTER FILE MACRO
  fakeregfile_128x64 u_macro (
      .rclk     (clk),
      .ren_in   (rd_en),
      .raddr_in (rd_addr),
      .rdata_out(rd_data),
      .wclk     (clk),
      .wen_in   (wr_en),
      .waddr_in (wr_addr),
      .wdata_in (wr_data),
      .wmask_in ({ERX_HIST_RAM_W{1'b1}})
  );

`else

  // BEHAVIORAL MODEL
  // A read of the word written at the same edge returns the old word here.
  // The macro leaves that case undefined, so no caller may depend on it.
  reg [ERX_HIST_RAM_W-1:0] ram_array[0:ERX_HIST_WORDS-1];
  reg [ERX_HIST_RAM_W-1:0] ram_rd_data;

  always @(posedge clk) begin
    if (wr_en) begin
      ram_array[wr_addr] <= wr_data;
    end
  end

  always @(posedge clk) begin
    if (rd_en) begin
      ram_rd_data <= ram_array[rd_addr];
    end
  end

  assign rd_data = ram_rd_data;

`endif

endmodule

`default_nettype wire
