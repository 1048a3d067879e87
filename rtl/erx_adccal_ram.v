// Slice RAM of the calibration block, an estimate half and a state half read together.
`default_nettype none

module erx_adccal_ram #(
    parameter integer NSLICE = 128
) (
    clk,
    rd_en,
    rd_slice,
    rd_data,
    est_wr_en,
    est_wr_slice,
    est_wr_data,
    est_wr_mask,
    state_wr_en,
    state_wr_slice,
    state_wr_data,
    state_wr_mask
);

  `include "erx_adccal_params.vh"

  localparam integer SW = $clog2(NSLICE);
  localparam integer EST_W = ERX_ADCCAL_EST_WORD_W;
  localparam integer STATE_W = ERX_ADCCAL_STATE_WORD_W;

  input wire clk;
  input wire rd_en;
  input wire [SW-1:0] rd_slice;
  output wire [ERX_ADCCAL_WORD_W-1:0] rd_data;
  input wire est_wr_en;
  input wire [SW-1:0] est_wr_slice;
  input wire [EST_W-1:0] est_wr_data;
  input wire [EST_W-1:0] est_wr_mask;
  input wire state_wr_en;
  input wire [SW-1:0] state_wr_slice;
  input wire [STATE_W-1:0] state_wr_data;
  input wire [STATE_W-1:0] state_wr_mask;

  wire [EST_W-1:0] ram_est_rd_data;
  wire [STATE_W-1:0] ram_state_rd_data;

  assign rd_data = {ram_state_rd_data, ram_est_rd_data};

`ifdef ERX_ASAP7_MACRO
  localparam integer MACRO_W = ERX_ADCCAL_MACRO_W;

  if (NSLICE == 128) begin : g_macro

    // ASAP7 REGISTER FILE MACROS, SIDE BY SIDE
    /* verilator lint_off UNUSEDSIGNAL */
    // The upper bits of each macro word are not used.
    wire [MACRO_W-1:0] ram_est_macro_data;
    wire [MACRO_W-1:0] ram_state_macro_data;
    /* verilator lint_on UNUSEDSIGNAL */

    fakeregfile_128x64 u_est (
        .rclk     (clk),
        .ren_in   (rd_en),
        .raddr_in (rd_slice),
        .rdata_out(ram_est_macro_data),
        .wclk     (clk),
        .wen_in   (est_wr_en),
        .waddr_in (est_wr_slice),
        .wdata_in ({{(MACRO_W - EST_W) {1'b0}}, est_wr_data}),
        .wmask_in ({{(MACRO_W - EST_W) {1'b0}}, est_wr_mask})
    );

    fakeregfile_128x64 u_state (
        .rclk     (clk),
        .ren_in   (rd_en),
        .raddr_in (rd_slice),
        .rdata_out(ram_state_macro_data),
        .wclk     (clk),
        .wen_in   (state_wr_en),
        .waddr_in (state_wr_slice),
        .wdata_in ({{(MACRO_W - STATE_W) {1'b0}}, state_wr_data}),
        .wmask_in ({{(MACRO_W - STATE_W) {1'b0}}, state_wr_mask})
    );

    assign ram_est_rd_data   = ram_est_macro_data[EST_W-1:0];
    assign ram_state_rd_data = ram_state_macro_data[STATE_W-1:0];

  end else begin : g_model
`else
  if (1) begin : g_model
`endif

    // BEHAVIORAL MODEL
    // A read of a slice written at the same edge returns the old word here.
    // The macro leaves that case undefined, so no caller may depend on it.
    reg [EST_W-1:0] ram_est_array[0:NSLICE-1];
    reg [STATE_W-1:0] ram_state_array[0:NSLICE-1];
    reg [EST_W-1:0] ram_est_q;
    reg [STATE_W-1:0] ram_state_q;

    always @(posedge clk) begin
      if (est_wr_en) begin
        ram_est_array[est_wr_slice] <= (ram_est_array[est_wr_slice] & ~est_wr_mask)
            | (est_wr_data & est_wr_mask);
      end
    end

    always @(posedge clk) begin
      if (state_wr_en) begin
        ram_state_array[state_wr_slice] <= (ram_state_array[state_wr_slice] & ~state_wr_mask)
            | (state_wr_data & state_wr_mask);
      end
    end

    always @(posedge clk) begin
      if (rd_en) begin
        ram_est_q   <= ram_est_array[rd_slice];
        ram_state_q <= ram_state_array[rd_slice];
      end
    end

    assign ram_est_rd_data   = ram_est_q;
    assign ram_state_rd_data = ram_state_q;

  end

endmodule

`default_nettype wire
