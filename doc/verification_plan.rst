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
   * - ``acq``
     - CDR_COARSE step, slew phase SP, target T and confirm reference R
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

Tests run with ``+trace_light`` (the long suite's SNR, jitter and ``acq_*_l``
tests) log no datapath streams, to keep their logs small, and compare
``out``, ``loop``, ``acq``, ``bank`` and ``apb``. The floating-point model
(``dv/model/floating.py``) gives the MMSE SNR, the unwindowed Viterbi SER and
the optimum sampling phase that the target tests measure against.

A run whose simulation fails is compared as well, over the cycles its traces
hold. It stays failed whatever the comparison finds. Its result line gives
the outcome of the comparison (``model match``, ``model mismatch`` or
``model not compared``), then the number of simulation errors and the first
of them, and last the first mismatch if there is one.

Known failures
--------------

``dv/tests/known_failures.txt`` lists the tests that fail on the design as it
stands. Each line gives the test, a text that its result line must contain
(``*`` stands for any text) and the reason. For a top-level test the text
starts with the outcome of the comparison, so a reason may say that RTL and
model agree only where the listed text holds ``model match``.
``dv/run_tests.py`` counts a listed test as an expected failure only while it
fails with that text. The suite fails if a listed test fails with another
text, if it passes, or if the list names a test that does not exist. Every
test runs on a fixed seed, so a pass is a real change, and the list and the
known issues must follow it.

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

``dv/tests/gen_pulses.py`` writes the pulse responses and their fixed
coefficient sets. Besides the three loss channels (8, 14 and 20 dB) there are
two sharp channels of four Gaussian cursors at -1, 0, 1 and 2 UI, both at 16
LSB per level unit at VGA code 32. ``gauss45`` has σ = 0.45 UI and weights
0.05, 1, 0.2 and 0.04, and ``gauss50`` has σ = 0.5 UI and weights 0.08, 1,
0.25 and 0.06.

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
   * - ``vote_delay``
     - manual adaptation with GAIN_TRACK and the reset CFG_MU: α moves twice within 64 cycles at least once before 16,384 edges, and never again after them, when ALPHA_SLOW_TRK holds it to one block in 64
   * - ``agc_low``, ``agc_high``
     - AGC starts at a third and at three times the nominal amplitude (38 VGA codes away) that reach CDR_COARSE with no retry and the VGA code within 1 dB of nominal, at the reset TO_AGC
   * - ``agc_timeout``
     - an AGC that cannot settle restarts exactly 64·TO_AGC·128/NSYM cycles after its entry, for TO_AGC of 1 and 3
   * - ``stage_timeouts``, ``stage_timeouts_d64``
     - with ERR_MAX and ERR_THRESHOLD at 0 no window passes, and FFE_SLICER and MLSE with a timeout of 12 each restart exactly 64·12 and 64·12·2^X cycles after their entry, with an automatic LOAD, a cleared integral and one more retry, then lock at the restored timeouts. The first runs at decimation 1 in 8 (X = 0), the second at 1 in 64 (X = 2)
   * - ``agc_entry``
     - at least 32 frame comparisons in AGC after loss of signal in CDR_COARSE, after a restart and after loss of signal halfway through a settled run
   * - ``agc_mag``
     - AGC_MAG written at random points of the frames while the AGC runs, every frame comparison counted with one value (run at NSYM = 16 and 4)
   * - ``agc_target_write``
     - a settled lane restarted into AGC, with AGC_TARGET raised by 60 for the last comparison and by 30 for the last two comparisons of the first block, no exit at that block and an exit once the old target is back
   * - ``runs_offset``
     - a run of +1 under a DC offset that puts its samples around zero, with both sample signs seen and every decision at +1, α and the levels unchanged over the run
   * - ``load_clip``
     - two taps bounded to their presets under adaptation and LOADs 3 to 60 cycles apart, no clip event from the LOAD edge to the end of its discard window and clip events between them
   * - ``load2``
     - pairs of LOADs 5 to 25 cycles apart under adaptation, with no bank write in the 27 edges after either LOAD
   * - ``acq_<channel>_p200``, ``acq_<channel>_m200`` for each channel, ``acq_14db_m75``, ``acq_20db_p125``
     - automatic acquisition to TRACK, CDR lock within 8,000 cycles of CDR_COARSE entry (the lock cycle is the first of 2,000 cycles with the sampling phase within 0.2 UI), no retry. The time from CTRL.ENABLE is printed beside it. The same points run at NSYM = 128 in the long suite (``acq_*_l``), and the 20 dB points also at decimation 1 in 64 (``acq_20db_p200_d64_l``, ``acq_20db_m200_d64_l``, ``acq_20db_p125_d64_l``). These wait up to 45,000 cycles for lock (``+lock_limit=45000``), because the MLSE window is four times longer there. They reach CDR lock 3,161 to 6,210 cycles from CDR_COARSE entry and ``rx_lock`` 17,035 to 20,601 cycles after CTRL.ENABLE, with no symbol error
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
     - with ERR_THRESHOLD 0, ACQ_SMOOTH 0, ACQ_SPAN 0, ACQ_REPEAT 0 and ACQ_MARGIN 1 the noisy error count fails every confirm by the level rule: measurements repeat with no LOAD and no retry, the integral holds through a measure step, TO_CDR_COARSE restarts the lane exactly on time, then lock with the reset CFG_ACQ and CFG_LOCK
   * - ``acq_sj_14db_p200``, ``acq_sj_14db_m200``
     - acquisition from ±200 ppm at L_ext = 6 with 0.2 UIpp of 1 MHz jitter, with the checks of ``acq_*`` (also at NSYM = 128 as ``_l``)
   * - ``acq_detuned_p200``, ``acq_detuned_m200``
     - acquisition from ±200 ppm on the 20 dB channel behind the 8 dB channel's tap shape, a preset rougher than the detuned one of the model sweep, with the checks of ``acq_*`` (also at NSYM = 128 as ``_l``)
   * - ``lock_alpha_settle``
     - acquisition on the 20 dB channel at -100 ppm, σ = 0.08 and decimation 1 in 16, where α is far from its settled value when the MLSE state first passes its loop criteria, with the checks of ``acq_*``. Without the alpha criterion the lane locks after 3,430 cycles and the PCS sink then sees up to 129 symbol errors in 4,096 symbols. With it the lane locks after 7,526 cycles with no error
   * - ``lock_alpha_settle_d64``
     - ``lock_alpha_settle`` at decimation 1 in 64, where the MLSE window and timeout are four times those of 1 in 16, with the checks of ``acq_*``. With the window and timeout of 1 in 16 the lane locks after 9,610 cycles, and the PCS sink then counts 160 symbol errors in 32,032 symbols (49 in the worst 4,096). With the scaled window the lane locks after 23,434 cycles with no error, and every stream matches the model
   * - ``acq_14db_pv_d64``
     - acquisition on the 14 dB channel at +50 ppm, σ = 0.03 and decimation 1 in 64 with PV_MAX 1,024, with the checks of ``acq_*``. The phase variance of an MLSE window of 2,048 cycles lies near 3,700, within PV_MAX · 4. Compared with PV_MAX unscaled, every MLSE window fails and the lane has not locked 30,000 cycles after CTRL.ENABLE
   * - ``acq_gauss45_p200``, ``acq_gauss45_m200``
     - acquisition from ±200 ppm and a random initial phase on the Gaussian channel ``gauss45`` with 0.8 LSB rms noise, decimation 16 and the reset CFG_AGC, where the frame counts swing by about ±30 around AGC_TARGET as the frozen phase slides, with the checks of ``acq_*`` (also at NSYM = 128 as ``_l``)
   * - ``acq_20db_m200_d14``, ``acq_20db_p200_d14``
     - acquisition from ±200 ppm on the detuned preset of the model sweep (the 20 dB channel behind the 14 dB channel's tap shape), with the checks of ``acq_*``
   * - ``acq_false_point``, ``acq_false_point_l``
     - a start on which the acquisition without the Centre step settles on a false point (14 dB channel at 0 ppm, 0.5 UI from the pulse peak, L_ext = 6, where the model failed three confirms; at NSYM = 128 the start of ``acq_14db_p200_l``): one Centre step, whose stop lies within 0.1875 UI of the phase that the passed confirm holds, and the checks of ``acq_*``
   * - ``acq_lext0``, ``acq_lext6``, ``acq_lext0_l``, ``acq_lext6_l``
     - one acquisition from ±200 ppm at each L_ext, with CFG_CENTRE.L_EXT written to match: the Centre step stops within 0.1875 UI of the confirmed phase, and the checks of ``acq_*``
   * - ``acq_confirm_repeat``, ``acq_confirm_repeat_l``
     - 0 ppm from a start near the eye closure (8 dB channel, 0.5 UI from the pulse peak, L_ext = 6) with ACQ_REPEAT = 1, where the acquisition without the Centre step passed a confirm against a closure-level reference: the Centre step stops within 0.1875 UI of the confirmed phase, and the checks of ``acq_*``. At NSYM = 16 the first measurement counts 0, so no repeat is made, and at NSYM = 128 (``_l``) the model takes two repeats (counts -3, 4 and 0). The adapting FFE then moves the lock point by 0.28 UI, so the distance from the confirmed phase to the phase in lock is only reported
   * - ``acq_repeat_p200``, ``acq_repeat_m200``
     - acquisition from ±200 ppm with ACQ_REPEAT = 1, where the first measurements count 2 and 1 bursts (+200 ppm, 14 dB channel) and -3 (-200 ppm, 8 dB channel), so Measure repeats before the Centre step (cover point ``c_measure_repeat``), with the checks of ``acq_*``
   * - ``acq_los_centre``
     - loss of signal eight edges into the first Centre step: the slew stops with the frozen CDR (phase checked every cycle in LOS_HOLD), a short loss returns through AGC to a measurement from a base of 0 with no slew in its first 200 cycles and locks, a long loss after a restart times out LOS_HOLD, then lock with clean data
   * - ``slip_track``
     - a frequency step of 150 ppm on a locked lane, past what the tracking loop holds: lock drops within LOL_COUNT windows of the first errored symbol
   * - ``sj_track_lext0``, ``sj_track_lext6``
     - 0.2 UIpp of 1 MHz jitter in TRACK at LOCK_WIN 3 to 6, each for three windows or one jitter period: lock never drops and the data stay clean
   * - ``lock_win_lowered_quiet``
     - one level from 20 cycles into MLSE, and LOCK_WIN lowered from 3 to 0 at least 63 cycles into the window, which ends it at once: MLSE holds with ``rx_lock`` low for 600 cycles of the run, then lock with clean data once data return
   * - ``los_blocks_zero``
     - LOS_BLOCKS and SD_BLOCKS of 0: lock on a clean signal with no LOS event, then a loss of signal that stays in LOS_HOLD for 300 cycles, and lock again
   * - ``los_lowered``, ``los_lowered_rst_n``, ``los_lowered_soft``
     - ENABLE clear and valid all-zero words, LOS_BLOCKS lowered from 200 to 10 below the run without signal at edge e: STATUS.LOS from cycle e + 1, IRQ_RAW.LOS and ``irq`` from cycle e + 2. The second and third run the same after ``rst_n`` alone and after CTRL.SOFT_RESET alone, each with an access in the first cycle after the reset ends
   * - ``retry_lowered``
     - ENABLE set with invalid ADC words and TO_SIGNAL_DETECT 1, so the lane restarts on every timeout, and RETRY_LIMIT lowered from 200 to the retry count at edge e: ``irq`` with only RETRY_LIMIT enabled rises in cycle e + 2
   * - ``centre_slew_2``, ``centre_slew_1``
     - CTR_SLEW 0 written at edge u - 2 and at edge u - 1 of the first Centre step, which begins at edge u: after the first write the step slews by one code per cycle, after the second it keeps S = 4
   * - ``manual_los_hold``, ``manual_measure``, ``manual_pull``
     - CTRL written with ENABLE and MANUAL in LOS_HOLD, in the Measure step and in the Pull-in step of CDR_COARSE: the unit controls follow MANUAL and the state is IDLE from the next edge, and no checker fires
   * - ``data_run_p200`` (also ``data_run_p200_l`` and ``data_run_m200_l`` at NSYM = 128)
     - the Gaussian channel ``gauss50`` from ±200 ppm with AGC_MAG 28, and one level for 1,300 cycles from 10 cycles into FFE_SLICER: no lock on the windows of the run, clean data in lock after data return (the words that take ADC words of the run are left out), and lock within 30,000 cycles of their return
   * - ``snr_*``, ``ser_08db``, ``ser_14db``, ``ser_20db``, ``jitter_14db``, ``jitter_14db_lext6``
     - the numerical targets (long suite, ``--long``), jitter also at L_ext = 6
   * - ``snr_20db_d64``, ``ser_20db_d64``
     - ``snr_20db`` and ``ser_20db`` at decimation 1 in 64, lock awaited for up to 45,000 cycles. The SNR is still read 50,000 cycles after CTRL.ENABLE, over 2^14 positions (SNR_LOG2 14), which at 1 in 64 span the 8,192 cycles that 2^16 positions span in ``snr_20db``. Over 2^16 positions the window read at 50,000 cycles would reach back into acquisition. The SER is still measured from 500 cycles after lock over 2.04 M symbols, so ``ser_20db_d64`` runs for up to 70,000 cycles

Tracking targets
----------------

Earlier rounds removed dither at its source where the registers allow. The
VGA holds in TRACK, MU_LEVEL_TRK is 0, PIN_DEADBAND is 1, and the long-suite
tests run at decimation 16 and measure the SNR over 2^16 positions, because
at decimation 8 the taps dither by about 0.6 LSB rms even at μ = 0.

SNR budget
~~~~~~~~~~

The SNR target is met with every coefficient adapting, so the budget below
is for the taps, α, the levels and the thresholds all moving in TRACK. We
split the loss against the float MMSE equalizer with ``dv/model/snr_budget.py``
(run as ``python dv/model/snr_budget.py`` from the repository root). It
samples each test channel through the testbench's channel and ADC models at
the float model's best phase, with noise 0.03, 0 ppm and no CDR, and runs
erx_adapt's sign-sign loops bit-true over the decimated positions (D = 16,
NSYM = 128, 8 positions per block, update latency 28 cycles). A run is 50,000
cycles, with the acquisition steps of the reset CFG_MU up to cycle 8,000, the
tracking steps after it and the tracking votes from cycle 24,384. Every figure is taken over the last 8,192 cycles
(2^16 positions), against the float MMSE equalizer with 16 taps at the α that
the loops hold, on the same samples. Each item turns on one cause, with every
other one ideal (y and taps in float, levels at U·(2i - 3), α fixed).

Item losses in dB with the fractional expected levels and the tracking votes
(specification, erx_mlse and erx_adapt), at the snr_* channels and TARGET_U
40 on the 8 dB channel:

.. list-table::
   :header-rows: 1

   * - Item
     - 8 dB, U 40
     - 14 dB, U 32
     - 20 dB, U 24
   * - y rounding to 9 bits
     - 0.12
     - 0.14
     - 0.13
   * - tap quantization to 10 bits
     - 0.14
     - 0.08
     - 0.04
   * - sign-sign bias of the taps against MMSE
     - 0.00
     - 0.00
     - 0.00
   * - tap dither at the tracking steps
     - 0.04
     - 0.03
     - 0.03
   * - decimation (block sums and update latency)
     - 0.01
     - 0.00
     - 0.00
   * - level toggling
     - 0.02
     - 0.03
     - 0.07
   * - α toggling
     - 0.00
     - 0.00
     - 0.02
   * - sampling phase that the pin holds
     - 0.00
     - 0.00
     - 0.00
   * - sum
     - 0.33
     - 0.29
     - 0.30
   * - every cause at once
     - 0.38
     - 0.31
     - 0.38

