# Espoo-RXDSP

Receiver DSP IP for the host side of an 800G optical module, in
Verilog-2005. The repository holds two blocks, each its own top and usable
alone:

- `erx_lane`, a 106.25 Gb/s PAM4 receiver lane. It takes 128 ADC symbols per
  cycle at 415 MHz, equalizes them with a 16-tap FFE, detects them with a
  4-state block-parallel MLSE on a 1 + αD target, recovers the clock with a
  Mueller-Muller loop and adapts every coefficient in the background. Eight
  identical lanes sit on one chip.
- `erx_adccal`, the background offset, gain and timing-skew calibration of
  the 128-way time-interleaved ADC in front of a lane. It sits beside the lane
  on the same sample bus and clock and corrects the ADC through its per-slice
  trims, so it adds nothing to the sample path. The lane never instantiates
  it.

```
 adc_data ─► erx_ffe ── y ──► erx_mlse ── decisions ─► Gray ─► rx_data (PCS)
  7b x 128   16-tap FFE        4-state Viterbi                 2 x 128 bits
             PAM4 slicers      16 windows x 32 steps      └─► erx_mon  PRBS31, SNR,
               │ u, d                   │                              histogram
               ▼                        ▼
            erx_cdr ─► pi_code      erx_adapt ◄── y, x signs
            MM + pin, 2nd order     sign-sign LMS, banks, AGC ─► vga_code
 erx_seq: measured acquisition, slip check, lock    erx_csr: APB4 registers, irq

 adc_data ──► erx_adccal_est ──► erx_adccal_loop ──► erx_adccal_trim ──► trim port (ADC)
 (same bus)   round sums per      per-slice state     write pass, settle
              group of 16         in a 1R1W RAM
 erx_adccal_csr: APB4 registers, readback, software trims, irq
```

## Features

erx_lane:

- 16-tap FFE with 7-bit samples, 10-bit taps, main cursor 2..5, one round and
  saturate to 9 bits, four pipeline stages.
- PAM4 slicer cancelling the αD post-cursor with speculative thresholds and a
  parallel prefix over the block.
- MLSE: 4-state Viterbi, 6-bit branch metrics computed once per symbol, 8-bit
  modulo path metrics, two ACS steps per stage, register-exchange survivors,
  sixteen 8-symbol segments per cycle from 32-step windows.
- Type-A Mueller-Muller CDR with a per-transition pin on the first pre-cursor
  tap, second-order loop with a 22-bit integral, anti-windup and a ±8 code step
  clamp, 10 cycles from ADC word to phase code.
- Sign-sign LMS on the taps, α, levels and thresholds over a rotating
  decimated subset, with bounds, freeze, hold, shadow, committed and snapshot
  banks, and an AGC loop driving the VGA.
- Acquisition sequencer with timeouts, a measured frequency acquisition
  (bursts of the slicer error count counted over an open-loop window and
  loaded into the integral, repeated while the count is large, then pull-in
  and confirm), lock from error rate, phase variance and a slip detector that
  keeps running while locked, loss-of-signal hold and restart.
- Monitor with a PRBS31 checker, saturating event counters, an MSE-based SNR
  estimate with two fraction bits in its sums, and a 512-bin histogram in a
  1R1W RAM.
- APB4 register file with interrupts and a C header (`sw/erx_lane_regs.h`).
  The soft reset reaches every datapath unit through registered copies.
- Builds at NSYM = 128 (product), 16, 8 and 4 from the same RTL.

erx_adccal:

- Per slice and round of 2^K words, the sum of samples, the sum of
  abs(x - o), the count of positive samples and the sign agreement with the
  next slice (XNOR, no multiplier), with the all-slice abs sum of the same
  round as the gain reference, so common gain steps cancel.
- Rounds are discarded on an invalid word, on a word that fails the
  signal-detect amplitude rule, or on a slice whose positive count lies
  outside 3/8 to 5/8 of the round. Discards are counted per reason.
- Per-slice 16-bit offset, gain and skew accumulators in a 1R1W RAM (two
  ASAP7 register-file macros at NSLICE = 128), stepped once per sweep with
  round-half-to-even, per-kind bounds, per-slice freeze and clip counts.
  Gain and skew are re-centred on their mean, except while a slice of the kind
  is pinned.
- Trim port with valid/ready, written in ascending slice order after every
  sweep, followed by a settle time before the next round. Every trim is
  written after either reset and on enable. Software trim writes go through
  the loop state.
