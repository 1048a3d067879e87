bind erx_ffe erx_ffe_sva #(
    .NSYM(NSYM)
) u_erx_ffe_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .soft_rst       (ffe_soft_rst),
    .adc_valid      (adc_valid),
    .adc_data       (adc_data),
    .adp_bank       (adp_bank),
    .seq_main_cursor(seq_main_cursor),
    .cap_valid      (cap_valid),
    .cap_data       (cap_data),
    .ffe_y_valid    (ffe_y_valid),
    .ffe_y          (ffe_y),
    .ffe_sat_count  (ffe_sat_count),
    .slc_valid      (slc_valid),
    .slc_d          (slc_d),
    .slc_u          (slc_u),
    .slc_d_last     (slc_d_last),
    .slc_u_last     (slc_u_last),
    .ffe_taps_s1    (ffe_taps_s1)
);
