Espoo-RXDSP lane verification plan
==================================
The lane is checked against one bit-true reference model, written from the
specification in ``dv/model``. Every top-level test logs the ADC words and APB
transfers that reach the lane and the trace points of the interface document.
The model replays the log and must agree with every compared trace point in
every valid cycle. Unit testbenches cover the three hardest units alone, bound
SystemVerilog checkers watch the invariants in every simulation, and
SymbiYosys proves a subset of them at NSYM = 4. Coverage and mutants measure
how much of this reaches the RTL.

Reference model
---------------

``dv/model/compare.py`` runs the model over a test's trace folder and reports
the first mismatch of each field. It compares these streams:

.. list-table::
   :header-rows: 1

   * - Stream
     - Fields
     - Compared in
   * - ``y``
     - FFE output y-block
     - valid y-blocks
   * - ``slc``
     - slicer decisions d and u
     - valid slicer blocks
   * - ``pd``
     - loop input z and transition count
     - valid PD blocks
   * - ``loop``
     - phase accumulator, integral, AGC integrator, sequencer state, bank epoch
     - every cycle
   * - ``bank``
     - all 24 accumulators of the active bank
     - every cycle
   * - ``mlse``
     - MLSE decisions
     - valid MLSE blocks
   * - ``out``
     - ``pi_code``, ``vga_code``, ``rx_valid``, ``rx_data``, ``rx_lock``, ``irq``
     - every cycle, ``rx_data`` when valid
   * - ``apb``
     - read data, PSLVERR and wait states of every transfer
     - every transfer

A transfer outside ``rst_n`` has no wait state, except a HIST_DATA read, which
has 1 to 8 and may wait for a zeroing sweep to end. No transfer completes while
the internal reset is asserted.

Tests that preset a monitor counter near full force the live counter (or the
histogram RAM) through the hierarchy in the cycle after an edge and log the
value in ``deposit.trc``. The model sets the same count after that edge, so a
count of days of traffic is reached in a few hundred cycles without a switch
in the RTL.

The SNR and jitter target tests compare ``out``, ``loop``, ``bank`` and
``apb`` only, to keep their logs small. The floating-point model (``dv/model/floating.py``)
gives the MMSE SNR, the unwindowed Viterbi SER and the optimum sampling phase
that the target tests measure against.

Top-level tests
---------------