- APB4 registers with converged status, sweep counter, indexed readback of
  every slice's estimates and trims, and interrupts (converged, trim at
  bound, write pass stalled). C header `sw/erx_adccal_regs.h`.
- Builds at NSLICE = 128 with groups of 16 (product), 16 and 4.

The specification is `doc/specification.rst`, ports and registers are in
`doc/interface.rst`, the review cases in `doc/design_review.rst` and the
verification plan in `doc/verification_plan.rst`. Each block has its own
chapters there.

## Use

```
make lint test elab     # the test command CI runs (.ci/run), both blocks
make coverage formal    # coverage from make test's data, proofs at NSYM = 4 and NSLICE = 4 (also in CI)
make mutants-ci         # the planted one-line faults of both blocks (also in CI)
make mutant-proofs      # the equivalence proofs of M16 and M20
make targets            # long target measurements: the lane at NSYM = 128, erx_adccal convergence
make synth              # full-size lane synthesis and timing on ASAP7
make synth-adccal       # erx_adccal at NSLICE = 128, G = 16, synthesis and timing
make pnr                # lane layout unit by unit (see the results below)
make pnr-adccal         # erx_adccal layout, ADCCAL_PNR_NSLICE=128 by default
make gate               # the lane netlist at NSYM = 4 in Icarus from unknown state
make sva-planted        # each planted bug must fire its lane assertion
```

The tools are Verilator 5.052 with ccache, slang, Yosys with read_slang,
SymbiYosys with yices and bitwuzla, eqy, OpenROAD with the ASAP7 platform,
Icarus Verilog, and Python 3 with numpy and scipy in a venv that `make venv`
creates. `make test` builds with coverage, and `make coverage` reads that data
when `rtl/` and `dv/` are unchanged since, and otherwise runs the suite again.
CI runs lint, test, elab, coverage, formal and every mutant row of both blocks
(`.ci/run`). On this 8-core machine its stages took 12.5 minutes for lint, test and elab, 11 minutes for coverage with a second test run, and 7.5 minutes for the mutant rows, with the proofs beside them. The long target measurements, synthesis, layout and
the gate-level check stay out of CI.

## Status

The lane is at release 1.0 with the misses listed below. Since that release
its frequency search has been replaced by a measured acquisition and a slip
check. The release could lock while slipping, with thousands of symbol errors
on the 20 dB channel. Now a slip drops lock, but at NSYM = 128 one symbol
error can still follow the rise of `rx_lock`, and the CDR lock target is still
missed there. erx_adccal is complete and meets its residual targets at the
settings its tests program, but it has not been laid out.

## Measured results, erx_lane

Each figure names the make target that measured it. Top-level tests in
`make test` run at NSYM = 16 (one at NSYM = 8), because the full-size
testbench takes about a quarter of an hour to build. `make targets` runs the
long measurements at NSYM = 128. At NSYM = 16 the adaptation takes 128/NSYM
times as many cycles as at full size for the same symbols, so the tests scale
their lock budget from enable and program the acquisition settings that the
specification gives for the smaller size. Figures marked "release 1.0" were
measured on the release RTL and have not been taken again since the
acquisition and soft-reset changes.

