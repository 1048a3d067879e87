# One coefficient bank per block, at NSYM = 4.
# updates and copies are unbounded proofs by k-induction. Depth 12 and 8 are
# the induction lengths at which the helper assertions close, not bounds.
# The cover tasks are bounded searches of 44 steps: the first update after a
# LOAD is written at edge b + 28, and the reset and the pipeline in front of
# block b take the rest, so 44 steps reach it with margin.

[tasks]
updates update_check
copies copy_check
updates_cover update_check
copies_cover copy_check

[options]
updates: mode prove
updates: depth 12
copies: mode prove
copies: depth 8
updates_cover: mode cover
updates_cover: depth 44
copies_cover: mode cover
copies_cover: depth 44
timeout 420

[engines]
smtbmc bitwuzla

[script]
update_check: read_slang erx_adapt_formal.sv erx_adapt.v erx_adapt_agc.v erx_adapt_bank.v erx_adapt_coef.v erx_adapt_delay.v erx_adapt_lane.v erx_adapt_sample.v erx_adapt_step.v erx_adapt_sum.v erx_adapt_target.v erx_ffe.v erx_ffe_map_prefix.v erx_ffe_slicer.v erx_ffe_slicer_group.v erx_ffe_slicer_map.v erx_ffe_symbol.v erx_ffe_tap_replica.v erx_mlse.v erx_mlse_acs.v erx_mlse_argmin.v erx_mlse_best.v erx_mlse_bm.v erx_mlse_delay.v erx_mlse_expected_copy.v erx_mlse_metric.v erx_mlse_stage.v erx_mlse_window.v erx_popcount.v erx_soft_rst_pipe.v --top erx_adapt_formal
copy_check: read_slang erx_adapt_formal.sv erx_adapt.v erx_adapt_agc.v erx_adapt_bank.v erx_adapt_coef.v erx_adapt_delay.v erx_adapt_lane.v erx_adapt_sample.v erx_adapt_step.v erx_adapt_sum.v erx_adapt_target.v erx_ffe.v erx_ffe_map_prefix.v erx_ffe_slicer.v erx_ffe_slicer_group.v erx_ffe_slicer_map.v erx_ffe_symbol.v erx_ffe_tap_replica.v erx_mlse.v erx_mlse_acs.v erx_mlse_argmin.v erx_mlse_best.v erx_mlse_bm.v erx_mlse_delay.v erx_mlse_expected_copy.v erx_mlse_metric.v erx_mlse_stage.v erx_mlse_window.v erx_popcount.v erx_soft_rst_pipe.v --top erx_adapt_formal -G COPIES=1
prep -top erx_adapt_formal
copy_check: cutpoint w:adp_bank

[files]
erx_adapt_formal.sv
../../rtl/include/erx_params.vh
../../rtl/include/erx_regs.vh
../../rtl/erx_adapt.v
../../rtl/erx_adapt_agc.v
../../rtl/erx_adapt_bank.v
../../rtl/erx_adapt_coef.v
../../rtl/erx_adapt_delay.v
../../rtl/erx_adapt_lane.v
../../rtl/erx_adapt_sample.v
../../rtl/erx_adapt_step.v
../../rtl/erx_adapt_sum.v
../../rtl/erx_adapt_target.v
../../rtl/erx_ffe.v
../../rtl/erx_ffe_map_prefix.v
../../rtl/erx_ffe_slicer.v
../../rtl/erx_ffe_slicer_group.v
../../rtl/erx_ffe_slicer_map.v
../../rtl/erx_ffe_symbol.v
../../rtl/erx_ffe_tap_replica.v
../../rtl/erx_mlse.v
../../rtl/erx_mlse_acs.v
../../rtl/erx_mlse_argmin.v
../../rtl/erx_mlse_best.v
../../rtl/erx_mlse_bm.v
../../rtl/erx_mlse_delay.v
../../rtl/erx_mlse_expected_copy.v
../../rtl/erx_mlse_metric.v
../../rtl/erx_mlse_stage.v
../../rtl/erx_mlse_window.v
../../rtl/erx_popcount.v
../../rtl/erx_soft_rst_pipe.v