The testbench (``dv/tb``) holds the channel with the committed pulse responses
of ``dv/tests/cases``, the phase interpolator and ADC with frequency offset,
jitter and outside latency (``+lext``), the VGA, a PCS sink and an APB4
driver. Every run starts from random initial state on a fixed seed and checks
the phase-code step in every cycle, and every test but ``latency`` checks the
valid rule on ``rx_valid``. Every run also applies the specification's rule
of clean data in lock: while ``rx_lock`` is high the PCS sink must stay
aligned and it and a PRBS31 checker on the bit bus may see no more errors in
4,096 symbols than the noise floor allows (none below σ = 0.15). Words that
the test disturbs on purpose are left out. A test at another size than the
suite's names it with ``+nsym=N`` in its line, and ``run_top.py`` builds that
size beside the main build.
``dv/tests/run_top.py`` runs the tests of ``dv/tests/cases/top_tests.txt``:

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``regs``
     - reset values, unmapped addresses and read-only writes with PSLVERR, byte strobes, field widths, back-to-back accesses, LOAD of the shadow bank
   * - ``e2e_08db``, ``e2e_14db``, ``e2e_20db``
     - fixed coefficients and a first-order loop on each pulse response, with a clean PCS sink and PRBS checker
   * - ``gaps``
     - single and multi-cycle ADC valid gaps
   * - ``reset``
     - ``rst_n`` and the soft reset in mid-traffic, an access in the first cycles after each, the phase code kept by the soft reset, no SNR-done flag or SNR value after ``rst_n``
   * - ``loadcap``
     - CAPTURE under adaptation, LOAD of a changed bank alone and with CAPTURE, no update in the 27 edges after a LOAD
   * - ``latency``
     - ADC to phase code and ADC to bits latency, worst slice
   * - ``hist``
     - a histogram read during the sweep after reset, a run of HIST_LEN samples with HIST_DONE, clear and soft reset sweeps
   * - ``alpha_top``
     - fixed coefficients with α = 48 and runs of the outer levels
   * - ``restart_edit``
     - a restart during a shadow edit loads the committed presets, a snapshot survives a restart
   * - ``cfg_traffic``
     - every configuration register written under traffic at random edges, in manual mode with every loop adapting (m, D and U included) and in acquisition with the frequency search walking its points, every trace point and APB read against the model
   * - ``regs_rw``
     - every word of the map read back to back, writes to every unmapped and read-only word, every RW field written and read back with random byte strobes, CMD and IRQ_RAW lanes with PSTRB clear, HIST_DATA wait states
   * - ``collide``
     - each collision of the interface document: LOAD with CAPTURE, LOAD and CAPTURE at update edges, LOADs 2 and 11 cycles apart, software LOADs and shadow writes against automatic LOADs of repeated timeouts, RESTART with LOAD, CNT_SNAP with CNT_CLR, PRBS_RESYNC, HIST_CLEAR while running and during a sweep, the histogram's stop against an APB write of HIST_CTRL at 16 offsets, W1C against a PRBS error on every block
   * - ``prbs``
     - error-free counting, injected single-bit errors counted exactly, return to HUNT at PRBS_THRESHOLD, the all-zero seed rejected with no count, both counts preset below a 32-bit carry and near full and run through saturation with consistent snapshots, the sticky flag and the clear
   * - ``snr_est_08db``, ``snr_est_14db``, ``snr_est_20db``
     - the SNR register of one whole measurement (2^12 positions) against the floating-point figure of the lane's own taps over the same blocks, within 0.5 dB; the floating-point least-squares figure is printed
   * - ``irq``
     - LOS, RETRY_LIMIT, PRBS_LOCK, PRBS_ERR, HIST_DONE, SNR_DONE and CNT_SAT each raised, seen on ``irq``, masked and cleared, and W1Cs of all bits against events on every block
   * - ``irq_lock``
     - LOCK and LOL, after acquisition to TRACK
   * - ``cnt_sat``
     - the seven event counters preset near full and run through saturation by their own events, the flag, CNT_SAT and a clear while events still arrive
   * - ``reset_acq``
     - the soft reset and ``rst_n`` alone during acquisition, datapath registers refused with PSLVERR while the soft reset is held, the phase code kept, an access in the first cycle after each reset
   * - ``reset_start``
     - the first edges after ``rst_n`` without signal (no event flag or count, the LOS event at LOS_BLOCKS words on ``irq``), after ``rst_n`` with signal (no loss of signal), and the first blocks after a soft reset under manual adaptation with no LOAD
   * - ``hist_model``
     - back-to-back hits of one word from a constant input, a run with valid gaps, reads while running, a read right after ``rst_n`` in mid-run and right after a clear, every bin against the model
   * - ``sweep_end``
     - STATUS read back to back across the end of the zeroing sweep after ``rst_n``, a soft reset and a clear, starting on an even and on an odd cycle, so that HIST_BUSY is compared in every cycle around its fall
   * - ``runs_manual``
     - the same runs on a lane adapting in manual mode from the fixed coefficients, without the lock checks
   * - ``agc_low``, ``agc_high``
     - AGC starts at a third and at three times the nominal amplitude (38 VGA codes away) that reach CDR_COARSE with no retry and the VGA code within 1 dB of nominal, at the reset TO_AGC
   * - ``agc_timeout``
     - an AGC that cannot settle restarts exactly 64·TO_AGC·128/NSYM cycles after its entry, for TO_AGC of 1 and 3
   * - ``agc_entry``
     - at least 32 frame comparisons in AGC after loss of signal in CDR_COARSE, after a restart and after loss of signal halfway through a settled run
   * - ``agc_mag``
     - AGC_MAG written at random points of the frames while the AGC runs, every frame comparison counted with one value (run at NSYM = 16 and 4)
   * - ``runs_offset``
     - a run of +1 under a DC offset that puts its samples around zero, with both sample signs seen and every decision at +1, α and the levels unchanged over the run
   * - ``load_clip``
     - two taps bounded to their presets under adaptation and LOADs 3 to 60 cycles apart, no clip event from the LOAD edge to the end of its discard window and clip events between them
   * - ``load2``
     - pairs of LOADs 5 to 25 cycles apart under adaptation, with no bank write in the 27 edges after either LOAD
   * - ``acq_<channel>_p200``, ``acq_<channel>_m200`` for each channel, ``acq_14db_m75``, ``acq_20db_p125``
     - automatic acquisition to TRACK, CDR lock within 8,000 cycles of CDR_COARSE entry (the lock cycle is the first of 2,000 cycles with the sampling phase within 0.2 UI), no retry. The time from CTRL.ENABLE is printed beside it. The same points run at NSYM = 128 in the long suite (``acq_*_l``)
   * - ``los``, ``los_ffe``, ``los_mlse``
     - loss of signal in TRACK, FFE_SLICER and MLSE, shorter and longer than the LOS_HOLD timeout, and reacquisition
   * - ``gap_track``
     - a 20-cycle ADC valid gap at +200 ppm in TRACK, with no slip, no loss of bit alignment and no restart
   * - ``cursor_2``, ``cursor_4``, ``cursor_5``
     - the fixed set moved along the taps with the main-cursor position, clean PCS sink and PRBS checker (position 3 is run by the other tests)
   * - ``decim_08`` to ``decim_64``
     - adaptation of every coefficient group from the fixed set at each decimation, then a clean PCS sink and PRBS checker
   * - ``track``
     - TRACK outlasting timeouts of 64 cycles with no restart
   * - ``pin_restart``
     - PIN_TARGET written in one step to the best-phase c(m-1) on a locked lane at L_ext = 6, then a restart that loads the preset c(m-1) 86 steps away: lock again with one retry, no CDR step clamp from FFE_SLICER to lock, c(m-1) back within 3 of PIN_TARGET, the integral back within 2048 of its value before, a clean PCS sink and PRBS checker
   * - ``read_timing``
     - every readable register read back to back and with gaps under adaptation, CDR_PHASE, CDR_INT, AGC_STATUS and ACTIVE against the trace of cycle e - 2, reads right behind CNT_SNAP, CAPTURE, LOAD, HIST_CLEAR, PRBS_RESYNC and CNT_CLR returning the state from before the command and the next read its outcome
   * - ``reset_n8``
     - the ``reset`` test at NSYM = 8
   * - ``los_acq_measure``, ``los_acq_pull``, ``los_acq_confirm``
     - loss of signal in the middle of the measure, pull-in and confirm step of the first measurement: a short loss returns through AGC with the integral held and the next entry measures from a base of 0, a long loss after a restart times out LOS_HOLD, then lock with clean data
   * - ``acq_restart``
     - with ACQ_SPAN 0 no confirm passes: measurements repeat with no LOAD and no retry, the integral holds through a measure step, TO_CDR_COARSE restarts the lane exactly on time, then lock with the reset CFG_ACQ
   * - ``acq_sj_14db_p200``, ``acq_sj_14db_m200``
     - acquisition from ±200 ppm at L_ext = 6 with 0.2 UIpp of 1 MHz jitter, with the checks of ``acq_*`` (also at NSYM = 128 as ``_l``)
   * - ``acq_detuned_p200``, ``acq_detuned_m200``
     - acquisition from ±200 ppm on the 20 dB channel behind the 8 dB channel's tap shape, the detuned preset of the model sweep, with the checks of ``acq_*`` (also at NSYM = 128 as ``_l``)
   * - ``slip_track``
     - a frequency step of 150 ppm on a locked lane, past what the tracking loop holds: lock drops within LOL_COUNT windows of the first errored symbol
   * - ``sj_track_lext0``, ``sj_track_lext6``
     - 0.2 UIpp of 1 MHz jitter in TRACK at LOCK_WIN 3 to 6, each for three windows or one jitter period: lock never drops and the data stay clean
   * - ``snr_*``, ``ser_14db``, ``jitter_14db``, ``jitter_14db_lext6``
     - the numerical targets (long suite, ``--long``), jitter also at L_ext = 6