Every cause at once loses 0.02 to 0.08 dB more than the sum, because the
sign-sign loops see the rounded y and the levels meet the taps' dither.

The same script with ``--design whole`` runs erx_adapt as the RTL stood
before these changes (whole-LSB levels in E, MU_ALPHA_TRK 2, no votes), and
it gives a gap of 1.62 dB on the 8 dB channel and 1.16 dB on the 14 dB
channel, where the loops' α (15 and 17) puts α·L_p of every level on a half
LSB. Of that, level toggling takes 1.18 and 0.84 dB, α toggling 0.60 and
0.42 dB, and the tap dither with the decimation 0.22 and 0.16 dB. On the RTL,
whose α ended at 16 on these channels, the gaps were 0.61 to 1.04 dB (below).

The items and their fixes:

- y rounding and tap quantization are fixed by the 9-bit y and the 10-bit
  taps. Both shrink as U grows, as long as the main tap stays inside its
  10 bits with a margin for the VGA steps. TARGET_U 40 on the 8 dB channel
  (main tap about 434, against 347 at U = 32) takes 0.13 dB off its gap
  (0.50 dB at U = 32 with every cause at once, before the vote delay). The
  channel's own setting stays U = 32, so snr_08db runs there and
  snr_08db_u40 is a diagnostic. The 14 and
  20 dB channels keep 32 and 24, whose main taps are already near 445 and
  475.
- The sign-sign taps settle on the MMSE solution within 0.01 dB on every
  channel in the model, once the phase is held. No fix is needed.
- Tap dither. The vote of TAP_VOTE_TRK moves a tap by at most one
  accumulator LSB per block in TRACK and about halves the rms dither about
  the mean (0.18 LSB with the votes on the 8 dB channel, printed as tap
  rms), which takes its loss with the decimation item from 0.16 to 0.22 dB
  down to 0.03 to 0.05 dB. The voted taps follow a phase change about six
  times more slowly (``--follow``), so the votes wait 16,384 cycles of
  TRACK, for the pin's ramp to end.
- Level toggling. The fractional levels of E4 move the expected level by a
  quarter LSB where a whole level moved it by one. With whole levels and an
  α whose product α·L_p falls on a half LSB (α = 15 on the 8 dB channel)
  the levels toggled at every code and cost 1.2 dB in the model.
- α toggling. α toggles between two codes when its optimum lies between
  them, and the far slower taps sit at the mean α, so E4 misses y at either
  code. This is the α item of the whole design above (0.60 and 0.42 dB).
  ALPHA_VOTE_TRK with its centring and
  ALPHA_SLOW_TRK keep α at one code through a measurement on every channel
  in the model.
- The pin holds the phase at which c_(m-1) equals PIN_TARGET, the float MMSE
  value at the best phase. The sign-sign bias of c_(m-1) is below one phase
  code, so the held phase is the best one within the sweep's 1/128 UI and
  costs nothing. The float reference is measured on the same samples, so a
  phase offset would not enter the gap in any case.
- Decimation 16 with the votes costs at most 0.01 dB. The block sums and the
  28-cycle update latency matter only for the unvoted taps.

The loops' α settles well below the float MMSE α, as on the RTL, and the
taps take up the difference, so the lane's figure is compared with the
reference at the lane's α, as the test does. α follows a change of the
channel in TRACK at up to one code per 65,536 cycles.

The RTL of the fractional expected levels (erx_mlse and erx_adapt on E4)
was run before the votes, with ``dv/tests/run_top.py --nsym 128`` and the
target measured by ``target_snr``. A copy of the bit-true model with the
reset value of CFG_MU set back to that RTL's 0x20204442 (no votes) matched
every run exactly (``dv/model/compare.py`` on the trace folders, also for the
SER runs below). α and the tap rms are taken from the bank trace over the
same 10,000 cycles.

.. list-table::
   :header-rows: 1

   * - Test
     - SNR register
     - float MMSE
     - Gap
     - α codes (share)
     - Tap rms
   * - snr_08db (U 40)
     - 34.44 dB
     - 34.81 dB
     - 0.37 dB
     - 16 (99%), 17
     - 0.35 LSB
   * - snr_14db
     - 32.44 dB
     - 32.89 dB
     - 0.45 dB
     - 17 (96%), 16
     - 0.49 LSB
   * - snr_20db
     - 30.12 dB
     - 30.74 dB
     - 0.62 dB
     - 23 (53%), 22
     - 0.43 LSB

On the 20 dB channel α changed code 268 times in the window and the target
is missed, as the budget's α item predicts without the votes. Replaying the
logged ADC samples and register writes of the three runs through the model
with the votes (``python dv/model/snr_budget.py --replay FOLDER``) reads
34.56, 32.62 and 30.50 dB, gaps of 0.25, 0.27 and 0.24 dB against the same
references. The replay is open loop, because the samples keep the RTL's
sampling phase while the model's CDR and taps move once the votes apply, so
these figures show the gain but do not replace the runs.

The RTL with the votes, before the vote delay of 16,384 edges (votes from the
first TRACK edge), was run the same way. A copy of the model with the delay
set to 0 matched snr_14db and snr_20db exactly.

.. list-table::
   :header-rows: 1

   * - Test
     - SNR register
     - float MMSE
     - Gap
     - α codes (share)
     - Tap rms
   * - snr_08db (U 40)
     - 34.56 dB
     - 34.82 dB
     - 0.26 dB
     - 16 (100%)
     - 0.19 LSB
   * - snr_14db
     - 32.44 dB
     - 32.84 dB
     - 0.40 dB
     - 15 (100%)
     - 0.20 LSB
   * - snr_20db
     - 30.75 dB
     - 30.98 dB
     - 0.23 dB
     - 23 (100%)
     - 0.25 LSB

Every coefficient adapted in these runs, α kept one code through the window
and all three meet the 0.5 dB target. jitter_14db on the same build measured
0.0248 UI. The runs must be repeated with the vote delay in the RTL
(``make targets``), since the delay changes the first 16,384 cycles of TRACK.

The RTL now holds the votes back by the 16,384-edge counter V of erx_adapt.
``erx_adapt_sva`` keeps its own copy of V and checks that no vote bit acts
before V has saturated with the tracking gain set (``a_vote_delay``) and that
every set bit acts once it has (``a_vote_applied``). The cover point
``c_vote_delay_done`` of ``make coverage`` records a test that gets there,
and the top-level test ``vote_delay`` shows the change of α's update rate
at the end of the delay in manual mode.

On the RTL with the delay, ``dv/tests/run_top.py --nsym 16`` matched the model
in ``track``, ``pin_restart``, ``sj_track_lext0``, ``runs``, ``irq_lock``,
``gap_track`` and ``vote_delay``. Only ``sj_track_lext0`` of the first six
stays in TRACK long enough for the votes (25,082 cycles, votes from cycle
20,170). In ``vote_delay`` α moved 10,726 times within 64 cycles of its
previous move before the delay ended, and none of its 61 moves in the 6,000
cycles after it did.

The testbench writes the tracking half of CFG_MU without the vote bits at
NSYM = 16 (``mu_config``), so of the main suite only ``vote_delay``, which
keeps the reset value, reaches the votes.

Runs on the final RTL
~~~~~~~~~~~~~~~~~~~~~

``make targets`` at NSYM = 128 on the final RTL, with the MLSE lock window,
PV_MAX and TO_MLSE scaled with the decimation
(``dv/tests/run_top.py --nsym 128 --long-only``, every long test compared
with the model on the ``out``, ``loop``, ``acq``, ``bank`` and ``apb``
streams), gave:

