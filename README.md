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
 erx_seq: measure, centre, pull in, confirm; lock   erx_csr: APB4 registers, irq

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
- MLSE: 4-state Viterbi, 6-bit branch metrics computed once per symbol from
  expected levels with two fraction bits, 8-bit modulo path metrics, two ACS
  steps per stage, register-exchange survivors, sixteen 8-symbol segments per
  cycle from 32-step windows.
- Type-A Mueller-Muller CDR with a per-transition pin on the first pre-cursor
  tap, second-order loop with a 22-bit integral, anti-windup and a ±8 code step
  clamp, 10 cycles from ADC word to phase code.
- Sign-sign LMS on the taps, α, levels and thresholds over a rotating
  decimated subset, with bounds, freeze, hold, shadow, committed and snapshot
  banks, and an AGC loop driving the VGA. In TRACK, after 16,384 cycles, the
  taps and α move by the sign of their block sums and α adapts on one block
  in 64 (CFG_MU vote bits).
- Acquisition sequencer with timeouts and a coarse CDR state in four steps:
  Measure (eye-closure bursts of the slicer error count counted over an
  open-loop window and loaded into the integral, repeated while the count is
  large), Centre (an open-loop slew that bins the error counts by a separate
  slew phase, told the outside latency by CFG_CENTRE.L_EXT, and stops in the
  middle of the widest smoothed minimum), Pull in, and Confirm against the
  Centre reference. The AGC state is left on the mean frame count of a
  block of 32 frames, which the phase slide at ±200 ppm does not move. Lock
  from error rate, phase variance and a slip detector that keeps running
  while locked, judged only on windows that carried data, and in the MLSE
  state only once α has stopped moving, over windows that hold as many
  adapted positions at decimation 1 in 32 and 1 in 64 as at 1 in 16,
  loss-of-signal hold and restart.
- Monitor with a PRBS31 checker, saturating event counters, an MSE-based SNR
  estimate and a 512-bin histogram in a 1R1W RAM.
- APB4 register file with interrupts and a C header (`sw/erx_lane_regs.h`).
  The soft reset reaches every datapath unit through registered copies.
- Builds at NSYM = 128 (product), 16, 8 and 4 from the same RTL.

erx_adccal:

- Per slice and round of 2^K words, the sum of samples, the sum of
  abs(x - o) and the count of positive samples, with the all-slice abs sum of
  the same round as the gain reference, so common gain steps cancel. The sign
  agreement of every adjacent slice pair (XNOR, no multiplier) is counted in
  every round and summed over the sweep for the skew.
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
  bound, write pass stalled). The reset values (K = 15, shifts 5, 6 and 2)
  meet the residual targets. C header `sw/erx_adccal_regs.h`.
- Builds at NSLICE = 128 with groups of 16 (product), 16 and 4.

Both register files share the APB front end (`erx_apb_slave`) and the
interrupt register (`erx_irq_reg`), which both file lists name.

The specification is `doc/specification.rst`, ports and registers are in
`doc/interface.rst`, the review cases in `doc/design_review.rst` and the
verification plan in `doc/verification_plan.rst`. Each block has its own
chapters there.

## Use

```
make lint test elab     # the test command CI runs (.ci/run), both blocks
make coverage formal    # coverage from make test's data, proofs at NSYM = 4 and NSLICE = 4 (also in CI)
make mutants-ci         # the planted one-line faults of both blocks (also in CI)
make mutant-proofs      # the equivalence proofs of M16, M20 and M45
make targets            # long target measurements: the lane at NSYM = 128, erx_adccal convergence
make synth              # full-size lane synthesis and timing on ASAP7
make synth-adccal       # erx_adccal at NSLICE = 128, G = 16, synthesis and timing
make pnr                # layout of every block, unit by unit (see the results below)
make gate               # the lane netlist at NSYM = 4 in Icarus from unknown state
make sva-planted        # each planted bug must fire its assertion, both blocks
```