| Figure | Requirement | Measured | Target |
| --- | --- | --- | --- |
| ADC to phase code, worst slice | at most 12 cycles | 10 cycles | `make test` (latency) |
| ADC to bits, worst slice | at most 40 cycles | 26 cycles | `make test` (latency) |
| Bit-true model agreement | exact on every trace point | exact in every test run that reached the comparison | `make test`, `make targets` |
| Fixed-coefficient lane, three channels | no errors at high SNR | no symbol errors over about 130,000 symbols each | `make test` (e2e) |
| Lock on clean data | no symbol error while `rx_lock` is high, beyond the floor the specification states | every main test at NSYM = 16 that reaches lock | `make test` |
| CDR at L_ext = 6, ±200 ppm, detector gain ×0.5 to ×2 of the fixed-tap gain (216 per code) | stable | acquisition gains 10 of 10 points hold; tracking gains Kp 2, Ki 6: 8 of 10, the ×2 points (432) oscillate | `make test` (cdr_sweep) |
| CDR lock from ±200 ppm, NSYM = 128 | within 8,000 cycles | 4 of 8 points, 3,222 to 5,181 cycles from CDR_COARSE entry (8 dB at +200 ppm, 20 dB at ±200 and +125 ppm), but on the three 20 dB points the PCS sink sees one symbol error within 4,096 symbols after `rx_lock`; 8 dB at -200 ppm and 14 dB at ±200 ppm reach no lock in 30,000 cycles, 14 dB at -75 ppm locks after three retries | `make targets` (acq_*_l) |
| CDR lock from ±200 ppm, NSYM = 16 | within 8,000 cycles | 8 of 8 points, 920 to 2,519 cycles from CDR_COARSE entry; the sweep's detuned preset at ±200 ppm locks from -200 ppm and takes 11,313 cycles from +200 ppm | `make test` (acq_*) |
| CDR lock, model sweep, -200 to +200 ppm in 25 ppm steps, 8 phases, 3 channels and a detuned preset | every run within 8,000 cycles, none leaving CDR_COARSE slipping | NSYM = 128: 493 of 544 runs, none slipping; NSYM = 16: 429 of 544, 17 slipping | `dv/model/sweep_acq.py` |
| Slip after lock, jitter while locked | a slip drops lock, tracked jitter never does | 150 ppm step drops lock within LOL_COUNT windows; 0.2 UIpp at 1 MHz at L_ext 0 and 6 over LOCK_WIN 3 to 6 keeps lock and clean data | `make test` (slip_track, sj_track_*) |
| MLSE SER against unwindowed float Viterbi, 2.04 M symbols | ratio at most 1.25 | 3.33e-5 against 3.13e-5, ratio 1.06, but the float SER at the test's noise is now below the 1e-4 to 1e-3 of the measurement conditions, so the test fails on them | `make targets` (ser_14db) |
| SNR estimate against float MMSE with the same taps, within 50,000 cycles | within 0.5 dB | with every coefficient adapting 34.19 against 34.80 dB (8 dB channel), 31.69 against 32.73 (14 dB), 30.12 against 30.83 (20 dB); with the levels held at their presets and α frozen 4,096 cycles after lock, 34.31 against 34.81, 32.62 against 32.93, 30.62 against 30.90 (snr_*_hold) | `make targets` (snr_*) |
| SNR register against float with the lane's own taps, fixed coefficients | within 0.5 dB | 32.81/32.95, 31.75/31.85, 30.19/30.16 dB | `make test` (snr_est_*) |
| Phase error with 0.2 UI SJ at 1 MHz, PIN_TARGET at the best phase | at most 0.03 UI rms | 0.0273 UI at L_ext = 0, 0.0280 UI at L_ext = 6 | `make targets` (jitter_14db, jitter_14db_lext6) |
| Restart of a locked lane with PIN_TARGET at the best phase | relock without windup | relock, no step clamp, c(m-1) back at PIN_TARGET | `make test` (pin_restart) |
| AGC start at 1/3 and 3× nominal amplitude | settles, no retry | CDR_COARSE reached with the VGA code within 4 codes of nominal | `make test` (agc_low, agc_high) |
| Runs of 1,200 cycles at each level | coefficients, VGA code, lock and phase held | held, adaptation back within 200 cycles | `make test` (runs, runs_manual) |
| Configuration writes under traffic | outcome stated for every field | every group written at random edges, exact against the model | `make test` (cfg_traffic) |
| APB read timing | stated for every register | every readable register against the model's value of cycle e - 2, reads right behind each command | `make test` (read_timing) |
| Cells, full-size lane on ASAP7 | | 2.24 M cells, 0.33 mm² (FFE 1.13 M, MLSE 0.95 M, adapt 108 k, CDR 28 k), before the acquisition change | `make synth` |
| Worst setup slack at WC, 2.41 ns | ≥ 0 | ≥ +225 ps in every unit (CDR +225, adapt +317, MLSE +449, seq +482, FFE +584, csr +797, mon +822 ps), before the acquisition change | `make synth` |
| Setup slack of the soft-reset tree at WC | ≥ 0 | +974 ps | `make synth` |
| Worst hold slack at BC | ≥ 0 | ≥ +9 ps in every unit | `make synth` |
| Layout, erx_mon at NSYM = 4 | routed, no DRC, slack ≥ 0 at WC and BC | 10,744 cells, 1,611 µm², every net routed, 0 DRC; setup WC +540 ps, hold WC +55 ps, setup BC +1,029 ps, hold BC +17 ps (release 1.0) | `make pnr` (PNR_UNITS=erx_mon) |
| Layout, erx_cdr at NSYM = 4 | routed, no DRC, slack ≥ 0 at WC and BC | 5,508 cells, 647 µm², every net routed, 0 DRC; setup WC +192 ps, hold WC +12 ps, setup BC +878 ps, hold BC +12 ps (release 1.0, before the slicer error count) | `make pnr` (PNR_UNITS=erx_cdr) |
| Layout, erx_csr at full size | routed, no DRC, slack ≥ 0 at WC and BC | 14,909 cells, 1,626 µm², core 80 x 80 µm, every net routed, 0 DRC; setup WC +483 ps, hold WC +50 ps, setup BC +959 ps, hold BC +23 ps (before CFG_ACQ and the soft-reset history) | `make pnr` (PNR_UNITS=erx_csr) |
| Layout, erx_seq at full size | routed, no DRC, slack ≥ 0 at WC and BC | 7,728 cells, 919 µm², core 44 x 44 µm, every net routed, 0 DRC; setup WC +62 ps, hold WC +22 ps, setup BC +290 ps, hold BC +12 ps | `make pnr` (PNR_UNITS=erx_seq) |
| Layout, erx_mlse_window, one window of erx_mlse at NSYM = 4 | routed, no DRC, slack ≥ 0 at WC and BC | not finished: 52,071 cells on a 140 µm core, global route without overflow, setup WC -22.5 ps (total -277 ps) and hold BC +0.3 ps after global route; detailed routing stopped in its first pass | `make pnr` (PNR_UNITS=erx_mlse_window) |
| Layout, erx_adapt and erx_ffe at NSYM = 4, erx_mlse_metric | routed, no DRC, slack ≥ 0 at WC and BC | not run; the flow's synthesis gives 46,181, 46,365 and 24,262 cells | `make pnr` (PNR_UNITS=erx_adapt, erx_ffe, erx_mlse_metric) |
| Gate-level, lane netlist at NSYM = 4 from X | control outputs known after reset, one test passes | passes (release 1.0) | `make gate` |
| Proofs at NSYM = 4 | all proved | 11 tasks pass: 7 unbounded proofs by k-induction (any timeout value for the sequencer) and 4 cover searches | `make formal` |
| Lane checker (the properties of the proofs as bound SVA) | never fires, and fires on each planted bug | silent in every main test at NSYM = 16; 5 of 5 planted bugs fire (release 1.0) | `make test`, `make sva-planted` |
| Line coverage | 90% | 99.7%, 1415 of 1419 (NSYM = 16, passing tests only) | `make coverage` |
| Branch coverage | 90% | 98.6%, 412 of 418 | `make coverage` |
| Cover points hit | all | 64 of 66; `c_step_clamp_high` and `c_confirm_margin` listed with their reasons in `dv/coverage/cover_missed.txt` | `make coverage` |
| Mutants M01 to M30 (deliberate test bugs) | every row killed or proved equivalent, at most two waived | 25 killed, M05 proved by eqy, M16 and M20 proved by a miter and a lane property, M03 and M09 waived | `make mutants-ci`, `make mutant-proofs` |