.. list-table::
   :header-rows: 1

   * - Test
     - SNR register
     - float MMSE
     - Gap
   * - snr_08db (U 32, the channel's own)
     - 34.19 dB
     - 34.48 dB
     - 0.29 dB
   * - snr_08db_u40 (diagnostic)
     - 34.25 dB
     - 34.67 dB
     - 0.42 dB
   * - snr_14db
     - 32.62 dB
     - 32.94 dB
     - 0.32 dB
   * - snr_20db
     - 30.81 dB
     - 31.29 dB
     - 0.48 dB
   * - snr_08db_hold
     - 34.25 dB
     - 34.70 dB
     - 0.45 dB
   * - snr_14db_hold
     - 32.81 dB
     - 32.99 dB
     - 0.18 dB
   * - snr_20db_hold
     - 31.12 dB
     - 31.37 dB
     - 0.25 dB
   * - snr_20db_d64 (decimation 1 in 64)
     - 31.00 dB
     - 31.36 dB
     - 0.36 dB

ser_08db, ser_14db and ser_20db measured 4.53e-4 against 4.35e-4, 3.30e-4
against 3.07e-4 and 1.49e-4 against 1.30e-4 for the float Viterbi over
2.04 M symbols, with at most 9, 8 and 8 errors in any 4,096 symbols against
the floor of 48. ser_20db_d64 measured 1.39e-4 against 1.46e-4 (ratio
0.95), with at most 8 errors in any 4,096 symbols. jitter_14db and
jitter_14db_lext6 measured 0.0248 and 0.0244 UI. In the full run
snr_20db_d64 had an SNR window of 2^16 positions, which began in
acquisition, and read 19.56 dB. Its row above is from a run of that test
alone with the 2^14 positions of its test line. With that run, 36 of the 37
long tests passed, and acq_detuned_p200_l failed with its listed text. The
model matched every compared stream in all 37.
Without the alpha criterion snr_20db and snr_20db_hold saw 5 symbol errors
each in the first 4,096 symbols after ``rx_lock`` and ser_20db 49 against
its floor of 48 (see Symbol errors after lock on the 20 dB channel).

Earlier split on the RTL
~~~~~~~~~~~~~~~~~~~~~~~~

Before the fractional levels and the votes, the remaining gap was split on the logged ADC samples and symbols of snr_08db,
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

The snr_* tests keep every coefficient adapting, as the requirement reads,
and miss the target by the figures of the split above. Their variants
snr_*_hold program the lane as a user who wants the SNR figure could. The
levels are the presets U·(2i - 3), which are exactly the targets that the
taps adapt to, and FREEZE holds them from setup. α is frozen
4,096 cycles after lock (FREEZE 0xF80000), when its acquisition has settled.
The taps and thresholds keep tracking. The VGA holds in TRACK and the taps
hold the FFE gain at U, so the frozen levels stay right.
With these settings the model's replay of the logged runs gives 32.44 against
32.80 dB, 31.50 against 31.83 dB and 30.50 against 30.83 dB. What is left is
the taps (quantization, bias and dither).

Measured by ``make targets`` at NSYM = 128 on the RTL before the fractional
levels and the votes, RTL and model agreeing in every run:

.. list-table::
   :header-rows: 1

   * - Test
     - SNR register
     - float MMSE
     - lane's taps in float
     - α
   * - snr_08db
     - 34.19 dB
     - 34.80 dB
     - 34.63 dB
     - 0.250
   * - snr_14db
     - 31.69 dB
     - 32.73 dB
     - 31.79 dB
     - 0.250
   * - snr_20db
     - 30.12 dB
     - 30.83 dB
     - 30.28 dB
     - 0.359
   * - snr_08db_hold
     - 34.31 dB
     - 34.81 dB
     - 34.50 dB
     - 0.250
   * - snr_14db_hold
     - 32.62 dB
     - 32.93 dB
     - 32.76 dB
     - 0.250
   * - snr_20db_hold
     - 30.62 dB
     - 30.90 dB
     - 30.75 dB
     - 0.344

The split above was made on the runs of the tree before the second version of
the measured acquisition, whose references were 32.74, 31.83 and 30.83 dB.
The held-level runs reached 0.35, 0.27 and 0.29 dB there. snr_08db_hold now
sits at the 0.5 dB limit.

The references differ from the split above because the runs take another
path once the levels no longer adapt, with another sampling phase and, on the
20 dB channel, another α.

On the RTL of that split jitter_14db measured 0.0273 UI and jitter_14db_lext6 0.0280 UI (``make targets``).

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

SER conditions
~~~~~~~~~~~~~~

The SER target is measured at a noise where the floating-point Viterbi SER
lies in 1e-4 to 1e-3, so each SER test sets its channel's noise for about
3e-4, and ``target_ser`` fails its run if the float SER over the same symbols
falls outside that range or the run holds fewer than 2 million symbols. The
noise was chosen with ``python dv/model/snr_budget.py CHANNEL --ser NOISE``,
which runs the float Viterbi on the bit-true y of the MMSE taps. ser_14db ran
at 0.23 before, where the float SER on the RTL was 3.1e-5.

The runs below are ``dv/tests/run_top.py --nsym 128`` builds of the RTL with
the fractional expected levels and the votes, before the vote delay, with the
target measured by ``target_ser`` over 2,044,800 symbols. The RTL before the
fractional levels gave ratios of 1.05, 0.90 and 0.98 in the same runs, and
the RTL with the fractional levels alone 1.08, 1.02 and 1.07.

.. list-table::
   :header-rows: 1

   * - Test
     - Noise
     - Model float SER
     - RTL float Viterbi SER
     - Lane SER
     - Ratio
   * - ser_08db
     - 0.29
     - 3.4e-4
     - 3.7e-4
     - 3.8e-4
     - 1.03
   * - ser_14db
     - 0.265
     - 3.0e-4
     - 3.1e-4
     - 3.2e-4
     - 1.03
   * - ser_20db
     - 0.215
     - 2.7e-4
     - 2.2e-4
     - 2.3e-4
     - 1.05

On the final RTL with the vote delay (``make targets``) ser_08db measured
4.43e-4 against a float Viterbi SER of 4.46e-4 (ratio 0.99) and ser_14db
3.57e-4 against 3.29e-4 (1.09), each over 2,044,800 symbols. ser_20db failed
its clean-lock check with 49 symbol errors in the first 4,096 symbols after
``rx_lock`` against its floor of 48 for that noise, so its ratio was not
formed.

Acquisition sweep
-----------------

The settings of CDR_COARSE were chosen, and are measured, on the bit-true
model closed over models of the outside devices
(``dv/model/closed_loop.py``). The harness runs the model's own FFE, slicer,
detector, slicer error count, loop filter, AGC and CDR_COARSE (Measure,
Centre, Pull in and Confirm) against the channel (PRBS31, noise 0.01), the
phase interpolator and ADC with the run's L_ext, and the VGA. CFG_CENTRE.L_EXT
is set to that L_ext, as the testbench sets it from ``+lext``. The harness
starts in AGC and keeps the coefficients at their presets, so it covers
CDR_COARSE and the loop after it, not the adaptation of FFE_SLICER and later
states. The slip detector keeps running after CDR_COARSE, as it does in
FFE_SLICER.

``dv/model/sweep_acq.py`` runs the offsets, initial phases, channels, NSYM
values, L_ext values and jitter amplitudes given on its command line. Each
test channel gets a preset of its own tap shape, scaled to the main tap,
with α = 16 (``closed_loop.auto_presets``), as the specification assumes. The
detuned preset is the 20 dB channel behind the 14 dB channel's tap shape,
which leaves it under-equalized. ERR_THRESHOLD is floor(3U/4) on every
channel. A run fails if any of these holds:

- the sampling phase has not stayed within 0.2 UI for 2,000 cycles from a
  start within 8,000 cycles of CDR_COARSE entry (``lock_cycle`` of
  ``closed_loop.py``, the rule of the ``acq_*`` tests);
- CDR_COARSE is not left within 8,000 cycles of its entry;
- the sampling phase moves by more than 0.5 UI between the exit from
  CDR_COARSE and the end of the run, so the loop left CDR_COARSE still
  slipping.

Runs last 13,000 cycles at NSYM = 128 and 24,000 at NSYM = 16. A run that
locks is judged even if CDR_COARSE was entered so late that the run ends
before entry + 10,000 cycles, and a run that never enters CDR_COARSE is left
out of the counts and named below. The jitter is 0.2 UIpp at 1 MHz. The
sweep is not part of CI. The commands are:

.. code-block:: text

   python3 dv/model/sweep_acq.py --nsym 128 --lext 6 --phases 4 --jobs 3
   python3 dv/model/sweep_acq.py --nsym 16 --lext 6 --phases 4 --jobs 3
   python3 dv/model/sweep_acq.py --nsym 128 --lext 0 --phases 4 --jobs 3
   python3 dv/model/sweep_acq.py --nsym 128 --sj 0.2 --ppm -200 -100 0 100 200 --phases 4 --jobs 3
   python3 dv/model/sweep_acq.py --nsym 16 --sj 0.2 --ppm -200 0 200 --phases 4 --jobs 3
   python3 dv/model/sweep_acq.py --nsym 16 --ppm -200 -100 0 100 200 --phases 4 --lext 0 --jobs 3

The first three run -200 to +200 ppm in steps of 25 ppm, the others the
offsets given, each at L_ext 0 and 6 unless stated. The settings are the
reset values at NSYM = 128 (CFG_ACQ 0x230C2332, CFG_CENTRE 0x00001020 with
L_EXT = L_ext: S = 4, one pass, CTR_TOL 1, ACQ_MARGIN 2) and the testbench's
CFG_ACQ 0x00015332 at NSYM = 16 with the same CFG_CENTRE. All figures were
measured on the bit-true model of this branch, with no RTL of the Centre
step.

The full grid of the plan (eight initial phases, every offset also at L_ext 0
and with jitter) takes about 2,200 runs and did not fit the time on a shared
machine, which ran about 8 seconds per run with three processes. What was
not run: the offsets between the listed ones at NSYM = 16 and L_ext 0 and
with jitter, phases other than -0.5, -0.25, 0 and +0.25 UI, and the jitter
runs at NSYM = 16 at ±100 ppm.

.. list-table::
   :header-rows: 1

   * - NSYM
     - Jitter
     - L_ext
     - Channel
     - Offsets, phases
     - Runs
     - Failures
     - Slipping after the exit
     - Worst lock
     - Median lock
   * - 128
     - none
     - 6
     - 8 dB
     - 17 points, 4
     - 68
     - 0
     - 0
     - 4,166
     - 2,121
   * - 128
     - none
     - 6
     - 14 dB
     - 17 points, 4
     - 68
     - 0
     - 0
     - 2,137
     - 2,121
   * - 128
     - none
     - 6
     - 20 dB
     - 17 points, 4
     - 68
     - 2
     - 0
     - 4,171
     - 2,132
   * - 128
     - none
     - 6
     - 20 dB, detuned
     - 17 points, 4
     - 68
     - 2
     - 0
     - 7,319
     - 2,136
   * - 128
     - none
     - 0
     - 8 dB
     - 17 points, 4
     - 68
     - 0
     - 0
     - 3,141
     - 2,109
   * - 128
     - none
     - 0
     - 14 dB
     - 17 points, 4
     - 68
     - 0
     - 0
     - 4,147
     - 2,108
   * - 128
     - none
     - 0
     - 20 dB
     - 17 points, 4
     - 68
     - 1
     - 0
     - 6,275
     - 2,121
   * - 128
     - none
     - 0
     - 20 dB, detuned
     - 17 points, 4
     - 68
     - 3
     - 0
     - 9,416
     - 3,117
   * - 128
     - 0.2 UIpp
     - 6
     - 8 dB
     - 5 points, 4
     - 20
     - 0
     - 0
     - 4,161
     - 2,127
   * - 128
     - 0.2 UIpp
     - 6
     - 14 dB
     - 5 points, 4
     - 20
     - 0
     - 0
     - 2,139
     - 2,123
   * - 128
     - 0.2 UIpp
     - 6
     - 20 dB
     - 5 points, 4
     - 20
     - 14
     - 0
     - 8,595
     - 3,150
   * - 128
     - 0.2 UIpp
     - 6
     - 20 dB, detuned
     - 5 points, 4
     - 20
     - 16
     - 0
     - 9,454
     - 6,356
   * - 128
     - 0.2 UIpp
     - 0
     - 8 dB
     - 5 points, 4
     - 20
     - 0
     - 0
     - 4,163
     - 2,109
   * - 128
     - 0.2 UIpp
     - 0
     - 14 dB
     - 5 points, 4
     - 20
     - 0
     - 0
     - 3,151
     - 2,110
   * - 128
     - 0.2 UIpp
     - 0
     - 20 dB
     - 5 points, 4
     - 20
     - 14
     - 0
     - 3,145
     - 2,108
   * - 128
     - 0.2 UIpp
     - 0
     - 20 dB, detuned
     - 5 points, 4
     - 20
     - 14
     - 0
     - 9,525
     - 6,335
   * - 16
     - none
     - 6
     - 8 dB
     - 17 points, 4
     - 67
     - 0
     - 0
     - 1,136
     - 1,099
   * - 16
     - none
     - 6
     - 14 dB
     - 17 points, 4
     - 68
     - 0
     - 0
     - 1,114
     - 1,098
   * - 16
     - none
     - 6
     - 20 dB
     - 17 points, 4
     - 68
     - 12
     - 2
     - 13,765
     - 1,107
   * - 16
     - none
     - 6
     - 20 dB, detuned
     - 17 points, 4
     - 68
     - 15
     - 7
     - 11,714
     - 2,535
   * - 16
     - none
     - 0
     - 8 dB
     - 5 points, 4
     - 19
     - 0
     - 0
     - 1,099
     - 1,083
   * - 16
     - none
     - 0
     - 14 dB
     - 5 points, 4
     - 20
     - 0
     - 0
     - 1,506
     - 1,090
   * - 16
     - none
     - 0
     - 20 dB
     - 5 points, 4
     - 20
     - 4
     - 1
     - 3,287
     - 1,096
   * - 16
     - none
     - 0
     - 20 dB, detuned
     - 5 points, 4
     - 20
     - 5
     - 3
     - 9,531
     - 1,655
   * - 16
     - 0.2 UIpp
     - 6
     - 8 dB
     - 3 points, 4
     - 12
     - 0
     - 0
     - 1,112
     - 1,102
   * - 16
     - 0.2 UIpp
     - 6
     - 14 dB
     - 3 points, 4
     - 12
     - 0
     - 0
     - 1,520
     - 1,106
   * - 16
     - 0.2 UIpp
     - 6
     - 20 dB
     - 3 points, 4
     - 12
     - 4
     - 2
     - 7,465
     - 1,113
   * - 16
     - 0.2 UIpp
     - 6
     - 20 dB, detuned
     - 3 points, 4
     - 12
     - 5
     - 2
     - 7,474
     - 5,357
   * - 16
     - 0.2 UIpp
     - 0
     - 8 dB
     - 3 points, 4
     - 12
     - 0
     - 0
     - 1,099
     - 1,092
   * - 16
     - 0.2 UIpp
     - 0
     - 14 dB
     - 3 points, 4
     - 12
     - 0
     - 0
     - 1,098
     - 1,081
   * - 16
     - 0.2 UIpp
     - 0
     - 20 dB
     - 3 points, 4
     - 12
     - 3
     - 1
     - 7,482
     - 3,199
   * - 16
     - 0.2 UIpp
     - 0
     - 20 dB, detuned
     - 3 points, 4
     - 12
     - 5
     - 3
     - 5,430
     - 3,223

Lock is counted in cycles from CDR_COARSE entry. Most failing runs lock within
8,000 cycles but leave CDR_COARSE late or never, because their confirms fail
on bursts. Two runs never entered CDR_COARSE within their length, because the
AGC did not settle with an exit rule on single counts, and are left out: 8 dB
at NSYM = 16, L_ext 6, -200 ppm, start -0.50 UI; 8 dB at NSYM = 16, L_ext 0,
-200 ppm, start -0.50 UI. With the block-mean rule of the specification both
lock within 1,096 cycles of CDR_COARSE entry and pass their confirm at the
first try (``sweep_acq.py --nsym 16 --channel 08db --ppm -200 --phases 2``).
The other runs of this table were not repeated with that rule.

The failing runs of the test channels without jitter are listed here, with the
counts N of the measurements and the outcome of each confirm (B a burst, L the
level, P passed). Exit is the cycle, from CDR_COARSE entry, at which the state
was left. The failing runs with jitter and on the detuned preset are counted
in the table, and their causes are given below.

.. list-table::
   :header-rows: 1

   * - Channel
     - NSYM
     - L_ext
     - Offset (ppm)
     - Start (UI)
     - Lock
     - Exit
     - Counts N
     - Confirms
   * - 20 dB
     - 128
     - 6
     - +150
     - +0.25
     - 3,145
     - 8,393
     - 15, 4, 0, -1, -1
     - BBP
   * - 20 dB
     - 128
     - 6
     - +175
     - -0.50
     - 4,159
     - none
     - 6, 8, 8, 1, -2, -1, -2, -1
     - BBBB
   * - 20 dB
     - 128
     - 0
     - +125
     - -0.50
     - 3,128
     - 8,383
     - 6, 10, 0, -1, -2
     - BBP
   * - 20 dB
     - 16
     - 6
     - -175
     - +0.00
     - 3,201
     - 21,156
     - 0, -3, 0, 0, 0, -1, -1, 0, 0, 0
     - BBBBBBBBBP
   * - 20 dB
     - 16
     - 6
     - -100
     - +0.00
     - 1,111
     - 14,831
     - -2, -1, 0, 0, 2, -1, 0
     - BBBBBBP
   * - 20 dB
     - 16
     - 6
     - -75
     - -0.50
     - 5,306
     - 13,761
     - 0, 1, 0, 0, 2, -1
     - BBBBBLP
   * - 20 dB
     - 16
     - 6
     - -25
     - -0.25
     - 4,289
     - 11,694
     - 1, 0, -1, 0, 0
     - BLBBBP
   * - 20 dB
     - 16
     - 6
     - +75
     - -0.50
     - 5,339
     - 19,076
     - 0, 0, 0, 0, 0, 0, 0, -1, 0
     - BBBBBBBBP
   * - 20 dB
     - 16
     - 6
     - +75
     - +0.25
     - 3,196
     - 14,787
     - 0, 0, 0, 1, 0, 0, 0
     - BBBBBBP
   * - 20 dB
     - 16
     - 6
     - +125
     - -0.25
     - 3,216
     - 14,816
     - 1, -1, 0, -2, 1, 0, 0
     - BBBBBBP
   * - 20 dB
     - 16
     - 6
     - +175
     - +0.25
     - none
     - 4,220, slipping 132 UI
     - 0, 0
     - BP
   * - 20 dB
     - 16
     - 6
     - +200
     - -0.50
     - none
     - 5,343, slipping 138 UI
     - 0, 0
     - BLP
   * - 20 dB
     - 16
     - 6
     - +200
     - -0.25
     - 13,765
     - 21,134
     - 0, 0, -1, 2, 1, 0, 2, 0, -1, 0
     - BBBBBBBBBP
   * - 20 dB
     - 16
     - 6
     - +200
     - +0.00
     - 5,329
     - 15,938
     - 2, 1, 0, 0, 0, 0, 0
     - BBBBBBLP
   * - 20 dB
     - 16
     - 6
     - +200
     - +0.25
     - 8,549
     - 9,573
     - 0, 2, 0, 1
     - BBBLP
   * - 20 dB
     - 16
     - 0
     - +0
     - +0.00
     - 1,085
     - 13,784
     - 0, 0, 0, 0, -1, 1
     - BLBBBBP
   * - 20 dB
     - 16
     - 0
     - +100
     - +0.25
     - 3,210
     - 21,195
     - 0, 2, 0, 0, 0, 0, -1, -2, 1, 0
     - BBBBBBBBBP
   * - 20 dB
     - 16
     - 0
     - +200
     - -0.50
     - 3,192
     - 10,557
     - 0, 3, 0, -1, 0
     - BBBBP
   * - 20 dB
     - 16
     - 0
     - +200
     - +0.25
     - none
     - 8,590, slipping 113 UI
     - 0, 0
     - BLLLLP

We chose the settings on reduced grids. The CFG_ACQ fields of the slip
detector were compared where the full grid failed, on the 20 dB channel and
the detuned preset at L_ext 0 with jitter (-200, 0 and +200 ppm, two initial
phases, 12 runs) and at L_ext 6 without jitter (±150 and ±200 ppm, two
initial phases, 16 runs). The Centre fields and ACQ_MARGIN were compared on
the three test channels at L_ext 6 (-200, 0 and +200 ppm, two initial
phases, 18 runs per NSYM):

.. list-table::
   :header-rows: 1

   * - Setting
     - Jitter runs failing
     - Runs at ±150 and ±200 ppm failing
   * - ACQ_SMOOTH 2, ACQ_SPAN 12 (reset, chosen)
     - 6 of 12
     - 1 of 16
   * - ACQ_SMOOTH 2, ACQ_SPAN 16
     - 7 of 12
     - 9 of 16
   * - ACQ_SMOOTH 2, ACQ_SPAN 20
     - 8 of 12
     - 16 of 16
   * - ACQ_SMOOTH 3, ACQ_SPAN 12
     - 8 of 12
     - 14 of 16
   * - ACQ_SMOOTH 3, ACQ_SPAN 16
     - 8 of 12
     - not run

.. list-table::
   :header-rows: 1

   * - Setting (changed from the reset value)
     - NSYM = 128, runs failing, worst lock
     - NSYM = 16, runs failing, worst lock
   * - none: S = 4, one pass, CTR_TOL 1, ACQ_MARGIN 2 at NSYM = 128 (chosen)
     - 0 of 18, 4,171
     - 2 of 17, 5,329
   * - ACQ_MARGIN 0
     - 0 of 18, 4,171
     - not run
   * - ACQ_MARGIN 4
     - 0 of 18, 4,171
     - not run
   * - CTR_TOL 0
     - 0 of 18, 4,171
     - not run
   * - CTR_TOL 2
     - 0 of 18, 4,171
     - not run
   * - S = 1 (CTR_SLEW 0)
     - 0 of 18, 4,524
     - 1 of 17, 11,449
   * - two passes (CTR_PASSES 1)
     - 0 of 18, 4,203
     - not run
   * - four passes (CTR_PASSES 2)
     - not run
     - 2 of 17, 5,625

The reset ACQ_SMOOTH and ACQ_SPAN failed fewest runs in both sets, so CFG_ACQ
keeps them. On the test channels every Centre setting and margin passed the 18
runs at NSYM = 128. S = 4 with one pass is the fastest step, and a slower slew
or more passes only added cycles. ACQ_MARGIN and CTR_TOL changed no run,
because the level rule decides only where the loop holds a false point. No
confirm at NSYM = 128 failed on its level in any run of the tables, so the
pull-in from the Centre pick never held a false point there. At NSYM = 16 on
the 20 dB channel 19 runs had a level failure, and most of them passed the
confirm after the next Centre step (``LP``), which is the path that case D5
asks for. We keep CTR_TOL 1 (a quarter of the reference) and ACQ_MARGIN 2,
which leave room for the noise of a reference taken over 16 blocks, and the
testbench's ACQ_MARGIN 0 at NSYM = 16. The reset CFG_CENTRE is therefore
0x00001020 (L_EXT 0, S = 4, one pass, CTR_TOL 1) and the reset CFG_ACQ
0x230C2332.

What the runs showed:

- On the three test channels at NSYM = 128 every run locks within 8,000 cycles
  of CDR_COARSE entry, at L_ext 0 and 6 and with jitter on the 8 and 14 dB
  channels. The median lock is about 2,100 cycles: one measurement, one Centre
  step, the pull-in and the confirm. The false points of the earlier rule (0.3
  to 0.5 UI from the eye centre, 19 to 29 slicer errors per block) no longer
  appear, because the pull-in starts from the centre of the longest run of low
  error counts. Three 20 dB runs (+125 ppm at L_ext 0, +150 and +175 ppm at
  L_ext 6) lock within 4,200 cycles but their confirms fail on bursts, so
  CDR_COARSE is left after 8,383 or 8,393 cycles or not at all. The cause is
  that of the jitter runs below.
- The detuned preset misses at +175 and +200 ppm at NSYM = 128. Its first
  count is near zero, low or of the wrong sign (-5 to +5 against +22.9 to
  +26.2), so the frequency is still wrong after the Centre step, the confirms
  fail on bursts and each retry costs a measurement. The cause is the burst
  sign on a preset that does not match the channel, not the Centre step.
- With 0.2 UIpp of jitter the 20 dB channel and the detuned preset fail at
  NSYM = 128 although the measurement is right (N = -12 against -13.1 at
  -100 ppm). We traced -100 ppm from a start of -0.25 UI at L_ext 0: in each
  confirm the loop holds the phase within 0.10 UI peak to peak, but the
  smoothed error count A runs at a mean of 67 to 72 with peaks of 92 to 102,
  against a burst entry of 93 to 98 (LO of 45 to 50 plus half of HI - LO).
  Without jitter the same run peaks at 88 against 95. So the confirms fail
  on bursts from block noise at a locked phase, and each failure measures
  again. ACQ_SPAN 16 or 20, or ACQ_SMOOTH 3, did not help (7 or 8 of 12
  runs failed against 6 of 12 at the reset value) and lost bursts in the
  measurement at ±150 and ±200 ppm (9 to 16 of 16 runs failed).
- At NSYM = 16 the 20 dB channel and the detuned preset fail for the same
  reason at the testbench's CFG_ACQ (ACQ_SMOOTH 5, ACQ_SPAN 1): at 0 ppm from
  a start of 0 UI the locked loop holds 0.02 to 0.05 UI peak to peak, A runs
  at a mean of 51 to 60 with peaks of 69 to 87, and the burst entry is 64 to
  80. At ±100 and ±200 ppm the measurement also counts 0 to 3 against 1.6 to
  3.3, because a block of 16 symbols raises the error count by only about 1.5
  at the closure. Then the loop slips at the full offset, and in some runs at
  +175 and +200 ppm (counted as slipping in the table) a confirm passed it. In
  the one we traced (+200 ppm, a start of +0.25 UI, L_ext 0), after four level
  failures the last Centre step's bins were flat (smoothed 43 to 57 against 22
  to 66 before), so the limit (1,720) let an error sum of 1,694 pass, and the
  loop left CDR_COARSE slipping. A burst entry for the confirm and the lock
  windows that is set apart from the one that counts bursts in the
  measurement, or one taken from the Centre reference instead of the lowest
  smoothed count, is the next step. It was not tried.