The tools are Verilator 5.052 with ccache, slang, Yosys with read_slang,
SymbiYosys with yices and bitwuzla, eqy, OpenROAD with the ASAP7 platform,
Icarus Verilog, and Python 3 with numpy and scipy in a venv that `make venv`
creates. `make test` builds with coverage, and `make coverage` reads that data
when `rtl/` and `dv/` are unchanged since, and otherwise runs the suite again.
CI runs lint, test, elab, coverage, formal and every mutant row of both blocks
(`.ci/run`). On this 8-core machine a run from a fresh clone with an empty
HOME took 10 minutes for lint, test and elab (219 tests, the 3 listed
failures among them), 4 seconds for coverage from that run's data, no
further wait for the proofs that run beside them, and 5 minutes for the 46
mutant rows, 18 minutes in all. The long target
measurements, synthesis, layout and the gate-level check stay out of CI.

The SDC times every port against a virtual clock that stands for the
neighbouring block's registers. Its source latency is zero before clock-tree
synthesis and, from then on, the block's own earliest insertion delay less
50 ps for hold and its latest plus 50 ps for setup (`syn/erx_lane_cts.sdc`).
make pnr measures those insertion delays on a tree that it builds first on
the block's own placement with no timing repair, in the work folder's
`measure/` folder, and the real clock-tree step then reads them. Every output of a lane unit is driven from the unit's own
registers or a decode of them, so a unit laid out alone times every port
against the full neighbour budget and no register-to-register path of the
lane runs through a third unit. make elab checks this for every unit of both
blocks except erx_adccal_loop, whose port paths stay inside erx_adccal, which
is laid out whole. A path between two units is timed in each unit's layout
against the 40 % port budgets (`syn/erx_lane.sdc`). The lane is not
assembled from the laid-out units, so the route between them is covered only
by those budgets and by make synth, which has no wires.

make synth times the release of the synchronized reset in the lane and in
erx_adccal. The net from erx_rst_sync to every asynchronously reset register,
which layout buffers into a tree, is given the delay of such a tree for its
fan-out, modelled on the reset tree of the erx_seq layout, and the report
prints its recovery and removal slack at WC and BC on a row of its own.

## Status

The lane is at release 1.0 with the misses listed below. Since that release
the coarse CDR state measures the frequency, centres the phase with an
open-loop slew and only then closes the loop, the acquisition adaptation
steps are set for NSYM = 128, the expected levels carry two fraction bits and
the taps and α vote in TRACK. The AGC exit judges the mean count of a block,
a lock window passes only if it carried data, and the MLSE state is left
only once α has stopped moving, judged at decimation 1 in 32 and 1 in 64
over a window and a timeout two and four times longer. Every output of a
lane unit comes from the unit's own registers. At NSYM = 128 every long
acquisition point of the three test channels and of the sharp Gaussian
channel, with and without jitter, reaches CDR lock within 8,000 cycles, and
`rx_lock` rises with clean data, also on the 20 dB channel at decimation
1 in 64. The SNR lies within 0.5 dB of the float reference and the MLSE
symbol error ratio within 1.25 times the float Viterbi's on all three test
channels. erx_adccal is complete and meets its residual targets out of
reset, but its layout has not been routed.

## Measured results, erx_lane

Each figure names the make target that measured it. Top-level tests in
`make test` run at NSYM = 16 (one at NSYM = 8), because the full-size
testbench takes about a quarter of an hour to build. `make targets` runs the
long measurements at NSYM = 128. At NSYM = 16 the adaptation takes 128/NSYM
times as many cycles as at full size for the same symbols, so the tests scale
their lock budget from enable and program the acquisition settings that the
specification gives for the smaller size. The `make targets` figures of the
lane at NSYM = 128 were taken with `dv/tests/run_top.py --nsym 128
--long-only` on the final RTL, with the MLSE lock window, PV_MAX and
TO_MLSE scaled with the decimation. The erx_adccal rows of `make
targets` were not taken again. Figures marked "release 1.0" were measured on the release RTL and have not
been taken again.

