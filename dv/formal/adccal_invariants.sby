# Settle time, trim bounds, zero sum after re-centring and trim request
# stability of erx_adccal at NSLICE = 4, with est and the register file left
# open. prove is unbounded (k-induction, length 12, longer than the step
# pipeline) for the settle time, the bounds and the request, with helper
# invariants. The zero sum needs a MEASURE and an APPLY of one sweep, which
# no short induction window holds, so sweep is a bounded check of 64 steps
# on the shortest path through a sweep (no stall, no settle time, no
# software request), with every estimate and the rest of the configuration
# free. APPLY ends in step 49 and the write pass writes in step 52, as the
# cover task (56 steps) shows.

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
cover: depth 56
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
