module erx_mlse_sva #(
    parameter int NSYM = 128,
    localparam int LEAD = 12,
    localparam int SEG = (NSYM == 4) ? 4 : 8,
    localparam int NWIN = NSYM / SEG,
    localparam int STEPS = 2 * LEAD + SEG,
    localparam int BMV_W = 96,  // sixteen 6-bit metrics
    localparam int EV_W = 192,  // sixteen 12-bit expected levels E4
    localparam int BM_GROUP = (NSYM < 16) ? NSYM : 16,
    localparam int BM_GROUPS = NSYM / BM_GROUP
) (
    input logic clk,
    input logic rst_n,
    input logic soft_rst,
    input logic ffe_y_valid,
    input logic mlse_valid,
    input logic [7:0] mlse_bm_sat_count,
    input logic [NSYM*9-1:0] ffe_y,
    input logic [BM_GROUPS*EV_W-1:0] mlse_expected_s5,
    input logic [NSYM*BMV_W-1:0] mlse_bm_s6,
    input logic [NWIN*STEPS*BMV_W-1:0] mlse_window_bm
);
  `include "erx_params.vh"

  localparam int NSTG = STEPS / 2;
  localparam int WLO = (ERX_LEAD + NSYM - 1) / NSYM;
  localparam int FIRST_INPUT = ERX_LAT_BITS - 2 - NSTG;  // last stage loads at edge b + 23
  localparam int SHADOW_DEPTH = 24;
  localparam int REF_BLOCK = 8;  // any block far enough from 0 to keep indices positive

  initial assert (LEAD == ERX_LEAD);

  // CYCLES SINCE RESET
  int unsigned run_count;
  int unsigned quiet_count;  // cycles since the last soft reset or rst_n
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_count   <= 0;
      quiet_count <= 0;
    end else begin
      if (run_count < 1000) run_count <= run_count + 1;
      if (soft_rst) quiet_count <= 0;
      else if (quiet_count < 1000) quiet_count <= quiet_count + 1;
    end
  end
  wire warm = run_count > SHADOW_DEPTH;

  // METRIC ALIGNMENT
  // The checker keeps its own full-depth copy of the metric registers. Step s
  // of window w of block b reads symbol k = b * NSYM + SEG * w - LEAD + s in
  // cycle b + FIRST_INPUT + s / 2, and that symbol's metrics were registered
  // in cycle block(k) + 6, so the window input must equal the shadow entry of
  // that age.
  logic [NSYM*BMV_W-1:0] shadow[1:SHADOW_DEPTH];
  always_ff @(posedge clk) begin
    shadow[1] <= mlse_bm_s6;
    for (int d = 2; d <= SHADOW_DEPTH; d++) shadow[d] <= shadow[d-1];
  end

  for (genvar w = 0; w < NWIN; w++) begin : gen_window
    for (genvar s = 0; s < STEPS; s++) begin : gen_step
      localparam int K = REF_BLOCK * NSYM + SEG * w - LEAD + s;
      localparam int SLICE = K % NSYM;
      localparam int AGE = (REF_BLOCK + FIRST_INPUT + s / 2) - (K / NSYM + ERX_LAT_BM);
      wire [BMV_W-1:0] used = mlse_window_bm[(w*STEPS+s)*BMV_W+:BMV_W];
      wire [BMV_W-1:0] owed;
      if (AGE == 0) begin : gen_now
        assign owed = mlse_bm_s6[SLICE*BMV_W+:BMV_W];
      end else begin : gen_old
        assign owed = shadow[AGE][SLICE*BMV_W+:BMV_W];
      end
      initial assert (AGE >= 0 && AGE <= SHADOW_DEPTH);
      a_symbol :
      assert property (@(posedge clk) disable iff (!rst_n || !warm) used == owed);
    end
  end

  // VALIDITY
  // Output block b is valid only if y-blocks b - WLO .. b + WLO were, seen on
  // ffe_y_valid in cycles b + 5 - WLO .. b + 5 + WLO.
  logic [ERX_LAT_BITS+8:0] y_valid_hist;  // bit m: ffe_y_valid m + 1 cycles ago
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) y_valid_hist <= '0;
    else y_valid_hist <= {y_valid_hist[ERX_LAT_BITS+7:0], ffe_y_valid};
  end

  localparam int AGE_LO = ERX_LAT_BITS - ERX_LAT_Y - 1 - WLO;
  wire inputs_valid = &y_valid_hist[AGE_LO+2*WLO:AGE_LO];

  a_valid_inputs :
  assert property (@(posedge clk) disable iff (!rst_n) mlse_valid |-> inputs_valid);

  a_valid_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      quiet_count >= ERX_LAT_BITS - ERX_LAT_Y + WLO |-> mlse_valid == inputs_valid);

  a_valid_soft_reset :
  assert property (@(posedge clk) disable iff (!rst_n) soft_rst |=> !mlse_valid);

  // METRICS AND SATURATION COUNT
  // BM = min(63, (4 y - E4)^2 >>> 10) from the y-block and the E4 copy of the
  // symbol's group in cycle b + 5. A metric of 63 can be unclipped, so the
  // clipped symbols are counted from the rule and not from the metrics.
  logic [NSYM*BMV_W-1:0] bm_rule;
  int clipped_rule;

  always_comb begin
    clipped_rule = 0;
    for (int i = 0; i < NSYM; i++) begin
      bit all_clipped;
      all_clipped = 1'b1;
      for (int n = 0; n < ERX_STATES * ERX_STATES; n++) begin
        int error4;
        longint raw;
        error4 = 4 * int'($signed(ffe_y[i*ERX_Y_W+:ERX_Y_W])) -
            int'($signed(mlse_expected_s5[(i/BM_GROUP)*EV_W+n*ERX_E4_W+:ERX_E4_W]));
        raw = (longint'(error4) * error4) >>> ERX_BM_SHIFT;
        if (raw <= ERX_BM_MAX) all_clipped = 0;
        bm_rule[i*BMV_W+n*ERX_BM_W+:ERX_BM_W] = raw > ERX_BM_MAX ? ERX_BM_W'(ERX_BM_MAX) :
            ERX_BM_W'(raw);
      end
      clipped_rule += int'(all_clipped);
    end
  end

  logic y_valid_last;
  logic soft_rst_last;
  logic [NSYM*BMV_W-1:0] bm_rule_last;
  int clipped_last;
  always_ff @(posedge clk) begin
    y_valid_last  <= ffe_y_valid;
    soft_rst_last <= soft_rst;
    bm_rule_last  <= bm_rule;
    clipped_last  <= clipped_rule;
  end
  int sat_owed;
  always_comb sat_owed = (y_valid_last && !soft_rst_last) ? clipped_last : 0;

  a_metric_rule :
  assert property (@(posedge clk) disable iff (!rst_n) run_count > 1 |->
      mlse_bm_s6 == bm_rule_last);

  // Every copy of the expected levels holds the same E4.
  for (genvar g = 1; g < BM_GROUPS; g++) begin : gen_copy
    a_expected_copies_equal :
    assert property (@(posedge clk) disable iff (!rst_n) run_count > 1 |->
        mlse_expected_s5[g*EV_W+:EV_W] == mlse_expected_s5[EV_W-1:0]);
  end

  a_sat_count :
  assert property (@(posedge clk) disable iff (!rst_n) run_count > 1 |->
      int'(mlse_bm_sat_count) == sat_owed);

endmodule

module erx_mlse_stage_sva #(
    parameter int SEG  = 8,
    parameter int STEP = 0
) (
    input logic clk,
    input logic [31:0] pm_in,
    input logic [95:0] bm_first,
    input logic [95:0] bm_second,
    input logic [31:0] pm_mid,
    input logic [31:0] pm_next
);
  `include "erx_params.vh"

  localparam int CAND_SPREAD = 2 * ERX_BM_MAX;
  localparam int PM_SPREAD = ERX_BM_MAX;
  localparam int FLUSH = STEP / 2 + 1;  // edges until pm_in carries real data

  int unsigned edge_count = 0;
  always_ff @(posedge clk) if (edge_count < 1000) edge_count <= edge_count + 1;
  wire warm = edge_count > FLUSH;

  function automatic logic [7:0] field(input logic [31:0] v, input int p);
    return v[p*8+:8];
  endfunction

  // max minus min, taken modulo 256, is at most limit
  function automatic bit spread_within(input logic [31:0] v, input int limit);
    for (int p = 0; p < 4; p++) begin
      bit lowest = 1;
      for (int q = 0; q < 4; q++) begin
        if (8'(field(v, q) - field(v, p)) > limit) lowest = 0;
      end
      if (lowest) return 1;
    end
    return 0;
  endfunction

  function automatic logic [31:0] candidates(input logic [31:0] pm, input logic [95:0] bm,
                                             input int c);
    logic [31:0] cand;
    for (int p = 0; p < 4; p++) begin
      cand[p*8+:8] = field(pm, p) + 8'(bm[(4*c+p)*6+:6]);
    end
    return cand;
  endfunction

  // the survivor metric is a candidate and precedes or equals every candidate
  function automatic bit is_minimum(input logic [31:0] cand, input logic [7:0] metric);
    bit found = 0;
    bit lowest = 1;
    for (int p = 0; p < 4; p++) begin
      if (field(cand, p) == metric) found = 1;
      if (8'(field(cand, p) - metric) >= 128) lowest = 0;
    end
    return found && lowest;
  endfunction

  function automatic bit step_ok(input logic [31:0] pm, input logic [95:0] bm,
                                 input logic [31:0] next);
    bit ok = spread_within(pm, PM_SPREAD) && spread_within(next, PM_SPREAD);
    for (int c = 0; c < 4; c++) begin
      ok = ok && spread_within(candidates(pm, bm, c), CAND_SPREAD);
      ok = ok && is_minimum(candidates(pm, bm, c), field(next, c));
    end
    return ok;
  endfunction

  a_first_step :
  assert property (@(posedge clk) warm |-> step_ok(pm_in, bm_first, pm_mid));

  a_second_step :
  assert property (@(posedge clk) warm |-> step_ok(pm_mid, bm_second, pm_next));

endmodule