| Figure | Requirement | Measured | Target |
| --- | --- | --- | --- |
| ADC to phase code, worst slice | at most 12 cycles | 10 cycles | `make test` (latency) |
| ADC to bits, worst slice | at most 40 cycles | 26 cycles | `make test` (latency) |
| Bit-true model agreement | exact on every trace point | exact in every test run, a failed run included over the cycles its traces hold, the acquisition trace (step, slew phase, pick, reference) included in every run of `make test` and of the lane's long suite | `make test`, `make targets` |
| Fixed-coefficient lane, three channels | no errors at high SNR | no symbol errors over about 130,000 symbols each | `make test` (e2e) |
| Lock on clean data | no symbol error while `rx_lock` is high, beyond the floor the specification states | every main test at NSYM = 16 that reaches lock, lock_alpha_settle (20 dB channel at -100 ppm, σ = 0.08) locks after 7,526 cycles with none, lock_alpha_settle_d64 (the same at decimation 1 in 64) after 23,434 cycles with none, and every acquisition, SNR and SER test at NSYM = 128 on the three test channels and gauss45, and the 20 dB acquisition, SNR and SER points at decimation 1 in 64 (snr_20db locks after 6,775 cycles with no error over 5.53 M symbols, snr_20db_d64 after 18,055 with none over 4.09 M, ser_20db after 11,958 and ser_20db_d64 after 29,402 with at most 8 in any 4,096 at σ = 0.215, floor 48); a run of one level on gauss50 in FFE_SLICER raises no lock before data return (data_run_*) | `make test`, `make targets` |
| CDR at L_ext = 6, ±200 ppm, detector gain ×0.5 to ×2 of the fixed-tap gain (216 per code) | stable | acquisition gains 10 of 10 points hold; tracking gains Kp 2, Ki 6: 8 of 10, the ×2 points (432) oscillate | `make test` (cdr_sweep, cdr_sweep_track_x2) |
| CDR lock from ±200 ppm, NSYM = 128 | within 8,000 cycles | 10 of 10 long points (the test channels and gauss45), 2,104 to 3,381 cycles from CDR_COARSE entry, no retry, `rx_lock` 4,217 to 13,043 cycles after enable with clean data; the three 20 dB points at decimation 1 in 64 3,161 to 6,210 cycles from CDR_COARSE entry, `rx_lock` 17,035 to 20,601 cycles after enable with clean data; with 0.2 UIpp SJ at ±200 ppm 2,109 and 2,126; the Centre-step tests (false point, L_ext 0 and 6, confirm after a repeat) pass; the rougher preset (20 dB channel behind the 8 dB shape) locks from -200 ppm (5,209) and from +200 ppm only after 13,603 cycles | `make targets` (acq_*_l) |
| CDR lock from ±200 ppm, NSYM = 16 | within 8,000 cycles | every acq test of the test channels, gauss45 and the sweep's detuned preset, 1,080 to 7,533 cycles from CDR_COARSE entry; the rougher preset (20 dB channel behind the 8 dB shape) misses | `make test` (acq_*) |
| CDR lock, model sweep, -200 to +200 ppm in 25 ppm steps, 4 phases, 3 channels and a detuned preset | every run within 8,000 cycles, none leaving CDR_COARSE slipping | NSYM = 128, L_ext 6 and 0: 8 and 14 dB lock in all 272 runs (worst 4,166 cycles), 20 dB misses 3 of 136, detuned 5 of 136; with 0.2 UIpp SJ (5 offsets) 8 and 14 dB all 80, 20 dB misses 28 of 40; NSYM = 16: 8 and 14 dB all, 20 dB and detuned miss 16 to 22 % with some runs leaving slipping | `dv/model/sweep_acq.py` |
| Slip after lock, jitter while locked | a slip drops lock, tracked jitter never does | 150 ppm step drops lock within LOL_COUNT windows; 0.2 UIpp at 1 MHz at L_ext 0 and 6 over LOCK_WIN 3 to 6 keeps lock and clean data | `make test` (slip_track, sj_track_*) |
| MLSE SER against unwindowed float Viterbi, 2.04 M symbols, float SER 1e-4 to 1e-3 | ratio at most 1.25 | 8 dB 4.53e-4 against 4.35e-4 (ratio 1.04), 14 dB 3.30e-4 against 3.07e-4 (1.07), 20 dB 1.49e-4 against 1.30e-4 (1.15), 20 dB at decimation 1 in 64 1.39e-4 against 1.46e-4 (0.95) | `make targets` (ser_*) |
| SNR estimate against float MMSE with the same taps, within 50,000 cycles, every coefficient adapting | within 0.5 dB | 8 dB 34.19 against 34.48 dB (0.29), 14 dB 32.62 against 32.94 (0.32), 20 dB 30.81 against 31.29 (0.48), 20 dB at decimation 1 in 64 31.00 against 31.36 (0.36, SNR window of 2^14 positions, the span of 2^16 at 1 in 16); with U = 40 on the 8 dB channel, a diagnostic, 34.25 against 34.67 | `make targets` (snr_*, snr_08db_u40) |
| SNR register against float with the lane's own taps, fixed coefficients | within 0.5 dB | 32.81/32.95, 31.75/31.85, 30.19/30.16 dB (release 1.0) | `make test` (snr_est_*) |
| Phase error with 0.2 UI SJ at 1 MHz, PIN_TARGET at the best phase | at most 0.03 UI rms | 0.0248 UI at L_ext = 0, 0.0244 UI at L_ext = 6 | `make targets` (jitter_14db, jitter_14db_lext6) |
| Restart of a locked lane with PIN_TARGET at the best phase | relock without windup | relock, no step clamp, c(m-1) back at PIN_TARGET | `make test` (pin_restart) |
| AGC start at 1/3 and 3× nominal amplitude | settles, no retry | CDR_COARSE reached with the VGA code within 4 codes of nominal | `make test` (agc_low, agc_high) |
| Runs of 1,200 cycles at each level | coefficients, VGA code, lock and phase held | held, adaptation back within 200 cycles | `make test` (runs, runs_manual) |
| Configuration writes under traffic | outcome stated for every field | every group written at random edges, exact against the model | `make test` (cfg_traffic) |
| APB read timing | stated for every register | every readable register against the model's value of cycle e - 2, reads right behind each command | `make test` (read_timing) |
| Cells, full-size lane on ASAP7 | | 2.56 M cells, 0.37 mm² (FFE 1.14 M, MLSE 1.23 M, adapt 104 k, CDR 50 k, seq 16 k) | `make synth` |
| Worst setup slack at WC, 2.41 ns | ≥ 0 | every unit meets: CDR +388 ps (slicer error count; detector sum +511), adapt +309, seq +386, FFE +569, MLSE +617, mon +745, csr +809 ps | `make synth` |
| Setup slack of the soft-reset tree at WC | ≥ 0 | +620 ps | `make synth` |
| Recovery and removal of the reset release, 7,131 reset pins | ≥ 0 at WC and BC | recovery WC +1,631 ps, BC +2,023 ps; removal WC +134 ps, BC +60 ps (the net given the delay of a buffered tree) | `make synth` |
| Worst hold slack at BC | ≥ 0 | ≥ +9 ps in every unit | `make synth` |
| Layout, erx_cdr at NSYM = 4 | routed, no DRC, slack ≥ 0 at WC and BC | 7,938 cells, 893 µm², core 38 x 38 µm, every net routed, 0 DRC; setup WC +52 ps, hold WC +59 ps, setup BC +699 ps, hold BC +19 ps (insertion delays measured by the run) | `make pnr` (PNR_UNITS=erx_cdr) |
| Layout, erx_mon at NSYM = 4 | routed, no DRC, slack ≥ 0 at WC and BC | 15,218 cells, 1,936 µm², core 62 x 62 µm, every net routed, 0 DRC; setup WC +232 ps, hold WC +72 ps, setup BC +762 ps, hold BC +10 ps (5,384 hold buffers at clock-tree synthesis) | `make pnr` (PNR_UNITS=erx_mon) |
| Layout, erx_csr at full size | routed, no DRC, slack ≥ 0 at WC and BC | 30,547 cells, 2,765 µm², core 80 x 80 µm, every net routed, 0 DRC; setup WC +327 ps, hold WC +67 ps, setup BC +784 ps, hold BC +9.5 ps (15,407 hold buffers at clock-tree synthesis) | `make pnr` (PNR_UNITS=erx_csr) |
| Layout, erx_seq at full size | routed, no DRC, slack ≥ 0 at WC and BC | 24,316 cells, 2,874 µm², core 64 x 64 µm, every net routed, 0 DRC; setup WC +17 ps, hold WC +73 ps, setup BC +662 ps, hold BC +10 ps (1,823 hold buffers at clock-tree synthesis) | `make pnr` (PNR_UNITS=erx_seq) |
| Layout, erx_ffe, erx_adapt, erx_mlse (window and metric) at NSYM = 4 | routed, no DRC, slack ≥ 0 at WC and BC | not passed: past 40,000 cells each in the flow's synthesis; laid out whole they exceed this machine's memory, and no unit-by-unit split of them is in this tree | `make pnr` (PNR_UNITS=erx_ffe, erx_adapt, erx_mlse_window, erx_mlse_metric) |
| Gate-level, lane netlist at NSYM = 4 from X | control outputs known after reset, one test passes | passes, the netlist's output trace equal to the RTL's | `make gate` |
| Proofs at NSYM = 4 | all proved | 15 tasks of both blocks pass: the lane's unbounded proofs by k-induction, its cover searches (the sequencer timeout cover at NSYM = 128 with an idle CDR reaches every acquisition timeout by step 100 of 110), the branch-metric slice against its rule for every y and E4, and the erx_adccal tasks | `make formal` |
| Lane checker (the properties of the proofs as bound SVA) | never fires, and fires on each planted bug | silent in every main test at NSYM = 16; 5 of 5 planted bugs fire | `make test`, `make sva-planted` |
| Line coverage | 90% | 99.3%, 1,712 of 1,724 (NSYM = 16, passing tests only) | `make coverage` |
| Branch coverage | 90% | 98.5%, 520 of 528 | `make coverage` |
| Cover points hit | all | 70 of 71; `c_step_clamp_high` listed with its reason in `dv/coverage/cover_missed.txt` | `make coverage` |
| Mutants M01 to M30 (deliberate test bugs) | every row killed or proved equivalent, at most two waived | 25 killed, M05 proved by eqy, M16 and M20 proved by a miter and a lane property, M03 and M09 waived | `make mutants-ci`, `make mutant-proofs` |

