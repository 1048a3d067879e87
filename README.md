# Espoo-RXDSP lane

A 106.25 Gb/s PAM4 receiver DSP lane for the host side of an 800G optical
module, in Verilog-2005. The lane takes 128 ADC symbols per cycle at 415 MHz,
equalizes them with a 16-tap FFE, detects them with a 4-state block-parallel
MLSE on a 1 + αD target, recovers the clock with a Mueller-Muller loop and
adapts every coefficient in the background. Eight identical lanes sit on one
chip.

```
 adc_data ─► erx_ffe ── y ──► erx_mlse ── decisions ─► Gray ─► rx_data (PCS)
  7b x 128   16-tap FFE        4-state Viterbi                 2 x 128 bits
             PAM4 slicers      16 windows x 32 steps      └─► erx_mon  PRBS31, SNR,
               │ u, d                   │                              histogram
               ▼                        ▼
            erx_cdr ─► pi_code      erx_adapt ◄── y, x signs
            MM + pin, 2nd order     sign-sign LMS, banks, AGC ─► vga_code
 erx_seq: acquisition, lock, loss of signal        erx_csr: APB4 registers, irq
```

## Features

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
- Acquisition sequencer with timeouts, frequency search, lock detection from
  error rate and phase variance, loss-of-signal hold and restart.
- Monitor with a PRBS31 checker, saturating event counters, an MSE-based SNR
  estimate and a 512-bin histogram in a 1R1W RAM.
- APB4 register file with interrupts and a C header (`sw/erx_lane_regs.h`).
- Builds at NSYM = 128 (product), 16, 8 and 4 from the same RTL.

The specification is `doc/specification.rst`, ports and registers are in
`doc/interface.rst`, the review cases in `doc/design_review.rst` and the
verification plan in `doc/verification_plan.rst`.

## Use

```
make lint test elab     # the test command CI runs (.ci/run)
make synth              # full-size synthesis and timing on ASAP7
make coverage formal    # coverage and proofs at NSYM = 4 (also in CI)
make sva-planted        # each planted bug must fire its lane assertion
```

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys,
OpenROAD with the ASAP7 platform, and Python 3 with numpy and scipy in a venv
that `make venv` creates.

## Measured results

Each figure names the make target that measured it. Top-level tests in
`make test` run at NSYM = 16, because the full-size testbench takes about a
quarter of an hour to build. `make targets` runs the long measurements at
NSYM = 128. The main tests were also run at NSYM = 128 with
`dv/tests/run_top.py --nsym 128`, where 13 of 17 pass.

| Figure | Requirement | Measured | Target |
| --- | --- | --- | --- |
| ADC to phase code, worst slice | at most 12 cycles | 10 cycles | `make test` (latency) |
| ADC to bits, worst slice | at most 40 cycles | 26 cycles | `make test` (latency) |
| Bit-true model agreement | exact on every trace point | exact in every test run, passing or failing | `make test` |
| Fixed-coefficient lane, three channels | no errors at high SNR | no symbol errors over about 130,000 symbols each | `make test` (e2e) |
| CDR at L_ext = 6, ±200 ppm, detector gain ×0.5 to ×2 | stable | no slip at 20 points, rms error 0.002 to 0.008 UI | `make test` (cdr_sweep) |
| MLSE SER against unwindowed float Viterbi, 2.04 M symbols | ratio at most 1.25 | no lock (CDR_COARSE) since the new acquisition search; with the new tracking defaults on the previous search 1.16e-4 against 1.25e-4, ratio 0.93 (0.76 before) | `make targets` (ser_14db) |
| SNR estimate against float MMSE, decimation 16 | within 0.5 dB | 31.6 against 32.5 dB (8 dB channel), 30.5 against 31.4 dB (20 dB), 14 dB channel does not lock; on the previous search 34.0 against 34.35 dB (8 dB) and 31.4 against 32.3 dB (14 dB) | `make targets` (snr_*) |
| CDR lock from ±200 ppm | within 8,000 cycles | not reached on every channel | `make targets`, `make test` (acq) |
| Phase error with 0.2 UI SJ at 1 MHz | at most 0.03 UI rms | 0.028 UI at L_ext = 0; at L_ext = 6 no lock since the new search (0.028 UI on the previous one) | `make targets` (jitter_14db, jitter_14db_lext6) |
| Cells, full-size lane on ASAP7 | | 2.24 M cells, 0.33 mm² (FFE 1.14 M, MLSE 0.95 M, adapt 91 k, CDR 39 k) | `make synth` |
| Worst setup slack at WC, 2.41 ns | ≥ 0 | ≥ +128 ps in every unit (CDR +128, adapt +286, seq +385, MLSE +540, FFE +660 ps) | `make synth` |
| Setup slack of the one-cycle stages at WC | ≥ 0 | ACS step pair +673 ps, slicer prefix +997 ps, PD sum +128 ps, loop filter +396 ps | `make synth` |
| Worst hold slack at BC | ≥ 0 | ≥ +9 ps in every unit | `make synth` |
| Proofs at NSYM = 4: one bank per block, phase step and no integration while frozen, path-metric spread, progress out of every acquisition state | all proved | 11 tasks pass: 7 unbounded proofs by k-induction (any timeout value for the sequencer) and 4 cover searches | `make formal` |
| Lane checker (same properties as the proofs) | never fires, and fires on each planted bug | silent in every main test at NSYM = 16, 5 of 5 planted bugs fire | `make test`, `make sva-planted` |
| Line coverage | 90% | 99.4%, 1286 of 1294 (NSYM = 16, passing tests only) | `make coverage` |
| Branch coverage | 90% | 97.8%, 391 of 400 | `make coverage` |
| Cover points hit | all 60 | 57, the other 3 listed with their reasons in `dv/coverage/cover_missed.txt` | `make coverage` |
| Mutants of erx_ffe, erx_mlse, erx_cdr, erx_csr | every row killed | 14 killed, 1 proved equivalent by eqy, 2 waived | `make mutants-ci` |
| Mutants of erx_adapt, erx_mon | every row killed | 3 killed, 5 survive | `make mutants` |

