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
make coverage formal    # coverage of the main suite, proofs at NSYM = 4 (also in CI)
make mutants-ci         # the planted one-line faults of the units in CI
make targets            # long target measurements at NSYM = 128
make synth              # full-size synthesis and timing on ASAP7
make pnr                # layout unit by unit (see the results below)
make gate               # the NSYM = 4 netlist in Icarus from unknown state
make sva-planted        # each planted bug must fire its lane assertion
```

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys with
yices and bitwuzla, OpenROAD with the ASAP7 platform, Icarus Verilog, and
Python 3 with numpy and scipy in a venv that `make venv` creates. CI runs
lint, test, elab, coverage, formal and the mutants of the units in CI. The
long target measurements, synthesis, layout and the gate-level check stay out
of CI.

## Measured results

Each figure names the make target that measured it. Top-level tests in
`make test` run at NSYM = 16, because the full-size testbench takes about a
quarter of an hour to build. `make targets` runs the long measurements at
NSYM = 128. At NSYM = 16 the AGC and the adaptation take 128/NSYM times as
many cycles as at full size for the same symbols, so the tests scale their AGC
timeout and their lock budget from enable. The `make targets` figures were
not re-run after the last merges. The acquisition figures at NSYM = 128 were
taken before the tracking defaults and the VGA hold in TRACK were merged, and
the SNR, SER and jitter figures before the last change of erx_adapt, a split
of one fan-out that leaves the bit-true model unchanged.

| Figure | Requirement | Measured | Target |
| --- | --- | --- | --- |
| ADC to phase code, worst slice | at most 12 cycles | 10 cycles | `make test` (latency) |
| ADC to bits, worst slice | at most 40 cycles | 26 cycles | `make test` (latency) |
| Bit-true model agreement | exact on every trace point | exact in every test run that reached the comparison | `make test`, `make targets` |
| Fixed-coefficient lane, three channels | no errors at high SNR | no symbol errors over about 130,000 symbols each | `make test` (e2e) |
| CDR at L_ext = 6, ±200 ppm, detector gain ×0.5 to ×2 | stable | no slip at 20 points, rms error 0.002 to 0.008 UI (acquisition and previous tracking gains) | `make test` (cdr_sweep) |
| CDR lock from ±200 ppm, NSYM = 16 | within 8,000 cycles | 6 of 8 points lock, 2,030 to 3,059 cycles from CDR_COARSE entry (2,542 to 7,495 from enable); the 20 dB channel at -200 and +125 ppm does not | `make test` (acq_*) |
| CDR lock from ±200 ppm, NSYM = 128 | within 8,000 cycles | 0 of 8 points; two lock 8,240 and 8,601 cycles after CDR_COARSE entry | `make targets` (acq_*_l) |
| CDR lock, model sweep, -200 to +200 ppm in 25 ppm steps, 8 phases, 3 channels | every run | NSYM = 16: 307 of 408 runs; NSYM = 128: 25 of 408 | `dv/model/sweep_acq.py` |
| MLSE SER against unwindowed float Viterbi, 2.04 M symbols | ratio at most 1.25 | no lock in CDR_COARSE on the current search; on the previous search with the current tracking defaults 1.16e-4 against 1.25e-4, ratio 0.93 | `make targets` (ser_14db) |
| SNR estimate against float MMSE with the same taps, decimation 16 | within 0.5 dB | 31.6 against 32.5 dB (8 dB channel), 30.5 against 31.4 dB (20 dB), 14 dB does not lock | `make targets` (snr_*) |
| SNR register against float with the lane's own taps, fixed coefficients | within 0.5 dB | 32.81/32.95, 31.75/31.85, 30.19/30.16 dB | `make test` (snr_est_*) |
| Phase error with 0.2 UI SJ at 1 MHz, PIN_TARGET at the best phase | at most 0.03 UI rms | 0.028 UI at L_ext = 0; at L_ext = 6 no lock on the current search (0.028 UI on the previous one) | `make targets` (jitter_14db, jitter_14db_lext6) |
| AGC start at 1/3 and 3× nominal amplitude | settles, no retry | CDR_COARSE reached with the VGA code within 4 codes of nominal | `make test` (agc_low, agc_high) |
| Runs of 1,200 cycles at each level | coefficients, VGA code, lock and phase held | taps, α, levels, AGC integrator and CDR integral unchanged, phase at the learned frequency, adaptation back within 200 cycles | `make test` (runs, runs_manual) |
| Configuration writes under traffic | outcome stated for every field | every group written at random edges, exact against the model | `make test` (cfg_traffic) |
| Cells, full-size lane on ASAP7 | | 2.24 M cells, 0.33 mm² (FFE 1.14 M, MLSE 0.95 M, adapt 91 k, CDR 39 k) | `make synth` |
| Worst setup slack at WC, 2.41 ns | ≥ 0 | ≥ +128 ps in every unit (CDR +128, adapt +286, seq +385, MLSE +540, FFE +660 ps) | `make synth` |
| Setup slack of the one-cycle stages at WC | ≥ 0 | ACS step pair +673 ps, slicer prefix +997 ps, PD sum +128 ps, loop filter +396 ps | `make synth` |
| Worst hold slack at BC | ≥ 0 | ≥ +9 ps in every unit | `make synth` |
| Layout, erx_seq at full size | routed, no DRC, slack ≥ 0 at WC and BC | 6,036 cells, 710 µm², every net routed, 0 DRC; setup WC −7.5 ps, hold WC +17 ps, setup BC +289 ps, hold BC +12 ps (RTL before the VGA hold in TRACK, a three-line change) | `make pnr` (PNR_UNITS=erx_seq) |
| Layout, erx_csr at full size | routed, no DRC, slack ≥ 0 at WC and BC | not finished: 14,813 cells, the router was stopped for lack of memory in its second pass with 3,822 violations | `make pnr` (PNR_UNITS=erx_csr) |
| Gate-level, lane netlist at NSYM = 4 from X | control outputs known after reset, one test passes | passes: pi_code, vga_code, rx_valid, rx_lock, apb_pready, apb_pslverr and irq known from the third cycle after reset, traffic trace equal to the RTL's | `make gate` |
| Proofs at NSYM = 4: one bank per block, phase step and no integration while frozen, path-metric spread, progress out of every acquisition state | all proved | 11 tasks pass: 7 unbounded proofs by k-induction (any timeout value for the sequencer) and 4 cover searches | `make formal` |
| Lane checker (same properties as the proofs) | never fires, and fires on each planted bug | silent in every main test at NSYM = 16; 5 of 5 planted bugs fire (P2 to P5 last run before the acquisition, AGC and timing merges) | `make test`, `make sva-planted` |
| Line coverage | 90% | 99.4%, 1292 of 1300 (NSYM = 16, passing tests only) | `make coverage` |
| Branch coverage | 90% | 98.0%, 395 of 403 | `make coverage` |
| Cover points hit | all 60 | 57, the other 3 listed with their reasons in `dv/coverage/cover_missed.txt` | `make coverage` |
| Mutants of erx_ffe, erx_mlse, erx_cdr, erx_csr (deliberate test bugs, 17 rows) | every row killed | 14 killed, 1 proved equivalent by eqy, 2 waived | `make mutants-ci` |
| Mutants of erx_mon (4 rows) | every row killed | 4 killed | `make mutants-ci` |
| Mutants of erx_adapt (5 rows) | every row killed | 4 killed, M16 survives | `make mutants` |
| Mutants of erx_seq (4 rows) | every row killed | 3 killed, M20 survives | `make mutants` |

## Known issues

The failing tests are listed in `dv/tests/known_failures.txt` and do not fail
CI. The open review cases T1 to T12 and U1 to U5 are in
`doc/design_review.rst`.

- The CDR lock target is missed. CDR_COARSE gives every preset frequency the
  same dwell, keeps the point whose integral moved least and confirms it. At
  NSYM = 16 the 20 dB channel fails (acq_20db_m200, acq_20db_p125), because
  its detector captures only about 0.05 code per cycle and a slowly slipping
  point passes the confirmation. At NSYM = 128 the search with its reset
  values takes 8,192 cycles, and none of the eight long-suite points locks
  within 8,000 cycles (review cases T1 to T5, T12). This was the second
  attempt at the search rule.
- Since the new search, the 14 dB runs at NSYM = 128 (snr_14db, ser_14db,
  jitter_14db_lext6) do not leave CDR_COARSE, so the SER target, met before
  with a ratio of 0.76, is not measured on the current tree.
- Acquisition needs presets that roughly equalize the channel, with α = 16.
  On the main tap alone the Mueller-Muller sum of the 14 and 20 dB channels
  barely falls below zero at any phase and the loop slips.
- The SNR target is missed by 0.9 dB on the 8 and 20 dB channels at
  decimation 16. At the reset decimation of 8 the taps dither by about 0.6 LSB
  even at the smallest tracking step and the gap is 1.4 to 1.8 dB, so a
  smaller tap step in TRACK is needed in erx_adapt.
- The jitter target is met only with PIN_TARGET set to the float model's best
  phase, ramped in after lock, and with thin margin: the loop analysis of the
  specification predicts 0.034 UI at nominal detector gain (T8). A large step
  of PIN_TARGET, or a restart that reloads c(m-1) while PIN_TARGET keeps its
  value, winds up the CDR integral and slips the phase (T9).
- The AGC state's timeout counts cycles while the AGC compares once per
  128-sample frame, so at NSYM below 128 the reset TO_AGC is too short for a
  start far from the nominal gain (U1). The tests scale it by 128/NSYM.
- The cdr_sweep unit bench checks the tracking point at Kp 4, Ki 6, not the
  reset tracking gains Kp 2, Ki 6.
- In the target runs α converges to 2 to 6/64, where the float optimum is
  about 24/64.
- Three cover points are not hit: loss of signal in AGC and in CDR_COARSE,
  and a restart after the frequency search runs out of points.
- Mutant M16 (the soft reset sets erx_adapt's LOAD discard counter to all
  ones) survives reset_start. The first bank write after a soft reset comes
  32 edges after its release and the mutant's window closes one edge earlier,
  so it looks equivalent at the top, but no eqy or mcy proof has been run and
  both waivers are taken, so erx_adapt's rows stay out of CI.
- Mutant M20 (erx_seq's signal run counter reset to all ones by rst_n)
  survives acq_08db_p200. The signal flag from erx_adapt is 0 at the first
  edge after rst_n, its own reset value, so the run clears at that edge,
  long before CTRL.ENABLE can be written. The row looks equivalent at the
  top, but no proof at the lane level has been run and both waivers are
  taken, so erx_seq's rows stay out of CI.
- Timing at 415 MHz is met after synthesis only (`make synth`, slow corner,
  ideal clock, no wires). The smallest margin is the CDR's PD sum (+128 ps).
  Each copy of the main cursor in erx_ffe drives the selects of 16 symbols
  through one inverter (380 ps), so layout may take part of the margins back.
- Layout runs unit by unit from one config and SDC, with erx_csr and erx_seq
  at full size and the NSYM-scaled units (erx_ffe, erx_mlse, erx_cdr,
  erx_adapt, erx_mon) at NSYM = 4. Only erx_seq has been laid out, and it
  misses setup at WC by 7.5 ps on the path from `cdr_step` through the
  phase-variance square and the window clear. The erx_csr run was stopped
  for lack of memory during detailed routing. erx_mon, erx_cdr, erx_ffe,
  erx_adapt and erx_mlse have not been laid out. The flow's own synthesis
  gives erx_mlse about 74,000 cells at NSYM = 4, which will need its window
  and its branch-metric section laid out as separate blocks.