## Measured results, erx_adccal

Block tests run at NSLICE = 16 with groups of 16, 8, 4 and 2 slices and at
NSLICE = 4 against the block's bit-true model. The long tests run out of
reset (K = 15, shifts 5, 6 and 2), and one long test runs the product
configuration, NSLICE = 128 with G = 16.

| Figure | Target | Measured | Target |
| --- | --- | --- | --- |
| Bit-true model agreement | exact | every estimate, discard, loop state and trim write in every block test, and over 20 sweeps at NSLICE = 128, G = 16 | `make test`, `make targets` (converge_128) |
| Residual from ±3 LSB, ±4 %, ±2 % UI, NSLICE = 16, 150 sweeps, out of reset | 0.15 LSB, 0.3 %, 0.4 % UI rms | 8 dB 0.058 LSB, 0.081 %, 0.302 % UI (within targets from sweep 39, 1.29 M cycles); 14 dB 0.074, 0.079, 0.340 (sweep 141, 4.65 M); 20 dB 0.062, 0.058, 0.318 (sweep 65, 2.14 M) | `make targets` (converge_*) |
| Residual, NSLICE = 128, model of the block's rules, 200 sweeps, reset values | as above | 8 dB 0.073 LSB, 0.089 %, 0.263 % UI (from sweep 51, 13.4 M cycles); 14 dB 0.070, 0.090, 0.274 (sweep 63, 16.6 M); 20 dB 0.066, 0.088, 0.259 (sweep 53, 13.9 M) | `make targets` (adccal_targets.py) |
| Lane SNR behind the calibrated ADC against a mismatch-free ADC, 14 dB | within 0.3 dB | 31.19 against 31.25 dB (18.56 dB uncalibrated), on the estimator before every pair was counted and the lane before this release's changes | `make targets` (adccal_snr_14db) |
| VGA steps between rounds, one slice frozen and one at a bound | residuals within the targets | 0.079 LSB, 0.096 %, 0.325 % UI; 0.061, 0.093, 0.263 | `make targets` (c2_vga, c5_pinned) |
| Cells at NSLICE = 128, G = 16 on ASAP7 | | 78,554 cells, 11,389 µm² with the two register-file macros (est 70,139, loop 5,917, csr 2,165, trim 333) | `make synth-adccal` |
| Worst setup slack at WC, 2.41 ns | ≥ 0 | +813 ps (csr, `apb_paddr` to the read data register); est +995 ps | `make synth-adccal` |
| Worst hold slack at BC | ≥ 0 | +12 ps | `make synth-adccal` |
| Recovery and removal of the reset release, 1,698 reset pins | ≥ 0 at WC and BC | recovery WC +1,766 ps, BC +2,092 ps; removal WC +134 ps, BC +60 ps | `make synth-adccal` |
| Layout at NSLICE = 128 | routed, no DRC, slack ≥ 0 at WC and BC | not finished: on the estimator before every pair was counted, clock-tree synthesis closes hold with the neighbour-clock SDC (8,455 hold buffers), global routing has no overflow with setup +471 ps and hold +2 ps over WC and BC, and detailed routing was stopped by the machine's memory at 30 % of its first pass (13 GB); not run on this tree | `make pnr` (PNR_UNITS=erx_adccal) |
| Proofs at NSLICE = 4 | all proved | 3 tasks pass: an unbounded proof by k-induction (settle time before a round, no trim request during a sweep, trims within bounds, request held until accepted, no RAM read and write collision), the zero sum after re-centring bounded to 64 steps, and a cover search | `make formal` |
| Coverage | 90% of lines and branches | lines 99.8% (798 of 800), branches 99.6% (239 of 240); cover points 42 of 43, `c_pinned_gain` listed with its reason | `make coverage` |
| Planted bugs in the block's checkers (deliberate test bugs) | each checker fires | P6 to P13 fire, one per checker | `make sva-planted` |
| Mutants M31 to M46 (deliberate test bugs) | every row killed or proved equivalent | 14 killed, M40 proved by eqy, M45 (reset value of the group index) proved equivalent by a miter at NSLICE = 4 with G = 1, 2 and 4 | `make mutants-ci`, `make mutant-proofs` |

