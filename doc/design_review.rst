Design review
=============

The plan of the lane was reviewed before design by reviewers who had no part
in it. They worked concrete cases through it and reported only faults they
could show. A second review of the plan added cases S1 to S6. Case S7 is a
specification gap found while the test of configuration writes under traffic
was written. Cases R1 to S7 are fixed in the specification, and the last
column names the test or run that covers it.

A third review covered the later changes to the frequency search, the
tracking gains, PIN_TARGET, the AGC frames, the long-run hold and the
configuration sampling. Its cases T1 to T12 and U1 to U5 worked from the
specification alone. Each case still open stands in the README's known
issues. Test names are those of ``dv/tests/cases/top_tests.txt``
and the unit benches.

A tape-out review of erx_ffe, erx_mlse, erx_mon, erx_csr and the top read the
RTL against the specification and the interface document. Cases V1 to V3 are
fixed.

A fourth review covered the measured frequency acquisition and the slip
detector that replaced the frequency search. Its cases A1 to A3 are fixed in
the specification and covered by top-level tests at NSYM = 16, with the long
variants (``_l``) at NSYM = 128.

A fifth review covered the Centre step that was added to CDR_COARSE between
Measure and Pull in, and the SNR target with every coefficient adapting.
Cases D1, D2, D3 and D5 are fixed in the specification and the bit-true
model, measured by the model sweep ``dv/model/sweep_acq.py`` and covered at
the RTL by the top-level tests named in the last column. Case D4 is fixed by
the fractional expected levels and the tracking votes, and its tests run at
NSYM = 128 in ``make targets``.

A sixth review covered the AGC exit on the mean of a block of frame counts,
the data rule of the lock windows, the LOS, RETRY_LIMIT and STALL events of
lowered limits, and the sequencer checkers under CTRL.MANUAL. Cases E1, E2,
E4, E5 and E6 are fixed. Cases E3 and E7 are stated in the specification
with the reason for no change, and E7 was measured on the bit-true model.

A seventh review covered the MLSE lock window and timeout that grow by 2^X
above decimation 1 in 16. Cases L1, L3 and L5 are fixed in the
specification, and L1 and L5 in the RTL and the model too. Cases L2 and L4
are stated in the specification with the reason for no change.

The plan of the TI-ADC calibration block erx_adccal had its own review before
design. Cases C1 to C5 are fixed in its specification, and their tests are
those of ``dv/tests/cases/adccal_tests.txt``, run by ``dv/tests/run_adccal.py``
against the block's bit-true model. Cases C6 and C7 came later from the
measured residuals of the finished block.

