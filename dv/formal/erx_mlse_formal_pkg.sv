package erx_mlse_formal_pkg;

  localparam int STATES = 4;
  localparam int PM_W = 8;
  localparam int PMV_W = STATES * PM_W;
  localparam logic [PM_W-1:0] PM_SPREAD = 8'd63;
  localparam logic [PM_W-1:0] CAND_SPREAD = 8'd126;
  localparam logic [PM_W-1:0] HALF = 8'd128;

  // Every two metrics lie within 63 of each other, modulo 256. Below a third
  // of the circle this is the same as all four lying in one arc of 63.
  function automatic logic metrics_close(input logic [PMV_W-1:0] v);
    metrics_close = 1'b1;
    for (int p = 0; p < STATES; p++) begin
      for (int q = 0; q < STATES; q++) begin
        if (v[q*PM_W+:PM_W] - v[p*PM_W+:PM_W] > PM_SPREAD &&
            v[p*PM_W+:PM_W] - v[q*PM_W+:PM_W] > PM_SPREAD) begin
          metrics_close = 1'b0;
        end
      end
    end
  endfunction

  // All four candidates lie in [cand_p, cand_p + 126] for some p, modulo 256.
  function automatic logic candidates_close(input logic [PMV_W-1:0] cand);
    logic [STATES-1:0] base_ok;
    for (int p = 0; p < STATES; p++) begin
      base_ok[p] = 1'b1;
      for (int q = 0; q < STATES; q++) begin
        if (cand[q*PM_W+:PM_W] - cand[p*PM_W+:PM_W] > CAND_SPREAD) base_ok[p] = 1'b0;
      end
    end
    return |base_ok;
  endfunction

  // The survivor metric is one of the candidates and none precedes it.
  function automatic logic survivor_least(input logic [PMV_W-1:0] cand,
                                          input logic [PM_W-1:0] metric);
    logic found;
    logic below;
    found = 1'b0;
    below = 1'b0;
    for (int p = 0; p < STATES; p++) begin
      if (cand[p*PM_W+:PM_W] == metric) found = 1'b1;
      if (cand[p*PM_W+:PM_W] - metric >= HALF) below = 1'b1;
    end
    return found && !below;
  endfunction

endpackage