## Known issues

The failing tests are listed in `dv/tests/known_failures.txt`, each with the
text that its result line must contain. A listed test does not fail CI while
it fails with that text, and it fails CI if it fails in another way or
passes. The open review cases are in `doc/design_review.rst`.

erx_lane:

- The alpha criterion of the MLSE lock window (ALPHA_SETTLE, half an α step
  at reset) lets the lane lock somewhat further from its settled α on a
  noisier channel, where α drifts more slowly near its optimum. Its model
  sweep (`dv/model/sweep_lock.py`) ran decimation 1 in 16, 1 in 32 and 1 in
  64 with one seed and at most two initial phases per channel, and no point
  at L_ext 6, at 1 in 8, or with jitter at 1 in 32 or 1 in 64.
- FFE_SLICER keeps its window at every decimation, so at 1 in 64 the taps
  enter MLSE further from their settled values. On the 14 dB channel, whose
  settled α is its preset, the first MLSE window then passes with the
  post-cursor tap up to 14 codes short, with clean data. The MLSE state
  lasts up to 24,576 cycles at 1 in 64 in the model sweep, and `rx_lock`
  rises up to 29,402 cycles after enable at NSYM = 128 (ser_20db_d64,
  `make targets`). TO_MLSE is 65,536 cycles there.
