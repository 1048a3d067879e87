bind erx_adccal erx_adccal_sva #(
    .NSLICE(NSLICE)
) u_erx_adccal_sva (
    .clk               (clk),
    .rst_n             (cal_rst_n),
    .soft_rst          (soft_rst),
    .loop_phase        (loop_phase),
    .loop_sweep_run    (loop_sweep_run),
    .loop_recentre     (u_loop.recentre_q),
    .loop_clip_event   (loop_clip_event),
    .csr_settle        (csr_settle),
    .csr_bound_lo      (csr_bound_lo),
    .csr_bound_hi      (csr_bound_hi),
    .trim_valid        (trim_valid),
    .trim_ready        (trim_ready),
    .trim_slice        (trim_slice),
    .trim_kind         (trim_kind),
    .trim_code         (trim_code),
    .ram_rd_en         (ram_rd_en),
    .ram_rd_slice      (ram_rd_slice),
    .ram_est_wr_en     (ram_est_wr_en),
    .ram_est_wr_slice  (ram_est_wr_slice),
    .ram_state_wr_en   (ram_state_wr_en),
    .ram_state_wr_slice(ram_state_wr_slice),
    .ram_state_wr_data (ram_state_wr_data),
    .ram_state_wr_mask (ram_state_wr_mask)
);
