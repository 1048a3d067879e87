bind erx_cdr erx_cdr_sva u_erx_cdr_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .soft_rst         (soft_rst),
    .seq_cdr_run      (seq_cdr_run),
    .seq_cdr_integrate(seq_cdr_integrate),
    .seq_int_load     (seq_int_load),
    .seq_slew         (seq_slew),
    .pi_code          (pi_code),
    .cdr_phase        (cdr_phase),
    .cdr_int          (cdr_int),
    .cdr_z_valid      (cdr_z_valid),
    .cdr_step         (cdr_step),
    .cdr_clamp_event  (cdr_clamp_event),
    .cdr_bound_event  (cdr_bound_event)
);