Tracking targets
----------------

Earlier rounds removed dither at its source where the registers allow. The
VGA holds in TRACK, MU_LEVEL_TRK is 0, PIN_DEADBAND is 1, and the long-suite
tests run at decimation 16 and measure the SNR over 2^16 positions, because
at decimation 8 the taps dither by about 0.6 LSB rms even at μ = 0. The SNR
sums carry two fraction bits, so the estimate no longer rounds the α term of
the expected levels.

The remaining gap was split on the logged ADC samples and symbols of snr_08db,
snr_14db and snr_20db (NSYM = 128, decimation 16, reset CFG_MU, last 10,000
cycles of each run). The bit-true model replays each run exactly, so its y,
decisions and bank give the steps below the float figures. Each step is an
SNR in dB, and the lane's α is the one of the reference.

.. list-table::
   :header-rows: 1

   * - Step
     - 8 dB
     - 14 dB
     - 20 dB
   * - float MMSE, 16 taps, lane's m, U and α (the reference)
     - 32.74
     - 31.83
     - 30.83
   * - the same taps rounded to the tap LSB
     - 32.67
     - 31.77
     - 30.75
   * - lane's taps averaged over the window, in float
     - 31.61
     - 31.50
     - 30.75
   * - lane's taps as they ran, bit-true FFE, against U·(a + α·a_prev)
     - 31.29
     - 31.20
     - 30.36
   * - the same y against the lane's own levels and α as they ran
     - 31.98
     - 30.95
     - 29.98
   * - SNR register
     - 32.06
     - 30.94
     - 30.06

- Tap quantization costs 0.06 to 0.08 dB.
- The sign-sign taps settle off the MMSE solution by 1.06, 0.27 and 0.01 dB.
  On the 8 dB channel the FFE gain ends below U and the levels follow it, so
  that loss comes back in the lane's own detection error.
- Tap dither in TRACK and the y rounding cost 0.30 to 0.39 dB (taps 0.5 LSB
  rms at μ = 0, rounding about 0.09 dB).
- The levels (one y LSB) and α (1/64) toggle between two neighbouring codes
  a few hundred times per 16,000 cycles, because their sign-sign loops see
  only the quantized values. An α step moves an expected level by up to
  1.5 LSB. This costs 0.25 dB on the 14 dB channel and 0.38 dB on the 20 dB
  channel.
- The estimate itself is unbiased within 0.1 dB against the exact sums of
  the lane's own detection error over the same window.
- The float MMSE α is 0.43 to 0.56 against the lane's 0.23 to 0.36, which
  would add 0.7 to 0.9 dB to the reference, but the reference takes the
  lane's α and so this is not part of the gap.

A smaller tracking step cannot help. MU_TAP_TRK and MU_LEVEL_TRK are already
0, and MU_ALPHA_TRK = 0 only slows the toggling of α, whose share of time at
each code is set by where its optimum lies between them. Decimation 64 with
the acquisition steps raised by 2 (CFG_MU 0x20204664) removes the tap bias on
the 14 dB channel in the model, but the toggles stay and the gap is still
0.58 dB.

The long-suite SNR tests therefore program the lane as a user who wants the
SNR figure would. The levels are the presets U·(2i - 3), which are exactly the
targets that the taps adapt to, and FREEZE holds them from setup. α is frozen
4,096 cycles after lock (FREEZE 0xF80000), when its acquisition has settled.
The taps and thresholds keep tracking. The VGA holds in TRACK and the taps
hold the FFE gain at U, so the frozen levels stay right.
With these settings the model's replay of the logged runs gives 32.44 against
32.80 dB, 31.50 against 31.83 dB and 30.50 against 30.83 dB. What is left is
the taps (quantization, bias and dither).

Measured by ``make targets`` (snr_08db, snr_14db, snr_20db at NSYM = 128,
50,122 cycles, lock after 3,126, 3,183 and 7,226 cycles, RTL and model
agree):

.. list-table::
   :header-rows: 1

   * - Test
     - SNR register
     - float MMSE
     - lane's taps in float
     - α
   * - snr_08db
     - 32.81 dB
     - 33.16 dB
     - 32.91 dB
     - 0.250
   * - snr_14db
     - 31.88 dB
     - 32.15 dB
     - 32.02 dB
     - 0.266
   * - snr_20db
     - 31.06 dB
     - 31.35 dB
     - 31.14 dB
     - 0.438

