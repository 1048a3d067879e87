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
make coverage formal    # coverage from make test's data, proofs at NSYM = 4 (also in CI)
make mutants-ci         # the 30 planted one-line faults (also in CI)
make mutant-proofs      # the equivalence proofs of M16 and M20
make targets            # long target measurements at NSYM = 128
make synth              # full-size synthesis and timing on ASAP7
make pnr                # layout unit by unit (see the results below)
make synth-adccal       # erx_adccal at NSLICE = 128, G = 16, synthesis and timing
make pnr-adccal         # erx_adccal layout, ADCCAL_PNR_NSLICE=128 by default
make gate               # the NSYM = 4 netlist in Icarus from unknown state
make sva-planted        # each planted bug must fire its lane assertion
```

The tools are Verilator 5.052 with ccache, slang, Yosys with read_slang,
SymbiYosys with yices and bitwuzla, eqy, OpenROAD with the ASAP7 platform,
Icarus Verilog, and Python 3 with numpy and scipy in a venv that `make venv`
creates. `make test` builds with coverage, and `make coverage` reads that data
when `rtl/` and `dv/` are unchanged since, and otherwise runs the suite again.
CI runs lint, test, elab, coverage, formal and every mutant row, in 28 minutes
in a fresh clone on an 8-core machine (`.ci/run`). The long
target measurements, synthesis, layout and the gate-level check stay out of CI.

## Release

This is release 1.0 of the lane. Every feature above is built and runs at the
top level, but not every sign-off target is met: the misses are listed under
known issues with their best figures, after two attempts at each. One of them
is a data fault that a release should not carry: on the 20 dB channel the
lane can assert lock while its data has a high symbol error rate.

## Measured results

Each figure names the make target that measured it. Top-level tests in
`make test` run at NSYM = 16, because the full-size testbench takes about a
quarter of an hour to build. `make targets` runs the long measurements at
NSYM = 128; its figures below were taken on the final RTL but for one change
of the sequencer's automatic LOAD beside a software LOAD, which the targets do
not write. At NSYM = 16 the adaptation takes 128/NSYM times as many cycles as
at full size for the same symbols, so the tests scale their lock budget from
enable and program a search for the smaller size (the specification gives
it).

| Figure | Requirement | Measured | Target |
| --- | --- | --- | --- |
| ADC to phase code, worst slice | at most 12 cycles | 10 cycles | `make test` (latency) |
| ADC to bits, worst slice | at most 40 cycles | 26 cycles | `make test` (latency) |
| Bit-true model agreement | exact on every trace point | exact in every test run that reached the comparison | `make test`, `make targets` |
| Fixed-coefficient lane, three channels | no errors at high SNR | no symbol errors over about 130,000 symbols each | `make test` (e2e) |
| CDR at L_ext = 6, ±200 ppm, detector gain ×0.5 to ×2 of the fixed-tap gain (216 per code) | stable | acquisition gains: 10 of 10 points hold, 0.0023 to 0.0025 UI; tracking gains Kp 2, Ki 6: 8 of 10, 0.0030 to 0.0066 UI, the ×2 points (432) oscillate | `make test` (cdr_sweep) |
| CDR lock from ±200 ppm, NSYM = 128 | within 8,000 cycles | 4 of 8 points, 3,222 to 5,181 cycles from CDR_COARSE entry (20 dB at ±200 and +125 ppm, 8 dB at +200 ppm); 8 dB at -200 ppm and 14 dB at ±200 ppm reach no lock in 30,000 cycles, 14 dB at -75 ppm locks after three retries | `make targets` (acq_*_l) |
| CDR lock from ±200 ppm, NSYM = 16 | within 8,000 cycles | 8 of 8 points, 920 to 2,519 cycles from CDR_COARSE entry; 20 dB channel behind the 14 dB preset shape at -200 ppm 5,049 | `make test` (acq_*) |
| CDR lock, model sweep, -200 to +200 ppm in 25 ppm steps, 8 phases, 3 channels and a detuned preset | every run locked and out of CDR_COARSE within 8,000 cycles, none slipping | NSYM = 128: 332 of 408 runs on the test channels (14 dB: 136 of 136), 90 of 136 detuned; NSYM = 16: 230 of 408, 100 of 136 detuned | `dv/model/sweep_acq.py` |
| MLSE SER against unwindowed float Viterbi, 2.04 M symbols | ratio at most 1.25 | 9.98e-5 against 1.0e-4, ratio 1.00 | `make targets` (ser_14db) |
| SNR estimate against float MMSE with the same samples, decimation 16, levels and α frozen in TRACK | within 0.5 dB | 32.81 against 33.16 dB (8 dB channel), 31.88 against 32.15 (14 dB), 31.06 against 31.35 (20 dB) | `make targets` (snr_*) |
| SNR register against float with the lane's own taps, fixed coefficients | within 0.5 dB | 32.81/32.95, 31.75/31.85, 30.19/30.16 dB | `make test` (snr_est_*) |
| Phase error with 0.2 UI SJ at 1 MHz, PIN_TARGET at the best phase | at most 0.03 UI rms | 0.0286 UI at L_ext = 0, 0.0293 UI at L_ext = 6 | `make targets` (jitter_14db, jitter_14db_lext6) |
| Restart of a locked lane with PIN_TARGET at the best phase | relock without windup | relock 5,012 cycles after the restart, no step clamp, c(m-1) back at PIN_TARGET 8,837 cycles later | `make test` (pin_restart) |
| AGC start at 1/3 and 3× nominal amplitude | settles, no retry | CDR_COARSE reached with the VGA code within 4 codes of nominal, at the reset TO_AGC | `make test` (agc_low, agc_high) |
| AGC timeout | 64·TO_AGC·128/NSYM cycles | exact for TO_AGC 1 and 3 at NSYM = 16 and 4 | `make test` (agc_timeout) |
| Runs of 1,200 cycles at each level | coefficients, VGA code, lock and phase held | taps, α, levels, AGC integrator and CDR integral unchanged, phase at the learned frequency, adaptation back within 200 cycles | `make test` (runs, runs_manual) |
| Run of +1 under a DC offset that puts its samples around zero | α and levels held | held over 1,140 cycles with both sample signs seen | `make test` (runs_offset) |
| Configuration writes under traffic | outcome stated for every field | every group written at random edges, exact against the model | `make test` (cfg_traffic) |
| Cells, full-size lane on ASAP7 | | 2.24 M cells, 0.33 mm² (FFE 1.13 M, MLSE 0.95 M, adapt 108 k, CDR 28 k) | `make synth` |
| Worst setup slack at WC, 2.41 ns | ≥ 0 | ≥ +225 ps in every unit (CDR +225, adapt +317, MLSE +449, seq +482, FFE +584, csr +797, mon +822 ps) | `make synth` |
| Setup slack of the one-cycle stages at WC | ≥ 0 | ACS step pair +720 ps, slicer prefix +1,019 ps, PD sum +225 ps, loop filter +329 ps | `make synth` |
| Setup slack of the soft-reset tree at WC, paths from its register copies | ≥ 0 | +974 ps | `make synth` |
| Worst hold slack at BC | ≥ 0 | ≥ +9 ps in every unit | `make synth` |
| Layout, erx_mon at NSYM = 4 | routed, no DRC, slack ≥ 0 at WC and BC | 10,744 cells, 1,611 µm², every net routed, 0 DRC; setup WC +540 ps, hold WC +55 ps, setup BC +1,029 ps, hold BC +17 ps | `make pnr` (PNR_UNITS=erx_mon) |
| Layout, erx_seq at full size | routed, no DRC, slack ≥ 0 at WC and BC | best: 6,036 cells, 710 µm², every net routed, 0 DRC, setup WC −7.5 ps, hold WC +17 ps, setup BC +289 ps, hold BC +12 ps; an equivalent rewrite of the compare routed at −67 ps WC and was not kept | `make pnr` (PNR_UNITS=erx_seq) |
| Layout, erx_csr at full size | routed, no DRC, slack ≥ 0 at WC and BC | 14,909 cells, 1,626 µm², core 80 x 80 µm, every net routed, 0 DRC; setup WC +483 ps, hold WC +50 ps, setup BC +959 ps, hold BC +23 ps | `make pnr` (PNR_UNITS=erx_csr) |
| Layout, erx_cdr at NSYM = 4 | routed, no DRC, slack ≥ 0 at WC and BC | 5,508 cells, 647 µm², every net routed, 0 DRC; setup WC +192 ps, hold WC +12 ps, setup BC +878 ps, hold BC +12 ps | `make pnr` (PNR_UNITS=erx_cdr) |
| Layout, erx_mlse_window, one window of erx_mlse at NSYM = 4 | routed, no DRC, slack ≥ 0 at WC and BC | not finished: 52,071 cells on a 140 µm core, global route without overflow, setup WC −22 ps (total −277 ps) and hold BC +0.3 ps after global route; detailed routing not finished | `make pnr` (PNR_UNITS=erx_mlse_window) |
| Layout, erx_adapt and erx_ffe at NSYM = 4, erx_mlse_metric | routed, no DRC, slack ≥ 0 at WC and BC | not run; synthesis in the flow gives 46,181 cells (5,755 µm²), 46,365 cells (5,804 µm²) and 24,262 cells (3,943 µm², 3,145 pins) | `make pnr` (PNR_UNITS=erx_adapt, erx_ffe, erx_mlse_metric) |
| Gate-level, lane netlist at NSYM = 4 from X | control outputs known after reset, one test passes | passes on the final RTL: pi_code, vga_code, rx_valid, rx_lock, apb_pready, apb_pslverr and irq known at every check after reset, 2,358-cycle traffic trace equal to the RTL's | `make gate` |
| Proofs at NSYM = 4: one bank per block, phase step and no integration while frozen, path-metric spread, progress out of every acquisition state | all proved | 11 tasks pass: 7 unbounded proofs by k-induction (any timeout value for the sequencer) and 4 cover searches | `make formal` |
| Lane checker (same properties as the proofs) | never fires, and fires on each planted bug | silent in every main test at NSYM = 16; 5 of 5 planted bugs fire (P1 to P4 on the RTL before the last merges, P5 on the timeout compare in test los) | `make test`, `make sva-planted` |
| Line coverage | 90% | 99.7%, 1361 of 1365 (NSYM = 16, passing tests only) | `make coverage` |
| Branch coverage | 90% | 98.5%, 396 of 402 | `make coverage` |
| Cover points hit | all | 59 of 60, `c_step_clamp_high` listed with its reason in `dv/coverage/cover_missed.txt` | `make coverage` |
| Mutants, 30 rows over seven units (deliberate test bugs) | every row killed or proved equivalent, at most two waived | 25 killed, M05 proved by eqy, M16 and M20 proved by a miter and a lane property, M03 and M09 waived | `make mutants-ci`, `make mutant-proofs` |
| Cells, erx_adccal at NSLICE = 128, G = 16 on ASAP7 | | 51,956 cells, 8,320 µm² with the two register file macros (550 µm²); est 43,595, loop 5,816, csr 2,148, trim 391 | `make synth-adccal` |
| Worst setup slack of erx_adccal at WC, 2.41 ns | ≥ 0 | +852 ps (csr, `apb_paddr` to the read data register); trim +1,029, est +1,270, loop +1,338 ps | `make synth-adccal` |
| Worst hold slack of erx_adccal at BC | ≥ 0 | +12 ps (csr slice freeze register to the write data of the state macro); ≥ +24 ps inside every unit | `make synth-adccal` |
| Layout, erx_adccal at NSLICE = 128, G = 16 | routed, no DRC, slack ≥ 0 at WC and BC | not finished, stopped in clock-tree synthesis (RSZ-0060): placed at 49 % of a 135 x 135 µm core with both macros (58,450 instances with taps), hold repair of the ADC input registers out of buffers at −169 ps from −404 ps | `make pnr-adccal` (ADCCAL_PNR_NSLICE=128) |

## Known issues

The failing tests are listed in `dv/tests/known_failures.txt` and do not fail
CI. The open review cases are in `doc/design_review.rst`.

- The CDR lock target is missed at NSYM = 128. The measurement and its repeat
  load the offset to within one count on every long point, but on the 8 and
  14 dB channels the lane then restarts from FFE_SLICER or MLSE, or fails
  confirms at the right frequency, and four of the eight points reach no lock
  in 30,000 cycles or need retries. At NSYM = 16 every point locks.
- A confirm with a level margin (ACQ_MARGIN) fails on block noise at NSYM = 16
  (acq_20db_p200_margin), so the reset value and the testbench leave it at 0.
- Acquisition needs presets of the channel's own tap shape, with α = 16.
  The acquisition gains Kp 2, Ki 2 also apply in FFE_SLICER and MLSE.
- The SNR target is met only with the levels frozen at their presets from
  setup and α frozen 4,096 cycles after lock. With every coefficient adapting
  it is missed by 0.68 to 0.89 dB, because the levels (one LSB) and α (1/64)
  toggle between neighbouring codes and the estimate counts that as error.
  The tap loss alone (quantization, sign-sign bias and dither) is 0.3 dB.
- The jitter target holds for a detector gain of 156 to 276 per code at
  L_ext = 6, and the lane measures about 166 (review case T8), so its margin
  is thin. At NSYM = 16 KP_TRK cannot be raised to match, so top-level
  tracking runs there at half the proportional gain.
- At the reset tracking gains cdr_sweep loses lock at twice its fixed-tap
  detector gain (432 per code), above the loop limit of about 412.
- PV_MAX is shared by the acquisition and tracking gain sets. At the reset
  values both use Kp 2, but gains set apart by software give TRACK another
  variance scale (T11).
- The long-run hold acts on blocks whose decisions hold one level, so the
  block at each edge of a run, and positions within 16 samples of the edge,
  still adapt.
- Cover point `c_step_clamp_high` is not hit at the top. With the pin term
  bounded, no main test drives the phase step to +8; the cdr_pd unit bench
  clamps both ways.
- The soft reset now reaches the datapath through two register stages (V2),
  so it acts two edges after CTRL.SOFT_RESET and datapath registers answer
  PSLVERR for two cycles after the bit clears. The bit-true model and the
  reset tests still follow the earlier timing, so reset, reset_acq,
  reset_start, sweep_end, hist, cnt_sat, seq_rules, agc_low and agc_high and
  the unit cases ffe_gaps and mlse_gaps fail until they are brought to the
  specification.
- The top-level suite runs at NSYM = 16. A probe of `reset` at NSYM = 8
  false-locks 0.42 UI from the peak after rst_n while matching the model
  exactly.
- The lane properties behind the M16 and M20 proofs were run at NSYM = 4 and
  16 only, and at 16 the M16 window closes with no margin.
- Timing at 415 MHz is met after synthesis (`make synth`, slow corner, ideal
  clock, no wires), but layout closes only erx_mon, erx_cdr and erx_csr. erx_seq
  misses setup at WC by 7.5 ps at best, on the path from `cdr_step` through
  the phase-variance square and compare and the sequencer's next-state logic
  to the window clear; it needs a cycle-exact rewrite of the state-entry
  logic or a window judged on the registered term.
- erx_csr now closes on an 80 µm core with pins on M4 to M7. On a 140 µm
  core with pins on M4 and M5 the first pass of detailed routing was a tenth
  done after 4 minutes at 4.3 GB, because the long pin nets and the power grid of the nearly empty core grow
  with its area. On an 80 µm core with pins on M4 to M7 the first pass takes
  18 minutes at 5.5 GB and leaves 3,309 violations, most of them on M2,
  where the cells' pins are reached, not on the layers of the block's pins.
  The next passes leave 385, 211, 7 and 0, after 54 minutes in all.
- erx_mlse_window has not finished. After global routing it misses
  setup at WC by 22 ps (total −277 ps) from the input `mlse_bm` through the
  ACS logic of a stage to its path metric `mlse_pm_q`. Hold is met there
  (+0.3 ps at BC), but only with a chain of hold buffers on the same input
  paths, because the clock tree of the 140 µm core is up to 310 ps late at
  BC against the ports' 30 ps minimum input delay, which is timed from an
  ideal clock at the port. The minimum input delay does not yet carry the
  neighbouring block's own clock latency.
- erx_adapt and erx_ffe at NSYM = 4 (about 46,000 cells each in the flow's
  synthesis) and erx_mlse_metric (24,000 cells, 3,145 pins) have not been
  laid out. By the figure of about 30,000 cells routed an hour, each of the
  first two needs about an hour and a half alone.
- The two companion blocks of the requirements (ADC calibration and a
  soft-output detector) are separate IP and are not in this repository.
- The layout of erx_adccal stops in clock-tree synthesis. Each of the 896
  `adc_data` bits goes straight into an estimator sample register, and the
  SDC's minimum input delay of 30 ps is taken from the clock port, while the
  clock reaches those registers 308 ps (BC) to 432 ps (WC) later. Hold there
  misses by 274 ps at BC and 396 ps at WC before repair, which the hold
  buffers cannot close. The input constraints need a clock model for the
  neighbouring register (its own insertion delay), and the lane at NSYM = 128
  has the same ADC bus. erx_adccal has not been routed.
