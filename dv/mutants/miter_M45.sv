  // free: est_group_q est_xg_s1 est_xg_s2 est_absg_s2 est_signg_s2
  // depth: 2
  // cover: 6
  // groups: 1 2 4
  //
  // The mutant's group index is all ones from rst_n until the first sweep
  // start or soft reset, which set both copies to group 0. The round is idle
  // all that time, so the group words it selects are never summed.
  wire group_differs = gold_est_group_q != gate_est_group_q;
  wire words_differ = (gold_est_xg_s2 != gate_est_xg_s2) ||
      (gold_est_absg_s2 != gate_est_absg_s2) || (gold_est_signg_s2 != gate_est_signg_s2);

  always @* begin
    if (group_differs) begin
      assert (~|gold_est_group_q);
      assert (&gate_est_group_q);
      assert (!gold_est_active_q);
      assert (!gold_est_sum_s1);
    end
    if (gold_est_xg_s1 != gate_est_xg_s1) assert (!gold_est_sum_s1);
    if (words_differ) assert (!gold_est_sum_s2);
  end

  // SINGLE GROUP
  // The mutant's index of 1 is out of range, so the induction must be told
  // that the design's index stays at group 0.
  always @* begin
    if (G == NSLICE) assert (~|gold_est_group_q);
  end

  // MUTANT STATE REACHED
  always @* begin
    cover (rst_n && group_differs && loop_sweep_run && !gold_est_run_q);
    cover (rst_n && !group_differs && words_differ);
  end