- The slip detector's smoothed count A used to decay by A >> F, which stops
  at 2^F - 1 on error-free blocks. On a clean channel LO is 0, and once the
  Centre step had taken HI to the closure level the burst could not leave
  (at NSYM = 16, F = 5: A held at 31 against an exit level of 23), so every
  confirm at 0 ppm failed. The decay now rounds up and reaches 0.
- The slicer error count sees a deviation from the level only inside the
  decision region, which is ±U wide, so ERR_THRESHOLD must lie below U. At
  the reset value of 24 on the 20 dB channel (U = 24) it counted only the
  overshoot of the outer levels, so the harness, like the acquisition tests,
  sets ERR_THRESHOLD to floor(3U/4).
- The burst sign is as the specification states on presets of the channel's
  own shape. With the 20 dB shape on the 8 dB channel the error peak lies on
  the early side of the lock point, and the first count at -75 to -200 ppm
  had the wrong sign or was near zero.

AGC exit
--------

We chose the AGC exit rule on the harness of the acquisition sweep, held in
AGC for a fixed number of frames (``dv/model/sweep_agc.py``). The CDR is
frozen there, so the frame counts of a run do not depend on the rule, and
each candidate rule is applied to the same counts:

- single counts, 32 consecutive counts within AGC_TOL of AGC_TARGET;
- the mean of a block of 32 counts within AGC_TOL;
- the mean of a block within AGC_TOL / 4, the rule of the specification.

The channels are gauss45 and gauss50 with 0.8 LSB rms noise and the reset
CFG_AGC, and the three test channels and the detuned preset with noise 0.01
and their own AGC_TARGET. Each point is one channel at -200, -50, 0, 50 or
200 ppm with four initial phases. The nominal start has the VGA code at 32
and the nominal amplitude there, and the low and high starts are those of
``agc_low`` and ``agc_high`` (code 16 with the nominal amplitude at code 54,
and code 48 with it at code 10). A run lasts 3,000 frames at NSYM = 128 and
1,500 at NSYM = 16. The code offset is the VGA code at the exit against the
median code of the last eighth of the run.

.. list-table::
   :header-rows: 1

   * - NSYM
     - Start
     - Rule
     - Points with a run that never exits
     - Worst exit, frames
     - Worst code offset
   * - 128
     - nominal
     - single counts
     - 3 of 30
     - 1,935
     - 4
   * - 128
     - nominal
     - mean within AGC_TOL
     - 0
     - 352
     - 8
   * - 128
     - nominal
     - mean within AGC_TOL / 4
     - 0
     - 832
     - 4
   * - 128
     - low
     - single counts
     - 8 of 30
     - 2,963
     - 5
   * - 128
     - low
     - mean within AGC_TOL
     - 0
     - 2,816
     - 8
   * - 128
     - low
     - mean within AGC_TOL / 4
     - 1 of 30
     - 2,912
     - 4
   * - 128
     - high
     - single counts
     - 3 of 30
     - 3,053
     - 9
   * - 128
     - high
     - mean within AGC_TOL
     - 0
     - 2,208
     - 14
   * - 128
     - high
     - mean within AGC_TOL / 4
     - 0
     - 2,496
     - 7
   * - 16
     - nominal
     - single counts
     - 3 of 30
     - 1,022
     - 5
   * - 16
     - nominal
     - mean within AGC_TOL
     - 0
     - 352
     - 8
   * - 16
     - nominal
     - mean within AGC_TOL / 4
     - 0
     - 832
     - 5

Single counts never leave AGC on gauss45 at ±200 ppm, where the counts swing
by about ±30 around AGC_TARGET as the phase slides. Both block means leave it
at every point from the nominal start, but the mean within AGC_TOL lets a
converging gain exit up to 14 codes from where it settles, against 9 with
single counts. The mean within AGC_TOL / 4 stays within the offsets of single
counts at every start. Its one point without an exit is gauss45 at 0 ppm from the low start,
where single counts never exit either. On gauss45 at ±200 ppm and NSYM = 16
over eight initial phases it exits within 352 frames.

At the point of ``agc_low`` and ``agc_high`` (14 dB channel, +50 ppm, NSYM =
16, eight initial phases) the worst distance of the exit code from the code
of nominal amplitude is 2 codes from the low start and 4 from the high start
with the mean within AGC_TOL / 4, against 2 and 5 with single counts and 6
and 8 with the mean within AGC_TOL. The tests allow 4.

Acquisition on the sharp channels was then measured with
``sweep_acq.py --reset-agc --noise 0.05`` at ±200 ppm, L_ext 0 and four
initial phases. No run failed. The worst lock was 2,115 cycles (gauss45) and
2,118 (gauss50) from CDR_COARSE entry at NSYM = 128, and 1,092 and 2,179 at
NSYM = 16. The commands were:

.. code-block:: text

   python3 dv/model/sweep_agc.py --nsym 128 --start nominal low high --ppm -200 -50 0 50 200 --frames 3000
   python3 dv/model/sweep_agc.py --nsym 16 --ppm -200 -50 0 50 200 --frames 1500
   python3 dv/model/sweep_agc.py --nsym 16 --channel gauss45 gauss50 --ppm -200 200 --phases 8 --frames 1500
   python3 dv/model/sweep_agc.py --nsym 16 --channel 14db --start low high --ppm 50 --phases 8 --frames 3000
   python3 dv/model/sweep_acq.py --nsym 128 16 --channel gauss45 gauss50 --ppm -200 200 --phases 4 --lext 0 --noise 0.05 --reset-agc

From the high start on gauss45 at 100 to 140 ppm the exit can come early.
A block then spans about half a UI, and the phase bias of its mean cancels
part of the count error of a gain still converging. We measured this case,
and a rule that exits only on two consecutive passing blocks, with
``sweep_agc.py``, and then the lock after such an exit with ``sweep_acq.py
--start high``. The gauss45 runs use 0.8 LSB rms noise and the reset CFG_AGC,
and the test channels use noise 0.01 and their own AGC_TARGET.

.. list-table::
   :header-rows: 1

   * - NSYM
     - Runs
     - Rule
     - Runs that never exit
     - Worst exit, frames
     - Worst code offset
   * - 128
     - gauss45, ±100, ±110, ±122, ±130, ±140 ppm, 8 phases
     - mean within AGC_TOL / 4
     - 0 of 80
     - 2,432
     - 6
   * - 128
     - the same
     - two consecutive blocks
     - 16 of 80 (±122 to ±140 ppm)
     - 3,040
     - 2
   * - 16
     - gauss45, 0, ±100, ±122, ±140 ppm, 4 phases
     - mean within AGC_TOL / 4
     - 0 of 28
     - 2,464
     - 6
   * - 16
     - the same
     - two consecutive blocks
     - 5 of 28 (±122 and +140 ppm)
     - 2,880
     - 2

A run lasts 3,000 frames. The code offset is taken against the median code
of the last eighth of the run, as above. At +122 ppm and +0.25 UI the rule of
the specification exits after 1,792 frames at NSYM = 128, 6 codes above that
median. Two consecutive blocks land within 2 codes, but in 21 of 108 runs they
do not come within 3,000 frames, against an AGC timeout of 4,096 frames at the
reset TO_AGC. We kept the single block.

The lock after such an exit was then measured from CDR_COARSE entry:

.. list-table::
   :header-rows: 1

   * - NSYM
     - Channels
     - Offsets
     - Runs
     - Failed
     - Worst lock from CDR_COARSE entry, cycles
   * - 128
     - gauss45
     - ±100, ±110, ±122, ±130, ±140 ppm, 8 phases
     - 80
     - 0
     - 2,139
   * - 16
     - gauss45
     - ±100, ±122, ±140 ppm, 4 phases
     - 24
     - 0
     - 1,146
   * - 128
     - 08db, 14db, 20db, detuned
     - ±100, ±122, ±140 ppm, 4 phases
     - 96
     - 2 (20db at +122 ppm)
     - 5,293
   * - 16
     - 08db, 14db, 20db, detuned
     - ±122 ppm, 4 phases
     - 32
     - 1 (detuned at +122 ppm)
     - 3,228

The commands were:

.. code-block:: text

   python3 dv/model/sweep_agc.py --nsym 128 --channel gauss45 --start high --ppm -140 -130 -122 -110 -100 100 110 122 130 140 --phases 8 --frames 3000 --verbose
   python3 dv/model/sweep_agc.py --nsym 16 --channel gauss45 --start high --ppm -140 -122 -100 0 100 122 140 --phases 4 --frames 3000
   python3 dv/model/sweep_acq.py --nsym 128 --channel gauss45 --reset-agc --noise 0.05 --start high --ppm -140 -130 -122 -110 -100 100 110 122 130 140 --phases 8 --lext 6
   python3 dv/model/sweep_acq.py --nsym 16 --channel gauss45 --reset-agc --noise 0.05 --start high --ppm -140 -122 -100 100 122 140 --phases 4 --lext 6
   python3 dv/model/sweep_acq.py --nsym 128 --channel 08db 14db 20db detuned --start high --ppm -140 -122 -100 100 122 140 --phases 4 --lext 6
   python3 dv/model/sweep_acq.py --nsym 16 --channel 08db 14db 20db detuned --start high --ppm -122 122 --phases 4 --lext 6
   python3 dv/model/sweep_acq.py --nsym 128 --channel 20db --ppm 122 --phases 4 --lext 6
   python3 dv/model/sweep_acq.py --nsym 16 --channel detuned --ppm 122 --phases 4 --lext 6

The three failing runs do not come from the AGC start. Two on 20db at
NSYM = 128 lock within 5,293 cycles but leave CDR_COARSE after more than
12,600, and one on the detuned preset at NSYM = 16 slips by 0.63 UI after
CDR_COARSE. From the nominal start the same points fail as well (3 of 4 runs
on 20db at NSYM = 128 leave CDR_COARSE late, and 1 of 4 on the detuned
preset at NSYM = 16 locks only after 8,573 cycles), so acquisition near
+122 ppm on these two channels misses the 8,000-cycle target whatever the
AGC start. The earlier sweeps, in steps of 25 ppm, did not run this offset.

Lock after CDR_COARSE
---------------------

``dv/model/lane_loop.py`` runs the bit-true lane closed over the channel,
phase interpolator, VGA and ADC models of ``dv/model/closed_loop.py``, with
every coefficient adapting and the testbench's automatic setup. Its seeds
differ from the testbench's, so it reproduces each failure of the long suite
but not its exact cycles. We used it on the points of the long suite that
restarted after a passed confirm or saw a symbol error in lock, first with
the earlier acquisition steps (CFG_MU 0x20204442) and then with the reset
value of the specification (0x20204110), on the model before the Centre
step. Each run was 12,000 to 16,000 cycles, for example
``build/venv/bin/python dv/model/lane_loop.py --pulse 08db --ppm -200 --lext 6 --cycles 20000 --windows``.

.. list-table::
   :header-rows: 1

   * - Point
     - CFG_MU 0x20204442
     - CFG_MU 0x20204110
   * - 8 dB, -200 ppm, L_ext 6
     - confirm passed, every MLSE window fails its phase variance (755,891 to 965,297 against 524,288), MLSE times out and restarts
     - TRACK 4,096 cycles after CDR_COARSE entry, MLSE window 9,014, no symbol error
   * - 14 dB, -200 ppm, L_ext 6
     - as above, 540,860 to 857,574, restart twice in 16,000 cycles
     - TRACK after 4,096 cycles, MLSE window 2,996, no symbol error
   * - 14 dB, +200 ppm, L_ext 6, 0.2 UIpp SJ
     - as above, 533,576 to 862,794
     - TRACK after 4,096 cycles, MLSE window 57,326, no symbol error
   * - 14 dB, -200 ppm, L_ext 6, 0.2 UIpp SJ
     - RTL only (acq_sj_14db_m200_l)
     - TRACK after 4,096 cycles, MLSE window 58,905, no symbol error
   * - 20 dB, +200 ppm, L_ext 3
     - MLSE window passes with 352 errors, first TRACK window 10, five symbol errors in the 25 blocks before lock
     - MLSE window 4 errors, no symbol error in 4,000 cycles of TRACK
   * - 20 dB, -200 ppm, L_ext 6
     - MLSE window passes with 372 errors, first TRACK window 37, 36 symbol errors at lock
     - MLSE window 2 errors, no symbol error
   * - 20 dB, +125 ppm, L_ext 6
     - not run on the model (acq_20db_p125_l on RTL)
     - MLSE window 0 errors, no symbol error

In the failing runs α swings between 12 and 20, c_(m+1) by 25 LSB and the
sampling phase by 0.25 UI with a period of about 500 cycles. With MU_ALPHA_ACQ
alone lowered to 2 the 8 dB point already leaves MLSE after one window
(343,923), and with the taps lowered as well the FFE_SLICER windows fall from
about 200,000 to 5,000. At the SER noise (σ = 0.23, 14 dB, +100 ppm) the
TRACK windows count 23 to 36 errors with the new steps.

