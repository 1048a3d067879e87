// Type-A Mueller-Muller phase detector summed over the block, with the pin term.
`default_nettype none

module erx_cdr_pd #(
    parameter integer NSYM        = 128,
    parameter integer PIN_VALUE_W = 18
) (
    clk,
    rst_n,
    soft_rst,
    slc_valid,
    slc_d,
    slc_u,
    slc_d_last,
    slc_u_last,
    cdr_pin_value_s7,
    cdr_pin_corrected_s7,
    cdr_z_valid_s8,
    cdr_z_s8,
    cdr_pd_s8,
    cdr_trans_s8
);

  // shared include, most of its names are used by other units
  /* verilator lint_off UNUSEDPARAM */
  `include "erx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire soft_rst;
  input wire slc_valid;
  input wire [ERX_D_W*NSYM-1:0] slc_d;
  input wire [ERX_U_W*NSYM-1:0] slc_u;
  input wire [ERX_D_W-1:0] slc_d_last;
  input wire [ERX_U_W-1:0] slc_u_last;
  input wire [PIN_VALUE_W-1:0] cdr_pin_value_s7;  // q << PIN_SHIFT, 0 when the pin is off
  input wire [PIN_VALUE_W-1:0] cdr_pin_corrected_s7;  // the same plus 4
  output reg cdr_z_valid_s8;
  output wire [ERX_Z_W-1:0] cdr_z_s8;
  output wire [ERX_PD_W-1:0] cdr_pd_s8;  // the same without the pin
  output reg [ERX_TRANS_W-1:0] cdr_trans_s8;

  // ROW COUNTS AND OFFSETS
  // Every row is unsigned with its sign bit inverted. The offsets this adds,
  // and the ones missing from the one's complement end rows, are removed by
  // one constant row in each tree. The detector rows and the pin rows are
  // summed in separate trees, so that z_pd is also reported without the pin.
  localparam integer SYMBOL_ROWS = 2;
  localparam integer END_ROWS = 6;
  localparam integer ROWS = SYMBOL_ROWS * NSYM + END_ROWS + 1;
  localparam integer PIN_ROWS = NSYM + 1;
  localparam integer SIGN_LOW = 1 << (ERX_U_W - 1);

  // symbol rows at weights 2 and 2 (from bit 1 of the high field)
  localparam integer SYMBOL_OFFSET = 2 * SIGN_LOW + 4 * SIGN_LOW;

  // end rows at weights 1, 2, 2, 4, 1, 2, the last four one's complements
  localparam integer END_OFFSET = (1 + 2 + 2 + 4 + 1 + 2) * SIGN_LOW - (2 + 4 + 1 + 2);
  localparam integer OFFSET = NSYM * SYMBOL_OFFSET + END_OFFSET;
  localparam [31:0] OFFSET_ROW = -OFFSET;
  localparam integer PIN_OFFSET = NSYM * (1 << (PIN_VALUE_W - 1));
  localparam [31:0] PIN_OFFSET_ROW = -PIN_OFFSET;

  // SYMBOL CELLS
  wire [ROWS*ERX_Z_W-1:0] cdr_rows_s7;
  wire [PIN_ROWS*ERX_Z_W-1:0] cdr_pin_rows_s7;
  wire [NSYM*ERX_TRANS_W-1:0] cdr_transition_rows_s7;
  wire [NSYM*ERX_TRANS_W-1:0] cdr_negative_rows_s7;

  genvar symbol;
  generate
    for (symbol = 0; symbol < NSYM; symbol = symbol + 1) begin : gen_symbol
      wire [ERX_D_W-1:0] cdr_d_prev_s7;
      wire [ERX_D_W-1:0] cdr_d_next_s7;
      wire [ERX_U_W-1:0] cdr_low_s7;
      wire [ERX_U_W:0] cdr_high_s7;
      wire [PIN_VALUE_W-1:0] cdr_pin_s7;
      wire cdr_transition_s7;

      if (symbol == 0) begin : gen_first
        assign cdr_d_prev_s7 = slc_d_last;
      end else begin : gen_inner_prev
        assign cdr_d_prev_s7 = slc_d[(symbol-1)*ERX_D_W+:ERX_D_W];
      end

      // the last cell sees d = 0 after the block, the rest of its term is an end row
      if (symbol == NSYM - 1) begin : gen_last
        assign cdr_d_next_s7 = {ERX_D_W{1'b0}};
      end else begin : gen_inner_next
        assign cdr_d_next_s7 = slc_d[(symbol+1)*ERX_D_W+:ERX_D_W];
      end

      erx_cdr_pd_symbol #(
          .PIN_VALUE_W(PIN_VALUE_W)
      ) u_symbol (
          .sym_u                  (slc_u[symbol*ERX_U_W+:ERX_U_W]),
          .sym_d_prev             (cdr_d_prev_s7),
          .sym_d                  (slc_d[symbol*ERX_D_W+:ERX_D_W]),
          .sym_d_next             (cdr_d_next_s7),
          .sym_pin_value          (cdr_pin_value_s7),
          .sym_pin_value_corrected(cdr_pin_corrected_s7),
          .sym_low                (cdr_low_s7),
          .sym_high               (cdr_high_s7),
          .sym_pin                (cdr_pin_s7),
          .sym_transition         (cdr_transition_s7)
      );

      // 2 u(k) (d(k-1) - d(k+1)) in two rows, the pin term in a row of the pin tree
      assign cdr_rows_s7[(SYMBOL_ROWS*symbol)*ERX_Z_W+:ERX_Z_W] = {
        {(ERX_Z_W - ERX_U_W - 1) {1'b0}}, cdr_low_s7, 1'b0
      };
      assign cdr_rows_s7[(SYMBOL_ROWS*symbol+1)*ERX_Z_W+:ERX_Z_W] = {
        {(ERX_Z_W - ERX_U_W - 2) {1'b0}}, cdr_high_s7, 1'b0
      };
      assign cdr_pin_rows_s7[symbol*ERX_Z_W+:ERX_Z_W] = {
        {(ERX_Z_W - PIN_VALUE_W) {1'b0}}, cdr_pin_s7
      };

      assign cdr_transition_rows_s7[symbol*ERX_TRANS_W+:ERX_TRANS_W] = {
        {(ERX_TRANS_W - 1) {1'b0}}, cdr_transition_s7
      };

      // bit 0 of the high field is the sign of the weight
      assign cdr_negative_rows_s7[symbol*ERX_TRANS_W+:ERX_TRANS_W] = {
        {(ERX_TRANS_W - 1) {1'b0}}, cdr_high_s7[0]
      };
    end
  endgenerate

  // END ROWS
  // -u(-1) a(0) = u(-1) + 2 u(-1) - 2 d0(0) u(-1) - 4 d1(0) u(-1), and the
  // last cell leaves -3 u(N-1).
  localparam integer END_BASE = SYMBOL_ROWS * NSYM;

  wire [ERX_U_W-1:0] cdr_first_term_low_s7;
  wire [ERX_U_W-1:0] cdr_first_term_high_s7;
  wire [ERX_U_W-1:0] cdr_first_u_s7;
  wire [ERX_U_W-1:0] cdr_first_low_s7;
  wire [ERX_U_W-1:0] cdr_first_high_s7;
  wire [ERX_U_W-1:0] cdr_last_u_s7;
  wire [ERX_U_W-1:0] cdr_last_inverse_s7;
  wire [ERX_U_W-1:0] cdr_last_s7;

  assign cdr_first_term_low_s7 = ~(slc_d[0] ? slc_u_last : {ERX_U_W{1'b0}});
  assign cdr_first_term_high_s7 = ~(slc_d[1] ? slc_u_last : {ERX_U_W{1'b0}});
  assign cdr_first_u_s7 = {~slc_u_last[ERX_U_W-1], slc_u_last[ERX_U_W-2:0]};
  assign cdr_first_low_s7 = {~cdr_first_term_low_s7[ERX_U_W-1], cdr_first_term_low_s7[ERX_U_W-2:0]};
  assign cdr_first_high_s7 = {
    ~cdr_first_term_high_s7[ERX_U_W-1], cdr_first_term_high_s7[ERX_U_W-2:0]
  };
  assign cdr_last_u_s7 = slc_u[(NSYM-1)*ERX_U_W+:ERX_U_W];
  assign cdr_last_inverse_s7 = ~cdr_last_u_s7;
  assign cdr_last_s7 = {~cdr_last_inverse_s7[ERX_U_W-1], cdr_last_inverse_s7[ERX_U_W-2:0]};

  assign cdr_rows_s7[(END_BASE+0)*ERX_Z_W+:ERX_Z_W] = {
    {(ERX_Z_W - ERX_U_W) {1'b0}}, cdr_first_u_s7
  };
  assign cdr_rows_s7[(END_BASE+1)*ERX_Z_W+:ERX_Z_W] = {
    {(ERX_Z_W - ERX_U_W - 1) {1'b0}}, cdr_first_u_s7, 1'b0
  };
  assign cdr_rows_s7[(END_BASE+2)*ERX_Z_W+:ERX_Z_W] = {
    {(ERX_Z_W - ERX_U_W - 1) {1'b0}}, cdr_first_low_s7, 1'b0
  };
  assign cdr_rows_s7[(END_BASE+3)*ERX_Z_W+:ERX_Z_W] = {
    {(ERX_Z_W - ERX_U_W - 2) {1'b0}}, cdr_first_high_s7, 2'b00
  };
  assign cdr_rows_s7[(END_BASE+4)*ERX_Z_W+:ERX_Z_W] = {{(ERX_Z_W - ERX_U_W) {1'b0}}, cdr_last_s7};
  assign cdr_rows_s7[(END_BASE+5)*ERX_Z_W+:ERX_Z_W] = {
    {(ERX_Z_W - ERX_U_W - 1) {1'b0}}, cdr_last_s7, 1'b0
  };
  assign cdr_rows_s7[(END_BASE+END_ROWS)*ERX_Z_W+:ERX_Z_W] = OFFSET_ROW[ERX_Z_W-1:0];
  assign cdr_pin_rows_s7[NSYM*ERX_Z_W+:ERX_Z_W] = PIN_OFFSET_ROW[ERX_Z_W-1:0];

  // SUMS AND TRANSITION COUNT
  // The pin rows carry the +4 of every negative high field, so the detector
  // rows alone sum to z_pd - 4 n, n being the count of negative weights. The
  // detector tree stops at four rows, which the pin tree and the count n reach
  // at about the same level, so z and z_pd each take the depth of one tree
  // over all rows.
  localparam integer PD_OUT_ROWS = 4;
  localparam integer SHIFT_NEGATIVE = 2;  // weight 4

  wire [PD_OUT_ROWS*ERX_Z_W-1:0] cdr_pd_part_s7;
  wire [2*ERX_Z_W-1:0] cdr_pin_part_s7;
  wire [2*ERX_TRANS_W-1:0] cdr_negative_part_s7;
  wire [2*ERX_TRANS_W-1:0] cdr_trans_part_s7;
  wire [(PD_OUT_ROWS+2)*ERX_PD_W-1:0] cdr_pd_rows_s7;
  wire [2*ERX_Z_W-1:0] cdr_z_part_s7;
  wire [2*ERX_PD_W-1:0] cdr_pd_final_s7;
  wire [ERX_TRANS_W-1:0] cdr_trans_s7;

  erx_cdr_csa_tree #(
      .ROWS    (ROWS),
      .WIDTH   (ERX_Z_W),
      .OUT_ROWS(PD_OUT_ROWS)
  ) u_tree (
      .tree_rows(cdr_rows_s7),
      .tree_out (cdr_pd_part_s7)
  );

  erx_cdr_csa_tree #(
      .ROWS (PIN_ROWS),
      .WIDTH(ERX_Z_W)
  ) u_pin_tree (
      .tree_rows(cdr_pin_rows_s7),
      .tree_out (cdr_pin_part_s7)
  );

  erx_cdr_csa_tree #(
      .ROWS (NSYM),
      .WIDTH(ERX_TRANS_W)
  ) u_negative_tree (
      .tree_rows(cdr_negative_rows_s7),
      .tree_out (cdr_negative_part_s7)
  );

  erx_cdr_csa_tree #(
      .ROWS (NSYM),
      .WIDTH(ERX_TRANS_W)
  ) u_trans_tree (
      .tree_rows(cdr_transition_rows_s7),
      .tree_out (cdr_trans_part_s7)
  );

  // z = detector plus pin
  erx_cdr_csa_tree #(
      .ROWS (PD_OUT_ROWS + 2),
      .WIDTH(ERX_Z_W)
  ) u_z_tree (
      .tree_rows({cdr_pin_part_s7, cdr_pd_part_s7}),
      .tree_out (cdr_z_part_s7)
  );

  // z_pd = detector plus 4 n, modulo 2^20 because it never clips
  genvar row;
  generate
    for (row = 0; row < PD_OUT_ROWS; row = row + 1) begin : gen_pd_row
      assign cdr_pd_rows_s7[row*ERX_PD_W+:ERX_PD_W] = cdr_pd_part_s7[row*ERX_Z_W+:ERX_PD_W];
    end
    for (row = 0; row < 2; row = row + 1) begin : gen_negative_row
      assign cdr_pd_rows_s7[(PD_OUT_ROWS+row)*ERX_PD_W+:ERX_PD_W] = {
        {(ERX_PD_W - ERX_TRANS_W - SHIFT_NEGATIVE) {1'b0}},
        cdr_negative_part_s7[row*ERX_TRANS_W+:ERX_TRANS_W],
        {SHIFT_NEGATIVE{1'b0}}
      };
    end
  endgenerate

  erx_cdr_csa_tree #(
      .ROWS (PD_OUT_ROWS + 2),
      .WIDTH(ERX_PD_W)
  ) u_pd_tree (
      .tree_rows(cdr_pd_rows_s7),
      .tree_out (cdr_pd_final_s7)
  );

  assign cdr_trans_s7 = cdr_trans_part_s7[0+:ERX_TRANS_W] + cdr_trans_part_s7[ERX_TRANS_W+:ERX_TRANS_W];

  // OUTPUT REGISTERS
  // The trees fill the cycle, so z and z_pd are registered as carry-save pairs
  // and added after the register, in the stage of the loop filter and the
  // sequencer. The outputs still carry the sums of block b in cycle b + 8.
  reg [ 2*ERX_Z_W-1:0] cdr_z_pair_s8;
  reg [2*ERX_PD_W-1:0] cdr_pd_pair_s8;

  always @(posedge clk) begin
    cdr_z_pair_s8  <= cdr_z_part_s7;
    cdr_pd_pair_s8 <= cdr_pd_final_s7;
    cdr_trans_s8   <= cdr_trans_s7;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cdr_z_valid_s8 <= 1'b0;
    end else if (soft_rst) begin
      cdr_z_valid_s8 <= 1'b0;
    end else begin
      cdr_z_valid_s8 <= slc_valid;
    end
  end

  // FINAL ADDS
  assign cdr_z_s8  = cdr_z_pair_s8[0+:ERX_Z_W] + cdr_z_pair_s8[ERX_Z_W+:ERX_Z_W];
  assign cdr_pd_s8 = cdr_pd_pair_s8[0+:ERX_PD_W] + cdr_pd_pair_s8[ERX_PD_W+:ERX_PD_W];

endmodule

`default_nettype wire
