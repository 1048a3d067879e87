// PRBS31 checker on the bit bus with 48-bit bit and error counts.
`default_nettype none

module erx_mon_prbs #(
    parameter integer NSYM = 128
) (
    clk,
    rst_n,
    soft_rst,
    mlse_valid,
    mlse_bits,
    prbs_enable,
    prbs_threshold,
    csr_prbs_resync,
    csr_cnt_clr,
    prbs_bit_count,
    prbs_err_count,
    prbs_sat_reach,
    mon_prbs_sync,
    mon_prbs_zero_seed,
    mon_prbs_sat,
    mon_prbs_lock_event,
    mon_prbs_err_event
);

  `include "erx_params.vh"
  `include "erx_regs.vh"

  localparam integer BITS = 2 * NSYM;
  localparam integer ORDER = 31;  // x^31 + x^28 + 1
  localparam integer TAP = 28;
  localparam integer THR_W = ERX_MON_PRBS_THR_W;
  localparam integer SLICE_SYM = 4;
  localparam integer SLICES = NSYM / SLICE_SYM;
  localparam integer SLICE_CNT_W = $clog2(2 * SLICE_SYM + 1);
  localparam integer BLOCK_CNT_W = $clog2(BITS + 1);
  localparam integer WIN_CNT_W = $clog2(ERX_PRBS_WIN);
  localparam integer BIT_SHIFT = $clog2(BITS);
  localparam integer BIT_UNITS_W = ERX_PRBS_CNT_W - BIT_SHIFT;

  input wire clk;
  input wire rst_n;
  input wire soft_rst;
  input wire mlse_valid;
  input wire [BITS-1:0] mlse_bits;
  input wire prbs_enable;
  input wire [THR_W-1:0] prbs_threshold;
  input wire csr_prbs_resync;
  input wire csr_cnt_clr;
  output wire [ERX_PRBS_CNT_W-1:0] prbs_bit_count;
  output wire [ERX_PRBS_CNT_W-1:0] prbs_err_count;
  output wire prbs_sat_reach;
  output wire mon_prbs_sync;
  output reg mon_prbs_zero_seed;
  output reg mon_prbs_sat;
  output reg mon_prbs_lock_event;
  output reg mon_prbs_err_event;

  // GENERATOR MASKS
  // In a stream that starts with the 31 state bits, bit n is the XOR of the
  // state bits set in prbs_mask(n).
  function [ORDER-1:0] prbs_mask;
    input integer position;
    reg [ORDER*ORDER-1:0] window;
    integer step;
    integer slot;
    begin
      for (slot = 0; slot < ORDER; slot = slot + 1) begin
        window[slot*ORDER+:ORDER] = {{(ORDER - 1) {1'b0}}, 1'b1} << slot;
      end
      for (step = ORDER; step <= position; step = step + 1) begin
        window = {window[0+:ORDER] ^ window[(ORDER-TAP)*ORDER+:ORDER], window[ORDER*ORDER-1:ORDER]};
      end
      prbs_mask = window[(ORDER-1)*ORDER+:ORDER];
      if (position < ORDER) begin
        prbs_mask = {{(ORDER - 1) {1'b0}}, 1'b1} << position;
      end
    end
  endfunction

  // SEED FROM THE RECEIVED STREAM
  // The seed is the last 31 bits of the stream up to and including the
  // current block, so a short block takes the rest from earlier cycles.
  wire [ORDER-1:0] prbs_rx_tail;
  wire prbs_seed_ok = |prbs_rx_tail;

  generate
    if (BITS >= ORDER) begin : g_seed_block
      assign prbs_rx_tail = mlse_bits[BITS-ORDER+:ORDER];
    end else begin : g_seed_history
      reg [ORDER-BITS-1:0] prbs_history;

      assign prbs_rx_tail = {mlse_bits, prbs_history};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          prbs_history <= {(ORDER - BITS) {1'b0}};
        end else if (soft_rst) begin
          prbs_history <= {(ORDER - BITS) {1'b0}};
        end else begin
          prbs_history <= prbs_rx_tail[ORDER-1:BITS];
        end
      end
    end
  endgenerate

  // GENERATOR
  // Two candidate states are registered, the seed from the previous block
  // and the generator advanced by one block. The checker decision on the
  // previous block selects one, which keeps the error tree out of this loop.
  reg [ORDER-1:0] prbs_gen_seed_s1;
  reg [ORDER-1:0] prbs_gen_next_s1;
  wire prbs_seeded;
  wire [ORDER-1:0] prbs_gen_state = prbs_seeded ? prbs_gen_seed_s1 : prbs_gen_next_s1;
  wire [BITS-1:0] prbs_expected;
  wire [ORDER-1:0] prbs_advanced;

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < BITS; bit_index = bit_index + 1) begin : g_expected
      localparam [ORDER-1:0] MASK = prbs_mask(ORDER + bit_index);
      assign prbs_expected[bit_index] = ^(prbs_gen_state & MASK);
    end
    for (bit_index = 0; bit_index < ORDER; bit_index = bit_index + 1) begin : g_advance
      localparam [ORDER-1:0] MASK = prbs_mask(BITS + bit_index);
      assign prbs_advanced[bit_index] = ^(prbs_gen_state & MASK);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prbs_gen_seed_s1 <= {ORDER{1'b0}};
      prbs_gen_next_s1 <= {ORDER{1'b0}};
    end else if (soft_rst) begin
      prbs_gen_seed_s1 <= {ORDER{1'b0}};
      prbs_gen_next_s1 <= {ORDER{1'b0}};
    end else begin
      prbs_gen_seed_s1 <= prbs_rx_tail;
      prbs_gen_next_s1 <= prbs_advanced;
    end
  end

  // COMPARE SLICES
  wire [SLICES*SLICE_CNT_W-1:0] prbs_slice_errors_s1;

  genvar slice;
  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
      erx_mon_prbs_slice #(
          .SYMBOLS(SLICE_SYM)
      ) u_slice (
          .clk           (clk),
          .rx_bits       (mlse_bits[slice*2*SLICE_SYM+:2*SLICE_SYM]),
          .expected_bits (prbs_expected[slice*2*SLICE_SYM+:2*SLICE_SYM]),
          .prbs_errors_s1(prbs_slice_errors_s1[slice*SLICE_CNT_W+:SLICE_CNT_W])
      );
    end
  endgenerate

  reg prbs_valid_s1;
  reg prbs_seed_ok_s1;
  reg prbs_enable_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prbs_valid_s1   <= 1'b0;
      prbs_seed_ok_s1 <= 1'b0;
      prbs_enable_s1  <= 1'b0;
    end else if (soft_rst) begin
      prbs_valid_s1   <= 1'b0;
      prbs_seed_ok_s1 <= 1'b0;
      prbs_enable_s1  <= 1'b0;
    end else begin
      prbs_valid_s1   <= mlse_valid;
      prbs_seed_ok_s1 <= prbs_seed_ok;
      prbs_enable_s1  <= prbs_enable;
    end
  end

  // BLOCK ERROR SUM
  // Binary tree in heap order, leaves at the top of the array.
  wire [BLOCK_CNT_W-1:0] prbs_tree[0:2*SLICES-2];

  genvar node;
  generate
    for (node = 0; node < SLICES; node = node + 1) begin : g_leaf
      assign prbs_tree[SLICES-1+node] = {
        {(BLOCK_CNT_W - SLICE_CNT_W) {1'b0}}, prbs_slice_errors_s1[node*SLICE_CNT_W+:SLICE_CNT_W]
      };
    end
    for (node = 0; node < SLICES - 1; node = node + 1) begin : g_node
      assign prbs_tree[node] = prbs_tree[2*node+1] + prbs_tree[2*node+2];
    end
  endgenerate

  wire [BLOCK_CNT_W-1:0] prbs_block_errors = prbs_tree[0];

  // CHECKER STATE
  localparam [0:0] PRBS_HUNT = 1'b0;
  localparam [0:0] PRBS_SYNC = 1'b1;

  reg prbs_mode;
  reg [THR_W-1:0] prbs_window_errors;
  reg [WIN_CNT_W-1:0] prbs_window_blocks;

  // The threshold is compared with the room left in the window, so the
  // subtract runs beside the error tree instead of after it.
  wire signed [THR_W+1:0] prbs_threshold_ext = {2'b00, prbs_threshold};
  wire signed [THR_W+1:0] prbs_window_ext = {2'b00, prbs_window_errors};
  wire signed [THR_W+1:0] prbs_block_ext = {{(THR_W + 2 - BLOCK_CNT_W) {1'b0}}, prbs_block_errors};
  wire signed [THR_W+1:0] prbs_room = prbs_threshold_ext - prbs_window_ext;
  wire prbs_over = prbs_block_ext >= prbs_room;
  wire prbs_window_end = &prbs_window_blocks;
  wire prbs_active = prbs_enable_s1 & ~csr_prbs_resync;
  wire prbs_in_sync = (prbs_mode == PRBS_SYNC);
  wire prbs_check = prbs_in_sync & prbs_valid_s1 & prbs_enable_s1;

  assign prbs_seeded   = ~prbs_in_sync & prbs_valid_s1 & prbs_active & prbs_seed_ok_s1;
  assign mon_prbs_sync = prbs_in_sync;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prbs_mode           <= PRBS_HUNT;
      prbs_window_errors  <= {THR_W{1'b0}};
      prbs_window_blocks  <= {WIN_CNT_W{1'b0}};
      mon_prbs_zero_seed  <= 1'b0;
      mon_prbs_lock_event <= 1'b0;
      mon_prbs_err_event  <= 1'b0;
    end else if (soft_rst) begin
      prbs_mode           <= PRBS_HUNT;
      prbs_window_errors  <= {THR_W{1'b0}};
      prbs_window_blocks  <= {WIN_CNT_W{1'b0}};
      mon_prbs_zero_seed  <= 1'b0;
      mon_prbs_lock_event <= 1'b0;
      mon_prbs_err_event  <= 1'b0;
    end else begin
      mon_prbs_lock_event <= prbs_seeded;
      mon_prbs_err_event  <= prbs_check & (|prbs_block_errors);

      if (!prbs_active) begin
        prbs_mode <= PRBS_HUNT;
        if (!prbs_enable_s1) begin
          mon_prbs_zero_seed <= 1'b0;
        end
      end else if (!prbs_in_sync) begin
        if (prbs_valid_s1) begin
          prbs_mode          <= prbs_seed_ok_s1 ? PRBS_SYNC : PRBS_HUNT;
          mon_prbs_zero_seed <= ~prbs_seed_ok_s1;
        end
        prbs_window_errors <= {THR_W{1'b0}};
        prbs_window_blocks <= {WIN_CNT_W{1'b0}};
      end else if (prbs_valid_s1) begin
        if (prbs_over) begin
          prbs_mode <= PRBS_HUNT;
        end else if (prbs_window_end) begin
          prbs_window_errors <= {THR_W{1'b0}};
          prbs_window_blocks <= {WIN_CNT_W{1'b0}};
        end else begin
          prbs_window_errors <= prbs_window_errors + {{(THR_W - BLOCK_CNT_W) {1'b0}}, prbs_block_errors};
          prbs_window_blocks <= prbs_window_blocks + 1'b1;
        end
      end
    end
  end

  // BIT AND ERROR COUNTS
  // The bit count moves in whole blocks, so only its upper part is stored.
  // It saturates at the last whole block below 2^48 and the error count
  // stops with it. A block that lands with a clear counts after the clear.
  reg prbs_count_s2;
  reg [BLOCK_CNT_W-1:0] prbs_block_errors_s2;
  reg [BIT_UNITS_W-1:0] prbs_bit_units;
  reg [ERX_PRBS_CNT_W-1:0] prbs_errors;
  wire prbs_last_block = (prbs_bit_units == {{(BIT_UNITS_W - 1) {1'b1}}, 1'b0});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prbs_count_s2 <= 1'b0;
    end else if (soft_rst) begin
      prbs_count_s2 <= 1'b0;
    end else begin
      prbs_count_s2 <= prbs_check;
    end
  end

  always @(posedge clk) begin
    prbs_block_errors_s2 <= prbs_block_errors;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prbs_bit_units <= {BIT_UNITS_W{1'b0}};
      prbs_errors    <= {ERX_PRBS_CNT_W{1'b0}};
      mon_prbs_sat   <= 1'b0;
    end else if (soft_rst) begin
      prbs_bit_units <= {BIT_UNITS_W{1'b0}};
      prbs_errors    <= {ERX_PRBS_CNT_W{1'b0}};
      mon_prbs_sat   <= 1'b0;
    end else if (csr_cnt_clr) begin
      prbs_bit_units <= {{(BIT_UNITS_W - 1) {1'b0}}, prbs_count_s2};
      prbs_errors <= prbs_count_s2 ?
          {{(ERX_PRBS_CNT_W - BLOCK_CNT_W) {1'b0}}, prbs_block_errors_s2} : {ERX_PRBS_CNT_W{1'b0}};
      mon_prbs_sat <= 1'b0;
    end else begin
      if (prbs_count_s2 && !mon_prbs_sat) begin
        prbs_bit_units <= prbs_bit_units + 1'b1;
        prbs_errors <= prbs_errors + {{(ERX_PRBS_CNT_W - BLOCK_CNT_W) {1'b0}}, prbs_block_errors_s2};
        mon_prbs_sat <= prbs_last_block;
      end
    end
  end

  assign prbs_sat_reach = ~csr_cnt_clr & prbs_count_s2 & ~mon_prbs_sat & prbs_last_block;
  assign prbs_bit_count = {prbs_bit_units, {BIT_SHIFT{1'b0}}};
  assign prbs_err_count = prbs_errors;

endmodule

`default_nettype wire
