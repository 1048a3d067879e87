bind erx_seq erx_seq_sva #(
    .NSYM(NSYM)
) u_erx_seq_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .soft_rst         (soft_rst),
    .csr_load         (csr_load),
    .csr_ctrl         (csr_ctrl),
    .csr_timeouts     (csr_timeouts),
    .seq_state        (seq_state),
    .seq_lock         (seq_lock),
    .seq_load         (seq_load),
    .seq_int_load     (seq_int_load),
    .seq_int_value    (seq_int_value),
    .seq_retry_count  (seq_retry_count),
    .seq_restart      (seq_restart),
    .seq_hold         (seq_hold),
    .seq_cdr_run      (seq_cdr_run),
    .seq_cdr_integrate(seq_cdr_integrate),
    .seq_lock_event   (seq_lock_event)
);