At NSYM = 16 the testbench writes 0x20204442, the earlier value, so the main
suite keeps its steps. With the tap step raised to 3 as well (0x20204443,
``dv/tests/run_top.py --nsym 16 --plusarg +cfg_mu=20204443`` on the testbench
and RTL before the Centre step) the main suite failed acq_20db_p125 (CDR lock
9,455 cycles) and acq_sj_14db_m200 (one retry) and passed acq_20db_p200_d14
and acq_20db_p200_margin, the reverse of the earlier value. Every other test
kept the result of the known-failure list, except sj_track_lext6 and
reset_n8, which were not run, and regs, regs_rw and read_timing, which read
the CFG_ACQ reset value that the include already carries for the Centre
step.

The same seven points were run on the RTL before the Centre step
(``dv/tests/run_top.py --nsym 128``, reset CFG_MU 0x20204442, the
testbench's seeds), and each trace was replayed by the bit-true model of
that RTL, which matched the out, loop, bank and APB streams of all 14 runs
below exactly.
They were then run again with ``--plusarg +cfg_mu=20204110``, which programs
the specified reset value, on the same seeds:

.. list-table::
   :header-rows: 1

   * - Test
     - Reset CFG_MU of the RTL (0x20204442)
     - CFG_MU 0x20204110
   * - ``acq_08db_m200_l``
     - four passed confirms, each followed by MLSE windows failing the phase variance (783,678 to 945,041) and a restart on the MLSE timeout
     - passes, CDR lock 3,237 cycles after CDR_COARSE entry, no symbol error
   * - ``acq_14db_m200_l``
     - the same, 576,836 to 844,811. In the second round a confirm passed against a lowest count of 82 per block and FFE_SLICER then saw a burst (err 957), a false point that Measure's reference let through
     - passes, CDR lock 1,382 cycles
   * - ``acq_sj_14db_p200_l``
     - the same, 527,965 to 877,370
     - passes, CDR lock 1,970 cycles
   * - ``acq_sj_14db_m200_l``
     - the same, 524,472 to 914,009
     - passes, CDR lock 1,695 cycles
   * - ``acq_20db_p200_l``
     - MLSE window passes with 360 errors, first symbol error in block 15,061 (bits at cycle 15,086, 5 cycles after ``rx_lock``), 22 in the worst 4,096 symbols; the errors run through the MLSE state and stop 23 cycles after lock, while the levels and α step at the acquisition rate under MLSE decisions
     - passes, no symbol error
   * - ``acq_20db_m200_l``
     - a confirm passes against a lowest count of 90 per block after four level failures, FFE_SLICER sees bursts for 2,000 cycles, then the MLSE window passes with 447 errors and the first errors follow lock
     - no symbol error in lock, but one retry: the same false point passes the first confirm (lowest count 90), every FFE_SLICER window bursts and FFE_SLICER times out
   * - ``acq_20db_p125_l``
     - FFE_SLICER bursts for 3,000 cycles after the confirm, the MLSE window passes with 273 errors, first symbol error 1 cycle after lock
     - no symbol error in lock, but one retry: seven confirms fail at the right frequency (lowest counts 36 to 43) and CDR_COARSE times out

So the acquisition steps cause every restart after a passed confirm and every
symbol error in lock on these points. The retries left on the 20 dB channel
come from false points in CDR_COARSE, which the Centre step removes, and
they stay in the known failures until its RTL lands.

The tests of the Centre step fail until its RTL lands. Their conditions
were checked on the closed-loop lane model with the Centre step of the
specification and the testbench's CFG_MU (``dv/model/lane_loop.py``,
the tests' points and L_ext, start phase 0 where the test draws one, model
seeds):

.. list-table::
   :header-rows: 1

   * - Test
     - CDR lock after CDR_COARSE entry
     - Measurements, Centre steps
     - Centre stop from the confirmed phase
     - Retries, symbol errors in lock
   * - ``acq_false_point``
     - 1,106
     - 1, 1
     - -0.008 UI
     - 0, 0
   * - ``acq_lext0``
     - 1,096
     - 1, 1
     - -0.015 UI
     - 0, 0
   * - ``acq_lext6``
     - 2,550
     - 1, 1
     - 0.133 UI
     - 0, 0
   * - ``acq_confirm_repeat``
     - 4,585
     - 3 (counts -1, 2, 0), 1
     - 0.047 UI
     - 0, 0
   * - ``acq_false_point_l``
     - 2,121
     - 2, 1
     - -0.017 UI
     - 0, 0
   * - ``acq_lext0_l``
     - 2,110
     - 2, 1
     - -0.017 UI
     - 0, 0
   * - ``acq_lext6_l``
     - 3,358
     - 2, 1
     - 0.082 UI
     - 0, 0
   * - ``acq_confirm_repeat_l``
     - 6,382
     - 5 (counts 2, -2, -1, 2, 0), 1
     - 0.109 UI
     - 0, 0

For ``acq_los_centre`` the model run cut the signal 8 edges into the first
Centre step (14 dB, +150 ppm, L_ext 3, NSYM = 16): LOS_HOLD followed 22
cycles later, the phase moved by exactly I >>> 8 in each of its 200 cycles,
the lane returned through AGC to a measurement, took one Centre step and
locked with no retry and no symbol error.

On ``acq_confirm_repeat`` and ``acq_lext6`` the adapting FFE moves the lock
point by 0.24 to 0.28 UI after CDR_COARSE on the 8 dB channel, which is why
the tests judge the Centre stop against the confirmed phase and not against
the phase in lock. At NSYM = 16 one further run (20 dB, -200 ppm, L_ext 6)
left CDR_COARSE after 8,480 cycles, and a second one with the register writes
two cycles later timed out in CDR_COARSE. Both belong to the Centre step's
own sweep.

Long suite on the final RTL
~~~~~~~~~~~~~~~~~~~~~~~~~~~

On the RTL with the Centre step, the acquisition steps of the reset CFG_MU,
the vote delay and the block-mean AGC exit, the acquisition tests of the
long suite (``dv/tests/run_top.py --nsym 128`` with every ``acq_*_l`` test)
gave, in cycles from CDR_COARSE entry to CDR lock, with no retry, clean data
in lock and every compared stream matching the model:

.. list-table::
   :header-rows: 1

   * - Test
     - Lock
   * - acq_08db_p200_l, acq_08db_m200_l
     - 3,291, 3,381
   * - acq_14db_p200_l, acq_14db_m200_l, acq_14db_m75_l
     - 2,125, 2,117, 2,110
   * - acq_20db_p200_l, acq_20db_m200_l, acq_20db_p125_l
     - 3,149, 3,133, 2,114
   * - acq_sj_14db_p200_l, acq_sj_14db_m200_l
     - 2,109, 2,126
   * - acq_detuned_m200_l
     - 5,209
   * - acq_gauss45_p200_l, acq_gauss45_m200_l
     - 2,116, 2,104
   * - acq_false_point_l, acq_lext0_l, acq_lext6_l, acq_confirm_repeat_l
     - pass their checks