- A software LOAD that reaches α in the last cycles of an MLSE window is not
  seen by the alpha criterion (review case L4). The erx_seq checker has its
  own form of the window sums, the PV_MAX · 2^X limit and the DECIMATION
  copy, but no test fills an error sum to 2^16 or a phase-variance sum to
  2^32, and no test writes DECIMATION outside IDLE. The checker was run on
  those cases only with inputs forced from outside the testbench, so no test
  of `make test` exercises them.
- The acquisition is specified for presets of the channel's own tap shape.
  On the rougher preset (the 20 dB channel behind the 8 dB shape) the burst
  sign of Measure is wrong or near zero, so acq_detuned_m200 reaches no
  lock, acq_detuned_p200 times out of FFE_SLICER twice and is still in MLSE,
  its α converging, when its 30,000 cycles end, and acq_detuned_p200_l
  locks 13,603 cycles after CDR_COARSE entry.
- On the model sweep the 20 dB channel misses 3 of 136 runs at NSYM = 128
  without jitter and 28 of 40 with 0.2 UIpp of SJ, and at NSYM = 16 the
  20 dB channel and the detuned preset miss 16 to 22 % of their runs, some
  leaving CDR_COARSE slipping. The loop is locked there, but the smoothed
  error count peaks above the burst entry level and the confirm fails on a
  noise burst, so each such run measures again. A separate burst threshold
  for the confirm has not been tried. The sweep ran four starting phases, not
  eight, and the jitter and L_ext 0 points at 5 offsets, not 17.
