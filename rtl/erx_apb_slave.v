// APB4 slave front end of a register file, with a registered response.

`default_nettype none

module erx_apb_slave #(
    parameter integer ADDR_W = 12,
    parameter integer DATA_W = 32
) (
    clk,
    rst_n,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_pstrb,
    apb_prdata,
    apb_pready,
    apb_pslverr,
    dec_addr,
    dec_error,
    dec_wait,
    dec_rdata,
    wait_done,
    wait_rdata,
    apb_wait,
    apb_addr,
    wr_commit,
    wr_mask
);

  localparam integer STRB_W = DATA_W / 8;

  input wire clk;
  input wire rst_n;
  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [STRB_W-1:0] apb_pstrb;
  output wire [DATA_W-1:0] apb_prdata;
  output wire apb_pready;
  output wire apb_pslverr;
  input wire [ADDR_W-1:0] dec_addr;  // decoded in the setup phase
  input wire dec_error;  // completes at once with PSLVERR
  input wire dec_wait;  // completes in the cycle after wait_done
  input wire [DATA_W-1:0] dec_rdata;
  input wire wait_done;
  input wire [DATA_W-1:0] wait_rdata;
  output wire apb_wait;
  output wire [ADDR_W-1:0] apb_addr;  // address of the access in progress
  output wire wr_commit;
  output wire [DATA_W-1:0] wr_mask;

  // response and the access in progress
  reg [DATA_W-1:0] apb_prdata_q;
  reg apb_pready_q;
  reg apb_pslverr_q;
  reg apb_write_q;
  reg [ADDR_W-1:0] apb_addr_q;
  reg apb_wait_q;
  wire apb_setup;
  wire apb_late;
  wire apb_access;
  wire apb_done;

  genvar lane;

  // APB PHASES
  assign apb_setup  = apb_psel & ~apb_penable;

  // An access phase with no response pending had its setup phase inside the
  // synchronized reset, so it is decoded now and completes later.
  assign apb_late   = apb_psel & apb_penable & ~apb_pready_q & ~apb_wait_q;
  assign apb_access = apb_psel & apb_penable;
  assign apb_done   = apb_access & apb_pready_q;
  assign wr_commit  = apb_done & apb_write_q & ~apb_pslverr_q;

  generate
    for (lane = 0; lane < STRB_W; lane = lane + 1) begin : g_lane
      assign wr_mask[8*lane+:8] = {8{apb_pstrb[lane]}};
    end
  endgenerate

  // APB RESPONSE
  // The response of an access is registered at the end of its setup phase, so
  // PREADY is high in the first access cycle. An access that waits holds
  // apb_wait until wait_done.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_prdata_q  <= {DATA_W{1'b0}};
      apb_pready_q  <= 1'b0;
      apb_pslverr_q <= 1'b0;
      apb_write_q   <= 1'b0;
      apb_addr_q    <= {ADDR_W{1'b0}};
      apb_wait_q    <= 1'b0;
    end else begin
      if (apb_setup || apb_late) begin
        apb_write_q <= apb_pwrite;
        apb_addr_q  <= dec_addr;
        if (dec_error) begin
          apb_pready_q  <= 1'b1;
          apb_pslverr_q <= 1'b1;
          apb_prdata_q  <= {DATA_W{1'b0}};
        end else if (dec_wait) begin
          apb_pready_q  <= 1'b0;
          apb_pslverr_q <= 1'b0;
          apb_prdata_q  <= {DATA_W{1'b0}};
          apb_wait_q    <= 1'b1;
        end else begin
          apb_pready_q  <= 1'b1;
          apb_pslverr_q <= 1'b0;
          apb_prdata_q  <= apb_pwrite ? {DATA_W{1'b0}} : dec_rdata;
        end
      end else if (apb_done || !apb_psel) begin
        apb_pready_q  <= 1'b0;
        apb_pslverr_q <= 1'b0;
        apb_prdata_q  <= {DATA_W{1'b0}};
      end else if (apb_wait_q && wait_done) begin
        apb_pready_q <= 1'b1;
        apb_prdata_q <= wait_rdata;
      end
      if (apb_wait_q && wait_done) begin
        apb_wait_q <= 1'b0;
      end
    end
  end

  // OUTPUTS
  assign apb_prdata = apb_prdata_q;
  assign apb_pready = apb_pready_q;
  assign apb_pslverr = apb_pslverr_q;
  assign apb_wait = apb_wait_q;
  assign apb_addr = apb_addr_q;

endmodule

`default_nettype wire
