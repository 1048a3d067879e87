// depth: 2
// nsym: 16
module miter_env #(
    parameter int NSYM = 4
) (
    input logic                clk,
    input logic                rst_n,
    input logic                adc_valid,
    input logic [7*NSYM-1:0]   adc_data,
    input logic                apb_psel,
    input logic                apb_penable,
    input logic                apb_pwrite,
    input logic [      11:0]   apb_paddr,
    input logic [      31:0]   apb_pwdata,
    input logic [       3:0]   apb_pstrb,
    input logic [       2:0]   apb_pprot
);

  `include "erx_params.vh"

  erx_lane #(
      .NSYM(NSYM)
  ) u_lane (
      .clk        (clk),
      .rst_n      (rst_n),
      .adc_valid  (adc_valid),
      .adc_data   (adc_data),
      .pi_code    (),
      .vga_code   (),
      .rx_valid   (),
      .rx_data    (),
      .rx_lock    (),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_paddr  (apb_paddr),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_pprot  (apb_pprot),
      .apb_prdata (),
      .apb_pready (),
      .apb_pslverr(),
      .irq        ()
  );

  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  always_comb begin
    if (first) assume (!rst_n);
  end

  // EDGES SINCE A RESET OF THE DATAPATH
  logic [5:0] since_reset = '0;

  always_ff @(posedge clk) begin
    if (!u_lane.lane_rst_n || u_lane.soft_rst_adapt) begin
      since_reset <= '0;
    end else if (since_reset != '1) begin
      since_reset <= since_reset + 1'b1;
    end
  end

  // SOFT-RESET COPIES
  // Every register copy of the soft reset that the chain below depends on
  // holds the value of the adaptation's copy, so all of them reset at one edge.
  always_comb begin
    ffe_copy_equal : assert (u_lane.u_ffe.ffe_soft_rst == u_lane.soft_rst_adapt);
    ffe_groups_set : assert (&u_lane.u_ffe.ffe_soft_rst_group == u_lane.soft_rst_adapt);
    ffe_groups_clear : assert (|u_lane.u_ffe.ffe_soft_rst_group == u_lane.soft_rst_adapt);
  end

  // VALID CHAIN
  // Capture, FFE history and stages, the y-block history of erx_adapt and its
  // valid line. A flag can be set only once the reset is as many edges back
  // as its depth in the chain.
  localparam int FFE_HIST = (ERX_TAPS - 1 + NSYM - 1) / NSYM;
  localparam int WLO = (ERX_LEAD + NSYM - 1) / NSYM;
  localparam int Y_HISTORY = 2 * WLO + 1;
  localparam int VALID_LINE = ERX_LAT_SUM - ERX_LAT_Y - WLO;
  localparam int S2_DEPTH = FFE_HIST + 3;
  localparam int Y_DEPTH = S2_DEPTH + 3;
  localparam int LINE_DEPTH = Y_DEPTH + 1 + Y_HISTORY;

  logic [63:0] capture_history;
  logic [63:0] y_history;
  logic [63:0] valid_line;

  assign capture_history = 64'(u_lane.u_ffe.ffe_hist_valid_s1) << 2;
  assign y_history = 64'(u_lane.u_adapt.adp_y_history) << (Y_DEPTH + 1);
  assign valid_line = 64'(u_lane.u_adapt.adp_valid_line) << LINE_DEPTH;

  always_comb begin
    capture_after_reset : assert (since_reset >= 1 || !u_lane.u_ffe.cap_valid);
    history_after_reset : assert ((capture_history >> (since_reset + 1)) == '0);
    s2_after_reset : assert (since_reset >= S2_DEPTH || !u_lane.u_ffe.ffe_valid_s2);
    s3_after_reset : assert (since_reset >= S2_DEPTH + 1 || !u_lane.u_ffe.ffe_valid_s3);
    s4_after_reset : assert (since_reset >= S2_DEPTH + 2 || !u_lane.u_ffe.ffe_valid_s4);
    y_after_reset : assert (since_reset >= Y_DEPTH || !u_lane.u_ffe.ffe_y_valid);
    y_history_after_reset : assert ((y_history >> (since_reset + 1)) == '0);
    line_after_reset : assert ((valid_line >> (since_reset + 1)) == '0);
  end

  // UPDATES AFTER A RESET
  // No update is valid within 30 edges of a soft reset or rst_n.
  always_comb begin
    if (since_reset <= 6'd30) update_after_reset : assert (!u_lane.u_adapt.adp_valid_s27);
  end

endmodule
