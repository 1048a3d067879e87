// Bound only in the coverage build (ERX_COVER), because the other builds leave the checker out.
`ifdef ERX_COVER
bind erx_adccal erx_adccal_cover #(
    .NSLICE(NSLICE),
    .G     (G)
) u_erx_adccal_cover (
    .clk                (clk),
    .rst_n              (cal_rst_n),
    .soft_rst           (soft_rst),
    .loop_phase         (loop_phase),
    .csr_enable         (csr_enable),
    .est_round_kept     (est_round_kept),
    .est_discard_invalid(est_discard_invalid),
    .est_discard_los    (est_discard_los),
    .est_discard_balance(est_discard_balance),
    .est_wr_valid       (est_wr_valid),
    .est_wr_slice       (7'(est_wr_slice)),
    .est_wr_skew        (est_wr_data[44:31]),
    .est_wr_round       (est_wr_mask[0]),
    .est_wr_stream      (est_wr_mask[31]),
    .sweep_run          (loop_sweep_run),
    .csr_slice_req      (csr_slice_req),
    .csr_slice_op       (csr_slice_op),
    .slice_write_go     (u_loop.slice_write_go),
    .slice_clamped      (u_loop.slice_clamped),
    .apb_decode         (u_csr.u_apb.apb_setup | u_csr.u_apb.apb_late),
    .dec_addr           (u_csr.dec_addr),
    .dec_kind_bad       (u_csr.dec_kind_bad),
    .apb_psel           (apb_psel),
    .apb_penable        (apb_penable),
    .apb_pwrite         (apb_pwrite),
    .apb_pstrb          (apb_pstrb),
    .loop_pinned        (loop_pinned),
    .loop_clip_event    (loop_clip_event),
    .trim_valid         (trim_valid),
    .trim_ready         (trim_ready),
    .trim_stall_event   (trim_stall_event),
    .trim_stalled       (trim_stalled)
);
`endif