acq_detuned_p200_l, on the rougher preset, locks 13,603 cycles after
CDR_COARSE entry, past the target of 8,000. Its ``out``, ``loop``, ``acq``,
``bank`` and ``apb`` streams match the model (``dv/model/compare.py`` run on
the failed test's traces).

The AGC now leaves its state after the first block of 32 frames on the 14 dB
and 20 dB channels (CDR_COARSE 54 cycles after CTRL.ENABLE), after 278 and
310 cycles on the 8 dB channel and after 342 and 374 cycles on gauss45. At
NSYM = 16, ``acq_gauss45_p200`` and ``acq_gauss45_m200`` enter CDR_COARSE
2,326 and 2,582 cycles after CTRL.ENABLE and lock 1,080 and 1,094 cycles
after that. On the RTL with the single-count exit both stay in AGC for all
30,000 cycles of the test.

Symbol errors after lock on the 20 dB channel
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Without the alpha criterion of the MLSE lock window, the long suite at NSYM
= 128 failed the clean-data rule on the 20 dB channel only
(``dv/tests/run_top.py --nsym 128`` on the RTL with the Centre step,
fractional expected levels, tracking votes and CFG_MU reset 0x28884110). We
replayed the three traces through the bit-true lane model
(``dv/model/lane.py``, as ``dv/model/compare.py`` does), which matched the
RTL, and ran a floating-point Viterbi over the same y in windows of 128
symbols with 64 symbols of lead and tail. It ran once with the lane's own
levels and α in each block and unclipped metrics, and once with a fixed 1 +
αD target fitted by least squares to y over the second half of lock. The
analysis script was not committed. Errors are counted while ``rx_lock`` is
high, by cycles after it rises.

.. list-table::
   :header-rows: 1

   * - Test
     - MLSE errors in lock
     - Float Viterbi, lane's own target
     - Float Viterbi, settled target
     - Cycles after lock of the MLSE errors
   * - ``snr_20db`` (σ = 0.03)
     - 2
     - 1 (the second)
     - 2 (cycles 446 and 448)
     - 131 and 150
   * - ``snr_20db_hold``
     - 18
     - 13
     - 0
     - 0 to 250, in runs of 3, 0, 3, 0 at y near ±30
   * - ``ser_20db`` (σ = 0.215)
     - 1,427
     - 1,357
     - 565
     - worst 4,096 symbols (70) from cycle 261, at most 24 after 1,024 cycles and 8 after 2,048

The errors at σ = 0.03 are not noise, and neither is the excess over the
settled target at σ = 0.215. At σ = 0.03 the residual of 4y against the
settled target is 6.7 rms once the lane has settled, far below the 96 to the
decision boundary, yet it is 31 rms in the first 128 cycles of lock, 16.5
after 1,024 cycles and 8.5 after 2,048. The lane asserts ``rx_lock`` at the
end of the MLSE step with α at 18 (20 in ``ser_20db``), up from the preset of
16, while its fixed point on this channel is 25 to 26, and the main taps of
the FFE still move by about 12 % in TRACK. Every error falls in this settling
time, well before the 16,384-edge vote delay ends. No α step falls within
25 cycles of an error, the levels move by single L4 steps, the phase only
ramps by about 830 per cycle at +50 ppm, and removing the E4 clip at 63
changes no decision. The first ``snr_20db`` error is a tie of truncated
branch metrics (6 against 6, where the unrounded metrics favour the sent path
by 0.3 LSB), resolved to the lower predecessor. From 4,096 cycles after lock to
the end of the runs no test has an MLSE error at σ = 0.03. In ``ser_20db``
the MLSE makes 254 errors in 1,588,352 symbols (1.60e-4) against 235 for the
float Viterbi on the same target (ratio 1.08) and at most 8 in any 32
blocks, against the floor of 48.

The floor of the clean-data rule is therefore right for a settled lane, and
the fault is that ``rx_lock`` rises about 2,000 to 4,000 cycles before the
MLSE target and the FFE settle. These tests run at decimation 1 in 16, which
halves the adaptation rate of the reset setting. With that decimation the
closed-loop model (``dv/model/sweep_lock.py``) shows the same fault on its
own channel at 20 dB, -100 ppm, σ = 0.08, seed 1 and initial phase 0.25 UI.
MLSE is entered 3,684 cycles after CTRL.ENABLE and passes its first window,
with α at 18.2, the main tap at 409 and the first post-cursor at -33 against
settled values of 26.6, 471 and -93, and the PCS sink would count 20 symbol
errors in the first 4,096 symbols. Its ``--diagnose`` option replays the MLSE
over the first 32,768 symbols of lock with one group of coefficients replaced
by its mean over the last quarter of the run:

.. list-table::
   :header-rows: 1

   * - Replaced
     - Symbol errors
   * - nothing
     - 76
   * - α
     - 0
   * - the four levels
     - 502
   * - the 16 taps
     - 174
   * - α and the levels
     - 3
   * - every coefficient
     - 7

α alone makes the errors. Set 4 codes below its settled value it still gives
none, at 6 codes below 3 and at 8 codes below 76. The MLSE state therefore
passes a window only once α has settled (the alpha criterion of the
specification, erx_seq, Windows and metrics), and TO_MLSE was raised to
give α the time.

With the criterion the three tests pass with model match
(``dv/tests/run_top.py --nsym 128 --long-only snr_20db snr_20db_hold
ser_20db``):

.. list-table::
   :header-rows: 1

   * - Test
     - Lock after CTRL.ENABLE
     - Most symbol errors in 4,096 symbols of lock
     - Figure
   * - ``snr_20db``
     - 6,775 cycles
     - 0 over 5.53 M symbols
     - SNR register 30.81 dB, float MMSE 31.29 dB
   * - ``snr_20db_hold``
     - 9,388 cycles
     - 0 over 5.20 M symbols
     - SNR register 31.12 dB, float MMSE 31.37 dB
   * - ``ser_20db``
     - 11,958 cycles
     - 8 over 2.11 M symbols, floor 48
     - SER 1.49e-4, float Viterbi 1.30e-4

Alpha criterion sweep
---------------------

The reset value of ALPHA_SETTLE was chosen, and the rule is measured, on the
closed-loop bit-true lane (``dv/model/lane_loop.py``), which runs every unit
of the lane, the sequencer included, against the channel, phase
interpolator, ADC and VGA models with the testbench's automatic setup and
the register reset values. ``dv/model/sweep_lock.py`` runs the points given
on its command line and reports for each the cycles from CTRL.ENABLE to MLSE
entry and to lock, retries, α at lock and at the end of the run, and the
most symbol errors of the MLSE in any 4,096 symbols while the state is
TRACK. A run fails if it does not lock or if that count is not 0. The sweep
is not part of CI. The commands were:

.. code-block:: text

   python3 dv/model/sweep_lock.py --nsym 16 128 --pulse 20db gauss45 14db 08db \
       --ppm -200 50 200 --noise 0.03 0.15 --decimation 1 --phase 0.25 --cycles 20000
   python3 dv/model/sweep_lock.py --nsym 16 128 --pulse 20db --ppm -100 --noise 0.08 \
       --decimation 1 --phase 0.25 --settle 4 8 --cycles 20000
   python3 dv/model/sweep_lock.py --nsym 16 --pulse 20db --ppm -200 --noise 0.03 \
       --decimation 1 --phase 0.25 --settle 0 --cycles 20000
   python3 dv/model/sweep_lock.py --nsym 16 --pulse 20db --ppm 200 --noise 0.15 \
       --decimation 1 --phase 0.25 --settle 0 --cycles 20000
   python3 dv/model/sweep_lock.py --nsym 128 16 --pulse 20db gauss45 --ppm -100 125 \
       --noise 0.08 --seed 2 --phase -0.3 --decimation 1 --cycles 20000

The first runs 48 points at decimation 1 in 16, L_ext 0, seed 1 and an
initial phase of 0.25 UI. Lock times are cycles from CTRL.ENABLE, and the
MLSE dwell is the time from MLSE entry to lock:

.. list-table::
   :header-rows: 1

   * - NSYM
     - Channel
     - Locked
     - Lock
     - MLSE dwell
     - Most errors in 4,096 symbols
   * - 128
     - 20 dB
     - 6 of 6
     - 7,260 to 11,427
     - 3,072 to 4,096
     - 0
   * - 128
     - 14 dB
     - 6 of 6
     - 4,184 to 5,232
     - 512 to 1,536
     - 0
   * - 128
     - 8 dB
     - 6 of 6
     - 4,862 to 5,442
     - 1,024 to 1,536
     - 0
   * - 128
     - gauss45
     - 6 of 6
     - 4,354 to 4,424
     - 512
     - 0
   * - 16
     - 20 dB
     - 4 of 6
     - 8,514 to 19,103
     - 3,072 to 6,656
     - 0
   * - 16
     - 14 dB
     - 6 of 6
     - 3,390 to 4,424
     - 512 to 1,536
     - 0
   * - 16
     - 8 dB
     - 6 of 6
     - 4,410 to 7,740
     - 1,536 to 2,560
     - 0
   * - 16
     - gauss45
     - 6 of 6
     - 3,390 to 6,717
     - 512
     - 0

No locked point has a symbol error in TRACK, no MLSE state times out, and α
at lock lies within 1.7 codes of its value at the end of the run. The
longest MLSE dwell, 6,656 cycles, is 41 % of TO_MLSE. The two 20 dB points
at NSYM = 16 that do not lock within 20,000 cycles are held up before MLSE.
At -200 ppm and σ = 0.03 CDR_COARSE lasts 14,830 cycles, so MLSE is entered
18,161 cycles after CTRL.ENABLE and the run ends 1,750 cycles later, before
the MLSE dwell of the other 20 dB points. At +200 ppm and σ = 0.15
CDR_COARSE lasts 8,520 cycles and FFE_SLICER then times out once. At +200
ppm and σ = 0.03 CDR_COARSE lasts 12,700 cycles as well. The alpha criterion
and TO_MLSE do not act before MLSE, and the automatic setup writes the same
registers as without them, so these states run exactly as they do without
the criterion. They leave CDR_COARSE later than the 8,000 cycles that the
acquisition sweep allows and are an open item of the acquisition.

The second command compares ALPHA_SETTLE 4 and 8 on the point of the fault.
Both lock with no error. At NSYM = 16, 4 locks at 9,016 cycles and 8 at
7,480, with α at 31.4 and 31.1 against 31 at the end of the run, and at NSYM
= 128 both lock at 7,268. We chose 8.

The same two points at ALPHA_SETTLE = 0 (the third and fourth commands) take
one more APB write, shift by two cycles and follow other paths. Both then
lock early and show the fault, with 131 and 286 symbol errors in the first
4,096 symbols of lock. A second set at -100 and +125 ppm, σ = 0.08, seed 2
and an initial phase of -0.3 UI on the 20 dB and gauss45 channels at both
sizes (8 points) locks everywhere with no error, between 4,196 and 8,308
cycles at NSYM = 128 and between 3,400 and 18,076 at NSYM = 16. These
commands ran at decimation 1 in 16, where X = 0 and the MLSE window, its
limits and its timeout are the same with and without the scaling below.

The sweep at decimation 1 in 32 and 1 in 64, with the MLSE window, PV_MAX and
TO_MLSE scaled by 2^X, ran on the final model with these commands (L_ext 0,
seed 1):

.. code-block:: text

   python3 dv/model/sweep_lock.py --nsym 16 --pulse 20db 14db 08db --ppm -200 -100 200 \
       --noise 0.08 0.15 --phase 0.25 0.6 --decimation 3 --cycles 40000
   python3 dv/model/sweep_lock.py --nsym 16 --pulse 20db --ppm -200 -100 200 \
       --noise 0.08 0.15 --phase 0.25 --decimation 2 --cycles 40000
   python3 dv/model/sweep_lock.py --nsym 16 --pulse gauss50 gauss45 --ppm -200 200 \
       --noise 0.05 0.1 --phase 0.25 --decimation 3 --cycles 40000 --reg 30=20C4401C
   python3 dv/model/sweep_lock.py --nsym 128 --pulse 20db 14db 08db gauss45 --ppm -200 200 \
       --noise 0.08 0.15 --phase 0.25 --decimation 3 2 --cycles 40000

.. list-table::
   :header-rows: 1

   * - NSYM
     - Channel
     - Decimation
     - Locked
     - Lock
     - MLSE dwell
     - Most errors in 4,096 symbols
   * - 16
     - 20 dB
     - 1 in 64
     - 10 of 12
     - 21,405 to 37,060
     - 16,384 to 24,576
     - 0
   * - 16
     - 14 dB
     - 1 in 64
     - 12 of 12
     - 4,926 to 4,948
     - 2,048
     - 0
   * - 16
     - 8 dB
     - 1 in 64
     - 12 of 12
     - 11,074 to 15,186
     - 8,192 to 10,240
     - 0
   * - 16
     - 20 dB
     - 1 in 32
     - 6 of 6
     - 13,112 to 35,528
     - 10,240 to 12,288
     - 0
   * - 16
     - gauss50, gauss45 (AGC_MAG 28)
     - 1 in 64
     - 8 of 8
     - 4,936 to 8,518
     - 2,048 to 4,096
     - 0
   * - 128
     - 20 dB
     - 1 in 64, 1 in 32
     - 4 and 4 of 4
     - 19,044 to 24,227, 11,876 to 16,035
     - 14,336 to 16,384, 7,168 to 8,192
     - 0
   * - 128
     - 14 dB
     - 1 in 64, 1 in 32
     - 4 and 4 of 4
     - 5,734 to 5,744, 4,710 to 5,734
     - 2,048, 1,024 to 2,048
     - 0
   * - 128
     - 8 dB
     - 1 in 64, 1 in 32
     - 4 and 4 of 4
     - 9,981 to 10,050, 6,909 to 6,978
     - 6,144, 3,072
     - 0
   * - 128
     - gauss45
     - 1 in 64, 1 in 32
     - 4 and 4 of 4
     - 5,890 to 5,960, 4,866 to 4,936
     - 2,048, 1,024
     - 0

Every locked point is free of symbol errors in TRACK, and α at lock lies
within 1.4 codes of its value at the end of the run. The longest MLSE dwell,
24,576 cycles, is 38 % of TO_MLSE at 1 in 64. Of the two 20 dB points at
NSYM = 16 that do not lock, the one at -200 ppm and phase 0.6 retries twice
before MLSE and is in FFE_SLICER when the run ends, and the one at +200 ppm
and phase 0.6 enters MLSE after one retry, 23,404 cycles after CTRL.ENABLE,
and the run ends before its dwell. Both are held up by the acquisition miss
of the 20 dB channel at NSYM = 16 (see Acquisition sweep). The same 20 dB and 14 dB points at
NSYM = 16 and 1 in 64 with the MLSE window of 1 in 16 lock with α at 16 to
21 codes against about 30 settled, and every one of the eleven locked 20 dB
points then errs in lock, with 10 to 3,189 symbol errors in the worst 4,096.
The 14 dB points lock clean either way, because their settled α lies at its
preset.

gauss50 locks clean at both decimations only at the AGC_MAG of its
testbench setup (28). At the sweep's automatic AGC setting it errs in lock
at 1 in 16 and 1 in 64 alike, with 33 to 81 symbol errors in the worst 4,096
at σ = 0.03 to 0.15 (16 points, run on the model with the window and timeout
scaled and PV_MAX unscaled, which makes no difference at 1 in 16). The cause
was not analysed, and gauss50 is not one of the channels of the clean-data
figure.

Not swept: L_ext 6, decimation 1 in 8, sinusoidal jitter at 1 in 32 and 1 in
64, and more than two initial phases and one seed per channel.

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
     - ``mlse_random`` (levels with random quarter bits), ``mlse_alpha48`` (α = 48 with long outer runs and near ties, every other bank with whole levels so that metrics tie exactly), ``mlse_gaps``
     - 16 and 4, ``mlse_random`` and ``mlse_gaps`` also 8
   * - CDR loop
     - ``cdr_pd`` (detector, pin with its bound and applied target across LOADs, and loop filter), ``cdr_wrap`` (code wrap with a large integral), ``cdr_sweep`` (closed loop at the reset acquisition and tracking gains, detector gain from half to twice the fixed-tap gain, L_ext = 6, ±200 ppm, every point held in lock), ``cdr_sweep_track_x2`` (the two tracking points at twice the fixed-tap gain, which lose lock and are a known failure)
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
     - every branch metric against min(63, (4y - E4)^2 >>> 10), every expected-level copy equal, metrics read from the delay line, valid rule, saturation count from the rule, every ACS step keeps a minimum candidate
   * - ``erx_cdr_sva``
     - phase code and accumulator step at most 8 codes outside ``rst_n``, an open loop moves by the held frequency plus the slew, soft reset keeps the code, clamp and bound events
   * - ``erx_adapt_sva``
     - one bank per block, LOAD wins over an update, the discard window, epoch toggle, CAPTURE, hold and freeze, coefficients within bounds, the vote bits act only after 16,384 edges with the tracking gain set, with ALPHA_SLOW_TRK α then written only for a block with OFF = 0, a voted α that changes its code lands at fraction 512, AGC range
   * - ``erx_seq_sva``
     - progress within every acquisition timeout and no restart before it other than CMD.RESTART, lock only in TRACK, one automatic LOAD per restart, retry count, LOS_HOLD frozen, a slew of 1, 2 or 4 codes in every Centre edge and nowhere else, the slew phase starting at S, a pick that is a multiple of 4, every lock window ended at L - 1 of the checker's own count (L scaled by 2^X in MLSE), no lock window passed with a quiet count of L / 8 or more or in the first cycle of a new LOCK_WIN, a refusal only for the quiet count or α, a window that fails exactly when the checker's own error, phase-variance and net-step sums (which never wrap) or the burst flag miss, with the PV limit min(PV_MAX · 2^X, 2^32 − 1) in MLSE, the DECIMATION copy loaded in IDLE and held in every other state, the alpha criterion of every judged MLSE edge equal to the checker's own form of it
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
     - the phase code moves at most 8 codes a cycle outside ``rst_n`` with any slew of the Centre step, the integral holds while frozen, an open loop moves by the held frequency plus the slew, clamped
     - ``prove`` (length 4), ``cover`` of 24 steps (a reset, a block through the 9 detector stages, then a wrap, a frozen integral or a slew of 4 codes through the clamp)
   * - ``mlse_spread.sby``
     - path metrics within 63 of each other and candidates within 126, modulo 256, and the survivor is the least candidate, in every stage of a window. The sixteen metrics of a symbol slice equal min(63, (4y - E4)^2 >>> 10) and the saturation flag is set exactly when all of them clip, for every y and every 12-bit E4
     - ``first_step`` and ``second_step`` prove the lemma of one ACS layer, which is combinational from free metrics, so length 1 is complete. ``window`` proves the 14 stages (length 2) with the lemma assumed per layer. ``metric`` proves the slice (length 1, complete, because the slice is combinational up to its register)
   * - ``seq_timeout.sby``
     - SIGNAL_DETECT, AGC, CDR_COARSE, FFE_SLICER, MLSE and LOS_HOLD are each left or entered again by the edge their timeout allows, and restarted before it only by CMD.RESTART, for every timeout value and decimation
     - ``prove`` (length 4), ``cover`` of 110 steps on the NSYM = 128 build, whose last cover (CDR_COARSE) is reached at step 100

The seq cover search reaches the timeouts of SIGNAL_DETECT, AGC, CDR_COARSE
and LOS_HOLD. It runs the NSYM = 128 build, because the AGC timeout counts
frames of 128/NSYM cycles and at NSYM = 4 lies at least 2,048 cycles after
entry. CDR_COARSE is entered at the earliest after 32 AGC blocks, and its
shortest timeout is 64 cycles, so its cover lies near step 100.

The cover build wires the CDR inputs of erx_seq to an idle CDR (no valid
block, and zero error, phase and integral) and holds CFG_ACQ and CFG_CENTRE
at their reset values. With these constants synthesis removes the Centre
bins, the compare tree and the confirm count, and the search carries 687
state bits in place of 1,338 (flip-flop bits after yosys ``prep``,
``flatten`` and ``opt -full`` of the cover build). Left free on the RTL with
the Centre step, they held the search to about step 93 in 1,200 s, short of
the CDR_COARSE timeout. Narrower inputs only narrow the traces searched, so
every cover reached is reachable on the free inputs too. The CDR_COARSE
timeout is then shown with no measurement in progress, and a timeout that
ends a running measurement is checked by the ``prove`` task only, which
keeps every input free and runs at NSYM = 4.

FFE_SLICER and MLSE are entered only after a lock window of at least 64
cycles each, so their earliest timeouts lie past 160 cycles, beyond a search
that finishes in the CI budget. Their progress is still proved by the
``prove`` task, and the lane checker sees FFE_SLICER time out in the
``track`` test at NSYM = 16.

On the RTL with the Centre step, the ``seq_timeout_cover`` task of
``make formal`` reached SIGNAL_DETECT at step 66, AGC at 67, LOS_HOLD at 68
and CDR_COARSE at 100, in 570 s on the shared 8-core machine (load average
5 to 10). A separate ``sby -f seq_timeout.sby cover`` run with another formal
job beside it took 653 s. The task timeout stays at 1,200 s to leave room on
a loaded CI machine. The whole ``make formal`` ran 14 tasks, all PASS, in
1,032 s.

On the RTL with the MLSE window and timeout scaled by 2^X, both tasks of
``seq_timeout.sby`` were run alone, with one other job on the machine. The
``prove`` task passed in 2 s, and the ``cover`` task reached the same four
steps in 395 s. The other proofs read no file of erx_seq and were not run
again.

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
   * - ``a_slew_open_loop``
     - the slew of the Centre step reaches the CDR only with the loop open, in CDR_COARSE
     - ``cdr_phase.sby`` (assumed there)
   * - ``a_metric_spread``
     - spread and survivor order in every stage of every window
     - ``mlse_spread.sby``
   * - ``a_state_left_by_timeout``
     - every acquisition state is left by its timeout
     - ``seq_timeout.sby``
   * - ``a_state_kept_to_timeout``
     - no acquisition state restarts before its timeout except on CMD.RESTART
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
     - state timer loaded with 0 at entry, so every timeout comes one cycle late
     - ``los``
     - ``a_state_left_by_timeout`` fired

P5 runs ``los``, whose longer loss of signal ends LOS_HOLD by its timeout.
``track`` does not serve, because no acquisition state of ``track`` reaches
its timeout with the current frequency search. The last full run of
``dv/sva/planted.py``, on the RTL with the MLSE window and timeout scaled by
2^X, fired every row, P1 to P5 above and P6 to P13 of erx_adccal.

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
  ``rtl/erx_lane.f``. The files of erx_adccal have their own figures against
  the same target, given in the block's chapter.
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
   * - ``c_measure_repeat``, ``c_confirm_margin``
     - a measurement repeated at once for a large count, and a confirm failed by its level rule without a burst
   * - ``c_centre_done``, ``c_confirm_recentre``
     - a Centre step ended at its pick, and a level failure followed by a new Centre step
   * - ``c_window_burst``, ``c_window_runaway``
     - a lock window failed by a burst and one failed by the runaway bound of the net step
   * - ``c_window_refused``
     - a lock window that met every loop criterion refused for its quiet count
   * - ``c_mlse_lock_decimation_64``
     - an MLSE window at decimation 1 in 64 (X = 2) that passes and raises lock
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
   * - ``c_vote_delay_done``
     - V of the vote delay saturated with the tracking gain set, so the vote bits act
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

``dv/mutants/mutants.tsv`` holds 30 one-line faults of the lane, 15 in control logic and
15 in data paths (the 12 rows of erx_adccal are given in its chapter), drawn with ``shuf`` by ``dv/mutants/mutants.py`` from a fixed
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
passes without its fault.

On the final RTL every lane row and every row of erx_adccal ran with
``make mutants-ci`` in a fresh clone, in 446 s at 8 jobs. M16 was not proved
there: its lane property counted the edges since a soft reset from the
register file's bit, which now reaches the datapath two edges later through
the units' registered copies. The property now counts from the copy of
erx_adapt and holds the FFE's copies equal to it, and ``miter.py M16`` then
proved M16 with the property at NSYM = 4 and 16. M21 and M22 were anchored
again on the lines they were drawn on after the sequencer rewrite.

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
- Loss of signal at the same edge as a timeout or CMD.RESTART.
- The search with FS_COUNT = 0, and FS_DWELL or LOL_COUNT of 0.
- The AGC partial-frame rules, and the SNR estimate with N = 0 or S = 0.
- A lock raised on errored data for a reason other than the acquisition
  steps. ERR_MAX (512 per window at NSYM = 128) admits a window with 6% of
  its decimated positions above ERR_THRESHOLD, and on the 20 dB channel a
  window of 360 passed before lock with symbol errors. With the acquisition
  steps of the specification the windows that raise lock count 0 to 4 and
  windows at the SER noise 23 to 36. ERR_MAX = 128 with CFG_MU 0x20204110
  passed acq_08db_m200_l, acq_20db_p200_l, acq_20db_m200_l and
  acq_sj_14db_p200_l on the RTL with clean data (``--plusarg +err_max=128``),
  but its NSYM = 16 equivalent (``+err_max=16``) failed acq_20db_p125 (CDR lock
  9,448 cycles), los_mlse and acq_sj_14db_m200 (FFE_SLICER never passes) on
  the RTL before the Centre step, so the reset value stays.

erx_adccal verification
-----------------------

The calibration block is checked against its own bit-true model,
``dv/model/adccal.py``, written from the specification's chapter erx_adccal
and the interface document. The testbench ``dv/tb/erx_adccal_tb.sv`` drives
the top ``erx_adccal`` from the lane's channel and TI-ADC model, logs the
ADC words, the trim port in every cycle, the APB transfers and the trace
points of the interface document, and ``dv/tests/run_adccal.py`` replays each
log through the model. Each test of ``dv/tests/cases/adccal_tests.txt`` names
its NSLICE and G, and the runner builds the testbench once per pair. The main
tests run at NSLICE = 16 with G = 16, 8 and 4, so the estimator takes one, two
or four rounds per sweep and passes its group boundaries. One smoke test runs
with G = 2, eight rounds per sweep as in the product build, and one at
NSLICE = 4. The long test ``converge_128`` runs the product build,
NSLICE = 128 with G = 16.

ADC model
~~~~~~~~~

The testbench's TI-ADC (``erx_tb_adc`` in ``dv/tb/erx_tb_pkg.sv``, and
``Adc`` in ``dv/model/closed_loop.py`` for the Python harnesses) has a
per-slice offset in LSB, gain error and timing skew beside the lane's
existing offset, and a trim DAC per slice and kind with the steps and ranges
of the specification. With every mismatch at zero it gives the same words as
before, so the lane's tests are unchanged. An accepted trim reaches the ADC
after the word of the accepting edge, which the settle rule makes invisible.
The residual of a slice is its mismatch less its trim, and the targets take
the gain and skew residuals about their mean over the slices.

