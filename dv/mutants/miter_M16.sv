  // free: adp_discard_count
  // depth: 2
  // cover: 8
  //
  // The mutant's soft reset opens a discard window of 31 edges that the
  // design does not have, and a LOAD or rst_n gives both copies the same
  // count. In the lane no update is valid within 30 edges of a soft-reset
  // edge, which miter_M16_env.sv proves on erx_lane.
  reg [5:0] since_reset = 6'd0;  // edges since rst_n or a soft reset

  always @(posedge clk) begin
    if (!rst_n || soft_rst) begin
      since_reset <= 6'd0;
    end else if (since_reset != 6'h3f) begin
      since_reset <= since_reset + 1'b1;
    end
  end

  always @* begin
    if (since_reset <= 6'd30) assume (!adp_valid_s27);
  end

  wire [4:0] discard_gold = gold_adp_discard_count;
  wire [4:0] discard_gate = gate_adp_discard_count;

  always @* begin
    if (discard_gold != discard_gate) begin
      assert (discard_gold == 5'd0);
      assert ({1'b0, discard_gate} == 6'd31 - since_reset);
    end
  end

  // SOFT RESET REACHED
  always @* begin
    cover (discard_gold != discard_gate);
  end
