bind erx_lane erx_lane_sva #(
    .NSYM(NSYM)
) u_erx_lane_sva (
    .clk              (clk),
    .rst_n            (lane_rst_n),
    .soft_rst         (soft_rst_seq),
    .adp_bank         (adp_bank),
    .adp_epoch        (adp_epoch),
    .ffe_y_valid      (ffe_y_valid),
    .slc_valid        (slc_valid),
    .adp_err_valid    (adp_err_valid),
    .ffe_taps         (u_ffe.ffe_taps_s1[159:0]),
    .slc_spec         (u_ffe.u_slicer.g_group[0].u_group.slc_spec_s5),
    .slc_al           (u_ffe.u_slicer.g_group[0].u_group.slc_al_s6),
    .mlse_expected    (u_mlse.u_metric.mlse_expected_s5[191:0]),
    .adapt_expected   (u_adapt.u_target.adp_level4_s25),
    .adapt_alpha      (u_adapt.u_target.adp_alpha_s25),
    .coef_write       (u_adapt.u_bank.adp_coef_write),
    .pi_code          (pi_code),
    .cdr_int          (cdr_int),
    .seq_cdr_run      (seq_cdr_run),
    .seq_cdr_integrate(seq_cdr_integrate),
    .seq_int_load     (seq_int_load),
    .seq_slew         (seq_slew),
    .seq_state        (seq_state),
    .seq_load         (seq_load),
    .csr_timeouts     (csr_timeouts)
);
