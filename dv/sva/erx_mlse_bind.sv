bind erx_mlse erx_mlse_sva #(
    .NSYM(NSYM)
) u_mlse_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .soft_rst         (mlse_soft_rst),
    .ffe_y_valid      (ffe_y_valid),
    .mlse_valid       (mlse_valid),
    .mlse_bm_sat_count(mlse_bm_sat_count),
    .ffe_y            (ffe_y),
    .mlse_expected_s5 (u_metric.mlse_expected_s5),
    .mlse_bm_s6       (u_metric.mlse_bm_s6),
    .mlse_window_bm   (mlse_window_bm)
);

bind erx_mlse_stage erx_mlse_stage_sva #(
    .SEG (SEG),
    .STEP(STEP)
) u_stage_sva (
    .clk      (clk),
    .pm_in    (mlse_pm_in),
    .bm_first (mlse_bm_first),
    .bm_second(mlse_bm_second),
    .pm_mid   (mlse_pm_mid),
    .pm_next  (mlse_pm_next)
);