## Measured results, erx_adccal

Block tests run at NSLICE = 16 (one smoke test at 4) against the block's
bit-true model. The long tests and the model measurement at NSLICE = 128 run
K = 15 and shifts of 5, 6 and 2 (offset, gain, skew), which software
programs; the reset values are K = 10 and shifts of 6.

| Figure | Target | Measured | Target |
| --- | --- | --- | --- |
| Bit-true model agreement | exact | every estimate, discard, loop state and trim write in every block test | `make test`, `make targets` |
| Residual from ±3 LSB, ±4 %, ±2 % UI, NSLICE = 16, 150 sweeps | 0.15 LSB, 0.3 %, 0.4 % UI rms | 8 dB 0.058 LSB, 0.081 %, 0.280 % UI (within targets from sweep 39, 1.28 M cycles); 14 dB 0.072, 0.093, 0.349 (sweep 143, 4.71 M); 20 dB 0.088, 0.057, 0.297 (sweep 70, 2.31 M) | `make targets` (converge_*) |
| Residual, NSLICE = 128, model of the block's rules, 200 sweeps | as above | 8 dB 0.073 LSB, 0.088 %, 0.350 % UI (from sweep 121, 31.8 M cycles); 14 dB 0.070, 0.088, 0.382 (sweep 186, 48.9 M); 20 dB 0.066, 0.087, 0.346 (sweep 70, 18.4 M) | `make targets` (adccal_targets.py) |
| Lane SNR behind the calibrated ADC against a mismatch-free ADC, 14 dB | within 0.3 dB | 31.19 against 31.25 dB (18.56 dB uncalibrated) | `make targets` (adccal_snr_14db) |
| VGA steps between rounds, one slice frozen and one at a bound | residuals within the targets | 0.104 LSB, 0.096 %, 0.322 % UI; 0.066, 0.093, 0.262 | `make targets` (c2_vga, c5_pinned) |
| Cells at NSLICE = 128, G = 16 on ASAP7 | | 51,956 cells, 8,320 µm² with the two register-file macros (est 43,595, loop 5,816, csr 2,148, trim 391) | `make synth-adccal` |
| Worst setup slack at WC, 2.41 ns | ≥ 0 | +852 ps (csr, `apb_paddr` to the read data register) | `make synth-adccal` |
| Worst hold slack at BC | ≥ 0 | +12 ps | `make synth-adccal` |
| Layout at NSLICE = 128 | routed, no DRC, slack ≥ 0 at WC and BC | not finished, see known issues | `make pnr-adccal` |
| Proofs at NSLICE = 4 | all proved | 3 tasks pass: an unbounded proof by k-induction (settle time before a round, no trim request during a sweep, trims within bounds, request held until accepted, no RAM read and write collision), the zero sum after re-centring bounded to 64 steps, and a cover search | `make formal` |
| Coverage | 90% of lines and branches | lines 99.7% (796 of 798), branches 99.2% (238 of 240); cover points 23 of 25, `c_pinned_gain` and `c_kept_after_invalid` listed with their reasons | `make coverage` |
| Mutants M31 to M42 (deliberate test bugs) | every row killed or proved equivalent | 11 killed, M40 proved by eqy | `make mutants-ci` |