The references differ from the split above because the runs take another
path once the levels no longer adapt, with another sampling phase and, on the
20 dB channel, another α.

With the current acquisition search jitter_14db measures 0.028 UI.

The jitter error splits into its mean against the model's optimum (the static
offset), a 1 MHz sine fitted to it, and the rest. With the pin at the peak
value the mean was 0.088 UI. The float model's c_(m-1) at its best phase
(``pin_target`` in the fixed sets, from ``dv/tests/gen_pulses.py``) is ramped
in after lock, one step per 128 cycles, which takes the mean below 0.004 UI.
At Kp = 4 the sine kept 89% of the jitter. At Kp = 2 with decimation 16 and
PIN_DEADBAND = 1 it keeps 37% (0.026 UI rms at L_ext = 0, 0.027 UI at
L_ext = 6) and the rest is 0.005 UI. With decimation 8 and PIN_DEADBAND = 4
the same gains kept 46%. Kp = 1 gave 0.020 UI at L_ext = 0 but oscillated at
L_ext = 6.

Acquisition sweep
-----------------

The frequency search was chosen, and is measured, on the bit-true model closed
over models of the outside devices (``dv/model/closed_loop.py``). The harness
runs the model's own FFE, slicer, detector, loop filter, AGC and CDR_COARSE
search against the channel (PRBS31, noise 0.01), the phase interpolator and
ADC with L_ext = 6, and the VGA, with the presets and registers of the
top-level acquisition tests. It starts in AGC and keeps the coefficients at
their presets, so it covers CDR_COARSE and the loop after it, not the
adaptation of FFE_SLICER and later states. ``dv/model/sweep_acq.py`` runs
-200 to +200 ppm in steps of 25 ppm with eight initial phases on each channel
(136 runs per channel and NSYM). A run fails when the sampling phase has not
stayed within 0.2 UI for 2,000 cycles from a start within 8,000 cycles of
CDR_COARSE entry, in a run of 11,000 cycles. The sweep is not part of CI.

.. list-table::
   :header-rows: 1

   * - NSYM
     - Channel
     - Runs
     - Failures
     - Worst lock, from CDR_COARSE entry
     - Worst lock, from the start of AGC
   * - 16
     - 08 dB
     - 136
     - 14
     - 3,563
     - 7,917
   * - 16
     - 14 dB
     - 136
     - 1
     - 5,522
     - 5,916
   * - 16
     - 20 dB
     - 136
     - 29
     - 7,617
     - 8,080
   * - 128
     - 08 dB
     - 136
     - 44
     - 7,982
     - 8,882
   * - 128
     - 14 dB
     - 136
     - 32
     - 7,218
     - 7,286
   * - 128
     - 20 dB
     - 136
     - 36
     - 7,917
     - 7,981

The NSYM = 16 runs use the search the acquisition tests program there
(FS_STEP 0x8000, FS_COUNT 3, FS_DWELL 4, FS_SPREAD 40), and the NSYM = 128
runs the reset values (FS_STEP 0x1A000, FS_COUNT 8, FS_DWELL 3, FS_SPREAD 90,
Kp 2, Ki 2). CTRL.ENABLE comes about 20 cycles before AGC. At NSYM = 128, 62
of the 112 failures never pass CDR_COARSE within the run, because the point
next to the offset was not judged steady twice in a row on its first visit
and the next visit comes a full scan later. The others pass at a point
0.3 to 0.5 code per cycle off, which the loop then pulls in too late or not
at all. Failures cluster at +125 to +200 ppm, which the scan reaches last.
The rule used before (the smallest range of the integral over a full scan,
then a confirming dwell) passed 307 of 408 runs at NSYM = 16 and 25 of 408 at
NSYM = 128.

What the sweep and single-point runs showed while the rule was chosen:

