# Phase-code step, no integration while frozen and the held frequency, at NSYM = 4.
# prove is unbounded (k-induction, length 4). The cover task is a bounded
# search of 24 steps, enough for a reset, a block through the detector (9
# stages) and the wrap or the frozen integral after it.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24
timeout 420

[engines]
smtbmc yices

[script]
read_slang erx_cdr_formal.sv erx_cdr.v erx_cdr_csa.v erx_cdr_csa_tree.v erx_cdr_err.v erx_cdr_loop.v erx_cdr_pd.v erx_cdr_pd_symbol.v erx_cdr_pin.v erx_popcount.v --top erx_cdr_formal
prep -top erx_cdr_formal

[files]
erx_cdr_formal.sv
../../rtl/include/erx_params.vh
../../rtl/erx_cdr.v
../../rtl/erx_cdr_csa.v
../../rtl/erx_cdr_csa_tree.v
../../rtl/erx_cdr_err.v
../../rtl/erx_cdr_loop.v
../../rtl/erx_cdr_pd.v
../../rtl/erx_cdr_pd_symbol.v
../../rtl/erx_cdr_pin.v
../../rtl/erx_popcount.v
