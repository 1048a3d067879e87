// Trim port: one valid/ready transfer per pending kind of each write-pass record.
`default_nettype none

module erx_adccal_trim #(
    parameter integer NSLICE = 128
) (
    clk,
    rst_n,
    soft_rst,
    loop_rec_valid,
    loop_rec_slice,
    loop_rec_code,
    loop_rec_pending,
    trim_rec_ready,
    trim_idle,
    trim_valid,
    trim_slice,
    trim_kind,
    trim_code,
    trim_ready,
    csr_stall_limit,
    trim_stall_event,
    trim_stalled
);

  `include "erx_adccal_params.vh"

  localparam integer SW = $clog2(NSLICE);
  localparam integer KINDS = ERX_ADCCAL_KINDS;
  localparam integer KIND_W = ERX_ADCCAL_KIND_W;
  localparam integer CODE_W = ERX_ADCCAL_CODE_W;
  localparam integer STALL_W = ERX_ADCCAL_STALL_W;

  input wire clk;
  input wire rst_n;
  input wire soft_rst;
  input wire loop_rec_valid;
  input wire [SW-1:0] loop_rec_slice;
  input wire [KINDS*CODE_W-1:0] loop_rec_code;
  input wire [KINDS-1:0] loop_rec_pending;
  output wire trim_rec_ready;
  output wire trim_idle;
  output wire trim_valid;
  output wire [SW-1:0] trim_slice;
  output wire [KIND_W-1:0] trim_kind;
  output wire [CODE_W-1:0] trim_code;
  input wire trim_ready;
  input wire [STALL_W-1:0] csr_stall_limit;
  output wire trim_stall_event;
  output wire trim_stalled;

  // RECORD AND REQUEST
  reg trim_idle_q;
  reg [KINDS*CODE_W-1:0] trim_codes_q;
  reg [KINDS-1:0] trim_left_q;  // kinds not yet accepted, the presented one included
  reg trim_valid_q;
  reg [SW-1:0] trim_slice_q;
  reg [KIND_W-1:0] trim_kind_q;
  reg [CODE_W-1:0] trim_code_q;
  wire trim_take;
  wire trim_accept;
  wire [KINDS-1:0] trim_kind_bit;
  wire [KINDS-1:0] trim_left_next;
  wire [KINDS*CODE_W-1:0] trim_codes_next;
  reg [KIND_W-1:0] trim_kind_next;
  integer kind;

  assign trim_take = loop_rec_valid & trim_idle_q;
  assign trim_accept = trim_valid_q & trim_ready;
  assign trim_kind_bit = {{(KINDS - 1) {1'b0}}, 1'b1} << trim_kind_q;
  assign trim_left_next = trim_take ? loop_rec_pending :
      (trim_accept ? trim_left_q & ~trim_kind_bit : trim_left_q);
  assign trim_codes_next = trim_take ? loop_rec_code : trim_codes_q;

  // lowest kind still to write
  always @(*) begin
    trim_kind_next = {KIND_W{1'b0}};
    for (kind = KINDS - 1; kind >= 0; kind = kind - 1) begin
      if (trim_left_next[kind]) begin
        trim_kind_next = kind[KIND_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trim_idle_q  <= 1'b1;
      trim_left_q  <= {KINDS{1'b0}};
      trim_valid_q <= 1'b0;
      trim_slice_q <= {SW{1'b0}};
      trim_kind_q  <= {KIND_W{1'b0}};
      trim_code_q  <= {CODE_W{1'b0}};
    end else if (soft_rst) begin
      trim_idle_q  <= 1'b1;
      trim_left_q  <= {KINDS{1'b0}};
      trim_valid_q <= 1'b0;
      trim_slice_q <= {SW{1'b0}};
      trim_kind_q  <= {KIND_W{1'b0}};
      trim_code_q  <= {CODE_W{1'b0}};
    end else if (trim_take || trim_accept) begin
      trim_idle_q  <= ~|trim_left_next;
      trim_left_q  <= trim_left_next;
      trim_valid_q <= |trim_left_next;
      trim_kind_q  <= trim_kind_next;
      trim_code_q  <= trim_codes_next[CODE_W*trim_kind_next+:CODE_W];
      if (trim_take) begin
        trim_slice_q <= loop_rec_slice;
      end
    end
  end

  always @(posedge clk) begin
    if (trim_take) begin
      trim_codes_q <= loop_rec_code;
    end
  end

  // STALL WATCH
  // The wait of each request is counted alone. A limit written below the wait fires at the
  // next waiting edge, and the stalled flag keeps it to one event per request.
  reg [STALL_W-1:0] trim_wait_q;
  reg trim_stall_event_q;
  reg trim_stalled_q;
  wire trim_waiting;
  wire [STALL_W-1:0] trim_wait_next;
  wire trim_stall_hit;

  assign trim_waiting = trim_valid_q & ~trim_ready;
  assign trim_wait_next = (&trim_wait_q) ? trim_wait_q : trim_wait_q + 1'b1;
  assign trim_stall_hit = trim_waiting & (|csr_stall_limit) & (trim_wait_next >= csr_stall_limit) &
      ~trim_stalled_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trim_wait_q <= {STALL_W{1'b0}};
      trim_stall_event_q <= 1'b0;
      trim_stalled_q <= 1'b0;
    end else if (soft_rst) begin
      trim_wait_q <= {STALL_W{1'b0}};
      trim_stall_event_q <= 1'b0;
      trim_stalled_q <= 1'b0;
    end else begin
      trim_stall_event_q <= trim_stall_hit;
      if (trim_accept) begin
        trim_wait_q <= {STALL_W{1'b0}};
        trim_stalled_q <= 1'b0;
      end else if (trim_waiting) begin
        trim_wait_q <= trim_wait_next;
        trim_stalled_q <= trim_stalled_q | trim_stall_hit;
      end
    end
  end

  // OUTPUTS
  assign trim_rec_ready = trim_idle_q;
  assign trim_idle = trim_idle_q;
  assign trim_valid = trim_valid_q;
  assign trim_slice = trim_slice_q;
  assign trim_kind = trim_kind_q;
  assign trim_code = trim_code_q;
  assign trim_stall_event = trim_stall_event_q;
  assign trim_stalled = trim_stalled_q;

endmodule

`default_nettype wire