- With the main tap as the only preset, the detector sum on the 14 and 20 dB
  channels is positive at almost every phase (its negative lobe is about a
  tenth of its positive one), so the loop slips even when its integral holds
  the exact frequency. The acquisition tests therefore preset a generic
  equalizer (the 20 dB channel's tap shape scaled to the main tap) and
  α = 16.
- At NSYM = 128, with the integral loaded at a fixed offset from the true
  frequency, the loop pulls in about ±0.2 code per cycle within 1,500 cycles
  at Kp 3, Ki 4 (±0.15 on the 20 dB channel), ±0.4 within 1,000 cycles at
  Kp 2, Ki 2, and ±0.5 at Kp 2, Ki 0 or 1. Kp 1 does not widen it.
- With the generic presets the detector noise is comparable to its curve.
  The peak of abs(P), the range of the integral and sums of its 16-cycle
  changes all separate held from slipping points on one channel but overlap
  between channels (the 8 dB channel held is as large as the 20 dB channel
  slipping), and the slicer error count depends on how well the presets fit.
- The correlation of consecutive P values, a ratio, stayed below 0.28 for a
  held loop and at 0.4 to 0.8 for a slipping one on all three channels and at
  every beat frequency, over 128-cycle windows.
- A loop released near the unstable zero of the detector curve shows
  uncorrelated P for 300 to 600 cycles before it pulls in, which is why a
  point with one steady dwell is kept for up to 4.
- At NSYM = 16 a slip gives less correlation, because 16 symbols give the
  detector more noise. FS_SPREAD 90 with dwells of 256 cycles passed points
  0.3 code per cycle off (acq_08db_m200 and los_mlse restarted from
  FFE_SLICER), and 40 with dwells of 512 still does on the 20 dB channel
  (acq_20db_p200 and acq_20db_m200 reach TRACK still pulling in). FS_SPREAD 24
  with dwells of 1,024 cycles cut the model's 20 dB failures to 25 of 136 and
  passed both 20 dB tests, but the scan of 7 such dwells made acq_14db_m200
  and acq_20db_p200 lock 13,335 and 9,282 cycles after entry.

Unit testbenches
----------------

``dv/unit/run_unit.py`` builds each bench at the listed sizes. A Python script
per bench draws the vectors and the expected values from its own reference
code.

.. list-table::
   :header-rows: 1

   * - Bench
     - Cases
     - NSYM
   * - FFE with slicer
     - ``ffe_cursor`` (every main-cursor position), ``ffe_sat`` (saturation both ways), ``ffe_slicer`` (speculative slicer at α up to 48), ``ffe_gaps`` (valid gaps and slicer carry)
     - 16 and 4, ``ffe_cursor`` also 128, ``ffe_gaps`` also 8
   * - MLSE
     - ``mlse_random``, ``mlse_alpha48`` (α = 48 with long outer runs and near ties), ``mlse_gaps``
     - 16 and 4, ``mlse_random`` and ``mlse_gaps`` also 8
   * - CDR loop
     - ``cdr_pd`` (detector, pin with its bound and applied target across LOADs, and loop filter), ``cdr_wrap`` (code wrap with a large integral), ``cdr_sweep`` (closed loop at the reset acquisition and tracking gains, detector gain from half to twice the fixed-tap gain, L_ext = 6, ±200 ppm)
     - 16 and 128

Assertions
----------

The checkers in ``dv/sva`` are bound in every top-level build and, for their
own unit, in the unit benches.

.. list-table::
   :header-rows: 1

   * - Checker
     - Main properties
   * - ``erx_ffe_sva``
     - capture, y and slicer values against an inline reference, valid rule, slicer carry, every tap replica equal
   * - ``erx_mlse_sva``
     - metrics read from the delay line, valid rule, saturation count, every ACS step keeps a minimum candidate
   * - ``erx_cdr_sva``
     - phase code and accumulator step at most 8 codes outside ``rst_n``, soft reset keeps the code, clamp and bound events
   * - ``erx_adapt_sva``
     - one bank per block, LOAD wins over an update, the discard window, epoch toggle, CAPTURE, hold and freeze, coefficients within bounds, AGC range
   * - ``erx_seq_sva``
     - progress within every acquisition timeout, lock only in TRACK, one automatic LOAD per restart, retry count, LOS_HOLD frozen
   * - ``erx_csr_sva``
     - APB4 protocol, error responses read 0 and change nothing, command pulses, ``irq`` equal to the OR of IRQ_STATUS, committed bank
   * - ``erx_mon_sva``
     - no sample during the sweep, histogram read port, counters never wrap, PRBS counters stop together
   * - ``erx_lane_sva``
     - the invariants of the formal proofs on the whole lane (see Lane checker)

Formal proofs
-------------

``dv/formal`` holds SymbiYosys proofs at NSYM = 4. The properties are written
as immediate assertions in a harness that instantiates the units by their
ports, and ``dv/sva/erx_lane_sva.sv`` states each of them again as a
concurrent assertion on the whole lane, which runs in every top-level test.
``make formal`` runs every task and fails unless each ends with PASS, so a
failed, undecided, timed-out or crashed task fails the target.

Every assertion task is a complete proof by k-induction, not a bounded one.
The depth given for these is the induction length at which the helper
assertions close. The cover tasks are bounded searches from reset, and their
depth is set by the longest path to the event they show.

.. list-table::
   :header-rows: 1

   * - Proof
     - Properties
     - Tasks and depth
   * - ``adapt_bank.sby``
     - every FFE, slicer, MLSE and adaptation block reads the bank of one cycle, an update is written into the bank of its own epoch and never in the 27 edges after a LOAD, the copies of the bank match it
     - ``updates`` (induction length 12), ``copies`` (8), and two cover tasks of 44 steps, because the first update after a LOAD is written 28 edges after its block and reset and pipeline fill take the rest
   * - ``cdr_phase.sby``
     - the phase code moves at most 8 codes a cycle outside ``rst_n``, the integral holds while frozen, a closed loop keeps the held frequency
     - ``prove`` (length 4), ``cover`` of 24 steps (a reset, a block through the 9 detector stages, then a wrap or a frozen integral)
   * - ``mlse_spread.sby``
     - path metrics within 63 of each other and candidates within 126, modulo 256, and the survivor is the least candidate, in every stage of a window
     - ``first_step`` and ``second_step`` prove the lemma of one ACS layer, which is combinational from free metrics, so length 1 is complete. ``window`` proves the 14 stages (length 2) with the lemma assumed per layer
   * - ``seq_timeout.sby``
     - SIGNAL_DETECT, AGC, CDR_COARSE, FFE_SLICER, MLSE and LOS_HOLD are each left or entered again by the edge their timeout allows, for every timeout value
     - ``prove`` (length 4), ``cover`` of 110 steps on the NSYM = 128 build

The seq cover search reaches the timeouts of SIGNAL_DETECT, AGC, CDR_COARSE
and LOS_HOLD. It runs the NSYM = 128 build, because the AGC timeout counts
frames of 128/NSYM cycles and at NSYM = 4 lies at least 2,048 cycles after
entry. The ``prove`` task runs at NSYM = 4. FFE_SLICER and MLSE are entered only after a lock window of at
least 64 cycles each, so their earliest timeouts lie past 160 cycles, beyond
a search that finishes in the CI budget. Their progress is still proved by
the ``prove`` task, and the lane checker sees FFE_SLICER time out in the
``track`` test at NSYM = 16.

The harnesses read a few internal signals. The seq proof compares its own
time-in-state count with the state timer, and the adapt proof needs the
delay lines of erx_adapt as induction helpers. The CDR and MLSE harnesses use
the ports and the stage metrics only.

Lane checker
------------

``dv/sva/erx_lane_sva.sv`` is bound to ``erx_lane`` in every top-level
build. It holds the same properties as the proofs, on the full lane:

.. list-table::
   :header-rows: 1

   * - Assertion
     - Property
     - Proof
   * - ``a_ffe_taps_of_block``, ``a_slicer_of_block``, ``a_mlse_levels_of_block``, ``a_adapt_levels_of_block``, ``a_update_of_block_epoch``
     - no block mixes the old and new banks
     - ``adapt_bank.sby``
   * - ``a_code_step_bounded``
     - the phase code steps at most ±8 codes outside ``rst_n``
     - ``cdr_phase.sby``
   * - ``a_frozen_integral_holds``
     - the integral holds while frozen
     - ``cdr_phase.sby``
   * - ``a_metric_spread``
     - spread and survivor order in every stage of every window
     - ``mlse_spread.sby``
   * - ``a_state_left_by_timeout``
     - every acquisition state is left by its timeout
     - ``seq_timeout.sby``

``dv/sva/planted.tsv`` holds one deliberate bug per property as old and new
text of one RTL line, with the test that must make the assertion fire.
``make sva-planted`` applies each row to a copy of ``rtl/``, builds the lane
at NSYM = 16 and runs the test, and fails unless the named assertion fires.

.. list-table::
   :header-rows: 1

   * - Row
     - Planted bug
     - Test
     - Result of the last full run
   * - P1
     - MLSE levels delayed one cycle less than the block
     - ``loadcap``
     - ``a_mlse_levels_of_block`` fired
   * - P2
     - phase step shifted left by 4 before the phase addition
     - ``e2e_14db``
     - ``a_code_step_bounded`` fired
   * - P3
     - integral enabled by the open loop in place of the integrate enable
     - ``e2e_14db``
     - ``a_frozen_integral_holds`` fired
   * - P4
     - path metrics compared without modulo
     - ``e2e_14db``
     - ``a_metric_spread`` fired
   * - P5
     - timeout compare one cycle late
     - ``los``
     - ``a_state_left_by_timeout`` fired

In that run P5 planted a timeout limit one unit late and ran ``track``, and
it did not fire, because no acquisition state of ``track`` reaches its
timeout with the current frequency search. P5 now plants the late compare
and runs ``los``, whose longer loss of signal ends LOS_HOLD by its timeout,
and it fired there (``dv/sva/planted.py P5``). P1 to P4 fired again on the
RTL with the current erx_cdr, erx_cdr_pin and erx_mlse_metric. P5 ran on the
RTL before those, with the same erx_seq.

Coverage
--------

``make test`` builds the unit benches and the top-level testbench with
``dv/coverage/coverage.f`` (Verilator line and user coverage) and leaves the
data with a stamp of ``rtl/``, ``dv/``, the size and the test lists.
``make coverage`` reads that data when the stamp matches the tree, and
otherwise runs the unit cases and the main top-level suite itself. It merges the ``coverage.dat`` files of the
passing runs with ``verilator_coverage`` and checks the result with
``dv/coverage/report.py``. The top-level suite runs at NSYM = 16, where a build
and a run take a fraction of their time at 128. At 16 the FFE history and the
MLSE lead-in and lead-out are one block as in the product, so the same
generate branches are built, except that the FFE keeps one tap replica group
instead of eight. The unit benches add their own sizes (4, 16 and 128).

- A line is covered when a Verilator block that contains it was executed. A
  branch is one arm of an ``if`` or one ``case`` item.
- The target is 90% of the lines and 90% of the branches of the files in
  ``rtl/erx_lane.f``.
- ``dv/coverage/exclusions.txt`` lists each excluded block with its reason.
  An entry names its block by the text of the first and last lines. The
  report prints every reason and fails when an entry no longer finds its
  block. Only constant functions and the SNR log table are
  excluded, and the report compares the table with its generator.
- A missing ``coverage.dat`` of a passing run, an unparsed data or exclusion
  line, or a cover point absent from the data fails the target.
- The report is kept in ``build/coverage/report.txt``. Annotated sources are
  written next to the data, in ``build/test/annotate`` when the data of
  ``make test`` is read and in ``build/coverage/annotate`` otherwise.

The cover points are ``cover property`` statements in
``dv/sva/erx_lane_cover.sv``, bound to ``erx_lane`` in the coverage build
only. Every one must be hit, or be listed in ``dv/coverage/cover_missed.txt``
with the reason no passing test reaches it. A listed point that is hit fails
the report until it leaves the list.

.. list-table::
   :header-rows: 1

   * - Cover points
     - Condition
   * - ``c_state_*``
     - each of the eight sequencer states
   * - ``c_idle_to_signal_detect`` to ``c_mlse_to_track``, ``c_disable_to_idle``
     - each acquisition exit and the return to IDLE
   * - ``c_los_from_*``, ``c_los_hold_to_agc``, ``c_los_hold_timeout``
     - LOS_HOLD entry from each watched state and both exits
   * - ``c_timeout_restart``, ``c_command_restart``, ``c_loss_of_lock``
     - each cause of a restart
   * - ``c_burst_up``, ``c_burst_down``
     - a burst of each sign completed and counted in a measurement
   * - ``c_confirm_remeasure``
     - a failed confirm followed by a new measurement
   * - ``c_window_burst``, ``c_window_runaway``
     - a lock window failed by a burst and one failed by the runaway bound of the net step
   * - ``c_main_cursor_2`` to ``c_main_cursor_5``
     - each main-cursor position on valid y-blocks
   * - ``c_decimation_8`` to ``c_decimation_64``
     - each decimation on adapted blocks
   * - ``c_step_clamp_high``, ``c_step_clamp_low``, ``c_integral_bound``, ``c_integral_load``
     - loop filter limits and an integral load
   * - ``c_code_wrap_up``, ``c_code_wrap_down``
     - a phase-code wrap both ways
   * - ``c_ffe_sat_high``, ``c_ffe_sat_low``, ``c_branch_metric_sat``, ``c_coefficient_clip``, ``c_agc_limit``
     - saturation and clipping points
   * - ``c_load_with_capture``, ``c_load_within_discard``, ``c_software_and_automatic_load``
     - LOAD and CAPTURE in one cycle, a LOAD within 27 edges of another, both LOADs in one cycle
   * - ``c_apb_*``
     - each PSLVERR case: unmapped address, read-only write, datapath register in the soft reset, HIST_DATA read while the histogram runs
   * - ``c_event_with_w1c``, ``c_histogram_read_while_busy``
     - an interrupt event with a W1C of its bit, a HIST_DATA read during the sweep
   * - ``c_prbs_hunt_to_sync``, ``c_prbs_sync_lost``, ``c_prbs_zero_seed``
     - PRBS checker HUNT to SYNC, back to HUNT on errors, a zero seed
   * - ``c_event_counter_sat``, ``c_prbs_counter_sat``
     - an event counter and the PRBS counters saturating
   * - ``c_soft_reset_with_valid_bits``
     - the soft reset set while the bit bus is valid

Mutants
-------

``dv/mutants/mutants.tsv`` holds 30 one-line faults, 15 in control logic and
15 in data paths, drawn with ``shuf`` by ``dv/mutants/mutants.py`` from a fixed
list of operators. The rows per unit are ffe 5, mlse 5, cdr 4, adapt 5, seq 4,
mon 4 and csr 3, and each names the test that must catch it or the proof of
its equivalence. ``make mutants``
applies every row to a copy of ``rtl/`` and runs its test. A row follows its
text when edits move its line, to the copy of the text nearest the line in its
line column. Many rows name a reset value that also stands in the soft-reset
branch a few lines below, so where such a row moves, its line column is set to
the statement that was drawn (so far M15, M17 and M20 to M23). ``make mutants-ci``
runs the rows of the units in ``MUTANT_UNITS_CI``, which holds a unit only once
every row of it is killed, proved or waived.

A row copies only its mutated file beside ``rtl/`` and rebuilds through
ccache, so only the objects of that file compile again, and rows run in
parallel up to the job count. A row counts as killed only by a test that
passes without its fault. In the last ``.ci/run`` the 30 rows of the seven
units, with the proofs of M05, M16 and M20, took 930 s.

We ran the rows of erx_adapt and erx_mon on the RTL before the merge that gave
every lane its own copy of the decimation offset, and M18 and ``reset_start``
again after it. The rows of erx_ffe, erx_mlse, erx_cdr and erx_csr ran in a
full ``.ci/run`` on the final RTL, and the rows of erx_seq ran on the final
RTL with ``mutants.py run seq``. M16 and M20 were proved with
``dv/mutants/miter.py`` on the same RTL.

.. list-table::
   :header-rows: 1

   * - Rows
     - Fault
     - Test
     - Result
   * - M01, M02
     - slicer reset inverted, FFE valid reset set
     - ``ffe_gaps``
     - killed
   * - M03
     - slicer u carry reset to ones
     - none
     - waived, the value is never read
   * - M04
     - FFE saturation flag
     - ``ffe_slicer``
     - killed
   * - M05
     - slicer map sign extension
     - eqy on ``erx_ffe_slicer_map`` at NSYM = 4
     - proved equivalent
   * - M06, M07
     - MLSE valid pipe reset set, argmin select
     - ``mlse_gaps``
     - killed
   * - M08, M10
     - ACS path-metric clear value, window slice order
     - ``mlse_random``
     - killed
   * - M09
     - constant function default
     - none
     - waived, the elaborated design is unchanged
   * - M11 to M13
     - PD valid reset, PD reset inverted, last-u inverse
     - ``cdr_pd``
     - killed
   * - M14
     - CDR high step sign
     - ``cdr_wrap``
     - killed
   * - M15
     - AGC signal-detect reset inverted
     - ``acq_08db_p200``
     - killed
   * - M16
     - discard counter set to ones by the soft reset
     - miter on ``erx_adapt_bank``, lane property on ``erx_lane`` at NSYM = 4 and 16
     - proved equivalent
   * - M17
     - signal flag reset to 1
     - ``reset_start``
     - killed
   * - M18
     - decimation offset counter OFF reset to ones
     - ``loadcap``
     - killed
   * - M19
     - clip flags reset to 1
     - ``reset_start``
     - killed
   * - M20
     - signal run counter reset to ones
     - miter on ``erx_seq``, lane property on ``erx_lane`` at NSYM = 4 and 16
     - proved equivalent
   * - M21 to M23
     - sequencer state reset, window count, retry count
     - ``acq_08db_p200``
     - killed
   * - M24, M25
     - PRBS mask bound, histogram busy reset
     - ``hist``
     - killed
   * - M26
     - SNR-done flag reset to 1
     - ``reset``
     - killed
   * - M27
     - PRBS bit count decrements
     - ``e2e_08db``
     - killed
   * - M28 to M30
     - APB ready, write decode of CMD
     - ``regs``
     - killed

Neither M16 nor M20 can be caught by a test, because no input sequence at the
lane's ports tells the mutant from the design. We proved both equivalent with
``make mutant-proofs``, which runs ``dv/mutants/miter.py`` on every row whose
test column reads ``miter:MODULE:NSYM``. The script applies the row to a copy
of ``rtl/``, flattens both copies of MODULE with Yosys and exposes every
register as an output. A generated harness drives both copies with the same
inputs from the same power-up state, holds ``rst_n`` in the first cycle, and
asserts every output and every register pair equal. The register that the
row changes is left out of the equality and given its own invariants in
``dv/mutants/miter_<row>.sv``. SymbiYosys proves the harness by k-induction
(bitwuzla), so a pass holds for input sequences of any length. Its depth of 2
is the induction length at which these invariants close, not a bound. A cover
task shows that the changed register does differ between the copies, so the
invariants are not vacuous.

Neither row is equivalent on its own module, where an input that the lane
drives is free. The harness therefore assumes what the lane drives, and
``dv/mutants/miter_<row>_env.sv`` proves that on one copy of ``erx_lane`` at
NSYM = 4 and 16 (k-induction, length 2, with helper assertions on the valid
chain). The two lanes differ only inside the changed module, and the property
depends on no output of it, so the two proofs together give equivalence at
the lane. A miter of two whole lanes at NSYM = 4 was also tried, and its
induction step was still undecided after 40 minutes, so it is not counted.

.. list-table::
   :header-rows: 1

   * - Row
     - Miter and invariant
     - Lane property
   * - M16
     - ``erx_adapt_bank``. While the discard counts differ, the design's count is 0 and the mutant's is 31 minus the edges since the last soft reset.
     - No update is valid within 30 edges of a soft reset or ``rst_n``.
   * - M20
     - ``erx_seq``. While the signal runs differ, ``rst_n`` is low or was low at the last edge, the design's run is 0, the mutant's is all ones and the state is IDLE.
     - The signal flag of erx_adapt is 0 in the cycle after an edge in reset.

By the depth of the valid chain the first update after a soft reset can come
at edge 31 at NSYM = 16 and 128 and at edge 36 at NSYM = 4, so at 16 and 128
the M16 window closes with no margin. As a check of that, the lane property
with 31 in place of 30 is not proved at NSYM = 16 (its induction finds a
counterexample), and the miter with 29 in place of 30 is not proved either.
The lane properties were not run at NSYM = 8 or 128.

Gate-level check
----------------

``make gate`` synthesizes the lane at NSYM = 4 with ``make synth`` and runs
``dv/gate/erx_gate_tb.v`` in Icarus on that netlist, with the ASAP7 cell
models and a model of the register file macro. Every register of the netlist
starts unknown. The testbench holds reset for 8 cycles and, from the third
cycle after its release to the end, fails on any unknown value of
``pi_code``, ``vga_code``, ``rx_valid``, ``rx_lock``, ``apb_pready``,
``apb_pslverr`` or ``irq``. Between those checks it reads the identity and
reset values over APB, writes with byte strobes, loads the shadow bank, runs
the enabled lane for 2,000 cycles on PAM4 traffic and applies a soft reset.
The same testbench runs on the RTL first, and the per-cycle traces of the
control outputs and ``rx_data`` must be equal in both runs. The check takes
about 25 minutes and is not part of the per-landing CI.

Not covered yet
---------------

In the last ``make coverage`` run the passing tests reached these figures:

.. list-table::
   :header-rows: 1

   * - Measure
     - Hit
     - Target
   * - lines
     - 1361 of 1365 (99.7%)
     - 90%
   * - branches
     - 396 of 402 (98.5%)
     - 90%
   * - cover points
     - 59 of 60, and ``c_step_clamp_high`` listed in ``dv/coverage/cover_missed.txt``
     - 60

The failing tests ``acq_20db_m200`` and ``acq_20db_p200`` are left out.
These gaps remain, each with the test that should close it:

- The zero error and zero signal sums of the SNR estimate (erx_mon_snr) and
  a few else arms of the sequencer's window and search logic are not reached.
- The long target tests are not part of the coverage run.

These rules of the specification have no test of their own yet:

- U above 40 acting as 40, and U = 0, which the specification leaves open.
- Main cursor 5 acting as 4 at NSYM = 4, since no top-level run is at 4.
- The slicer with unsorted thresholds.
- The pin stopping while c(m-1) is frozen, held or at a bound (only the model
  comparison of ``cfg_traffic`` sees it).
- Loss of signal at the same edge as a timeout or CMD.RESTART, and
  CTRL.MANUAL set in an acquisition state.
- The search with FS_COUNT = 0, and FS_DWELL or LOL_COUNT of 0.
- The AGC partial-frame rules, and the SNR estimate with N = 0 or S = 0.
