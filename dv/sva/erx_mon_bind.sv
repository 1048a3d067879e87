bind erx_mon erx_mon_sva #(
    .NSYM(NSYM)
) u_mon_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .soft_rst       (soft_rst),
    .csr_cnt_clr    (csr_cnt_clr),
    .csr_hist_clear (csr_hist_clear),
    .csr_hist_read  (csr_hist_read),
    .csr_hist_addr  (csr_hist_addr),
    .mon_hist_ready (mon_hist_ready),
    .mon_hist_data  (mon_hist_data),
    .mon_hist_done  (mon_hist_done),
    .mon_prbs_sat   (mon_prbs_sat),
    .prbs_bit_count (mon_prbs_bit_count),
    .prbs_err_count (mon_prbs_err_count),
    .event_counts   (u_counters.cnt_live),
    .hist_take      (u_hist.hist_take),
    .hist_busy      (u_hist.hist_busy),
    .hist_sweep_addr(u_hist.hist_sweep_addr),
    .hist_valid_s1  (u_hist.hist_valid_s1),
    .hist_valid_s2  (u_hist.hist_valid_s2),
    .hist_bin_s2    (u_hist.hist_bin_s2),
    .hist_read_issue(u_hist.hist_read_issue),
    .ram_wr_en      (u_hist.ram_wr_en),
    .ram_wr_addr    (u_hist.ram_wr_addr),
    .ram_wr_data    (u_hist.ram_wr_data)
);
