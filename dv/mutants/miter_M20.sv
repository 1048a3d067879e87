  // free: seq_signal_run_q
  // depth: 2
  // cover: 8
  //
  // The mutant's run reads all ones from rst_n until the first edge after its
  // release, where the signal flag clears it. The sequencer sits in IDLE
  // then and does not read the run. The flag comes from a register of
  // erx_adapt on the same reset, which miter_M20_env.sv proves on the lane.
  reg in_reset = 1'b1;  // rst_n was low at the last edge

  always @(posedge clk) in_reset <= !rst_n;

  always @* begin
    if (in_reset) assume (!adp_signal);
  end

  wire [7:0] run_gold = gold_seq_signal_run_q;
  wire [7:0] run_gate = gate_seq_signal_run_q;

  always @* begin
    if (run_gold != run_gate) begin
      assert (run_gold == 8'd0);
      assert (run_gate == 8'hff);
      assert (!rst_n || in_reset);
      assert (gold_seq_state_q == 3'd0);
    end
  end

  // RESET RELEASE REACHED
  always @* begin
    if (rst_n) cover (run_gold != run_gate);
  end
