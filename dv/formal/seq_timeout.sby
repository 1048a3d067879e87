[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang erx_seq_formal.sv erx_seq.v erx_seq_freq.v erx_seq_window.v --top erx_seq_formal
prep -top erx_seq_formal

[files]
erx_seq_formal.sv
../../rtl/include/erx_params.vh
../../rtl/include/erx_regs.vh
../../rtl/erx_seq.v
../../rtl/erx_seq_freq.v
../../rtl/erx_seq_window.v
