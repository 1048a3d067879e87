# Sequencer progress within the timeout of every acquisition state, at NSYM = 4.
# prove is unbounded (k-induction, length 4), for any timeout value, any
# decimation and any CDR input, CFG_ACQ and CFG_CENTRE. It also shows that no
# state restarts before its timeout edge without CMD.RESTART.
# cover is a bounded search of 110 steps on the NSYM = 128 build, where an AGC
# frame is one cycle (at NSYM = 4 the AGC timeout lies at least 2,048 cycles
# after entry). It reaches the timeouts of SIGNAL_DETECT, AGC, CDR_COARSE and
# LOS_HOLD. The shortest timeout is 64 cycles and CDR_COARSE is entered at the
# earliest after 32 AGC blocks, so its timeout lies near step 100.
# The cover build (SEQ_COVER) wires the CDR inputs to an idle CDR (no valid
# block, zero error, phase, transitions and integral) and CFG_ACQ and
# CFG_CENTRE to their reset values. Synthesis then removes the Centre bins,
# compare tree and confirm count, about half of the state bits. With them the
# search does not reach the CDR_COARSE timeout within its limit. A cover
# reached on the narrower inputs is still reachable on the free ones.
# FFE_SLICER and MLSE follow a lock window of at least 64 cycles each, which
# puts their timeouts beyond the search.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 110
cover: timeout 1200
prove: timeout 420

[engines]
smtbmc yices

[script]
prove: read_slang erx_seq_formal.sv erx_seq.v erx_seq_acq.v erx_seq_centre.v erx_seq_slip.v erx_seq_window.v --top erx_seq_formal
cover: read_slang -D SEQ_COVER -G NSYM=128 erx_seq_formal.sv erx_seq.v erx_seq_acq.v erx_seq_centre.v erx_seq_slip.v erx_seq_window.v --top erx_seq_formal
prep -top erx_seq_formal

[files]
erx_seq_formal.sv
../../rtl/include/erx_params.vh
../../rtl/include/erx_regs.vh
../../rtl/erx_seq.v
../../rtl/erx_seq_acq.v
../../rtl/erx_seq_centre.v
../../rtl/erx_seq_slip.v
../../rtl/erx_seq_window.v
