+incdir+rtl/include
rtl/erx_adapt.v
rtl/erx_adapt_agc.v
rtl/erx_adapt_bank.v
rtl/erx_adapt_coef.v
rtl/erx_adapt_delay.v
rtl/erx_adapt_lane.v
rtl/erx_adapt_sample.v
rtl/erx_adapt_step.v
rtl/erx_adapt_sum.v
rtl/erx_adapt_target.v
rtl/erx_apb_slave.v
rtl/erx_cdr.v
rtl/erx_cdr_csa.v
rtl/erx_cdr_csa_tree.v
rtl/erx_cdr_err.v
rtl/erx_cdr_loop.v
rtl/erx_cdr_pd.v
rtl/erx_cdr_pd_symbol.v
rtl/erx_cdr_pin.v
rtl/erx_csr.v
rtl/erx_csr_coef.v
rtl/erx_ffe.v
rtl/erx_ffe_map_prefix.v
rtl/erx_ffe_slicer.v
rtl/erx_ffe_slicer_group.v
rtl/erx_ffe_slicer_map.v
rtl/erx_ffe_symbol.v
rtl/erx_ffe_tap_replica.v
rtl/erx_irq_reg.v
rtl/erx_lane.v
rtl/erx_mlse.v
rtl/erx_mlse_acs.v
rtl/erx_mlse_argmin.v
rtl/erx_mlse_best.v
rtl/erx_mlse_bm.v
rtl/erx_mlse_delay.v
rtl/erx_mlse_expected_copy.v
rtl/erx_mlse_metric.v
rtl/erx_mlse_stage.v
rtl/erx_mlse_window.v
rtl/erx_mon.v
rtl/erx_mon_counters.v
rtl/erx_mon_event_counter.v
rtl/erx_mon_hist.v
rtl/erx_mon_log2.v
rtl/erx_mon_prbs.v
rtl/erx_mon_prbs_slice.v
rtl/erx_mon_snr.v
rtl/erx_popcount.v
rtl/erx_ram_1r1w.v
rtl/erx_rst_sync.v
rtl/erx_seq.v
rtl/erx_seq_acq.v
rtl/erx_seq_centre.v
rtl/erx_seq_slip.v
rtl/erx_seq_window.v
rtl/erx_soft_rst_pipe.v
