# Settle time, trim bounds, zero sum after re-centring and trim request
# stability of erx_adccal at NSLICE = 4, with est and the register file left
# open. prove is unbounded (k-induction, length 12, longer than the step
# pipeline) for the settle time, the bounds, the request and the RAM port,
# with helper invariants. The zero sum needs a MEASURE and an APPLY of one
# sweep, which no short induction window holds, so sweep is a bounded check
# of 64 steps on the shortest path through a sweep: constant control (no
# stall, no settle time, no software request), a step shift of 9 and gain and
# skew estimates in -16..15, with the bounds, kind enables and polarity free.
# With free shifts and estimates the solver did not finish the step that ends
# APPLY in 13 minutes. APPLY ends in step 53 and the write pass writes after
# it, as the cover task (60 steps) shows. The memory is mapped before the
# AIG, so a failing sweep shows as ERROR (no trace), never as PASS.

[tasks]
prove
sweep
cover

[options]
prove: mode prove
prove: depth 12
sweep: mode bmc
sweep: depth 64
cover: mode cover
cover: depth 60
timeout 1500

[engines]
prove: smtbmc yices
sweep: abc bmc3
cover: smtbmc yices

[script]
prove: read_slang -I. erx_adccal_formal.sv erx_adccal_loop.v erx_adccal_step.v erx_adccal_ram.v erx_adccal_trim.v --top erx_adccal_formal
sweep: read_slang -I. -D ERX_SWEEP_PATH erx_adccal_formal.sv erx_adccal_loop.v erx_adccal_step.v erx_adccal_ram.v erx_adccal_trim.v --top erx_adccal_formal
cover: read_slang -I. -D ERX_SWEEP_PATH erx_adccal_formal.sv erx_adccal_loop.v erx_adccal_step.v erx_adccal_ram.v erx_adccal_trim.v --top erx_adccal_formal
prep -top erx_adccal_formal
sweep: flatten
sweep: memory_map -formal
sweep: techmap
sweep: opt -fast
sweep: setundef -anyseq

[files]
erx_adccal_formal.sv
../../rtl/include/erx_adccal_params.vh
../../rtl/erx_adccal_loop.v
../../rtl/erx_adccal_step.v
../../rtl/erx_adccal_ram.v
../../rtl/erx_adccal_trim.v
