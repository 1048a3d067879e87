[tasks]
first_step
second_step
window

[options]
first_step: mode bmc
first_step: depth 1
second_step: mode bmc
second_step: depth 1
window: mode prove
window: depth 2

[engines]
smtbmc bitwuzla

[script]
first_step: read_slang erx_mlse_formal.sv erx_mlse_stage.v erx_mlse_acs.v erx_mlse_argmin.v --top erx_mlse_stage_formal -G LAYER=0
second_step: read_slang erx_mlse_formal.sv erx_mlse_stage.v erx_mlse_acs.v erx_mlse_argmin.v --top erx_mlse_stage_formal -G LAYER=1
window: read_slang erx_mlse_formal.sv erx_mlse_window.v erx_mlse_stage.v erx_mlse_acs.v erx_mlse_argmin.v erx_mlse_best.v --top erx_mlse_window_formal
first_step: prep -top erx_mlse_stage_formal
second_step: prep -top erx_mlse_stage_formal
window: prep -top erx_mlse_window_formal
first_step: stat
second_step: stat

[files]
erx_mlse_formal.sv
../../rtl/include/erx_params.vh
../../rtl/erx_mlse_window.v
../../rtl/erx_mlse_stage.v
../../rtl/erx_mlse_acs.v
../../rtl/erx_mlse_argmin.v
../../rtl/erx_mlse_best.v