- The Centre step finds the eye only while the slew plus the loaded integral
  stays within the ±8 clamp, up to about 244 ppm at S = 4. An invalid block
  adds nothing to its bin, so a gap in valid data reads as a low-error bin.
- The sequencer timeout cover search (570 s of its 1,200 s limit) runs with
  an idle CDR, so a timeout that ends a running Centre or confirm is proved
  by the prove task but not shown by a cover trace.
- SNR at NSYM = 128 on the 8 dB channel meets the target by 0.05 dB at the
  channel's U = 32. The tracking votes let α move by at most one code in
  65,536 cycles, so an α left off by acquisition stays there. The main suite
  at NSYM = 16 writes the tracking half of CFG_MU without the votes, so only
  vote_delay, which keeps the reset CFG_MU, exercises them there.
- The jitter target holds for a detector gain of 156 to 276 per code at
  L_ext = 6, and the lane measures about 166, so its margin is thin. At
  NSYM = 16 KP_TRK cannot be raised to match, so top-level tracking runs
  there at half the proportional gain.
- At the reset tracking gains the two points of cdr_sweep_track_x2, at twice
  the fixed-tap detector gain (432 per code), lose lock, because the loop
  limit is about 412. cdr_sweep holds its other 18 points. The two points
  leave the 0.2 UI lock band by only 0.003 and 0.009 UI.
- From a start far above the settled gain at about 100 to 140 ppm the AGC
  state can be left about 6 VGA codes above the settled code, because a block
  then spans half a UI. The AGC keeps running and the model locks in time
  after such an exit on gauss45. The last block of an AGC timeout is never
  judged, which loses one block in 128 at the reset TO_AGC.
- Near +122 ppm, which the 25 ppm steps of the model sweep never ran, 3 of 4
  runs on the 20 dB channel at NSYM = 128 leave CDR_COARSE after more than
  8,000 cycles, and 1 of 4 on the detuned preset at NSYM = 16 locks after
  8,573 cycles, from the nominal AGC start as well (model, `sweep_acq.py`).
- PV_MAX is shared by the acquisition and tracking gain sets (T11).
  ERR_MAX = 512 per window at NSYM = 128 still admits about 6 % errored
  positions at the reset decimation of 1 in 8. FFE_SLICER and TRACK keep
  their window length at every decimation, so at 1 in 64 it fails such a
  window only above half of its positions errored (review case L2).
