# Path-metric spread within the modulo ordering range, at NSYM = 4.
# The stage tasks prove the lemma of one ACS layer. That layer is
# combinational from its input metrics, which are free, so induction at depth
# 1 is a complete proof. window proves the chain of 14 stages by k-induction
# (length 2) with the lemma assumed for every layer, so it is unbounded too.
# metric proves the 6-bit metrics of one symbol slice against the metric rule
# for every y and E4. The slice is combinational up to its output register,
# so depth 1 is complete.

[tasks]
first_step stage
second_step stage
window
metric

[options]
stage: mode prove
stage: depth 1
window: mode prove
window: depth 2
metric: mode prove
metric: depth 1
timeout 420

[engines]
stage: smtbmc bitwuzla
window: smtbmc yices
metric: smtbmc bitwuzla

[script]
first_step: read_slang erx_mlse_formal_pkg.sv erx_mlse_stage_formal.sv erx_mlse_stage.v erx_mlse_acs.v erx_mlse_argmin.v --top erx_mlse_stage_formal -G LAYER=0
second_step: read_slang erx_mlse_formal_pkg.sv erx_mlse_stage_formal.sv erx_mlse_stage.v erx_mlse_acs.v erx_mlse_argmin.v --top erx_mlse_stage_formal -G LAYER=1
window: read_slang erx_mlse_formal_pkg.sv erx_mlse_window_formal.sv erx_mlse_window.v erx_mlse_stage.v erx_mlse_acs.v erx_mlse_argmin.v erx_mlse_best.v --top erx_mlse_window_formal
stage: prep -top erx_mlse_stage_formal
metric: read_slang erx_mlse_bm_formal.sv erx_mlse_bm.v --top erx_mlse_bm_formal
window: prep -top erx_mlse_window_formal
metric: prep -top erx_mlse_bm_formal

[files]
erx_mlse_formal_pkg.sv
erx_mlse_stage_formal.sv
erx_mlse_window_formal.sv
erx_mlse_bm_formal.sv
../../rtl/include/erx_params.vh
../../rtl/erx_mlse_window.v
../../rtl/erx_mlse_stage.v
../../rtl/erx_mlse_acs.v
../../rtl/erx_mlse_argmin.v
../../rtl/erx_mlse_best.v
../../rtl/erx_mlse_bm.v
