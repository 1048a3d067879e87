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
make formal coverage    # proofs at NSYM = 4 and coverage
```

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys,
OpenROAD with the ASAP7 platform, and Python 3 with numpy and scipy in a venv
that `make venv` creates.

## Measured results

Each figure names the make target that measured it. Top-level tests in
`make test` run at NSYM = 16, because the full-size testbench takes about a
quarter of an hour to build; `make targets` builds NSYM = 128.

| Figure | Requirement | Measured | Target |
| --- | --- | --- | --- |
| ADC to phase code, worst slice | at most 12 cycles | 10 cycles | `make test` (latency) |
| ADC to bits, worst slice | at most 40 cycles | 26 cycles | `make test` (latency) |
| Bit-true model agreement, every trace point | exact | exact in the 11 passing top tests and 19 unit cases | `make test` |
| CDR at L_ext = 6, ±200 ppm, detector gain ×0.5 to ×2 | stable | no slip at 20 points, rms error 0.002 to 0.008 UI | `make test` (cdr_sweep) |
| SNR estimate against float MMSE | within 0.5 dB | not measured, see known issues | `make targets` |
| MLSE SER against unwindowed float Viterbi | at most 1.25 | not measured, see known issues | `make targets` |
| CDR lock from ±200 ppm | within 8,000 cycles | not reached, see known issues | `make targets` |
| Phase error with 0.2 UI SJ at 1 MHz | at most 0.03 UI rms | not reached, see known issues | `make targets` |
| Line coverage | 90% | 93.4% (NSYM = 16, passing tests only) | `make coverage` |
| Branch coverage | 90% | 88.8% | `make coverage` |
| Cover points hit | all 60 | 26 | `make coverage` |
| Mutants of erx_ffe, erx_mlse, erx_cdr, erx_csr | every row killed | 14 killed, 1 proved equivalent by eqy, 2 waived | `make mutants-ci` |
| Mutants of erx_adapt, erx_mon | every row killed | 3 killed, 5 survive | `make mutants` |

## Known issues

- Acquisition at the top level does not complete. At NSYM = 16 the AGC state's
  settle rule (32 consecutive block counts within AGC_TOL) is rarely met with
  16-sample blocks, so acq_14db_m200, acq_20db_p200, runs and los stay in AGC,
  acq_08db_p200 retries once, and track stops in FFE_SLICER. At NSYM = 128 the
  target tests stop in CDR_COARSE or FFE_SLICER within 30,000 cycles. These
  tests are listed in `dv/tests/known_failures.txt` and do not fail CI.
- None of the four numerical targets (SNR, SER, CDR lock, jitter) is met or
  measured yet, because the lane does not reach TRACK in those tests. In
  addition snr_20db's float reference reads 0 dB (a symbol alignment fault in
  the measurement), and ser_14db's noise is too low to give errors.
- Coverage misses its targets: 88.8% of branches and 26 of 60 cover points
  (main-cursor positions and decimations other than 3 and 8 at the top, loss of
  signal from each state, frequency search past its first point, counter
  saturation, PRBS zero seed, two LOADs within 27 edges, event with W1C).
  Coverage and formal are not yet in CI.
- Mutant survivors: M15, M16, M17 and M19 in erx_adapt (AGC reset, discard
  counter reset, signal flag reset, clip flag reset) survive loadcap, and M26
  in erx_mon (SNR-done reset) survives e2e_08db and regs. erx_seq's rows are
  not run, because its own tests fail. These units' mutants are not in CI.
- Sizes: one FFE symbol slice is about 8,900 ASAP7 cells and one MLSE window
  about 30,000, with a 177,000-flop branch-metric delay line at NSYM = 128,
  from one-off Yosys runs during design. The full-size lane is therefore
  about 2.5 million cells, far past a single layout run.
- Static configuration (m, D, U) and other configuration registers written
  under traffic leave the blocks in flight unspecified (the banks are exact).