.. list-table::
   :header-rows: 1
   :widths: 5 40 10 30 15

   * - Case
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - R1
     - Integrating (c(m-1) - target) in the CDR on top of the FFE's own phase integration gave an undamped swing of about ±0.04 UI.
     - serious
     - The pin is proportional with a deadband, applied per transition, and holds while c(m-1) cannot move. Loop speeds are ordered CDR, FFE, pin.
     - ``track``, ``jitter_14db``
   * - R2
     - With U = 64 the outer expected level 336 clipped to 255, and on a run of +3 a wrong path won, giving an SER near 1e-2 from α = 0.62.
     - serious
     - U is limited to 40 so 3U·1.75 fits 9 bits, and the metric shift is set for U = 32.
     - ``mlse_alpha48`` unit bench, ``ser_14db``
   * - R3
     - Timeouts in TRACK and IDLE restarted a locked lane or started one never enabled.
     - serious
     - Only acquisition states have timeouts.
     - ``track`` (3,000 cycles in TRACK with every timeout at 64 cycles)
   * - R4
     - Read as additions, the tap rule drove the main tap to its bound.
     - moderate
     - The signed rules are written out (c -=, α +=, L +=).
     - ``acq_*``, exact bank match against the model
   * - R5
     - A LOAD split blocks in flight across two banks for about 22 blocks.
     - moderate
     - Every computation of block b uses A[b]; consumers delay their copies, and updates at the 27 edges after a LOAD are discarded.
     - ``loadcap``, one-bank checker in ``erx_adapt_sva``
   * - R6
     - A long run of one level let a constant pin offset walk the phase.
     - serious
     - The pin is added once per transition, and blocks below TRANS_MIN close the proportional path and hold the integral.
     - ``runs``
   * - R7
     - A long run walked the VGA to a limit and declared loss of signal.
     - serious
     - The AGC holds on frames of 128 samples lacking inner or outer levels, and loss of signal has its own count.
     - ``runs``, ``runs_manual``
   * - R8
     - A short loss of signal resumed with a damaged bank and lock asserted.
     - serious
     - Loss of signal drops lock, holds adaptation and freezes the CDR at once, then reacquires from AGC with a LOAD or restarts on its timeout.
     - ``los`` (from TRACK), ``los_ffe`` (from FFE_SLICER), ``los_mlse`` (from MLSE), each shorter and longer than the LOS_HOLD timeout
   * - R9
     - A soft reset moved the phase code from 100 to 0, a step of 28.
     - serious
     - The soft reset keeps the integer phase; only rst_n moves it. The step checker is disabled under rst_n only.
     - ``reset``, ``reset_acq``, step checker in ``erx_cdr_sva``
   * - R10
     - CAPTURE overwrote the presets, and a restart during an edit loaded a half-written bank.
     - serious
     - CAPTURE goes to a separate snapshot bank, and automatic LOADs copy a committed bank that holds while SHADOW_EDIT is set.
     - ``loadcap``
   * - R11
     - ADC valid gaps leaked into valid output through the FFE history, the MLSE lead-in and lead-out and the slicer carry.
     - moderate
     - Validity is qualified through every block an output reads, and the slicer carry restarts after an invalid block.
     - ``gaps``
   * - R12
     - The histogram RAM was never cleared.
     - moderate
     - A 128-cycle zeroing sweep after either reset and on clear, with a busy bit.
     - ``hist``, ``hist_model``
   * - R13
     - An integral beyond 8 codes pinned the step and the loop never locked.
     - moderate
     - The integral is bounded at 7 codes, does not integrate towards a clamped side, and clears on restart.
     - ``cdr_wrap`` unit bench, ``acq_*``
   * - R14
     - The 48-bit PRBS count fills after about 44 minutes.
     - moderate
     - Both counters stop together and set a sticky flag.
     - ``prbs`` (both counts preset near full by the testbench), ``irq``
   * - R15
     - APB accesses during the soft reset reached datapath state.
     - moderate
     - Accesses to datapath-owned registers complete with PSLVERR while the soft reset is set.
     - ``reset``, ``reset_acq``
   * - R16
     - Metrics recomputed in every window stage gave about 100,000 cells a window.
     - serious
     - Metrics are computed once per symbol and carried in a shared delay line; layout runs unit by unit at reduced size.
     - ``make synth`` (one window 30,133 cells, the lane 2.24 million)
   * - R17
     - The CDR budget left out the outside latency, leaving 13 to 25 degrees of margin.
     - moderate
     - The internal loop is 10 cycles, and the outside latency is specified as up to 6 cycles.
     - ``cdr_sweep`` unit bench
   * - R18
     - A cycle-stepped NumPy model took 5 to 13 minutes in CI.
     - moderate
     - The FFE, slicer and MLSE models are array operations over chunks of 28 blocks, within which the bank is fixed.
     - ``make test`` time in CI
   * - S1
     - From a cleared integral at ±200 ppm the proportional path slips cycles and drives the integral the wrong way, so lock within 8,000 cycles fails.
     - serious
     - CDR_COARSE gives every preset frequency the same dwell, keeps the one whose integral moved least over the second half of its dwell, loads it again and confirms it by one more steady dwell. Phase variance is not used, because it stays low while the phase slips with the eye closed. The presets must open the eye enough for the detector to hold a phase.
     - ``acq_*``, the model sweep ``dv/model/sweep_acq.py``
   * - S2
     - With a gain far off, the AGC's level hold held on every block and acquisition retried forever.
     - serious
     - In the AGC state the magnitude count alone drives the gain.
     - ``agc_low``, ``agc_high`` (starts at a third and three times the nominal amplitude), ``acq_*``
   * - S3
     - Stopping the phase on invalid blocks at 200 ppm slipped half a UI over a 20-cycle gap.
     - serious
     - On an invalid block the proportional path is closed, the integral holds and the phase keeps moving at the learned frequency.
     - ``gaps``, ``gap_track`` (20-cycle gap at +200 ppm in TRACK)
   * - S4
     - An automatic LOAD waiting for SHADOW_EDIT either stalled the sequencer or fired later in TRACK.
     - serious
     - Automatic LOADs copy the committed bank at once and never wait.
     - ``loadcap``
   * - S5
     - A one-bit epoch accepted stale updates after two LOADs ten cycles apart.
     - moderate
     - A counter restarted by every LOAD discards updates for the whole adaptation latency.
     - ``load2`` (pairs of LOADs 5 to 25 cycles apart under adaptation), ``loadcap``
   * - S6
     - A stuck transmitter gave an all-zero stream that the PRBS checker seeded from and counted as error-free.
     - moderate
     - An all-zero seed is rejected and shown in status, and no bits are counted.
     - ``prbs``
   * - S7
     - Configuration writes under traffic (a corner case of the requirements) were left unspecified. In manual mode a CFG_FFE write gave one block the m of cycle b + 1 in the FFE, of cycle b in the pin and of cycle b + 25 in the adaptation, and a FS_STEP or FS_COUNT write in CDR_COARSE changed a running search.
     - moderate
     - Every field is read in one stated cycle of a block or at one loop edge (specification, Configuration under traffic). m, D and U travel with the block from cycle b, and FS_STEP and FS_COUNT are taken on entry to CDR_COARSE.
     - ``cfg_traffic``
   * - T1
     - The search scans 32 dwells of 256 cycles (8,192 cycles at the reset values), so at NSYM = 128 lock within 8,000 cycles of CDR_COARSE entry is not reachable when the best point is early in the scan.
     - serious
     - Partly fixed. The search stays at the first point with two steady dwells in a row and never reloads a held point. At the reset values a scan is 17 dwells of 256 cycles (4,352 cycles). On the closed-loop model at NSYM = 128, 296 of 408 runs lock within 8,000 cycles of entry (25 with the rule before). Most of the rest miss the point next to the offset on its first visit, and the next visit comes a scan later. The top-level tests at NSYM = 128 were not run on this rule.
     - ``acq_*``, ``acq_*_l`` (listed), ``dv/model/sweep_acq.py``
   * - T2
     - A point about 3 codes per cycle off slips so fast that its integral range (about 3,700 units) is smaller than that of a held point 0.11 code per cycle off (5,600), so the search confirms a slipping point.
     - serious
     - Fixed. A dwell is judged by the correlation of consecutive proportional steps, which at NSYM = 128 stays near 0.4 to 0.8 for a slipping loop at any beat frequency and below 0.3 for a held one, on every channel. The peak of abs(z) and sums of abs(dI) were measured first and overlap between channels.
     - ``acq_20db_p125``, ``acq_20db_m200`` and ``acq_20db_p200`` (listed, NSYM = 16), ``dv/model/sweep_acq.py``
   * - T3
     - The capture range is about 0.1 code per cycle but the points are 0.219 apart, so an offset 0.10 to 0.12 from a point (+100 ppm) is caught by neither neighbour.
     - moderate
     - Partly fixed. The acquisition gains at reset are Kp = 2, Ki = 2, which capture about ±0.2 code per cycle within a dwell and ±0.4 within 1,000 cycles, and the points are 0.41 code per cycle apart, so an offset midway between two points is caught only after more than one dwell.
     - ``snr_14db``, ``ser_14db`` (not run on this rule, listed), ``dv/model/sweep_acq.py``
   * - T4
     - At the acquisition gains the integral's slow mode has a time constant of about 450 cycles, so it has not settled in the 128-cycle first half, and a phase pull-in adds range to a held point.
     - moderate
     - Fixed. KI_ACQ is 2 at reset, and a point that had one steady dwell keeps its phase for up to 4 dwells, so a loop that pulls in from the unstable zero of the detector curve is judged again after it settled.
     - ``dv/model/sweep_acq.py``
   * - T5
     - A second pass after an unsteady confirmation ends on the TO_CDR_COARSE edge, where the timeout wins, so the in-state retry only delays the restart.
     - moderate
     - Fixed. A point that fails moves the search to the next point, and after the last point the scan wraps to point 0 without a restart. A scan (4,352 cycles) fits the CDR_COARSE timeout more than three times.
     - ``acq_*``
   * - T6
     - Loss of signal during a far search point keeps that integral as the next base, and the next grid no longer covers ±200 ppm.
     - moderate
     - Fixed. The base is the held integral only if CDR_COARSE has passed since the integral was last cleared, and 0 otherwise.
     - ``los_coarse`` (loss of signal at the fourth search point), ``los``, ``los_ffe``, ``los_mlse``
   * - T7
     - FS_DWELL lowered past half of the current dwell skips the load of the range registers, so a held point is rejected.
     - minor
     - Fixed. FS_DWELL and FS_SPREAD are taken on entry to CDR_COARSE with FS_STEP and FS_COUNT.
     - ``cfg_traffic``
   * - T8
     - The specification's own error transfer at 1 MHz (0.48 at nominal detector gain) gives 0.034 UI rms against 0.03 UI, and 0.057 UI at half the gain, while the measured transfer is lower.
     - serious
     - Stated, margin still thin. The specification gives the detector-gain range of the reset tracking gains at NSYM = 128: the jitter target from 156 per code at L_ext = 6 (150 at L_ext = 0), 30° of phase margin up to 276 and lock up to 412. The measured transfer fits a gain of 166. A proportional step of 1.5 was analysed and not taken, because it leaves 35° of margin at 166 and loses lock at 275. At NSYM = 16 KP_TRK cannot be raised enough, so tracking figures there run at half the proportional gain.
     - ``jitter_14db`` (NSYM = 128), ``cdr_sweep`` (fails at twice the fixed-tap gain, 432, listed)
   * - T9
     - After a restart the automatic LOAD returns c(m-1) to its preset while PIN_TARGET keeps the best-phase value, so the pin winds up the integral and the phase spins.
     - serious
     - Fixed. The pin term is bounded to ±16 per transition, and an applied target starts from c(m-1) whenever the pin is off or a LOAD takes effect, follows c(m-1) towards PIN_TARGET and steps once every 128 cycles. The pin stays in the integral, because with the pin in P alone the integral settles where the mean detector output is zero and the pin would no longer choose the phase. In ``pin_restart`` the lane locks again 5,012 cycles after the restart, and c(m-1) walks from its preset of -126 back to -40 at the slew rate, within 8,837 cycles of the relock.
     - ``pin_restart``, ``cdr_pd``
   * - T10
     - With the VGA held in TRACK a gain change scales every tap, and the pin then moves the phase to follow the scaled c(m-1).
     - moderate
     - Rule stated, no hardware change. A 1% gain change moves the phase by 0.13 to 0.29 codes on the test channels. Firmware writes PIN_TARGET again, scaled by the main tap, when the main tap has moved by more than 2%, which bounds the shift to 0.6 codes. A ratio pin needs a multiply in the pin stage for at most 0.02 dB of SNR.
     - none (float MMSE figures in the specification)
   * - T11
     - PV_MAX is shared by both gain sets while P doubles from Kp 3 to Kp 2, so a lane can pass MLSE, assert lock and fail every TRACK window.
     - minor
     - Open for gains set apart by software. At the reset values both gain sets use Kp = 2, so TRACK sees the same variance as MLSE for the same phase noise. A PV_MAX per gain set is still needed where KP_ACQ and KP_TRK differ.
     - none yet
   * - T12
     - The capture range shrinks with NSYM at fixed gains, because z sums NSYM symbols.
     - minor
     - Partly fixed. The judgement is a ratio and does not depend on the detector gain, but a slip shows less correlation at small NSYM. The reset gains and points are stated for NSYM = 128, and the testbench programs gains 3 steps lower, FS_STEP = 0x8000, FS_COUNT = 3, FS_DWELL = 4 and FS_SPREAD = 40 at NSYM = 16, where a block of 16 symbols gives the detector more noise and a slip less correlation.
     - ``dv/model/sweep_acq.py`` at NSYM = 16 and 128
   * - U1
     - The AGC compares once per 128-sample frame, but its state timeout counts cycles, so at NSYM = 16 and 4 the reset TO_AGC allows few gain steps and a start at a third of the amplitude times out repeatedly.
     - serious
     - The AGC state counts its timeout in frame periods of 128/NSYM cycles, so TO_AGC allows the same number of gain steps in every build and is unchanged at NSYM = 128. The tests run the reset TO_AGC.
     - ``agc_timeout``, ``agc_low``, ``agc_high``, ``seq_timeout`` proof
   * - U2
     - The run of in-tolerance comparisons is not cleared on entry to AGC, so after loss of signal or a restart the state can exit at its first edge without judging the returned signal.
     - moderate
     - The specification now states the rule that the model and RTL already followed: every state entry clears the run, and only comparisons at edges in AGC count.
     - ``agc_entry``
   * - U3
     - At NSYM = 4 a frame spans 32 words, and an AGC_MAG write inside it gives one comparison from two thresholds.
     - minor
     - Each block's count travels with the AGC_MAG it was made with, and a block counted with another value than the frame's first block starts a new frame.
     - ``agc_mag`` at NSYM = 16 and 4, ``cfg_traffic``
   * - U4
     - The long-run hold tests raw sample signs, so with a DC or slice offset comparable to the inner level a run of ±1 shows both signs and α and the levels walk.
     - moderate
     - The tap, α and level sums of a block are left out when its decisions and the one before hold one level only. The taps are included because the same offset walks them.
     - ``runs_offset``, ``runs``, ``runs_manual``
   * - U5
     - The specification does not say whether overridden or discarded updates after a LOAD count clip events.
     - minor
     - The specification states that an overridden or discarded update counts no clip event, which the model and RTL already did.
     - ``load_clip``, ``load2``
   * - V1
     - After ``rst_n`` the specification kept HIST_BUSY set through cycle r + 129, while the RTL, like the soft reset and the clear, ends the 128-cycle sweep 128 cycles after the last reset edge, at r + 128. A STATUS read sampled in cycle r + 129 differed from the model.
     - minor
     - The specification and the model now end the sweep at r + 128, and the RTL is unchanged.
     - ``sweep_end``
   * - V2
     - CTRL.SOFT_RESET drives the synchronous reset of every datapath unit from one register, and at NSYM = 128 that net reaches thousands of flops (the FFE capture word and tap copies alone are over 2,000). The net needs a buffer tree of several levels, which only layout builds, and no lane-level layout has been run.
     - moderate
     - The bit now reaches the datapath through two register stages, one copy per unit and in erx_ffe one more per group of 16 symbols, so every datapath register takes the soft reset two edges after the bit. The specification moved the reset edges to w + 3 .. f + 2 and the PSLVERR window to two cycles past the bit before the RTL changed.
     - ``reset``, ``reset_acq``, ``reset_start``, ``make synth`` (soft_reset_tree)
   * - V3
     - The SNR register clamped to -2048..2047, but the sums can never reach the clamp: with E and y - E within their formats and at most 2^20 + 15 positions, S stays below 2^38 and N below 2^40, so snr stays within -1929..1833. The clamp was logic that never acts, and the specification names no such saturation point.
     - minor
     - The clamp is removed, so erx_mon computes the specification's formula as the model does. With the two fraction bits later added to the SNR sums, S stays below 2^42 and snr within -2026..2026, still inside the format.
     - ``snr_est_08db``, ``snr_est_14db``, ``snr_est_20db``, ``irq``
   * - A1
     - With 0.2 UIpp of 1 MHz jitter a locked loop's detector sum swings by ±850 and more, so a measurement that starts again on crossings of both signs, or a confirm that fails on any crossing, doubles the window past 8,000 cycles and never locks.
     - serious
     - The measurement keeps a signed burst count in which reversals cancel in pairs and is never repeated for mixed signs, and the confirm fails only on an eye-closure burst (or, with ACQ_MARGIN set, on an error count that far above the lowest seen).
     - ``acq_sj_14db_p200``, ``acq_sj_14db_m200``, ``acq_sj_14db_p200_l``, ``acq_sj_14db_m200_l``
   * - A2
     - On the 20 dB channel with a rough preset the detector curve can run from +11,000 to -1,000, so zero crossings with hysteresis are never counted, or the stable zero beside the closure is classed as closed.
     - serious
     - One eye-closure burst of the slicer error count is counted per UI, with hysteresis between the lowest and highest smoothed counts, and its sign is taken from the jump of the detector sum across the burst.
     - ``acq_detuned_p200``, ``acq_detuned_m200`` (the 20 dB channel behind the 8 dB tap shape, rougher than the model sweep's), ``acq_20db_p200_d14``, ``acq_20db_m200_d14`` (the sweep's detuned preset), their ``_l`` variants, ``acq_20db_p200``, ``acq_20db_m200``, ``dv/model/sweep_acq.py``
   * - A3
     - In TRACK the jitter moves the net proportional step by up to 25 codes per 1,024-cycle window for six windows in a row, while a quarter-UI slip against the jitter reads -6.5, so the net step cannot tell tracked jitter from a slip.
     - serious
     - A slip is detected as a passage through the eye closure by the burst detector, which runs in FFE_SLICER, MLSE and TRACK. The net step stays only as a runaway bound of 48 codes.
     - ``sj_track_lext0``, ``sj_track_lext6`` (LOCK_WIN 3 to 6, no loss of lock), ``slip_track`` (loss of lock within LOL_COUNT windows)
   * - D1
     - Bins taken by the phase code do not follow the eye under a frequency offset. At -200 ppm with S = 4 and the integral near -3.3 codes per cycle the code moves 0.7 codes per cycle, so one pass fills three of the 16 bins and an empty bin wins. At +200 ppm each bin is filled at two phases 0.55 UI apart.
     - serious
     - Fixed. A separate 7-bit slew phase adds S at the edges at which the CDR adds the slew, the bins are taken by the slew phase of the cycle whose code sampled the block, and the step stops when the slew phase reaches the pick. The slew goes through the ±8 clamp, so the phase code still never moves by more than 8 codes in a cycle.
     - ``dv/model/sweep_acq.py`` at ±200 ppm, ``centre_bins_follow_latency`` and ``loop_filter_slew`` of ``dv/model/test_model.py``, ``acq_*_l`` at ±200 ppm
   * - D2
     - A flat or noisy minimum picks an edge of the eye. On a clean channel bins 3 to 11 read zero and the lowest index gives a start 0.25 UI off centre, and at NSYM = 16 a bin beside the closure reads zero 61% of the time.
     - serious
     - Fixed. Each bin is smoothed with weights 1, 2, 2, 2, 1 over its two neighbours on each side, and the pick is the middle of the longest circular run at the smoothed minimum, the lowest start on a tie.
     - ``centre_pick_rules`` of ``dv/model/test_model.py``, ``dv/model/sweep_acq.py`` at NSYM = 16, ``acq_false_point`` and ``acq_false_point_l`` (one Centre step, stop within 0.1875 UI of the confirmed phase)
   * - D3
     - The bin delay depends on L_ext, which the lane is not told. A mismatch of six cycles moves the stop by 24 codes, and with jitter and rounding the pull-in starts about 0.34 UI off, at the same point on every retry.
     - serious
     - Fixed. L_ext is the register field CFG_CENTRE.L_EXT, which the testbench programs from its own L_ext, and the delay from a phase code to the error count of a block it sampled is 10 + L_EXT edges.
     - ``dv/model/sweep_acq.py`` at L_ext 0 and 6, ``centre_bins_follow_latency``, ``acq_lext0``, ``acq_lext6``, ``acq_lext0_l``, ``acq_lext6_l`` (stop within 0.1875 UI of the confirmed phase)
   * - D4
     - Removing all of the level toggling (0.25 to 0.38 dB) from an SNR gap of up to 1.04 dB with every coefficient adapting still leaves 0.66 dB, so fractional levels alone cannot meet the 0.5 dB target.
     - serious
     - The gap is split by cause on the bit-true loops (``dv/model/snr_budget.py``, verification plan, SNR budget). Expected levels carry two fraction bits, after 16,384 cycles of TRACK the taps and α move by the sign of their block sums, α adapts on one block in 64 and lands mid-code after a change. The model's budget sums to 0.33, 0.29 and 0.30 dB (8 dB channel at U = 40), and 0.38, 0.31 and 0.38 dB with every cause at once. On the final RTL at NSYM = 128 the gaps are 0.45 dB (8 dB, U = 32) and 0.24 dB (14 dB). The 20 dB run fails its clean-lock check, because ``rx_lock`` rises before α and the FFE have settled, so its gap is not reported.
     - ``snr_08db``, ``snr_14db``, ``snr_20db`` (NSYM = 128, every coefficient adapting), ``mlse_spread.sby`` task ``metric``, the MLSE bench
   * - D5
     - The confirm reference from Measure is taken at one phase when the residual offset is small. At 0 ppm the phase does not drift during Measure, so a start near the closure sets a closure-level reference and a false zero then passes the confirm.
     - serious
     - Fixed. The reference is the lowest smoothed bin of the last Centre step, scaled to the confirm window by a shift, with a tolerance of CTR_TOL in proportion and ACQ_MARGIN per block. A confirm that fails on its level alone centres again, and one that fails on a burst measures again.
     - ``dv/model/sweep_acq.py`` at 0 ppm from eight phases, ``acquisition_steps`` of ``dv/model/test_model.py``, ``acq_confirm_repeat``, ``acq_confirm_repeat_l``, ``acq_los_centre``
   * - E1
     - In MLSE with LOCK_WIN = 7 the data hold one level for 1,000 edges and LOCK_WIN = 0 is then written. The flags of the last judged edge were formed against the old L / 8 = 1,024, so the window that the write ends passes with 1,000 quiet edges and ``rx_lock`` rises on a window that saw no data.
     - moderate
     - Fixed. A window that ends with another LOCK_WIN than the one its flags were formed with never passes. A loop failure still counts as a failure, because the error, variance and burst criteria do not depend on L.
     - ``lock_win_lowered_quiet``, ``lowered_lock_win_never_passes`` of ``dv/model/test_model.py``, ``a_window_cut_no_pass`` in ``erx_seq_sva``
   * - E2
     - A block whose first 31 counts lie within one of AGC_TARGET = 64 has AGC_TARGET = 150 written before its 32nd comparison. The sum of differences is -87, within 8 · 12, so the lane leaves AGC at the gain of the old target.
     - moderate
     - Fixed. The block sums the counts, and the judging edge compares the sum with 32 · AGC_TARGET and 8 · AGC_TOL of the cycle before it. A change of AGC_MAG drops the block at the edge where the first word counted with the new value is compared.
     - ``agc_target_write``, ``agc_exit_after_target_write`` of ``dv/model/test_model.py``
   * - E3
     - With TO_AGC = 1 the 64th comparison falls on the timeout edge, and the block it completes would be judged one edge later, so the last block of every AGC timeout is never judged.
     - minor
     - Not changed. The timeout outranks the exit, so judging that block would move the timeout by two edges and change the timeout rule that every state shares. At the reset TO_AGC one block in 128 is lost, and the specification states it.
     - ``agc_timeout`` (the timeout edge and the comparisons before it)
   * - E4
     - With LOS_BLOCKS = 0 the run without signal is always at the limit, so loss of signal is asserted on a clean signal and the lane moves between LOS_HOLD and AGC every two edges. SD_BLOCKS = 0 asserts signal and loss of signal together.
     - minor
     - Fixed. A limit of 0 acts as 1 for both fields, so signal and loss of signal are never asserted together.
     - ``los_blocks_zero``, ``zero_signal_limits_act_as_one`` of ``dv/model/test_model.py``
   * - E5
     - A trim request has waited 50 cycles at STALL_LIMIT = 100 when 10 is written in a cycle in which ``trim_ready`` is high. That cycle is not a waiting cycle, so the request is accepted with no STALL event, while the interface described the event as a wait of STALL_LIMIT cycles or more.
     - minor
     - The interface and specification rows now say that the event is taken in a waiting cycle whose wait is at or above a non-zero STALL_LIMIT. The RTL and the model are unchanged.
     - ``stall_lowered``, ``ready_low``
   * - E6
     - CTRL.MANUAL is written at edge e in TRACK. In cycle e the unit controls follow MANUAL, but the state is still TRACK and STATUS.LOCK is 1, while the specification said lock is never asserted with CTRL.MANUAL set.
     - minor
     - The specification states that lock falls with the state at edge e + 1. The unit controls read CTRL.MANUAL and MANUAL through registered copies, so they follow MANUAL from the same edge.
     - ``manual_los_hold``, ``manual_measure``, ``manual_pull``, ``a_lock_only_in_track`` in ``erx_seq_sva``
   * - E7
     - From 3x amplitude on ``gauss45`` at +122 ppm a block spans half a UI, and the phase bias of its mean cancels the count error of a converging gain, so the lane leaves AGC about 6 VGA codes above the settled code.
     - moderate
     - Not changed. A second passing block brings the exit within 2 codes, but in 21 of 108 model runs it never came within 3,000 frames. The AGC keeps running through CDR_COARSE, and from the high start the model locked in all 104 runs on ``gauss45`` within 2,139 cycles of CDR_COARSE entry. The specification states the early exit.
     - ``dv/model/sweep_agc.py`` and ``dv/model/sweep_acq.py --start`` (verification plan, AGC exit), ``agc_high``
   * - L1
     - The phase variance of the stretched MLSE window was compared with the same PV_MAX. On the 14 dB channel at +50 ppm, σ = 0.03 and PV_MAX = 0x400 every MLSE window at 1 in 64 failed and the lane restarted at every MLSE timeout, where the same point locked at 1 in 16. With 0.2 UIpp of SJ at LOCK_WIN 5 the window would read about 928,000 against the reset PV_MAX.
     - serious
     - In MLSE the limit is min(PV_MAX · 2^X, 2^32 - 1), so PV_MAX holds per 2^(LOCK_WIN + 6) cycles in every state.
     - ``acq_14db_pv_d64``, ``test_model.py``
   * - L2
     - At NSYM = 128 and 1 in 64 a TRACK window of the reset length holds 1,024 adapted positions, so ERR_MAX = 512 fails it only above half of them errored, while an MLSE window holds 4,096.
     - moderate
     - Not changed. The TRACK window keeps its length at every decimation, so loss of lock is not delayed, and the slip detector and the phase variance catch a slip at every decimation. The specification states the share.
     - none
   * - L3
     - The specification claimed that the taps reach lock as close to their settled values as α. FFE_SLICER keeps its window, so at 1 in 64 on the 14 dB channel the post-cursor tap is 3 to 14 codes short of its settled value at lock.
     - moderate
     - The claim is removed. The specification states that the taps and levels converge in MLSE alongside α. No symbol error follows lock on the swept points.
     - ``lock_alpha_settle_d64``, ``dv/model/sweep_lock.py`` (verification plan, alpha criterion sweep)
   * - L4
     - A software LOAD whose α reaches ``adp_alpha`` in the last cycles of an MLSE window, after the copy of the last judged edge, is not seen, so the window passes on the α it had.
     - minor
     - Not changed. The sequencer loads a bank itself only on entering SIGNAL_DETECT or AGC, never in MLSE, so the case needs a software LOAD timed to the end of a window. The specification states the limit.
     - none
   * - L5
     - The specification gave no width for the window sums, and a wrapped phase-variance or net-step sum would turn a failing window into a pass at LOCK_WIN 15 and 1 in 64.
     - moderate
     - The error and phase-variance sums stop at their first overflow and then miss, and the counts and the net step hold the longest window of 2^23 cycles.
     - ``test_model.py`` (the overflow rule), ``erx_seq_sva`` (its own window count and sums that never wrap, at the widths of a window of 2^23 cycles)
   * - C1
     - A round with its last quarter lost to loss of signal read -23% gain on 16 slices, and a pattern whose period divides the slice count walked every trim to its bound.
     - serious
     - A round is discarded if any of its words is invalid or fails the amplitude rule, or if any slice's count of non-negative samples lies outside 3/8 to 5/8 of the round.
     - ``c1_traffic`` (loss of signal in mid-round, 1,000 cycles of +3, an 8/8 square wave, invalid words), with every discard and estimate checked against the model
   * - C2
     - Estimates of different rounds were compared, so an AGC step of one VGA code between rounds read ±1% gain and ±4% UI skew at the group edges.
     - serious
     - Skew comes from the sign agreement of offset-corrected samples, each round takes the pair that ends at its first slice, and the gain reference is summed over all slices in the same round.
     - ``c2_vga`` (a step of one VGA code after every round, residuals within the targets)
   * - C3
     - A software trim write during a round broke the settle rule, and the loop overwrote it at the next update.
     - serious
     - The write sets the slice's accumulator with a cleared fraction and its pending bit, and the code reaches the ADC in the next write pass.
     - ``c3_software`` (readback, pending bit and exactly one transfer in the next pass), ``regs``
   * - C4
     - After a reset in mid-sweep the ADC kept its trims while the block restarted from zero and wrote only changed trims, so the two disagreed.
     - serious
     - Every trim is written once after either reset and whenever ENABLE is found set, followed by the settle time.
     - ``c4_reset`` (soft reset and rst_n in mid-sweep and in mid-write-pass, ADC compared with readback), ``reset_traffic``
   * - C5
     - Re-centring fought a pinned slice: with one slice frozen at F the others settled at -0.19F to -0.58F while the block read as converged, and a clipped slice broke the zero-sum invariant.
     - serious
     - Re-centring of a kind is suspended while any of its slices is frozen or at a bound, and steps round half to even.
     - ``c5_pinned`` (one slice frozen and one held at its gain bound), zero-sum checker in ``erx_adccal_sva``
   * - C6
     - At NSLICE = 128 each round counted only its own group's 17 sign-agreement pairs, so a slice's skew estimate saw one round in eight and the skew residual kept only 0.02 to 0.05 % UI of margin against 0.4 % UI.
     - serious
     - Every round counts the sign agreement of all NSLICE pairs, one counter of K + 1 bits each. A sweep sum per pair adds the kept rounds, and the skew of every slice is estimated once per sweep from all of them.
     - ``converge_smoke``, ``converge_08db``, ``converge_14db``, ``converge_20db`` at NSLICE = 16, ``dv/model/adccal_targets.py`` at NSLICE = 128 (``make targets``), ``make synth-adccal`` for the area
   * - C7
     - At the reset values (K = 10, all shifts 6) the offset residual missed its target and the skew loop barely moved, so the block met its targets only at settings the tests programmed.
     - moderate
     - The reset values are K = 15 and shifts of 5, 6 and 2, the settings at which the residual targets are met.
     - ``regs`` (reset values), ``check_adccal_header.py``