- The long-run hold acts on blocks whose decisions hold one level, so the
  block at each edge of a run, and positions within 16 samples of the edge,
  still adapt.
- The lane properties behind the M16 and M20 proofs were run at NSYM = 4 and
  16 only, and at 16 the M16 window closes with no margin.
- CTRL.MANUAL and MANUAL reach the unit controls one edge after the write.
  manual_los_hold and read_timing would not see a controls change one edge
  off, because the CDR does not move without signal, and only manual_measure,
  manual_pull and the checker a_manual_controls time it. No test raises
  LOS_BLOCKS or RETRY_LIMIT back above the run or the count, or checks that
  a reset alone clears the RETRY_LIMIT flag.
- `dv/tests/run_top.py --no-build` stops the whole run with an exception when
  the NSYM = 8 build of reset_n8 is missing, instead of failing that test.
- Layout: `make pnr` covers every block and fails on every miss, but it
  does not pass today. erx_cdr, erx_mon, erx_csr and erx_seq pass on this
  tree. erx_ffe, erx_adapt and erx_mlse at NSYM = 4 and erx_adccal at
  NSLICE = 128 are past 40,000 cells, need more memory than this machine has
  when laid out whole, and have no unit-by-unit split in this tree. They
  were not laid out on this tree, so whether their clock-tree step would
  also stop at the hold repair's buffer limit (below) is not known. A plain
  `make pnr` over every block was not run.
- The flow's own synthesis maps about 1.6 to 2 times the cells of make
  synth's script (erx_cdr 6,014 against 3,655, one MLSE window 52,071 after
  global routing against 24,644). ABC_AREA=1 gives more cells, not fewer. A
  layout from make synth's netlist (SYNTH_NETLIST_FILES) was tried on
  erx_cdr and stopped at clock-tree synthesis with RSZ-0060.
- Hold repair at clock-tree synthesis stops at the flow's limit of 20 % of
  the instances (RSZ-0060) on blocks whose flops sit mostly on ports,
  because each port holds past the neighbour's latest latency over both
  corners. erx_mon takes a limit of 60 % and erx_csr the tool's highest,
  100 %, through a wrapper of the flow's repair call (`syn/pnr_cts_pre.tcl`).
  Half of erx_csr's cells are then hold buffers (15,407 of 30,547).
- The SDC takes one neighbour latency for both corners (hold from the BC
  earliest, setup from the WC latest), and output hold is checked against
  the latest latency, so every port check is stricter than one neighbour on
  a balanced tree. The earliest insertion delay of erx_adccal is the RAM
  macro's clock pin, about 100 ps ahead of the sample registers, which costs
  most of its 8,455 hold buffers.

erx_adccal:

- The layout at NSLICE = 128 was not routed in two attempts (above). It also
  ran on the estimator before every pair was counted, which has 26,000 more
  cells, and was not run again after the STALL compare of erx_adccal_trim
  changed.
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
- Cover point `c_pinned_gain` is not hit in `make test` (see
  `dv/coverage/cover_missed.txt`). The cover point of each group's boundary
  pair shows only that the pair's skew estimate is nonzero.
- The reset LOS_MIN of 16 suits NSLICE = 128. A smaller build must write it,
  or it discards nearly every round.
- Three planted bugs went unseen by the checkers, the tests and the model: a
  write pass that ends before the trim unit is idle, a software write that
  does not wait for the walk's read of its slice, and a readback that does not
  wait for the estimate write of its slice. The collide test never makes
  those requests in that exact cycle.
- The block testbench's C++ is now split by file, so a mutant row recompiles
  two or three files, but the block's mutant stage did not get shorter
  (1,001 s before, 1,341 s after from an empty cache, 882 and 926 s on a
  second run, on a loaded machine). The eqy proof of M40 sets its length.
- The lane SNR behind the calibrated ADC was not measured again on this
  release.

The soft-output detector for 224 Gb/s lanes, the second companion block of
the requirements, has not been started.
