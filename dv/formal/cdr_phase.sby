[options]
mode prove

[engines]
smtbmc yices

[script]
read_slang -I . erx_cdr_formal.sv erx_cdr.v erx_cdr_csa.v erx_cdr_csa_tree.v erx_cdr_loop.v erx_cdr_pd.v erx_cdr_pd_symbol.v erx_cdr_pin.v --top erx_cdr_formal
prep -top erx_cdr_formal

[files]
erx_cdr_formal.sv
../../rtl/include/erx_params.vh
../../rtl/erx_cdr.v
../../rtl/erx_cdr_csa.v
../../rtl/erx_cdr_csa_tree.v
../../rtl/erx_cdr_loop.v
../../rtl/erx_cdr_pd.v
../../rtl/erx_cdr_pd_symbol.v
../../rtl/erx_cdr_pin.v