## Known issues

The failing tests are listed in `dv/tests/known_failures.txt` and do not fail
CI. The open review cases are in `doc/design_review.rst`.

erx_lane:

- The CDR lock target is missed at NSYM = 128 after two versions of the
  measured acquisition. The measurement and its repeat load the offset to
  within one count on every long point, but on the 8 and 14 dB channels the
  lane then fails confirms at the right frequency or restarts from
  FFE_SLICER or MLSE, so four of the eight long points reach no lock in
  30,000 cycles or need retries. On the model a loop can hold a false point
  0.3 to 0.5 UI from the eye centre, the confirm rejects it, and the next
  measurement counts 0 there, so the pull-in returns to the same point. A
  rule that moves the phase after a failed confirm has not been tried. On the
  model sweep 51 of 544 runs at NSYM = 128 and 115 of 544 at NSYM = 16 miss,
  and 17 runs at NSYM = 16 leave CDR_COARSE slipping on the 20 dB channel and
  the detuned preset, where the error count rises by only about 1.5 per block
  at the eye closure. The jitter runs of the sweep were not made on this
  version.
- Acquisition assumes presets of the channel's own tap shape with α = 16. On
  a rougher preset (the 20 dB channel behind the 8 dB shape) the bursts are
  counted with the wrong sign or no confirm passes (acq_detuned_*).
- A confirm with a level margin (ACQ_MARGIN) fails on block noise at
  NSYM = 16 (acq_20db_p200_margin), so the reset value and the testbench leave
  it at 0.
- The acquisition gains Kp 2, Ki 2 also apply in FFE_SLICER and MLSE.
- The SNR target is missed with every coefficient adapting, by 0.61 to
  1.04 dB at NSYM = 128 (snr_*). Two fraction bits in the SNR sums removed the
  estimate's own loss, which is now unbiased within 0.1 dB. Split on the
  model, the rest is tap dither and y rounding (0.30 to 0.39 dB), the toggling
  of the whole-LSB levels and the 1/64 α between neighbouring codes (0.25 and
  0.38 dB on the 14 and 20 dB channels) and, on the 8 dB channel, the bias of
  the sign-sign taps. A smaller step does not help, because it changes how
  often the codes toggle and not how long each is held. With the levels held
  at their presets and α frozen after lock, which software can program, the
  gap is 0.28 to 0.50 dB (snr_*_hold, snr_08db_hold at the limit). Fractional
  levels and α in the expected level would remove the toggling loss in
  erx_adapt and have not been made.