## Known issues

- Acquisition from ±200 ppm is not reliable. CDR_COARSE judges a search point
  by phase variance alone, which stays low while the phase slips with the eye
  still closed, so a wrong point can pass and drive the integral away from the
  offset frequency. On the 14 dB channel 0 to +150 ppm lock and -50, -100 and
  +200 ppm do not, and on the 20 dB channel the lane reaches TRACK while still
  slipping. The CDR lock target is therefore not met.
- At NSYM = 16 the AGC state's settle rule (32 consecutive block counts within
  AGC_TOL) is rarely met with 16-sample blocks, so acq_*, runs and los stay in
  AGC and track stops in FFE_SLICER. The same tests get further at NSYM = 128.
- Long runs of one level: the AGC and the CDR hold as specified, but the tap,
  α and level adaptation does not, so on a run of -3 the taps drift by 15 to
  20 in the DC direction and lock is lost after the run (runs).
- The SNR target is missed by 0.9 dB on the 8 and 20 dB channels, with the
  long-suite tests at decimation 16, and the 14 dB runs (snr_14db, ser_14db,
  jitter_14db_lext6) do not leave CDR_COARSE at NSYM = 128. At the reset
  decimation of 8 the taps dither by about 0.6 LSB even at the smallest
  tracking step and the gap is 1.4 to 1.8 dB, so a smaller tap step in TRACK
  is needed in erx_adapt. snr_20db does not lock.
- The jitter target is met only with PIN_TARGET set to the float model's best
  phase, which the test ramps in after lock. A large step of PIN_TARGET winds
  up the CDR integral and slips the phase.
- The failing tests are listed in `dv/tests/known_failures.txt` and do not
  fail CI.
- Three cover points are not hit: loss of signal in AGC and in CDR_COARSE,
  and a restart after the frequency search runs out of points. No test
  drives these cases yet.
- `make sva-planted` was last run on the RTL before the acquisition, AGC and
  timing merges. Each planted line still applies to the current RTL.
- Mutant survivors: M15, M16, M17 and M19 in erx_adapt (AGC reset, discard
  counter reset, signal flag reset, clip flag reset) survive loadcap, and M26
  in erx_mon (SNR-done reset) survives e2e_08db and regs. erx_seq's rows are
  not run, because its own tests fail. These units' mutants are not in CI.
- Not yet tested by a directed test: 48-bit PRBS counter saturation, the PRBS
  zero seed (S6), a start at one third of the nominal amplitude (S2), two
  LOADs within 27 edges (S5), a 20-cycle valid gap at 200 ppm (S3), and loss
  of signal entered from FFE_SLICER or MLSE. The design rules for these cases
  are in place.
- Timing at 415 MHz is met after synthesis only (`make synth`, slow corner,
  ideal clock, no wires). The smallest margin is the CDR's PD sum (+128 ps).
  In erx_adapt (+286 ps) the decimation offset register drives 128 lanes and
  takes 1.9 ns of the path on that net alone, and each copy of the main cursor
  in erx_ffe drives the selects of 16 symbols through one inverter (380 ps),
  so layout may take part of these margins back.
- Size: the full-size lane is 2.24 million cells (one FFE symbol slice 8,324
  cells, one MLSE window 30,133 cells, `make synth`), so layout runs unit by
  unit, with erx_ffe, erx_mlse, erx_cdr, erx_adapt and erx_mon at NSYM = 4.
  The layout flow's own synthesis gives erx_mlse 74,000 cells and erx_ffe and
  erx_adapt about 46,000 at NSYM = 4, over the 40,000-cell guide, and
  `make pnr` has not been run.
- Configuration registers written under traffic leave the blocks in flight
  unspecified (the banks are exact under traffic).