What the model compares
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Item
     - Compared
   * - round outcome pulses
     - cycle and reason of every kept or discarded round
   * - estimate writes
     - cycle, slice and mask of every write, and the estimates under the mask (e_o and e_g of a kept round, e_s of the sweep's skew stream)
   * - loop update
     - the RAM state of every slice after APPLY and after every write pass, from the traced state writes
   * - write passes
     - every trim transfer of every pass, in order, and that the pass ends after its last acceptance
   * - sequence
     - legal phase changes, MEASURE in the cycle after the sweep's skew stream, MEASURE and APPLY of NSLICE + 8 cycles, the settle time, a pass with nothing pending of NSLICE + 3 edges, ``loop_sweep_run`` high exactly in SWEEP, ``trim_valid`` only in a pass and low under reset
   * - APB
     - PSLVERR, read data and wait states of every transfer, and no transfer completing under the internal reset
   * - interrupt
     - ``irq`` in every cycle where the model's value has held for 4 cycles

The specification fixes the estimates and passes to the cycle but not the
latency from an event to its counter or status bit. The model therefore
accepts a read of a counter, STATUS or IRQ_RAW that equals its value in any
of the 4 cycles up to the completing edge, and a readback that shows the
slice as it stood at any edge from the access phase to completion. A
software trim write during a write pass may go out in that pass or in the
next, as the interface document allows, and the model follows whichever the
log shows.

The float model ``dv/model/adccal_float.py`` runs the specification's rules
with real-valued trims and no rounding, on expected estimates over a fixed
pool of symbol windows (the fixed point and its speed in sweeps) and on
sampled rounds of the ADC model (the floor that estimation noise leaves for
a round length and shifts). It chose the round lengths and shifts of the
tests below.

Tests
~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``regs``, ``regs_4``, ``regs_g8``, ``regs_g4``
     - reset values, writable bits, byte lanes, every PSLVERR case, software trim and freeze writes with readback, the clamp of a software code and its clip count, CNT_CLR, the soft reset refusing datapath registers, and the INIT pass after reset and soft reset
   * - ``irq``
     - CONVERGED, BOUND and STALL events, IRQ_ENABLE, IRQ_STATUS, W1C and ``irq``, STATUS.CONVERGED and CONV_COUNT, CONV_COUNT one sweep after a soft reset, the count restarting on a large step
   * - ``c1_traffic``, ``c1_traffic_g8``, ``c1_traffic_g4``
     - review case C1: loss of signal over the last quarter of a round, 1,000 cycles of +3, an 8/8 square wave and invalid words, each discarded under its reason
   * - ``c2_vga``
     - review case C2: after convergence, a step of one VGA code after every round for 20 sweeps, residuals within the targets
   * - ``c3_software``, ``c3_software_g8``, ``c3_software_g4``
     - review case C3: a software skew trim in mid-round, read back with its pending bit, not at the ADC before a pass and seen exactly once in the next pass
   * - ``c4_reset``, ``c4_reset_g8``, ``c4_reset_g4``
     - review case C4: soft reset and ``rst_n`` each in mid-sweep and in mid-write-pass (the ADC holding ready low 70% of the time), ADC trims compared with readback after each
   * - ``c5_pinned``
     - review case C5: one slice frozen (gain and skew) and one held at its gain bound, the other slices within the targets, STATUS.PINNED and the BOUND interrupt
   * - ``ready_low``
     - the ADC holding ready low for 20,000 cycles in a write pass: the request held stable, no round, STALLED and the STALL interrupt, then the pass and sweeps going on
   * - ``stall_lowered``
     - ready held low from reset and STALL_LIMIT lowered from 1,000 to 3 below the wait of the first request: one STALL event, STATUS.STALLED until the request is accepted, and ``irq``
   * - ``reset_traffic``
     - each reset alone in mid-sweep with APB traffic, an access queued through ``rst_n`` that completes in the first cycle the block accepts, and a STATUS read right after the soft reset ends
   * - ``collide``, ``collide_g8``, ``collide_g4``
     - the collision rows of the interface document: a software trim write during MEASURE (waits, replaces the update, goes out in the sweep's pass) and during a slow write pass, SLICE_INDEX during MEASURE, CFG_ROUND in mid-round (with G below NSLICE, K written in mid-sweep), CFG_SHIFT and BOUND in mid-update, new bounds clipping codes, ENABLE cleared and set in APPLY, ENABLE cleared in mid-round and set again
   * - ``stream_cut``, ``stream_cut_g4``
     - ENABLE cleared at four points of the skew stream (after 3 to 5, 6, 9 to 11 and 14 of its 16 writes) and once after it in MEASURE, each followed by ENABLE set again and a full sweep: the stream stops at the slice being read, and no late write or done pulse reaches the next sweep
   * - ``converge_smoke``, ``converge_smoke_4``, ``converge_smoke_g8``, ``converge_smoke_g4``, ``converge_smoke_g2``
     - 12 sweeps from random mismatch at NSLICE = 16 and 4, every residual falling (the targets are measured by the long tests), and the estimate readback of a slice before its first round. With G = 8, 4 and 2 the rounds are shortened to K = 14, 13 and 12, so a sweep is as long as at G = 16
   * - ``converge_08db``, ``converge_14db``, ``converge_20db``
     - convergence out of reset, K and the shifts left at their reset values, from random offsets up to ±3 LSB, gains up to ±4 % and skews up to ±2 % UI on each test channel, against the targets
   * - ``converge_128``
     - the product build (NSLICE = 128, G = 16, eight rounds per sweep) for 20 sweeps at K = 12 and shifts 5, 6 and 2 on the 14 dB channel, bit-exact against the model, every residual falling
   * - ``adccal_snr_smoke``, ``adccal_snr_14db``
     - erx_adccal beside erx_lane (NSYM = 16) on one ADC model, see below

Every test also checks in every cycle that a trim request holds until it is
accepted and that a sweep's first word comes at least SETTLE + 2 edges after
the last accepted trim. The bound checker ``erx_adccal_sva`` runs in every
simulation. The main tests run in ``make test``, and the convergence, C2, C5 and
full SNR tests in ``make targets``. A soft reset withdraws a waiting trim
request, the one exception to its stability, so the request check pauses
from the edge after a CTRL write sets SOFT_RESET until the bit is cleared.

Targets
~~~~~~~

The tests run with the sampling phase at the float MMSE optimum of each
channel, random PAM4 traffic, noise 0.01 and the VGA at code 32, with
K = 15 and shifts 5, 6 and 2 (offset, gain, skew), which are the reset
values. The three convergence tests leave K and the shifts at reset and write
only LOS_MIN, because its reset value of 16 samples is an eighth of a word at
NSLICE = 128 but the whole word at NSLICE = 16, where it would discard nearly
every round. The residual is measured in the testbench from the ADC model
after every write pass. Convergence is the first sweep after which all three
residuals stay within their targets to the end of the run, in sweeps and in
cycles from ENABLE.

The targets are 0.15 LSB rms of offset, 0.3 % rms of gain and 0.4 % UI rms
of skew. The long tests of ``make targets`` measured, at NSLICE = 16 and
150 sweeps, on the RTL whose estimator counts every pair (run with
``run_adccal.py`` on the coverage build of the main tests):

.. list-table::
   :header-rows: 1

   * - Test
     - Offset
     - Gain
     - Skew
     - Within the targets from
   * - ``converge_08db``
     - 0.058 LSB
     - 0.081 %
     - 0.302 % UI
     - sweep 39, 1,285,476 cycles
   * - ``converge_14db``
     - 0.074 LSB
     - 0.079 %
     - 0.340 % UI
     - sweep 141, 4,647,307 cycles
   * - ``converge_20db``
     - 0.062 LSB
     - 0.058 %
     - 0.318 % UI
     - sweep 65, 2,142,361 cycles
   * - ``c2_vga`` (K = 14, after 20 sweeps of VGA steps)
     - 0.079 LSB
     - 0.096 %
     - 0.325 % UI
     - not measured
   * - ``c5_pinned`` (200 sweeps, the 14 unpinned slices)
     - 0.061 LSB
     - 0.093 %
     - 0.263 % UI
     - not measured

On expected estimates (the float model's fixed point, 14 dB channel) offset
and gain reach their targets after 9 and 48 sweeps at these shifts. Skew sets
the time: its error is a second difference of the sign agreement, so a smooth
skew profile is nearly invisible to it, and one round's agreement count is
noisy. The float model's sampled loop left 0.41 % UI of skew at K = 14 and
skew shift 2 over sweeps 60 to 120 on the 14 dB channel, which is why the
tests run K = 15. At 415 MHz the 14 dB figure is 11 ms. In the product build
(NSLICE = 128, G = 16) a sweep takes eight rounds, so the same settings give
eight times the cycles.

Convergence
~~~~~~~~~~~

The skew estimate of a slice is a second difference of the skews around the
ring, so the loop corrects a ring mode of spatial frequency θ at a rate
proportional to 1 - cos θ, and the smoothest modes set the number of sweeps.
On the three channels at their test phases a slice's own skew moves its e_s
by -0.28, -0.30 and -0.35 (sign-agreement fraction per UI, 8, 14 and 20 dB),
and each neighbour's skew by +0.10 to +0.21. R'(T) is negative on every test
channel, and CTRL.POLARITY, set at reset, makes the step reduce the skew.
With POLARITY clear the skew grows. An offset left untrimmed moves the skew
residual by at most 0.02 % UI, because o_i follows each slice's mean.

Per sweep the loop takes out a fraction 2^(3-s) of an offset error,
0.128·A·2^(-s) of a gain error (A is 19 to 24 LSB here) and about
0.3·2^(-s)·(1 - cos θ) of a skew mode. The estimates' noise leaves a floor,
measured with one kind enabled at a time from zero mismatch (NSLICE = 16,
14 dB channel):

.. list-table::
   :header-rows: 1

   * - K
     - Shifts (offset, gain, skew)
     - Offset
     - Gain
     - Skew
   * - 10
     - 6, 6, 6 (former reset values)
     - 0.22 LSB
     - 0.29 %
     - 0.25 % UI
   * - 10
     - 5, 5, 1
     - 0.31 LSB
     - 0.39 %
     - 1.60 % UI
   * - 12
     - 5, 5, 3
     - 0.15 LSB
     - 0.22 %
     - 0.43 to 0.62 % UI
   * - 15
     - 5, 6, 2
     - 0.06 LSB
     - 0.10 %
     - 0.27 % UI

The skew floor goes roughly as 1.2 % UI · 2^(-(K + s - 12)/2), so K and
SHIFT_SKEW trade floor against sweeps at a fixed number of cycles. The former
reset values miss the offset target, and K = 10 with a skew shift of 1 leaves
more skew than the mismatch it starts from. The smoke tests run the long tests' K
and shifts for 12 sweeps, because at K + SHIFT_SKEW = 15 the skew floor lies
above the 0.38 % UI that the NSLICE = 4 test starts from.

``dv/model/adccal_targets.py`` runs the specification's rounds, discard rules,
estimates, loop update and trim writes in integers on the testbench's TI-ADC
model, with cycles counted from the specification's timing. Its ``--check``
option replays a testbench log and must give the bit-true model's
accumulators after every sweep. It does so on ``converge_smoke_g8`` and
``converge_smoke_g4`` (12 sweeps each, so the pair sums add two and four
rounds) and on ``converge_128`` (20 sweeps of eight rounds). ``make targets``
runs it at NSLICE = 128 (G = 16) at the reset values, K = 15 and shifts 5, 6
and 2, for 200 sweeps on each channel, with the residual taken as the rms over
the last 20 sweeps. Every channel starts from one draw of 1.68 LSB, 2.27 % and
1.19 % UI rms. With the skew estimated from every pair in every round:

.. list-table::
   :header-rows: 1

   * - Channel
     - Offset
     - Gain
     - Skew
     - Within target from sweep (offset, gain, skew)
     - All within from
   * - 8 dB
     - 0.073 LSB
     - 0.089 %
     - 0.263 % UI
     - 10, 42, 51
     - sweep 51, 13.4 M cycles
   * - 14 dB
     - 0.070 LSB
     - 0.090 %
     - 0.274 % UI
     - 9, 47, 63
     - sweep 63, 16.6 M cycles
   * - 20 dB
     - 0.066 LSB
     - 0.088 %
     - 0.259 % UI
     - 9, 53, 51
     - sweep 53, 13.9 M cycles

The same run with each round counting only its own G + 1 pairs gave 0.350,
0.382 and 0.346 % UI, within target from sweeps 121, 186 and 70, because a
slice's skew was estimated from one round in eight. Summing every pair over
the sweep's eight rounds brings the skew margin from 0.02 to 0.05 % UI up to
0.13 to 0.14 % UI and the pull-in to 51 to 63 sweeps (40 ms at 415 MHz on
the 14 dB channel), close to the 47 and 54 sweeps that the float model's
fixed point needs without estimation noise (8 and 14 dB, shifts 5, 5 and 2).
Offset and gain stay within 0.002 of the earlier figures. At NSLICE = 16 a
sweep has one round, so the estimate is the same as before. There
``adccal_targets.py --nslice 16``
gave 0.076 LSB, 0.086 % and 0.270 % UI (8 dB, all within from sweep 64),
0.072, 0.086 and 0.228 (14 dB, sweep 50) and 0.068, 0.083 and 0.227 (20 dB,
sweep 54), from 1.60 LSB, 2.39 % and 1.01 % UI. Both runs measure the rules
out of reset, since K and the shifts are their reset values. The model runs
took 57 minutes at NSLICE = 128 (three jobs on a machine at a load near 30)
and about a minute at NSLICE = 16.

On the RTL before this change, a second mismatch draw of ``converge_14db``
(``run_adccal.py --seed 2 converge_14db``, 1.77 LSB, 2.39 % and 1.23 % UI at
the start, K = 15 and shifts 5, 6 and 2 written by the test) ended at
0.074 LSB, 0.085 % and 0.221 % UI and was within every target from sweep 50
(1,647,293 cycles).

SNR beside the lane
~~~~~~~~~~~~~~~~~~~

``adccal_snr_14db`` builds the lane testbench with ``erx_adccal`` on the same
ADC bus (``dv/tb/erx_adccal_cosim.svh``, selected by
``dv/tb/erx_adccal_cosim.f``) at NSYM = 16. The lane acquires behind the
mismatch-free ADC and the mean of four SNR readings is the reference. The
slices then get random offsets up to ±3 LSB, gains up to ±4 % and skews up to
±2 % UI, the SNR is read again, and the calibration runs while the lane
tracks. After the sweeps the SNR is read a third time and must lie within
0.3 dB of the reference. The lane's bit-true model checks the lane's side of
the run. The calibration's side of this run is not logged, because the block
tests cover it. ``adccal_snr_smoke`` runs the same test for 6 short sweeps in
``make test`` and checks no figure.

.. list-table::
   :header-rows: 1

   * - Run
     - Mismatch-free
     - With mismatch
     - Calibrated
   * - ``adccal_snr_14db`` (K = 14, shifts 5, 6, 2, 120 sweeps)
     - 31.250 dB
     - 18.562 dB
     - 31.188 dB
   * - the same at K = 12, shifts 5, 5, 1, 60 sweeps (an earlier setting)
     - 31.250 dB
     - 18.562 dB
     - 30.641 dB

The calibrated SNR lies 0.06 dB below the mismatch-free one with settings
near the block tests', within the 0.3 dB target. At the shorter setting it
lay 0.61 dB below, with 0.87 % UI of skew left. The residuals at the end of the passing run were 0.074 LSB, 0.126 %
and 0.454 % UI, since K = 14 is one step short of the block tests. The run
takes about 11 minutes of simulation and 12 of model comparison.

Coverage
~~~~~~~~

``make test`` builds the block's testbench with ``dv/coverage/coverage.f``
as it does the lane's, and ``make coverage`` reports the files
``rtl/erx_adccal*.v`` as a block of their own, from the main tests of
``dv/tests/cases/adccal_tests.txt``, against the same 90% of lines and
branches. The shared ``erx_popcount`` and ``erx_rst_sync`` count with the
lane. The only exclusion is the constant function ``node_depth`` of
``erx_adccal_est``, which only generate conditions call.

.. list-table::
   :header-rows: 1

   * - Measure
     - Hit
     - Target
   * - lines
     - 798 of 800 (99.8%)
     - 90%
   * - branches
     - 239 of 240 (99.6%)
     - 90%
   * - cover points
     - 42 of 43, and ``c_pinned_gain`` listed in ``dv/coverage/cover_missed.txt``
     - 43

These figures come from the main tests with coverage at NSLICE = 16 (G = 16,
8, 4 and 2) and NSLICE = 4, on the estimator that counts every pair
(``run_coverage.py --skip-unit --skip-top --report``, the block's part of
``make coverage``). Only lines 203 and 204 of ``erx_adccal_loop.v`` and
their branch are left. The tests with several groups reach the step to the
next group, which the G = NSLICE tests never took, and with them the suite
now also reaches ``c_kept_after_invalid``. ``converge_smoke_g2`` gives the
eight groups per sweep of the product build, so ``c_group_4`` to
``c_group_7`` and their boundary pairs are reached at NSLICE = 16.

Cover points
~~~~~~~~~~~~

The points are ``cover property`` statements in
``dv/sva/erx_adccal_cover.sv``, bound to ``erx_adccal`` in the coverage build
only, and the report counts them as it counts the lane's.

.. list-table::
   :header-rows: 1

   * - Cover points
     - Condition
   * - ``c_discard_invalid``, ``c_discard_los``, ``c_discard_balance``
     - a round discarded under each reason
   * - ``c_kept_after_invalid``, ``c_kept_after_los``, ``c_kept_after_balance``
     - a kept round after a discard of each reason
   * - ``c_trim_write_idle``, ``c_trim_write_sweep``, ``c_trim_write_walk``
     - a software trim write taken in IDLE, in SWEEP and in a write pass
   * - ``c_trim_write_measure``
     - a software trim write waiting in MEASURE
   * - ``c_trim_write_clamped``, ``c_trim_write_kind_3``, ``c_apb_partial_strobe``
     - a clamped software code, a trim write with KIND 3, a write with missing byte lanes
   * - ``c_pinned_gain``, ``c_pinned_skew``, ``c_clip``
     - a pinned slice of the gain and of the skew kind, a clip event
   * - ``c_stall_event``, ``c_stalled``, ``c_trim_held_20000``
     - the STALL event, STATUS.STALLED, a request held for 20,000 cycles
   * - ``c_soft_reset_in_sweep``, ``c_reset_in_sweep``
     - the soft reset and ``rst_n`` in SWEEP
   * - ``c_soft_reset_in_walk_pending``, ``c_reset_in_walk_pending``
     - the soft reset and ``rst_n`` in a write pass with a request pending
   * - ``c_enable_clear_in_sweep``, ``c_enable_set_in_apply``
     - ENABLE cleared in SWEEP, ENABLE set again in APPLY
   * - ``c_group_0`` to ``c_group_7``
     - a kept round of group g, seen as the e_o and e_g write of slice gG
   * - ``c_group_wrap``
     - the first kept round of group 0 after one of group NGROUP - 1, with NGROUP above 1
   * - ``c_boundary_0`` to ``c_boundary_7``
     - a nonzero e_s of slice gG in the skew stream, so pair gG - 1 was summed apart from pair gG (for group 0 the pair from slice NSLICE - 1 into the next word)
   * - ``c_skew_stream_cut``
     - a skew stream write after ``loop_sweep_run`` fell, which only ENABLE cleared in the stream gives

One point is not reached by a main test. Only the long test ``c5_pinned``
pins a gain trim, and ``make coverage`` runs the main tests. A pinned slice is counted per kind,
not by its cause (frozen or at a bound), and the suspended re-centring has no
point of its own.

Mutants
~~~~~~~

The table holds 16 rows of the block. M31 to M42 are three for each of
``adccal_est``, ``adccal_loop`` (with ``erx_adccal_step`` and
``erx_adccal_ram``), ``adccal_trim`` and ``adccal_csr``, six in control logic
and six in data paths. They were drawn with ``mutants.py draw`` and committed
before any run. A row names its test as ``adccal.NAME``, which
``run_tests.py --only`` hands to ``run_adccal.py`` with the coverage build
of ``make test``. The four units are in ``MUTANT_UNITS_CI``.

The block's testbench is built from small C++ files (``--output-groups 0``,
``--output-split 3000``, ``--output-split-cfuncs 3000``), and a mutant copy
holds only its mutated file and file lists that take every other file from
``rtl/``. So a row recompiles two or three files, the one with the mutated
unit's logic and the one with the coverage points, and takes the rest,
among them the test program, from the compiler cache.

We timed ``mutants.py run adccal_est adccal_loop adccal_trim adccal_csr
--jobs 2`` on rows M31 to M42 and the RTL before the every-pair estimator,
each time with a compiler cache of its own, on a machine with a load of 11
to 32 on 8 cores from other builds.

.. list-table::
   :header-rows: 1

   * - Build of the block testbench
     - Empty cache
     - Second run
   * - one C++ group per build job, whole copy of ``rtl/`` per row
     - 1,001 s
     - 882 s
   * - small files, copy of the mutated file only
     - 1,341 s (85 % of 945 compilations from the cache)
     - 926 s

The eqy proof of M40 sets the stage's time in all four runs (11 to 19
minutes on one worker), because the simulated rows finish before it on the
other worker. The split does not shorten the stage while that proof runs,
and its first build from an empty cache took 568 s against 99 s for the
grouped build, partly under a higher load. Rows M28, M29 and M41 now
follow their lines into ``rtl/erx_apb_slave.v``, and M33 follows its line
after reformatting.

.. list-table::
   :header-rows: 1

   * - Rows
     - Fault
     - Test
     - Result
   * - M31
     - depth of a sum-tree node (``>=`` to ``>``), which moves the tree's pipeline cut
     - ``converge_smoke``
     - killed
   * - M32
     - a registered partial sum of the tree subtracts
     - ``converge_smoke``
     - killed
   * - M33
     - the offset estimate's doubling sets its low bit
     - ``c4_reset``
     - killed. It survived ``converge_smoke``, whose K = 15 shifts the low bit out, and both ``c4_reset`` and ``irq`` (K = 8) killed it
   * - M34
     - the pass counter of MEASURE decrements
     - ``converge_smoke``
     - killed
   * - M35
     - the estimate clear of the CLEAR phase writes nothing
     - ``converge_smoke``
     - killed. It survived the run, and ``converge_smoke`` now reads RB_EST of a slice between CLEAR and its first round, which the model expects to be 0
   * - M36
     - the large-step flag set by the soft reset
     - ``irq``
     - killed. It survived ``converge_smoke``, which has no soft reset, and ``irq`` now reads CONV_COUNT one sweep after a soft reset
   * - M37
     - the STALL event register reset to 1
     - ``irq``
     - killed
   * - M38
     - the trim request valid reset to 1
     - ``regs``
     - killed
   * - M39
     - STATUS.STALLED set instead of cleared by an accepted request
     - ``regs``
     - killed
   * - M40
     - zero-extension width of the gain clip count readback
     - eqy on ``erx_adccal_csr`` at NSLICE = 4
     - proved equivalent
   * - M41
     - a slice access no longer waits for the loop
     - ``regs``
     - killed
   * - M42
     - every address decoded read-only by default
     - ``regs``
     - killed
   * - M43
     - the sign agreement of every pair inverted
     - ``converge_smoke_g4``
     - killed
   * - M44
     - the first slice of a group taken with ones in its low bits
     - ``converge_smoke_g4``
     - killed
   * - M45
     - the group index reset to the last group instead of group 0
     - miter on ``erx_adccal_est`` at NSLICE = 4, G = 1, 2 and 4
     - proved equivalent
   * - M46
     - the last-group flag inverted
     - ``converge_smoke_g4``
     - killed

M43 to M46 were drawn later on the group and pair selection of
``erx_adccal_est`` (``mutants.py draw adccal_est 0 4 adccal.converge_smoke_g4
--match "group|pair"``, no control line matched) and committed before their
run. We ran them on the estimator that counts every pair with ``mutants.py
run adccal_est --rows M43,M44,M45,M46 --jobs 2``. M45 survived the test and
is equivalent, because a sweep start or soft reset sets the group index to 0
before any round is summed or kept, and the words that the mutant's index
selects before that are never summed. ``miter.py M45`` (also run by ``make
mutant-proofs``) proved it on the RTL of c039c21 at NSLICE = 4 with G = 1, 2
and 4, k-induction at length 2 PASS and cover PASS in under a minute each. The
index and the four registers that hold the words it selects are left out of
the equality. Their invariants in ``dv/mutants/miter_M45.sv`` state that the
indices differ only as 0 and all ones while the round is idle and no word is
tagged for the sums, and that a differing group word is never tagged. No
environment property is needed, because every input of the module is free.
With a single group (G = 4) the mutant's index of 1 is out of range, and the
harness also asserts that the design's index stays 0. Without that the
induction fails from an unreachable state in which both indices are 1.
The whole block stage (``mutants.py run adccal_est adccal_loop adccal_trim
adccal_csr --jobs 2``, 16 rows) on the RTL with the shared APB front end
took 1,719 s beside other builds at a load of 24 to 30. It killed or proved
15 rows (M40 again by eqy, now with ``erx_apb_slave`` and ``erx_irq_reg``
read beside ``erx_adccal_csr``), and M45 survived its test before the miter
row was set.

Formal
~~~~~~

``make formal`` runs the three tasks of ``dv/formal/adccal_invariants.sby``
beside the lane's. With two other builds on the machine they took 14 s
(``prove``, k-induction at length 12), 37 s (``sweep``, bounded to 64
steps) and 182 s (``cover``, 60 steps), all PASS. On the RTL with masked
estimate writes (the harness drives a free mask, and all ones on the sweep
path) they passed again in 42 s, 214 s and 1,025 s under a load near 30.

Planted bugs
~~~~~~~~~~~~

Rows P6 to P13 of ``dv/sva/planted.tsv`` are deliberate test bugs, one for
each property of ``erx_adccal_sva``, each applied by ``make sva-planted`` to
a copy of ``rtl/`` and run with the block test named in the row. The results
are those of ``dv/sva/planted.py P6 ... P13`` on the RTL with the every-pair
estimator and the shared APB front end.

.. list-table::
   :header-rows: 1

   * - Row
     - Planted bug
     - Test
     - Result
   * - P6
     - a write pass goes straight to SWEEP, with no settle time
     - ``c1_traffic``
     - ``round_after_settle`` fired
   * - P7
     - the trim request stays valid after its last transfer
     - ``c1_traffic``
     - ``no_trim_in_sweep`` fired
   * - P8
     - no upper clamp of acc + step
     - ``irq``
     - ``trim_within_bounds`` fired
   * - P9
     - the gain mean is halved
     - ``converge_smoke``
     - ``zero_sum_after_recentring`` fired
   * - P10
     - APPLY leaves bit 0 of the offset accumulator unwritten
     - ``c1_traffic``
     - ``apply_writes_whole_slices`` fired
   * - P11
     - a trim transfer counts as accepted without ``trim_ready``
     - ``ready_low``
     - ``trim_request_stable`` fired
   * - P12
     - APPLY writes the slice that the pass reads in the same cycle
     - ``c1_traffic``
     - ``no_state_read_write_collision`` fired
   * - P13
     - ``est_sweep_done`` at the start of the skew stream, so MEASURE reads each slice as its skew is written
     - ``c1_traffic``
     - ``no_estimate_read_write_collision`` fired

``trim_within_bounds`` counted bound changes from reset, so only the reset
bounds, which span every code, were ever checked and no bug could make it
fire. It now counts them from the last IDLE or CLEAR cycle, and ``irq``,
which narrows the offset bounds before ENABLE, checks its write passes.

Three first choices did not fire and were replaced: a write pass that ends
before the trim unit is idle (``ready_low`` releases ready before the pass
ends, so no transfer is left when SWEEP begins), and a software write or a
readback that no longer waits for the walk's read or the estimate write of
its slice (``collide`` never makes either request in that exact cycle, and
the behavioral RAM returns the old word, so the model matched too). These
are gaps of the tests, not of the checkers.

Not covered
~~~~~~~~~~~

- STATUS.CNT_SAT and counter saturation, which need 65,535 events and have no
  preset path in the testbench.
- NSLICE = 128 with G = 16 in simulation: a sweep there is eight rounds, and
  the tests run at NSLICE = 16 and 4. The model handles any group count.
- CFG_SETTLE written during SETTLE (the model checks the length if a test
  does it).
- The targets at the reset round length and shifts. With K = 10 and all shifts
  at 6 the float model leaves 0.64 % UI of skew after 100 sweeps on the 14 dB
  channel, so the tests program K and the shifts.

These runs were not made for the figures above:

- ``make coverage`` and ``make test`` as a whole. The block's figures come
  from its own part of the coverage run, before ``irq`` and
  ``converge_smoke`` gained the reads that catch M35 and M36.
- ``make mutants-ci`` with the new tests. M33, M35 and M36 were run against
  their new tests on the mutated copy that ``mutants.py`` makes, with
  ``run_tests.py --only``, not by ``mutants.py run``.
- The long tests with coverage, so the gain kind is never counted pinned.