- ser_14db no longer meets its own measurement conditions: at its noise the
  float Viterbi SER is 3.1e-5, below the 1e-4 to 1e-3 that the requirement
  names, so its noise must be raised. The ratio there is 1.06.
- While locked at NSYM = 128 the lane can show one symbol error in the first
  4,096 symbols after `rx_lock` rises (the 20 dB long points), against a floor
  of 0 for the test channels.
- The jitter target holds for a detector gain of 156 to 276 per code at
  L_ext = 6, and the lane measures about 166, so its margin is thin. At
  NSYM = 16 KP_TRK cannot be raised to match, so top-level tracking runs
  there at half the proportional gain.
- At the reset tracking gains cdr_sweep loses lock at twice its fixed-tap
  detector gain (432 per code), above the loop limit of about 412.
- PV_MAX is shared by the acquisition and tracking gain sets (T11).
- The long-run hold acts on blocks whose decisions hold one level, so the
  block at each edge of a run, and positions within 16 samples of the edge,
  still adapt.
- The lane properties behind the M16 and M20 proofs were run at NSYM = 4 and
  16 only, and at 16 the M16 window closes with no margin.
- `make synth` and `make gate` were not run again after the acquisition
  change. erx_cdr and erx_seq changed
  (the slicer error count, the slip detector and the registered window
  judgement). Synthesized alone at NSYM = 128 outside `make synth`, erx_cdr
  meets WC with +134 ps and erx_seq with +404 ps.
- Layout closes erx_mon, erx_cdr, erx_csr and erx_seq, the first three on
  RTL from before the latest changes of their units. erx_mlse_window
  misses setup at WC by 22 ps after global routing (detailed routing not
  finished), on input paths that carry hold buffers. erx_adapt and erx_ffe at
  NSYM = 4 (about 46,000 cells each) and erx_mlse_metric (24,000 cells, 3,145
  pins) have not been laid out, at about an hour and a half each alone.
- The SDC times the minimum input delay from an ideal clock at the port, so
  after clock-tree synthesis a block's input registers see its whole
  insertion delay as hold to fix. erx_mlse_window carries hold buffers on its
  inputs for it, and erx_adccal cannot close it (below). The constraints need
  a clock model for the neighbouring register.

erx_adccal:

- The layout at NSLICE = 128 stops in clock-tree synthesis. Each of the 896
  `adc_data` bits goes straight into an estimator sample register, and hold
  there misses by 274 ps at BC and 396 ps at WC before repair, because the
  clock reaches those registers 308 to 432 ps after the port. The repair runs
  out of buffers at -169 ps. The block has not been routed.
- At the reset values (K = 10, shifts of 6) the offset residual settles near
  0.22 LSB rms, above its target, and the skew loop barely moves. The targets
  are met at K = 15 and shifts of 5, 6 and 2, which software programs.
- The skew residual at NSLICE = 128 has little margin (0.35 to 0.38 % UI
  against 0.4). Each round counts only its own group's 17 sign-agreement
  pairs, so a slice's skew is estimated from one round in eight.
- While re-centring of a kind is suspended, the unpinned slices follow a
  pinned slice. The specification states this limit, and c5_pinned pins its
  slices only a few codes off.
- The zero-sum proof of re-centred gain and skew is bounded (64 steps) and
  covers fixed shifts and small estimates only. That the estimator sums no
  word taken before the settle time ended is checked at the loop's boundary,
  not inside the estimator.
- The bit-true model accepts counter, status and readback values of any of
  the last four cycles where the specification fixes no latency, and a
  software trim written during a write pass in that pass or the next.
- No main test rotates through several groups (the tests run G = NSLICE), and
  cover points `c_pinned_gain` and `c_kept_after_invalid` are not hit in
  `make test` (see `dv/coverage/cover_missed.txt`).
- The block's bound checkers run in every block test and never fired, but
  no planted bug has yet shown that each of them can fire (`make sva-planted`
  covers the lane only).
- The block testbench is rebuilt for every mutant row, because its C++ is not
  split by file, so the block's rows take most of the mutant stage.

The soft-output detector for 224 Gb/s lanes, the second companion block of
the requirements, has not been started.
