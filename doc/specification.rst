Espoo-RXDSP lane specification
==============================

The lane is a 106.25 Gb/s PAM4 receiver DSP for the host side of an 800G
optical module. It takes NSYM symbols per cycle from a 7-bit time-interleaved
ADC, equalizes them with a 16-tap FFE, detects them with a 4-state
block-parallel MLSE on a 1 + αD target and hands 2·NSYM Gray-decoded bits per
cycle to the PCS. A Mueller-Muller loop drives the phase interpolator, an AGC
loop drives the VGA, and every coefficient adapts in the background. The
product build has NSYM = 128 at 415 MHz, the 53.125 GBd symbol rate divided by
128.

This document fixes the arithmetic, the timing and the behaviour of every
unit, exactly enough that the bit-true model and the RTL agree to the bit and
to the cycle. Ports and registers are in the interface document
(``doc/interface.rst``). Widths and field positions are repeated in the
include files ``rtl/include/erx_params.vh`` and ``rtl/include/erx_regs.vh``.

Conventions
-----------

We use these rules throughout.

- ``>>>`` is an arithmetic right shift (floor division by a power of two).
  ``round(v / 2^s)`` always means ``(v + 2^(s-1)) >>> s``, so halves round
  towards plus infinity.
- ``sat(v, lo, hi)`` clamps v into [lo, hi]. Every saturation point below
  names the event counter that counts it.
- ``sgn(v)`` is +1 for v > 0, -1 for v < 0 and 0 for v = 0.
- A symbol index ``i`` in 0..3 stands for the PAM4 level ``a = 2i - 3``,
  so 0, 1, 2, 3 are -3, -1, +1, +3.
- Cycle c is the clock period that follows rising edge c. "The value of R in
  cycle c" is what register R holds after edge c. A testbench that samples at
  edge c+1 sees it.
- Blocks are indexed by the edge that captures their ADC word. Block b is the
  ADC word captured at edge b, and every quantity computed from it carries
  index b. Symbol k = b·NSYM + i is slice i of block b.

Build parameters
----------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Product
     - Other legal values
     - Meaning
   * - NSYM
     - 128
     - 16, 8, 4
     - symbols per cycle
   * - SEG
     - 8
     - 4 when NSYM = 4
     - MLSE segment length
   * - NWIN
     - 16
     - NSYM / SEG
     - MLSE windows per cycle
   * - LEAD
     - 12
     - fixed
     - MLSE lead-in and lead-out steps
   * - STEPS
     - 32
     - 2·LEAD + SEG
     - ACS steps per window
   * - NSTG
     - 16
     - STEPS / 2
     - ACS pipeline stages
   * - HFFE
     - 1
     - ceil(15 / NSYM)
     - earlier ADC words an FFE output reads
   * - WLO
     - 1
     - ceil(12 / NSYM)
     - blocks of MLSE lead-in and of lead-out

At NSYM = 4 the main-cursor position is limited to NSYM, so a value of 5
acts as 4. Every other rule is the same at every NSYM.

Number formats
--------------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
     - Range used
   * - ADC sample x
     - 7-bit two's complement
     - -64..63
   * - FFE tap c_j
     - 10-bit signed, unity = 128
     - -512..511
   * - FFE output y
     - 9-bit signed
     - -256..255
   * - threshold T_j, level L_i
     - 9-bit signed, in y units
     - -256..255
   * - level with fraction L4_i
     - 11-bit signed, in 1/4 y units
     - -1024..1023
   * - α
     - 6-bit unsigned, units of 1/64
     - 0..48
   * - target unit U
     - 6-bit unsigned, in y units
     - 0..40 (larger values act as 40)
   * - α·L_i term AL_i
     - 9-bit signed
     - -192..191
   * - slicer input u
     - 10-bit signed
     - -447..447
   * - α·L4_i term AL4_i
     - 11-bit signed, in 1/4 y units
     - -768..767
   * - expected level E4(p, c)
     - 12-bit signed, in 1/4 y units
     - -1792..1790
   * - detection error e4
     - 13-bit signed, in 1/4 y units
     - -2814..2812
   * - squared detection error e4^2
     - 24-bit unsigned, in 1/16 y^2 units
     - 0..7918596
   * - SNR sums of one block
     - 28-bit unsigned, in 1/16 y^2 units
     - never clip
   * - SNR accumulators S and N
     - 44-bit unsigned, in 1/16 y^2 units
     - never clip
   * - MSE register
     - 32-bit unsigned, in 1/16 y^2 units
     - 0..2^32 - 1
   * - branch metric
     - 6-bit unsigned
     - 0..63
   * - path metric
     - 8-bit, modulo 256
     -
   * - PD sum z_pd
     - 20-bit signed
     - never clips
   * - loop input z
     - 27-bit signed
     - never clips
   * - integral I
     - 22-bit signed, units of 2^-18 code per cycle
     - ±1835008
   * - phase accumulator PHI
     - 17-bit unsigned, 7 integer and 10 fraction bits
     - modulo 2^17
   * - coefficient accumulators
     - 16 bits, coefficient in the upper field
     - see erx_adapt
   * - AGC integrator
     - 16-bit unsigned
     - 0..65535

The ranges of α, AL_i, u, AL4_i, E4 and e4 hold for α up to 48, the limit of
every update. A LOAD copies α as written, up to 63, and then AL_i spans
-252..251, u -507..507, AL4_i -1008..1007, E4 -2032..2030, e4 -3054..3052 and
e4^2 reaches 9326916. The widths above hold these as well, and the PD sum and
the SNR sums still never clip.

Block timing
------------

Every unit is a fixed-latency pipeline. The table gives the cycle in which
each result of block b is present, which is also the cycle of the trace point
that the interface document names for it. Every edge advances every pipeline,
valid or not, so these offsets hold at all times outside reset.

.. list-table::
   :header-rows: 1

   * - Result of block b
     - Cycle
     - Trace point
   * - ADC word in the capture register
     - b
     -
   * - FFE output y-block b
     - b + 5
     - ``trc_y``
   * - branch metrics of y-block b
     - b + 6
     -
   * - slicer decisions d and u
     - b + 7
     - ``trc_slc_d``, ``trc_slc_u``
   * - PD sum, transitions and loop input z
     - b + 8
     - ``trc_pd_z``, ``trc_pd_trans``
   * - loop filter, phase accumulator and phase code
     - b + 9
     - ``trc_cdr_phase``, ``trc_cdr_int``, ``pi_code``
   * - AGC integrator and VGA code
     - b + 8
     - ``trc_agc``, ``vga_code``
   * - MLSE decisions and output bits
     - b + 25 in every build
     - ``trc_mlse_d``, bit bus
   * - adaptation errors and signs
     - b + 26
     -
   * - adaptation sums and statistics
     - b + 27
     -
   * - updated active bank
     - b + 28
     - ``trc_bank``

The ADC word captured at edge b reaches the phase code register at edge b + 9,
which is a latency of 10 when the capturing edge is counted as the first, and
the bit bus at edge b + 25, a latency of 26. The limits are 12 and 40.

Latency is measured at the ports. Two runs that differ only in one ADC sample
of block b are compared, and the latency is the first edge at which an output
differs, counted from edge b as 1. The worst case over the slice positions is
reported. The phase-code latency is measured with the loop open at Kp = 0, so
one changed sample moves the code.

Validity
--------

ADC words arrive every cycle with a valid bit. An invalid word is captured as
all-zero samples. A result is valid only if every ADC word it reads was valid.

- y-block b is valid if ADC words b - HFFE .. b + 1 were all valid.
- Slicer block b is valid if y-blocks b - 1 and b are valid, because the first
  decision reads the last decision of block b - 1.
- The PD sum of block b is valid with slicer block b.
- MLSE block b and the bit bus are valid if y-blocks b - WLO .. b + WLO are
  all valid.
- The adaptation of block b is valid if y-blocks b - WLO - 1 .. b + WLO are
  all valid, because its first error reads the last decision of block b - 1.

Either reset clears the valid bits of every block in flight, so a block whose
pipeline sees a reset edge is invalid at every later stage.

Pipelines compute on invalid blocks as on valid ones. Only the loops, the
counters and the monitor look at the valid bits. With the slicer carry rule
below, every valid result depends only on valid ADC words, so pipeline and
delay-line data registers need no reset, and the testbench compares valid
results only.

Coefficient banks and versions
------------------------------

The active bank A holds 24 coefficients in 16-bit accumulators. Let A[c] be
its value in cycle c. Every computation of block b uses A[b]: the FFE taps,
the slicer's thresholds, α and levels, the branch-metric levels and α, the
adaptation's error targets and the CDR pin. Units receive the bank in the
cycle it is current and delay their copies by their own distance from the FFE
input, so no block ever sees two versions.

Coefficient index k numbers the bank:

.. list-table::
   :header-rows: 1

   * - k
     - Coefficient
     - Accumulator format
     - Coefficient field
     - Fraction bits
   * - 0..15
     - tap c_k
     - signed
     - acc[15:6]
     - 6
   * - 16..18
     - threshold T_0..T_2
     - signed
     - acc[15:7]
     - 7
   * - 19
     - α
     - unsigned
     - acc[15:10]
     - 10
   * - 20..23
     - level L_0..L_3
     - signed
     - acc[15:7]
     - 7

A coefficient written into the accumulator by a LOAD gets a zero fraction.
Every coefficient has a lower and upper bound in coefficient units. For α the
effective upper bound is min(hi, 48) and the effective lower bound is
min(lo, 48). An accumulator is limited to [lo·2^F, hi·2^F + 2^F - 1], where F
is its fraction width.

The bank epoch is one bit that toggles on every LOAD. It travels with the
block for the one-bank assertion and is visible in the status register.

Configuration under traffic
---------------------------

Every configuration register can be written while blocks are in flight. A
write that completes at edge e holds its new value in cycle e (see the
interface document), and each field is read by its unit in one fixed cycle of
a block or at one edge of a loop. So a block, a loop update or a sequencer
decision uses either the old or the new value of a field, never both, and the
first one that uses the new value follows from the table. Block b is the
block whose result the field shapes, and a loop or sequencer edge u uses the
field as it stands in cycle u - 1.

.. list-table::
   :header-rows: 1

   * - Register and fields
     - Read in
     - First user of a value written at edge e
   * - CFG_FFE: MAIN_CURSOR, DECIMATION, TARGET_U
     - cycle b, from the sequencer's copy (see erx_seq)
     - block e + 1 in IDLE, otherwise the first block of the next stay in IDLE
   * - CFG_CDR: KP_ACQ, KI_ACQ, KP_TRK, KI_TRK
     - loop edge u
     - edge e + 1
   * - CFG_CDR: TRANS_MIN
     - cycle b + 8
     - block e - 8
   * - CFG_PIN: PIN_DEADBAND, PIN_SHIFT
     - cycle b, with A[b]
     - block e
   * - CFG_PIN: PIN_TARGET
     - applied-target edge u (cycle u - 1)
     - edge e + 1
   * - CFG_MU, FREEZE, BOUND[k], CTRL.ADAPT_HOLD
     - bank edge u = b + 28
     - edge e + 1
   * - FREEZE, BOUND[k], CTRL.PIN_EN, CTRL.ADAPT_HOLD for the pin condition
     - cycle b - 1, for the condition of cycle b
     - block e + 1
   * - CFG_AGC: AGC_MAG
     - cycle b of ADC word b, one value per AGC frame (see AGC)
     - word e
   * - CFG_AGC: AGC_TARGET, MU_AGC
     - AGC edge b + 8
     - block e - 7
   * - CFG_AGC: AGC_TOL, and AGC_TARGET for the AGC exit
     - sequencer edge u
     - edge e + 1
   * - CFG_AGC: AGC_INIT
     - every soft-reset edge
     - soft-reset edge e + 1
   * - CFG_LOS: LOS_MAG
     - cycle b of ADC word b
     - word e
   * - CFG_LOS: LOS_MIN
     - cycle b + 1
     - word e - 1
   * - CFG_LOS: SD_BLOCKS
     - sequencer edge u
     - edge e + 1
   * - CFG_LOS: LOS_BLOCKS
     - LOS flag edge c (cycle c - 1), for LOS of cycle c
     - LOS of cycle e + 1, state edge e + 2
   * - CFG_LOCK: ERR_THRESHOLD
     - cycle b + 25
     - block e - 25
   * - CFG_LOCK: LOCK_WIN, LOL_COUNT, ERR_MAX, PV_MAX
     - sequencer edge u
     - edge e + 1
   * - CFG_LOCK: ALPHA_SETTLE
     - sequencer edge u, from its copy of cycle u - 2
     - edge e + 2
   * - CFG_LOCK: ERR_THRESHOLD, for the slicer error count of erx_cdr
     - cycle b + 7
     - block e - 7
   * - CFG_ACQ, CFG_CENTRE except CTR_SLEW
     - the first edge of each step of CDR_COARSE
     - the next step that starts at edge e + 1 or later
   * - CFG_CENTRE: CTR_SLEW
     - cycle u - 2 for a Centre step that starts at edge u
     - the next Centre step that starts at edge e + 2 or later
   * - TIMEOUT0, TIMEOUT1, TIMEOUT2
     - sequencer edge u
     - edge e + 1
   * - RETRY_LIMIT
     - REACH edge c (cycle c - 1), for REACH of cycle c
     - REACH of cycle e + 1
   * - CTRL.ENABLE, CTRL.MANUAL for the state
     - sequencer edge u
     - edge e + 1
   * - MANUAL, CTRL.MANUAL for the unit controls
     - cycle c, from the sequencer's copy of cycle c - 1
     - cycle e + 1
   * - CFG_MON: SNR_EN, SNR_LOG2
     - cycle b + 27, with the sums of block b
     - block e - 27
   * - CFG_MON: PRBS_EN
     - bit word b in cycle b + 25
     - bit word e - 25
   * - CFG_MON: PRBS_THRESHOLD
     - bit word b in cycle b + 26
     - bit word e - 26
   * - HIST_CTRL.RUN, HIST_LEN
     - histogram edge of each sample, y-block b in cycle b + 5
     - y-block e - 5
   * - HIST_ADDR
     - the cycle in which a HIST_DATA read is requested
     - the next HIST_DATA read

Loop fields (gains, step sizes, freeze, bounds) act between two updates, and
the loop state is whole at every edge, so the order of a write and an update
is free. Every count that a threshold judges (AGC_MAG, LOS_MAG, TRANS_MIN,
ERR_THRESHOLD) is made with one value. The sequencer's limits are compared
with >= or <=, so a limit lowered below a running count or timer acts at the
next edge, window end or dwell end and is never passed over: a state whose
timer is already past a new timeout times out at edge e + 1. Bounds with LO above HI
give HI. An update limits every written coefficient, so a coefficient left
outside its bounds by a LOAD or a bound change is pulled in, and counted as a
clip, by the next update.

erx_ffe
-------

Equalizer
~~~~~~~~~

With main-cursor position m (2..5), y for symbol k is

.. code-block:: text

   acc(k) = sum over j = 0..15 of c_j · x(k + m - j)        (21 bits, exact)
   y(k)   = sat(round(acc(k) / 2^7), -256, 255)

so tap m weighs the sample of symbol k, taps below m are pre-cursor taps and
taps above are post-cursor taps. The FFE forms y-block b, which is y(k) for the
NSYM symbols of block b, in the cycle after ADC word b + 1 is captured, so the
whole block uses one coefficient version (A[b]). Products are 7 × 10 bits, the
sum is exact, and the rounding and saturation above is the only loss of
precision. Each saturated symbol of a valid y-block counts one FFE saturation
event. The main-cursor position is static (see erx_seq). Each group of 16
symbols keeps a registered copy of it to bound the fan-out, so y-block b uses
the value that ``seq_main_cursor`` had in cycle b, one cycle before its
products are formed. The difference shows only while the sequencer is idle.

Slicer
~~~~~~

The slicer decides each symbol after cancelling the first post-cursor of the
1 + αD target:

.. code-block:: text

   AL_i  = round(α · L_i / 2^6)                 i = 0..3, 9 bits
   d(k)  = [y(k) >= T_0 + AL_p] + [y(k) >= T_1 + AL_p] + [y(k) >= T_2 + AL_p]
   u(k)  = y(k) - AL_p                          10 bits, no saturation

where p = d(k - 1) and the comparisons are made at 10 bits. The sum of the
three comparisons is the decision index, so unsorted thresholds still give a
defined result. With α = 0 this is a plain three-threshold slicer on y.

Each symbol first compares y against all twelve values T_j + AL_p, which gives
a map from the previous decision to the current one. A parallel prefix of
these 4-to-4 maps resolves the block against the last decision of block b - 1,
which is the only state carried between cycles together with the last u. The
carry into block b is the last decision and u of y-block b - 1 when that block
was valid, and decision 0 with u = 0 otherwise. It resets to decision 0 and
u = 0.

erx_cdr
-------

Phase detector
~~~~~~~~~~~~~~

The type-A Mueller-Muller detector sums over the block, with decision levels
a = 2d - 3:

.. code-block:: text

   z_pd  = sum over k in block b of u(k) · a(k-1) - u(k-1) · a(k)
   trans = number of k in block b with d(k) != d(k-1)

where k - 1 of the first symbol is the last symbol of block b - 1. z_pd fits 20
bits at NSYM = 128 and never clips. The sum is zero on a run of one level.

The pin holds the loop at the phase where the first pre-cursor tap c_(m-1)
equals a programmed target. It is added once per transition:

.. code-block:: text

   e_pin = c_(m-1) - TA                               11 bits
   q     = 0 if abs(e_pin) <= PIN_DEADBAND, else e_pin
   v     = sat(q · 2^PIN_SHIFT, -16, 16)
   z     = z_pd + trans · v                 if the pin is applied
   z     = z_pd                             otherwise

The pin is active when CTRL.PIN_EN is set, the tap group adapts (erx_seq) and
c_(m-1) can move: it is not frozen, the adaptation is not held, and c_(m-1)
equals neither the LO nor the HI field of its BOUND register as stored, also
when LO is above HI. erx_adapt forms the condition of cycle b from its own
registers. PIN_EN, ADAPT_HOLD, the sequencer's tap enable and hold, m,
FREEZE[m - 1] and the two bound fields of tap m - 1 are taken as they stood
in cycle b - 1, and c_(m-1) of that m is read from A[b]:

.. code-block:: text

   k      = m(b - 1) - 1
   gate   = PIN_EN and seq_tap_en and not seq_hold and not ADAPT_HOLD
            and not FREEZE[k]                          all of cycle b - 1
   active(b) = gate and c_k(A[b]) != LO_k(b - 1) and c_k(A[b]) != HI_k(b - 1)

The condition is clear in the cycle after an edge at which either reset acts
on erx_adapt. So the pin stops in the first cycle whose A[b] holds c_(m-1)
at a bound, while a change of the tap enable, the hold, PIN_EN, ADAPT_HOLD,
FREEZE, m or a bound reaches it one cycle after the change. The pin is
applied in a cycle in which it is active and the bank was not loaded at the
edge that began the cycle (the bank epoch equals that of the cycle before).
The condition, c_(m-1) of the CDR's m, TA and CFG_PIN of cycle b travel with
block b. A positive z means the
sampling instant is early, so the code increases.

TA is the applied target, a 10-bit signed register that the CDR moves towards
PIN_TARGET, with a 7-bit slew count S. At each edge, from the values of the
cycle before it:

.. code-block:: text

   not applied:  TA  = c_(m-1)
                 S   = 0
   applied:      TA' = c_(m-1) limited to the range from TA to PIN_TARGET
                 S   = (S + 1) mod 128
                 TA  = TA' + sgn(PIN_TARGET - TA')   if S is now 0, else TA'

Both reset to 0 under either reset. So the pin starts from the c_(m-1) of the
bank it finds, after a restart, a loss of signal or a LOAD, and TA follows
c_(m-1) whenever the taps move it towards PIN_TARGET of their own accord, so
the pin never pulls against them. Otherwise TA walks one step every 128
cycles, slowly enough for the taps to follow the phase that the pin moves,
and PIN_TARGET may be written in one step at any time. After a restart on the
14 dB test channel, with the preset c_(m-1) at -126 and PIN_TARGET at -40, the
taps follow TA at its own rate and the sampling phase moves by 0.3 to 0.4 UI
over 9,000 to 12,000 cycles of TRACK while the integral stays at the learned
frequency.

The bound of 16 keeps the pin below the detector's own reach. With the fixed
taps of the three test channels the detector gives 1.6 to 2.3 per transition
and code of phase error at the lock point, so a full pin moves the balance
point of the loop by 7 to 10 codes, inside the linear part of its curve.

PIN_TARGET is a tap value, so it holds for the gain at which it was
computed. With the VGA held in TRACK, a change of the channel gain by 1%
scales c_(m-1) by 1%, and the pin then moves the phase by 0.13 to 0.29 codes
on the three test channels (float MMSE at the best phase: c_(m-1) of -16 to
-67 with a slope of 1.2 to 2.3 per code). The deadband of 1 absorbs a change
of 1.5% on the 20 dB channel. Firmware that sees the main tap move by more
than 2% from its value when PIN_TARGET was computed writes PIN_TARGET · c_m /
c_m,ref again, which bounds the phase shift to 0.6 codes. We do not pin the
ratio of c_(m-1) to c_m in hardware. It needs a multiply in the pin stage,
and 4 codes of phase cost at most 0.02 dB of SNR on the test channels.

The pin stays in z, so it reaches the integral as well as P. With the pin in
P alone the integral settles only where the mean of z_pd is zero, whatever
the pin, and the pin would no longer choose the sampling phase. With the pin
in both paths, a bounded v that the detector can balance leaves the integral
at the learned frequency.

Loop filter
~~~~~~~~~~~

The filter works in units of 2^-10 code. With the proportional gain Kp and
integral gain Ki of the current gain set:

.. code-block:: text

   P      = z >>> Kp                 if the proportional path is open, else 0
   inc_r  = P + (I >>> 8) + SLEW · 2^10
   inc    = sat(inc_r, -8192, 8192)                 (CDR step clamp event)
   PHI    = (PHI + inc) mod 2^17
   code   = PHI[16:10]

   dI     = z >>> Ki
   I      = sat(I + dI, -1835008, 1835008)          (integral bound event)
            only if the integral path integrates and not
            (inc_r > 8192 and dI > 0) and not (inc_r < -8192 and dI < 0)

SLEW is the slew of the sequencer's Centre step (``seq_slew``, 0, 1, 2 or 4
codes per cycle, 0 outside that step). It goes through the same clamp, so the
code never moves by more than 8 in a cycle, and the integral, which
holds at most 7 codes per cycle, leaves one code of headroom below the clamp.
The integral never integrates towards a bound while the step is clamped in
that direction. One clamp event is counted per clamped cycle, and one bound
event per cycle in which the integral update was limited.

The proportional path is open, and the integral path may integrate, only on a
valid block with trans >= TRANS_MIN while the CDR runs. On every other block
(invalid, too few transitions, frozen) P is 0 and I holds, so the phase keeps
moving at the learned frequency I >>> 8. In first-order operation the integral
path never integrates, and I keeps its value. A load of I from the sequencer
(restart or frequency acquisition) takes priority over integration in its cycle.

The loop computes inc from the registered P and I, so the phase addition and
the integral update happen at the same edge. The sequencer's phase variance
uses P of every cycle.

Stability
~~~~~~~~~

The outside devices (phase interpolator and ADC) may add a latency L_ext of 0
to 6 cycles: the ADC word captured at edge e was sampled with the code the
lane held in cycle e - 1 - L_ext. The loop delay from capture to a sampled
phase change is then 10 + L_ext cycles. Firmware writes L_ext into
CFG_CENTRE.L_EXT, which the Centre step of CDR_COARSE needs to bin the error
counts by the phase that sampled them.

The detector gain is the mean z_pd per code of phase error at the lock point.
At NSYM = 128 on the 14 dB test channel, with adapted taps at the best phase,
it is about 130 to 170 (from the error transfer measured in jitter_14db). We
call 130 the nominal gain. With the fixed taps of the test channels at the
pulse peak it is higher, 150 to 220 (the CDR bench's nominal). The
proportional path corrects gain · 2^-Kp / 2^10 codes per code of error in
every cycle.

The acquisition gains at reset (Kp = 2, Ki = 2) share the proportional gain
of the tracking set, so the margins of the table below hold for them too,
less the phase of the integral zero. That zero sits near 260 kHz and takes
about 7° at the nominal crossover. At NSYM = 128 this set pulls in a
frequency error of 0.2 code per cycle within about 300 cycles and 0.4 within
about 1,000, about twice the range of Kp = 3, Ki = 4, so a measured offset
with an error of a few counts is well inside the pull-in range.

The tracking gains at reset (Kp = 2, Ki = 6) are the largest power-of-two
gains that stay stable with the full loop delay. Sinusoidal jitter of 0.2 UI
peak-to-peak is 0.071 UI rms, so meeting 0.03 UI needs an error transfer near
0.4 at 1 MHz and a crossover near 3 MHz. The integral zero sits near 16 kHz
and costs almost no phase. The linearized loop (proportional and integral
path, delay 10 + L_ext cycles) gives:

.. list-table::
   :header-rows: 1

   * - Kp, Ki
     - L_ext
     - Detector gain
     - Crossover
     - Phase margin
     - Gain margin
     - Error transfer at 1 MHz
   * - 2, 6
     - 0
     - nominal
     - 2.1 MHz
     - 72°
     - 14.3 dB
     - 0.46
   * - 2, 6
     - 6
     - × 0.5
     - 1.0 MHz
     - 75°
     - 16.1 dB
     - 0.80
   * - 2, 6
     - 6
     - nominal
     - 2.1 MHz
     - 61°
     - 10.1 dB
     - 0.48
   * - 2, 6
     - 6
     - × 2
     - 4.2 MHz
     - 33°
     - 4.0 dB
     - 0.25
   * - 1, 6
     - 6
     - nominal
     - 4.2 MHz
     - 33°
     - 4.1 dB
     - 0.25

The tracking gains hold for half to twice the nominal detector gain at
L_ext = 6, with a phase margin of 61° at nominal gain. The next gain step
(Kp = 1) has 33° of margin at L_ext = 6 and loses lock there. In TRACK the
taps keep y at the target unit U, so the detector gain changes only with the
shape of the equalized pulse.

The requirement's jitter alone gives an rms error of 0.071 · abs(E(1 MHz)),
so the 0.03 UI target needs abs(E) <= 0.42 before noise and static error. At
nominal gain the analysis gives 0.48 (0.034 UI), and at half gain 0.80
(0.057 UI). The measured transfer of 0.37 to 0.38 is that of a detector gain
of about 166, where the loop gives 0.026 UI and the measurement 0.028 UI,
which leaves about 0.009 UI rms for noise and static error. We therefore
state the detector-gain range that the lane supports at NSYM = 128 with the
reset tracking gains:

.. list-table::
   :header-rows: 1

   * - Detector gain per code
     - L_ext = 0
     - L_ext = 6
   * - Jitter target met (abs(E) <= 0.40, with 0.009 UI of other error)
     - 150 and above
     - 156 and above
   * - Phase margin of at least 30°
     - up to 450
     - up to 276
   * - Loop stable (gain margin above 0 dB)
     - up to 672
     - up to 412

So the jitter target holds for a detector gain of 156 to 276 at L_ext = 6,
and the measured lane sits 6% above the lower end. A gain below 156 keeps
lock but misses the jitter target. A proportional step of 1.5 times Kp = 2
(z >>> 2 plus z >>> 3) was analysed and is not taken:

.. list-table::
   :header-rows: 1

   * - Kp
     - L_ext
     - Detector gain
     - Crossover
     - Phase margin
     - Gain margin
     - Error transfer at 1 MHz
   * - 1.5 step
     - 6
     - × 0.5
     - 1.6 MHz
     - 68°
     - 12.6 dB
     - 0.61
   * - 1.5 step
     - 6
     - nominal
     - 3.1 MHz
     - 48°
     - 6.6 dB
     - 0.33
   * - 1.5 step
     - 6
     - × 1.41
     - 4.4 MHz
     - 30°
     - 3.6 dB
     - 0.23

It meets the jitter target from a gain of 104, but its phase margin falls to
30° at 184 and it loses lock at 275, so the measured gain of 166 would sit at
35° of margin, and the fixed-tap gain of 216 on the 14 dB channel would be
close to the limit. The supported range would shrink to 104 to 184, a factor
of 1.8 as with Kp = 2, moved down. We keep Kp = 2.

The gains in CFG_CDR are set for NSYM = 128. A build at smaller NSYM sums
fewer symbols per block, so its detector gain per block falls by 128/NSYM and
its gains must be raised by log2(128/NSYM). At NSYM = 16 that asks for
KP_TRK = -1, which the field cannot hold. The nearest value, 0, halves the
proportional gain, so tracking and jitter figures at NSYM = 16 do not stand
for the product loop.

erx_mlse
--------

Branch metrics
~~~~~~~~~~~~~~

The trellis state is the previous symbol. With p the previous and c the
current symbol index, the expected levels carry two fraction bits:

.. code-block:: text

   L4_i     = acc(L_i) >>> 5                         11 bits, 1/4 y units
   AL4_p    = (α · L4_p + 32) >>> 6                  11 bits
   E4(p, c) = L4_c + AL4_p                           12 bits
   e4(k)    = 4 · y(k) - E4(p, c)                    13 bits
   BM(k, p, c) = min(63, e4(k)^2 >>> 10)             square 24 bits

L4_i is bits [15:5] of the level's 16-bit accumulator, the 9-bit level and the
two accumulator bits below it, so the five lowest bits are dropped without
rounding. The product α · L4_p is exact in 17 bits. AL4_p adds 32 and shifts
right by 6 with the sign, so halves round towards plus infinity. This is the
only rounding in E4, and no term saturates. The widths hold for every
accumulator value and every α up to 63.

The same E4(p, c) of a bank is used by the branch metrics, by the detection
error and level updates of erx_adapt and by the SNR sums. A level that toggles
between neighbouring whole codes therefore moves E4 by one quarter of a y LSB
and not by a whole one.

The shift B = 10 sets the metric scale for U = 32, the recommended target
unit, where the distance 2U between adjacent levels maps to 64. Because e4 is
in quarter units, e4^2 · 2^-10 equals (y - E)^2 · 2^-6 with E = E4 / 4. U is
limited to 40 so that 3U·(1 + 0.75) = 210 and a noise margin fit the 9-bit y.

A metric exceeds 63 before the limit exactly when abs(e4) >= 256, so only the
low 8 bits of the magnitude are squared, a 16-bit square of which bits [15:10]
are the metric. A symbol of a valid y-block whose sixteen metrics all exceed 63
before the limit counts one branch-metric saturation event.

The bank A[b] of block b is read in cycle b. Its α and its four L4_i are
delayed to cycle b + 4, where AL4 and E4 are formed and registered, with one
register copy per group of 16 symbols. The metrics of y-block b are formed in
cycle b + 5 and registered at edge b + 6. They are kept in a delay line until
the last window that reads them.

Windows
~~~~~~~

Each cycle the MLSE decides NWIN segments of SEG symbols. Window w of block b
decides symbols b·NSYM + SEG·w .. + SEG - 1 and runs over STEPS symbols
starting at symbol k0 = b·NSYM + SEG·w - LEAD, so it reads y-blocks b - WLO to
b + WLO. It takes two steps per stage, and each stage needs its two symbols'
metrics only when it runs, so a window can start before all of its lead-out
has arrived. Its decisions appear in cycle b + 25 in every build.

Step s (0..STEPS-1) processes symbol k0 + s. Before step 0 every path metric
is 0. In each step, for every state c:

.. code-block:: text

   cand(p)  = (PM(p) + BM(k0 + s, p, c)) mod 256          p = 0..3
   p*(c)    = the p with cand(p) <= cand(q) for every q, lowest p on a tie
   PM'(c)   = cand(p*(c))

where a <= b in the modulo order means ((b - a) mod 256) < 128. Six pairwise
comparisons run in parallel.

The bound of 63 makes the 8-bit modulo order exact. All path metrics start
at 0, so their spread is 0 before step 0. If the spread is at most 63 before
a step, every candidate cand(p) = PM(p) + BM lies between min PM and
min PM + 63 + 63, so any two candidates differ by at most 126 < 128 and the
modulo comparison orders them as the true sums would. The survivor of state c
is at most its candidate from the state with the smallest metric, which is
at most min PM + 63, and it is at least min PM. So the spread after the step
is again at most 63.

Survivors are register-exchange over the SEG segment decisions, 2·SEG bits per
state:

- lead-in steps (s < LEAD) update metrics only, and survivors stay zero;
- segment steps (LEAD <= s < LEAD + SEG) set SR'(c) = SR(p*(c)) with slot
  s - LEAD replaced by c;
- lead-out steps set SR'(c) = SR(p*(c)).

After the last step the state with the smallest path metric (same modulo
order, lowest index on a tie) supplies the segment.

Output
~~~~~~

Decisions are Gray-coded: symbol index 0, 1, 2, 3 (levels -3, -1, +1, +3)
gives the bit pairs 00, 01, 11, 10. Bus bit 2i is the first bit (the MSB of
the pair) of symbol i and bus bit 2i + 1 the second, so bus bit j is the j-th
bit in transmission order.

erx_adapt
---------

Decisions, decimation and errors
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The adaptation of block b happens in cycles b + 25 to b + 28. Its decisions
a(n) are the MLSE decisions in MLSE decision mode, and the slicer decisions
delayed to cycle b + 25 otherwise. The decision before the first symbol of the
block is the last one of block b - 1 from the same source. The y values and
ADC sample signs are delayed to match.

A 6-bit counter OFF, reset by either reset, increments every cycle. The block
whose decisions arrive in cycle c adapts at the positions i (0..NSYM-1) with
i mod D = OFF mod D, where D is the decimation of block b (8, 16, 32 or 64). So every
slice is visited and each block contributes NSYM / D positions (at NSYM < D,
one position in some blocks and none in others).

At each such position n, with a = 2d - 3 and U the target unit:

.. code-block:: text

   t(n)   = U · a(n) + round(α · U · a(n-1) / 2^6)
   e(n)   = y(n) - t(n)                                 FFE and α error
   e4(n)  = 4 · y(n) - E4(d(n-1), d(n))                 detection error

α, L4 and E4 are those of A[b], formed as in erx_mlse, and m and U those of
block b. The detection error e_m(n) of the updates is e4(n) / 4, and only its
sign is used, so it is read as sgn(e4(n)). The error count compares abs(e4(n))
with 4 · ERR_THRESHOLD. The SNR sums square e4 and E4 directly.

The bank A[b] is delayed to cycle b + 23, where AL4 and E4 are formed and
registered, and E4^2 is formed in cycle b + 24. In cycle b + 25 the decisions
of each position select its E4 and E4^2 and e4 is formed, and both are
registered at edge b + 26.

Updates
~~~~~~~

The adaptation of a valid block b writes the bank at edge b + 28. With the
step exponents μ of the current gain set, each enabled and unfrozen
coefficient moves as follows, summed over the positions n of the block:

.. code-block:: text

   acc(c_j) -= 2^μ_tap   · sum sgn(e(n)) · sgn(x(n + m - j))
   acc(α)   += 2^μ_alpha · sum sgn(e(n)) · sgn(a(n-1))
   acc(L_i) += 2^μ_level · sum over n with d(n) = i of sgn(e4(n))
   acc(T_j) += 2^μ_thr   · sgn(((L_j + L_(j+1)) >>> 1) - T_j)

x(n + m - j) is the captured ADC sample. The threshold rule uses the level and
threshold fields of the bank as it stands before the write, so a threshold
moves one step towards the midpoint of its two levels on every adapted block.
Each result is limited to the coefficient's bounds. Every coefficient whose
result was limited counts one coefficient-clip event.

Three CFG_MU bits narrow the tap and α steps below one accumulator LSB per
position once the tracking gain set has been used for a while. A 15-bit
counter V, cleared by either reset, counts the bank edges that use the
tracking gain set. It saturates at 16,384 and clears at every edge that uses
the acquisition gain set. An edge applies the bits only if V is 16,384 when
the edge begins and the edge itself uses the tracking gain set:

- TAP_VOTE_TRK replaces each tap's block sum by its sign, so a tap moves by
  at most 2^μ_tap per block.
- ALPHA_VOTE_TRK does the same for α, and an α result whose coefficient field
  differs from the field before the write is written as that new field with
  fraction 512, the middle of the code.
- ALPHA_SLOW_TRK lets α take part only in the update of a block whose
  offset OFF is 0, one block in 64. On the other blocks α keeps its value
  and counts no clip event.

.. code-block:: text

   TAP_VOTE_TRK:    acc(c_j) -= 2^μ_tap · sgn(sum sgn(e(n)) · sgn(x(n + m - j)))
   ALPHA_VOTE_TRK:  r        = acc(α) + 2^μ_alpha · sgn(sum sgn(e(n)) · sgn(a(n-1)))
                    r'       = r limited to the bounds of α
                    acc(α)   = r'                              if r'[15:10] = acc(α)[15:10]
                    acc(α)   = r'[15:10] · 2^10 + 512          otherwise

The sum of a block spreads NSYM / D positions, whose sign products are
mostly independent, so the vote keeps the mean pull of a block but cuts its
variance by about NSYM / D. At NSYM = 128 and D = 16 this halves the rms
dither of the taps about their mean. α toggles between neighbouring codes
when its optimum lies between them. The taps are far slower and settle at
the mean α, so E4 then misses y by up to U/64 · abs(a(n-1)) at either code,
about 0.3 dB on the 8 dB test channel for 10% of the time at the other code.
The centring makes α cross half a code of net pull before it can return.
With the vote alone the pull near the optimum still carried α across half a
code in 2,000 to 4,000 cycles on the 20 dB test channel. At one block in 64 that
takes more than 100,000 cycles, so α keeps one code through a measurement
and still follows a change of the channel code by code, at up to one code
per 65,536 cycles at μ_alpha = 0. The bits have no effect with the
acquisition gain set, and the threshold and level rules do not change.

The votes also slow the taps when they must follow the phase. In the model a
voted c_(m-1) moves about 4 LSB per 1,000 cycles (``dv/model/snr_budget.py
--follow``), half the rate at which the pin's applied target walks, against a
settling within 1,400 cycles for the plain sums. The delay of 16,384 edges
lets the taps follow the pin's ramp after a restart (86 steps of c_(m-1) in about 11,000
cycles on the 14 dB test channel) and lets α settle at the plain tracking
steps before the votes hold it.

A coefficient does not move when its freeze bit is set, when the global hold
is set (CTRL.ADAPT_HOLD or the sequencer's hold), when its group is disabled,
or when the block is not valid.

The tap, α and level sums leave out every position whose tap span holds
samples of one sign only. A position n takes part in them only if
sgn x(n + m - j) is +1 for some j and -1 for another j in 0..15. On a run of
one level every sample of the span has the sign of the level while the error
keeps the bias of the run, so these terms would walk the taps in the DC
direction and pull α and the level towards the run. The span covers the whole
reach of the taps and, because m >= 2, also x(n - 1), so the rule gives the
taps their transitions, α symbols of both signs around a(n - 1) and each level
a neighbourhood that is more than its own symbol.

The sample signs alone miss a run whose samples sit near zero, as with a DC
or slice offset comparable to the inner level, where a run of ±1 shows both
signs. The tap, α and level sums of a block are therefore also left out when
the block's decisions hold one level only. These are the NSYM + 1 decisions
a(n) of the block and the one before its first symbol, from the source that
the adaptation of the block uses. The threshold rule, the error count and the
SNR sums use every position.

Step sizes
~~~~~~~~~~

A tap, α or level step is 2^μ times a sum over the NSYM / D positions of a
block, so at one μ these coefficients move eight times as far per cycle at
NSYM = 128 as at NSYM = 16. The threshold rule moves once per block and does
not scale. The reset values of CFG_MU are set for NSYM = 128, like those of
CFG_CDR. A build at smaller NSYM must raise MU_ALPHA_ACQ and MU_LEVEL_ACQ by
log2(128 / NSYM) to adapt at the same rate per cycle. MU_TAP_ACQ is raised by
one less, because it cannot go below 0 at NSYM = 128, so the taps of the
product acquire twice as fast per cycle as those of a build at NSYM = 16 with
its tap step of 2. The testbench writes 0x20204442 at NSYM = 16, the
acquisition half with which the main suite was tuned and the tracking half
without the votes of Updates. Raising the tap step to 3 there instead
failed acq_20db_p125 (CDR lock 9,455 cycles) and acq_sj_14db_m200 (one retry)
on the RTL before the Centre step.

The acquisition steps must keep the loop speeds in their order (CDR, then
FFE and α, then the pin) at NSYM = 128. The Mueller-Muller detector reads a
step of c_(m-1), c_(m+1) or α as a phase error, because each moves the
balance point of its curve. With the earlier acquisition steps (CFG_MU
0x20204442) a tap could move one LSB per cycle, α one code in four cycles and
a level two LSB per cycle. In MLSE on the 8 and 14 dB test channels at
NSYM = 128 the CDR, α, the levels and c_(m±1) then settle into a limit cycle
of about 500 cycles: α swings between 12 and 20, c_(m+1) by 25 LSB and the
sampling phase by 0.25 UI. Every MLSE window fails its phase variance
(524,472 to 965,297 against PV_MAX = 524,288 on the RTL and the model), MLSE times out and the lane
restarts after a passed confirm. On the 20 dB channel the same dither leaves
4% of the decimated positions above ERR_THRESHOLD when the MLSE window
passes, and the first TRACK window still carries symbol errors.

The acquisition steps at reset are therefore MU_TAP_ACQ = 0, MU_ALPHA_ACQ = 1
and MU_LEVEL_ACQ = 1, one eighth of the earlier rate for α and the levels
and one quarter for the taps, and MU_THR_ACQ stays 4 (0x4110 in the low half
of CFG_MU). With them the phase variance of the FFE_SLICER and MLSE windows falls to
2,500 to 9,000 without jitter (about 58,000 with 0.2 UIpp of SJ), the MLSE
window that raises lock counts 0 to 4 errors, and no symbol error follows
lock, on the same points run on the bit-true lane closed over the device
models (``dv/model/lane_loop.py``). The tracking half of CFG_MU belongs to
the SNR budget (see Updates). PV_MAX and the acquisition gains of the CDR,
which FFE_SLICER and MLSE keep, are left as they are, because with these
steps the same windows read 60 to 200 times below PV_MAX, and 9 times
below it with 0.2 UIpp of SJ.

LOAD, CAPTURE and collisions
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- A software LOAD requested in cycle c copies the shadow bank as it is in
  cycle c into A at edge c + 1.
- An automatic LOAD from the sequencer in cycle c copies the committed bank as
  it is in cycle c. The committed bank is a copy of the shadow bank that
  follows it with one cycle of delay while CTRL.SHADOW_EDIT is clear and holds
  while it is set. Automatic LOADs never wait.
- When both LOADs fall in one cycle the software LOAD is taken.
- A sequencer transition decided in the cycle of a software LOAD request
  makes no automatic LOAD, although that LOAD would fall one cycle later. So
  after CMD.RESTART and CMD.LOAD in one write the shadow bank stays in A.
- A LOAD overrides an update at the same edge. Updates that would be written at
  the 27 edges after a LOAD are discarded, because they were computed from
  blocks that used a bank from before it. An overridden or discarded update
  counts no coefficient-clip event, whatever its result would have been.
- A CAPTURE requested in cycle c copies A as it is in cycle c into the
  snapshot bank at edge c + 1, so it never includes an update or LOAD written
  at that edge.
- A LOAD and a CAPTURE requested together give a snapshot of the bank from
  before the LOAD.
- An APB write to the shadow bank in cycle c is seen by a LOAD requested in
  a later cycle only.

AGC
~~~

The AGC judges the gain over frames of 128 samples, so its loop gain, settle
time and count noise per symbol are the same in every build. A frame is
FRAME = 128 / NSYM consecutive evaluated blocks (one block at NSYM = 128, 8 at
NSYM = 16). Slicer block b is evaluated in cycle b + 7 if it is valid and the
AGC runs. Per ADC word b the AGC counts the samples with abs(x) >= AGC_MAG, and
the frame count is the sum of these counts over the blocks of the frame. When
an evaluated block completes a frame, the AGC compares the frame count with
AGC_TARGET and updates the integrator at edge b + 8:

.. code-block:: text

   G = sat(G - 2^μ_agc · sgn(count - AGC_TARGET), 0, 65535)   (AGC limit event)
   vga_code = G[15:10]

AGC_TARGET and AGC_TOL are therefore counts per 128 samples at every NSYM.
A block that is not valid leaves the partial frame as it is. In every cycle in
which the AGC does not run, and at either reset, the partial frame is
discarded, so the first frame after a stop starts with the next evaluated
block.

Every block of a frame is counted with one AGC_MAG. A frame takes the AGC_MAG
that its first block was counted with, and an evaluated block counted with
another value discards the partial frame and starts a new frame. So a write
of AGC_MAG delays the next comparison by at most one frame (at NSYM < 128),
and no comparison mixes two thresholds.

Outside the sequencer's AGC state (and in manual mode when its level hold is
enabled) the AGC holds on frames whose slicer decisions lack an inner level
(1 or 2) or an outer level (0 or 3), so a long run of one level does not walk
the gain. The comparison is still made and reported. In the AGC state the
magnitude count alone drives the gain, because a wrong starting gain can give
frames with inner levels only. G resets to AGC_INIT · 2^10.

Signal detection and statistics
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Per ADC word b the unit also counts the samples with abs(x) >= LOS_MAG. The word
has signal if it is valid and that count is at least LOS_MIN. This flag
reaches the sequencer in cycle b + 2.

For every valid adapted block it reports in cycle b + 27:

- the error count, the number of positions with abs(e4(n)) > 4 · ERR_THRESHOLD;
- the SNR sums, sum e4(n)^2 and sum E4(d(n-1), d(n))^2 over the positions,
  exact in 28 bits each, and the number of positions.

erx_seq
-------

States
~~~~~~

The sequencer runs acquisition in this order, with lock asserted only in
TRACK:

.. list-table::
   :header-rows: 1

   * - State
     - Code
     - CDR
     - AGC
     - Taps
     - α
     - Levels, thresholds
     - Decisions
   * - IDLE
     - 0
     - frozen
     - hold
     - hold
     - hold
     - hold
     - slicer
   * - SIGNAL_DETECT
     - 1
     - frozen
     - hold
     - hold
     - hold
     - hold
     - slicer
   * - AGC
     - 2
     - frozen
     - count only
     - hold
     - hold
     - hold
     - slicer
   * - CDR_COARSE
     - 3
     - measure with the loop open, centre with the loop open and slewing, then second order at the acquisition gains
     - with level hold
     - hold
     - hold
     - hold
     - slicer
   * - FFE_SLICER
     - 4
     - second order, acquisition gains
     - with level hold
     - acquisition μ
     - hold
     - acquisition μ
     - slicer
   * - MLSE
     - 5
     - second order, acquisition gains
     - with level hold
     - acquisition μ
     - acquisition μ
     - acquisition μ
     - MLSE
   * - TRACK
     - 6
     - second order, tracking gains
     - hold
     - tracking μ
     - tracking μ
     - tracking μ
     - MLSE
   * - LOS_HOLD
     - 7
     - frozen
     - hold
     - hold
     - hold
     - hold
     - MLSE

In FFE_SLICER α stays at its preset (0 unless software presets another value).
The VGA code holds in TRACK, because each 0.25 dB step of the AGC changes the
gain by 3% and the taps and levels, at their tracking steps, would chase it.
The taps correct slow changes of the gain from then on.
A frozen CDR has P = 0 and a holding integral, so the phase keeps moving at the
held frequency. The sequencer's hold is set in every state whose column says
hold for all coefficient groups.

The sequencer keeps registered copies of CTRL.MANUAL and MANUAL, taken at
every edge, so in cycle c each copy holds the register as it stood in cycle
c - 1. ``rst_n`` clears both copies, and the soft reset leaves them following
the registers. In cycle c the unit controls come from the copy of MANUAL
when the copy of CTRL.MANUAL is set, and from this table for the state of
cycle c otherwise. The sequencer's hold is clear while the copy of
CTRL.MANUAL is set, so the group enables of MANUAL decide alone.

The state goes to IDLE at the edge after CTRL.MANUAL is set and stays there
while it is set, and lock falls with it. A CTRL.MANUAL set at edge e
therefore moves the controls to MANUAL at edge e + 1, the same edge at which
the state goes to IDLE and lock falls, and in cycle e the controls still
follow the state of cycle e. A MANUAL write at edge e reaches the controls
at edge e + 1. A CTRL.MANUAL cleared at edge e leaves the controls on MANUAL
through cycle e, and from edge e + 1 they follow the table. The copy of
CTRL.MANUAL is set only in cycles whose state is IDLE, so the slew of
CDR_COARSE is always 0 while it is set.

Static configuration
~~~~~~~~~~~~~~~~~~~~

The main-cursor position m, the decimation D and the target unit U are copied
from CFG_FFE at every edge in IDLE and held in every other state, so outside
manual mode they change only while the sequencer is idle. Block b carries the
copy of cycle b, like its bank: the FFE, the pin and the adaptation of block
b all use it. In manual mode, which stays in IDLE, a CFG_FFE write at edge e
therefore changes m, D and U from block e + 1 on, and no block sees two
values.

Windows and metrics
~~~~~~~~~~~~~~~~~~~

The sequencer judges the loops of FFE_SLICER, MLSE and TRACK over windows of
L cycles:

.. code-block:: text

   L = 2^(LOCK_WIN + 6)          in FFE_SLICER and TRACK
   L = 2^(LOCK_WIN + 6 + X)      in MLSE,  X = max(DECIMATION - 1, 0)

X is 0 at 1 in 8 and 1 in 16, 1 at 1 in 32 and 2 at 1 in 64. DECIMATION is
the sequencer's own copy (see Static configuration), which loads only in
IDLE. A CFG_FFE write outside IDLE therefore changes neither the MLSE window
nor the MLSE timeout until the state next passes through IDLE. A restart
goes to SIGNAL_DETECT and keeps the copy. The window counter restarts on
every state change. Over a window it sums:

- the error counts reported by erx_adapt;
- the phase variance, sum of min(abs(P) >> 4, 255)^2, P being the
  proportional step of erx_cdr;
- the net step, the signed sum of P;
- the quiet count, the number of edges at which the block that erx_cdr
  presents (``cdr_z_valid`` and ``trans`` of block b in cycle b + 8) is
  invalid or has fewer than max(NSYM / 8, 1) transitions.

A window is judged on its first L - 1 edges. The sums take the values of
those edges, and the values seen at the last edge are dropped, so that the
judgement is a pair of registered flags when the window ends. The loop
criteria are:

- the error sum is at most ERR_MAX;
- the phase variance is at most PV_MAX, and in MLSE at most
  min(PV_MAX · 2^X, 2^32 - 1), so that PV_MAX is a limit per
  2^(LOCK_WIN + 6) cycles in every state;
- abs(net step) is at most 48 codes (49,152 in units of 2^-10 code), a
  runaway bound only, because tracked jitter of 0.2 UIpp at 1 MHz moves the
  net step by up to 25 codes in a window while a slow slip can move it less;
- the slip detector below reported no burst at any of those edges.

An error sum that reaches 2^16, or a phase-variance sum that reaches 2^32,
holds from that edge to the end of the window, and the window misses that
criterion. The window count, the quiet count and the net step are wide
enough for the longest window, 2^23 cycles (LOCK_WIN 15 in MLSE at 1 in 64).

A window passes if it meets every loop criterion and its quiet count is
below L / 8, and in MLSE also the alpha criterion below. It fails if it
misses a loop criterion. A window that meets every loop criterion but has a
quiet count of L / 8 or more, or misses the alpha criterion in MLSE, is
refused, which is neither a pass nor a failure.

The quiet count is there because a run of one level satisfies every loop
criterion without showing anything about the loops. On such a run z_pd is 0,
so P is 0, and the adaptation holds, so the error sum, the phase variance and
the net step all stay at 0. A window that passes has therefore seen data in
at least seven eighths of its blocks. On random PAM4 data a block of NSYM
symbols lacks its max(NSYM / 8, 1) transitions with a probability of at most
4^-4 (at NSYM = 4), so ordinary data is never refused in practice.

The alpha criterion holds lock back until α has stopped converging, by
bounding the net change of the α accumulator over an MLSE window. It holds
because a converging α drifts steadily towards its settled value while a
settled one only dithers, and on the test channels an α within 4 codes of
its settled value gives no MLSE error. erx_seq registers ``adp_alpha``, the
α accumulator of the active bank, and ALPHA_SETTLE at its inputs, so a
judged edge u with window count c uses the accumulator A and the bound S of
cycle u - 2:

.. code-block:: text

   AS'      = A                                  if c = 0, else AS
   alpha_ok = S = 0  or  abs(A - AS') <= S << 6

The bound is in units of 64 accumulator LSBs, 1/16 of an α step. AS is 16
bits, and either reset clears it. The two input copies load at every edge,
under the soft reset too, and ``rst_n`` sets them to 0 and to the reset
value of ALPHA_SETTLE. S = 0 turns the criterion off. A frozen, held or
bounded α does not move and passes. A software LOAD of another α that
reaches the input copy by the last judged edge refuses the window. A LOAD
that reaches ``adp_alpha`` later, in the last cycles of the window, is not
seen, and the window is judged on α as it was. The criterion is ignored in
FFE_SLICER, where α holds, and in TRACK, so it never affects loss of lock.

The bound is per window. The taps, α and the levels take at most one step
per adapted position, so the drift of a converging α over a window grows in
proportion to the number of adapted positions in it, L · NSYM / D, and the
dither of a settled one with its square root. A longer LOCK_WIN tells them
apart better. The factor 2^X gives an MLSE window at 1 in 32 and 1 in 64 the
same number of adapted positions as at 1 in 16, so in MLSE the bound and the
error sum measure the same distance from the settled coefficients at each of
these decimations. At 1 in 8 the window keeps the length of 1 in 16 and holds
twice the positions. FFE_SLICER keeps its window, so at 1 in 64 the taps and
levels enter MLSE further from their settled values and converge there
alongside α. On a noisier channel α drifts more slowly at a given distance
from its optimum, so the same bound lets it lock somewhat further from its
settled value. In FFE_SLICER and TRACK the error sum counts L · NSYM / D
positions, so the same ERR_MAX admits a higher share of errored positions at
a higher decimation.

The flags are formed at every judged edge from the sums so far and the
current ERR_MAX, PV_MAX and LOCK_WIN (ALPHA_SETTLE from its copy), so the
judgement is that of the last judged edge. A window that ends in cycle e
after LOCK_WIN changed at edge e never passes, because its flags were formed
with the old LOCK_WIN and its quiet count was compared with the old L / 8.
Only a LOCK_WIN lowered to an L - 1 that the count has already reached ends
a window in this way. Such a window is judged on the edges before its end.
It fails if it missed a loop criterion there, because the loop limits do not
depend on LOCK_WIN, and it is refused otherwise. A LOCK_WIN lowered to an
L - 1 still above the count lets the window run to the new length and be
judged against it.

Two run counters count the consecutive ADC words with and without signal,
saturating at 255. The counters take the flag of ADC word b at edge b + 3.
Signal is detected when the signal run reaches SD_BLOCKS, comparing the
registered run with the SD_BLOCKS of the same cycle. Loss of signal is one
registered flag, LOS, which the state machine, STATUS.LOS (``seq_los``) and
the LOS event all use. It is formed at edge c from the run without signal
of cycle c, that is the run as that edge leaves it, and the LOS_BLOCKS of
cycle c - 1:

.. code-block:: text

   LOS(c) = silence_run(c) >= max(LOS_BLOCKS(c - 1), 1)

A limit of 0 acts as 1 for both flags, so signal and loss of signal are never
asserted together, and neither is asserted while both runs are 0. A state
change caused by word b comes at edge b + 4 at the earliest. The LOS
interrupt event is raised in every cycle c with LOS(c) set and LOS(c - 1)
clear, so a LOS_BLOCKS written at edge e at or below the run raises it in
cycle e + 1, together with STATUS.LOS. Either reset clears both runs, so LOS
is clear in the cycle after the reset edge, and a loss of signal that lasts
through a reset raises the event again when the run reaches LOS_BLOCKS. The
soft reset does not clear the event's copy of LOS(c - 1), so the reset
itself never raises the event. ``rst_n`` clears that copy.

Slip detector
~~~~~~~~~~~~~

A slip is a passage of the sampling phase through the eye closure. There the
decisions flip, the block's count of slicer errors bursts and the detector
sum jumps. erx_cdr reports for every block b, in cycle b + 8:

- ``cdr_err``, the number of symbols k of the block with
  abs(u(k) - U·(2·d(k) - 3)) > ERR_THRESHOLD, U being the target unit;
- ``cdr_pd``, the detector sum z_pd without the pin term.

ERR_THRESHOLD must be below U. At ERR_THRESHOLD >= U only the overshoot of
the outer levels is counted, and on a closed eye no burst may be seen (the
reset value 24 equals U of the 20 dB channel, which then shows none). The
testbench programs ERR_THRESHOLD = floor(3U/4).

The detector runs at every edge of CDR_COARSE, FFE_SLICER, MLSE and TRACK
and holds its registers in every other state. With v, e and z the valid bit,
error count and detector sum present in the cycle before an edge, and F =
ACQ_SMOOTH, each edge computes from the registered values:

.. code-block:: text

   A'    = A + e - ((A + 2^F - 1) >> F)  if v, else A      (16 bits, unsigned)
   Z'    = Z + z - (Z >>> F)             if v, else Z      (28 bits, signed)
   span  = HI - LO
   d     = A - LO                        (signed)
   enter = not B and d >= max(ACQ_SPAN << F, span >> 1)
   leave = B and d < (span >> 2)
   B'    = enter or (B and not leave)
   ZS'   = Z                             if enter, else ZS
   LO'   = min(LO, A),  HI' = max(HI, A)

A is a smoothed error count at 2^F times the block scale, and Z a smoothed
detector sum at the same scale. A decays by the rounded-up share, so a run
of error-free blocks takes it to 0. With a floor it would stop at 2^F - 1,
and on a clean channel, whose LO is 0, a burst would never leave once
HI - LO had fallen below four times that. LO and HI are the lowest and highest A seen
since the detector was last started, and B is the burst flag. LO and HI lag A
by one edge, so d is negative at an edge where A has just fallen below LO. A
burst ends at an edge with leave set, and its sign is

.. code-block:: text

   s = +1 if Z < ZS,  -1 if Z > ZS,  0 if Z = ZS

A burst with a falling detector sum is a phase that moves earlier against the
data, which the integral corrects upwards. A start of the detector, at the
first edge of every measure window, sets A' = e << F and Z' = z << F (0 and 0
if v is clear), LO' = HI' = A', B' = 0 and ZS' = 0. Either reset clears every
register of the detector.

The flag reported to a window at an edge is B'. A window of FFE_SLICER, MLSE
or TRACK fails if that flag is set at any of its judged edges, including a
burst that began in an earlier window. LO and HI are not cleared at a window
or a state change after CDR_COARSE, so a lock window compares against the
lowest error count seen since the last measurement, which adaptation only
lowers.

Transitions
~~~~~~~~~~~

Every state except IDLE and TRACK has a timeout of TIMEOUT · 64 cycles (a
programmed 0 acts as 1), counted from state entry, so a state entered at edge
e times out at edge e + 64·max(TIMEOUT, 1). The AGC state counts its timeout
in AGC frame periods of FRAME = 128 / NSYM cycles instead, because its settle
rule counts frames. It times out at edge e + 64·max(TIMEOUT, 1)·FRAME, so a
TO_AGC value allows the same number of gain steps in every build and the
timeout is unchanged at NSYM = 128. The MLSE state counts its timeout in
units of 2^X cycles, X being that of its window (see Windows and metrics).
It times out at edge e + 64·max(TO_MLSE, 1)·2^X, so a TO_MLSE value allows
the same number of MLSE windows at every decimation. A timeout no longer
than one window, 64·max(TO_MLSE, 1) ≤ 2^(LOCK_WIN + 6), ends the state
before any window can pass, because at equality the timeout and the end of
the first window fall on the same edge and the timeout comes first in the
order below. The same holds for TO_FFE_SLICER. The transitions are checked every cycle in this order
of priority:

1. CTRL.ENABLE clear or CTRL.MANUAL set: go to IDLE.
2. Loss of signal in AGC, CDR_COARSE, FFE_SLICER, MLSE or TRACK: go to
   LOS_HOLD, which drops lock, holds adaptation and freezes the CDR at once.
3. Timeout: restart.
4. The state's own exit:

.. list-table::
   :header-rows: 1

   * - State
     - Exit
   * - IDLE
     - CTRL.ENABLE set: go to SIGNAL_DETECT with an automatic LOAD and a cleared integral
   * - SIGNAL_DETECT
     - signal detected: go to AGC
   * - AGC
     - a block of 32 AGC frame comparisons made in AGC with abs(S - 32 · AGC_TARGET) <= 8 · AGC_TOL, where S is the sum of the frame counts of the block: go to CDR_COARSE at the edge after the one that makes the 32nd comparison
   * - CDR_COARSE
     - a confirm passes (see Frequency acquisition): go to FFE_SLICER
   * - FFE_SLICER
     - a window passes: go to MLSE
   * - MLSE
     - a window passes, the alpha criterion included: go to TRACK
   * - TRACK
     - LOL_COUNT windows fail with no pass between them: restart (loss of lock)
   * - LOS_HOLD
     - signal detected: go to AGC with an automatic LOAD

A window of FFE_SLICER or MLSE that fails or is refused starts the next
window, and the state's timeout bounds the wait. TO_MLSE resets to 256
(16,384 cycles at 1 in 8 and 1 in 16, 32,768 at 1 in 32 and 65,536 at 1 in
64), four times the reset TO_FFE_SLICER, because α must reach its settled
value at the acquisition step before the alpha criterion lets the state
pass. On the 20 dB channel at σ = 0.08 that takes about 4,000 cycles at 1 in
16 and about 20,000 at 1 in 64. In TRACK a passing window clears the run of
failed windows and a failing one extends it, while a refused window leaves
it as it is. So lock holds through a long run of one level, and a lack of
data alone never causes a restart.

The AGC exit holds the mean count of a block within AGC_TOL / 4 of AGC_TARGET.
The edge after the 32nd comparison judges S with the AGC_TARGET and AGC_TOL of
the cycle before that edge, so a target written during a block applies to all
of its counts. A block that fails is dropped, and a comparison made at the
judging edge opens the next block. A write that changes AGC_MAG at edge e also
drops the block, at edge e + 8, where the first comparison that can hold word e
is made. A comparison at that edge opens the next block, so no block mixes two
AGC_MAG values. The block is cleared at every state entry (a restart included)
and by either reset, and only the comparisons made at edges in AGC count. A
comparison at the entry edge itself does not count, so after loss of signal
or a restart the state always judges 32 new frames.

When every block is valid, the comparisons of the AGC state fall at edges
e + FRAME, e + 2·FRAME and so on, so its timeout edge makes the
64·max(TO_AGC, 1)th comparison. The block that this comparison completes
would be judged one edge after the timeout, and the state judges
2·max(TO_AGC, 1) - 1 whole blocks. We keep the AGC timeout on the rule of the
other states rather than moving it two edges later, because the lost block is
one in 128 at the reset TO_AGC.

Single counts are not judged, because the CDR is frozen in AGC. At 200 ppm
the sampling phase slides by 0.026 UI per frame and by 0.82 UI over a block,
and on a sharp pulse the count of one frame follows the phase by more than
AGC_TOL. The mean of the block averages the slide. Its limit is a quarter of
AGC_TOL because a single count of 128 samples varies by about 6 rms with the
data alone, and a limit of AGC_TOL on the mean lets a converging gain exit
several VGA codes short of where it settles.

From a start far above the settled gain at about 100 to 140 ppm, a block
spans about half a UI, and the phase bias of its mean can cancel the count
error of a gain that is still converging. The exit can then come several
codes above the settled code. The rule does not wait for a second passing
block, because at these offsets two consecutive blocks can fail to pass
together for thousands of frames. The AGC keeps running in CDR_COARSE,
FFE_SLICER and MLSE, and the early exit does not lengthen the lock from
CDR_COARSE entry.

A restart goes to SIGNAL_DETECT with an automatic LOAD and a cleared integral,
and counts one retry. The retry counter saturates at 255, and only a reset
clears it. A registered flag REACH is formed at edge c from the count of
cycle c and the RETRY_LIMIT of cycle c - 1:

.. code-block:: text

   REACH(c) = RETRY_LIMIT(c - 1) != 0 and retry_count(c) >= RETRY_LIMIT(c - 1)

The RETRY_LIMIT event is raised in every cycle c with REACH(c) set and
REACH(c - 1) clear. A restart that takes the count to the limit raises it in
the cycle after the restart's edge, and a RETRY_LIMIT written at edge e at or
below the count raises it in cycle e + 1. A limit of 0 never raises it.
Either reset clears REACH and its copy. CMD.RESTART has the
priority of a timeout. CMD.RESTART requests a restart in any state
but IDLE. TRACK has no timeout, so a locked lane leaves it only on loss of lock
or loss of signal.

Frequency acquisition
~~~~~~~~~~~~~~~~~~~~~

A cleared integral cannot pull in ±200 ppm. A loop with 10 + L_ext cycles of
delay captures only about 0.2 code per cycle at the acquisition gains, and on
a roughly equalized channel the bias of the detector curve is stronger than
its average pull at a large offset. CDR_COARSE therefore measures the
frequency offset with the loop open, loads it into the integral, places the
phase at the eye centre with the loop still open, and only then closes the
loop. It works in four steps (Measure, Centre, Pull in, Confirm), each counted
in edges c from 0 at the first edge of the step.

Measure. The loop is opened, with P = 0 and the integral held, for W = 2^(ACQ_WIN + 8) edges. The phase then drifts through the data
at the residual offset r, and passes the eye closure once per UI. At c = 0 the
slip detector starts and the signed burst count N is cleared. At every edge
N' = N + s for a burst that ends at that edge. At c = W - 1 the step ends and
the integral load value is formed:

.. code-block:: text

   I = sat(I0 + N · 2^(25 - ACQ_WIN - 8), -1835008, 1835008)

N here includes a burst that ends at c = W - 1, and I0 is the integral that
the open loop holds. With r = N · 128 / W codes per cycle and the integral in
units of 2^-18 code per cycle, the load is a shift. One count is 128 / W code
per cycle (0.0625 at W = 2048). A burst still open at c = W - 1 is not
counted. Reversals from noise or jitter give bursts of both signs that cancel
in N, so a window is never measured again for mixed signs.

Repeat. At a large residual offset the eye is open for a small part of each
UI, the bursts merge and N is a fraction of the offset, of the right sign.
With ACQ_REPEAT nonzero and abs(N) >= ACQ_REPEAT, the step after the measure
is another measure instead of the Centre step. Its base I0 is the loaded
integral, which the CDR takes at its c = 0 as it would at the first edge of
a Centre step, so each repeat measures the smaller residual that the previous
load left. The slip detector and N start again at its c = 0 as in every
measure. A measure with abs(N) < ACQ_REPEAT, or any measure with
ACQ_REPEAT = 0, is followed by the Centre step. There is no limit on the
number of repeats other than the timeout of the state.

Centre. A loop closed straight after the measurement can settle on a false
zero of the detector curve 0.3 to 0.5 UI from the eye centre, where the
decisions are wrong, and the next measurement then counts 0 and returns it
to the same point. The Centre step finds the eye centre from the slicer error
count first. The loop stays open at the loaded integral (P = 0, I held), and
the CDR adds a constant slew of S = 2^CTR_SLEW codes per cycle (1, 2 or 4, a
CTR_SLEW of 3 acting as 2) to
its step at every edge of the step (erx_cdr, loop filter). The integral
cancels the measured offset, so the slew alone moves the sampling point
against the data, by one UI every 128 / S cycles. The phase code itself also
carries the integral, so it does not follow the eye at a large offset (at
-200 ppm and S = 4 it moves 0.7 codes per cycle). The sequencer therefore
keeps a 7-bit slew phase SP that moves with the slew alone:

.. code-block:: text

   SP' = S                    at c = 0
   SP' = (SP + S) mod 128     at every later edge of the step

The CDR applies the slew at exactly these edges, so in every cycle of the
step the phase code is its value in the cycle before c = 0, plus the
integral's drift, plus SP.

The bins take the slicer error count ``cdr_err`` of each block by the slew
phase of the cycle whose phase code sampled the block. The count e presented
before edge u is that of block u - 9 (cycle b + 8 of the block timing), and
ADC word u - 9 was sampled with the code of cycle u - 10 - L_ext (interface
document, Outside devices). The sequencer is told L_ext by the field L_EXT,
and with

.. code-block:: text

   D    = 10 + L_EXT                              edges
   Q(c) = (S · (c - D + 1)) mod 128               slew phase of step cycle c - D
   C_F  = D + 2^CTR_PASSES · 128 / S - 1

every edge c with D <= c <= C_F adds the count to bin Q(c) >> 3:

.. code-block:: text

   BIN[Q(c) >> 3]' = min(BIN[Q(c) >> 3] + e, 4095)      e = 0 for an invalid block

There are 16 bins of 8 slew-phase codes each, 12-bit registers that are
cleared at c = 0 of every Centre step. Q(c) takes every multiple of S exactly
2^CTR_PASSES times, so every bin sums 2^CTR_PASSES · 8 / S block counts (two
blocks at S = 4 and CTR_PASSES = 0), and the bins cover one UI per pass. Only
a bin of 32 or more blocks can saturate, on a closed eye, where every bin
reads high and the order of the bins does not matter.

From the complete bins each bin is smoothed over its two neighbours on each
side, circularly (indices mod 16):

.. code-block:: text

   M[j] = BIN[j-2] + 2·BIN[j-1] + 2·BIN[j] + 2·BIN[j+1] + BIN[j+2]    15 bits, exact

The weights add up to 8, so M[j] is the error count of
2^(6 + CTR_PASSES - CTR_SLEW) blocks and scales to any window by a shift. The
lowest smoothed value is m = min over j of M[j]. A run is a circular sequence
of consecutive bins whose M[j] equals m, with a start j0 whose left
neighbour j0 - 1 does not, and a length L. The pick is the longest run, and
of several runs of equal length the one with the lowest j0. When all 16 bins
equal m there is no start, and the run is taken as j0 = 0, L = 16. The target
slew phase is

.. code-block:: text

   T = 4 · ((2·j0 + L) mod 32)

which is the centre of bin j0 + (L - 1)/2 for odd L and the boundary between
the two middle bins for even L. T is a multiple of 4 and so of S, and SP
reaches it exactly. So a wide-open eye, on which many bins read zero, gives
its centre and not an edge, and a single noisy zero beside the closure
loses to the longer run through the centre.

The minimum and the pick are formed by a registered compare tree, two levels
of compares per stage, from bins that are complete at edge C_F:

.. list-table::
   :header-rows: 1

   * - Edge
     - Registered result
   * - C_F
     - last count added to the bins
   * - C_F + 1
     - M[0..15]
   * - C_F + 2
     - minimum of each group of four M (bins 4g..4g + 3)
   * - C_F + 3
     - m, which is also the confirm reference R
   * - C_F + 4
     - the 16 flags M[j] = m
   * - C_F + 5
     - for each j, L_j: the number of consecutive set flags from j on (circularly, at most 16) if j is a start, else 0
   * - C_F + 6
     - largest L_j of each group of four and its j, the lowest j on a tie
   * - C_F + 7
     - the largest L_j overall and its j (j0 and L), the lowest j on a tie
   * - C_F + 8
     - T, and the pick is valid

The step ends at the first edge c >= C_F + 9 at which SP' = T. The CDR
applies the slew at that edge like at every edge of the step, so the code of
the first cycle of the pull-in carries slew phase T and the slew stops
there. That edge comes at most 128 / S edges after C_F + 8. At S = 4,
CTR_PASSES = 0 and L_ext = 6 the step takes 57 to 88 edges. The drift from a
residual offset of one count (0.125 code per cycle at W = 1,024) moves the
centre by at most 11 codes over such a step.

The slew goes through the step clamp, so the slew phase follows the sampling
point only while S + abs(I >>> 8) stays within 8 codes. With S = 4 that holds
for a loaded integral of up to 4 codes per cycle, 244 ppm at NSYM = 128. A
clamped cycle is counted by the CDR step clamp counter and SP moves by S
all the same.

Pull in. The loop runs second order at the acquisition gains for 2^(ACQ_PULL
+ 6) edges, from the loaded integral and the centred phase. The detector
keeps LO, HI and B.

Confirm. The loop keeps running for Wc = 2^(ACQ_CONFIRM + 6) edges. The
sequencer sums the slicer error counts of the valid blocks presented before
the edges c = 0 to Wc - 1 into E (29 bits, never saturates), and compares the
sum with the reference R of the last Centre step, scaled to the window:

.. code-block:: text

   k     = ACQ_CONFIRM - CTR_PASSES + CTR_SLEW       (CTR_ fields of that Centre step)
   Rc    = R << k  if k >= 0,  else R >> -k
   tol   = 0 if CTR_TOL = 0, else Rc >> (3 - CTR_TOL)
   level = E > Rc + tol + ACQ_MARGIN · Wc            (exact, 33 bits)

A confirm fails with a burst if B' is set at any of its edges, and fails on
its level if ``level`` holds at its last edge, c = Wc - 1, with the count of
that edge included. The reference is the lowest smoothed error count over a
whole UI of phase. Measure's own lowest count (LO) is not used, because at a
small residual offset Measure sees only one phase, so a start near the
closure would set a closure-level reference that a false point passes.
CTR_TOL sets a tolerance in proportion to the reference, for channels whose
eye centre itself has errors, and ACQ_MARGIN a fixed one in error counts per
block, for the noise of a reference taken over a few blocks.

At the last edge of the confirm:

- without a failure the state ends (go to FFE_SLICER);
- after a failure with a burst the next edge starts a new measurement from
  the current integral, because a burst means the frequency is wrong;
- after a level failure without a burst the next edge starts a new Centre
  step from the current integral, because the frequency holds and the phase
  sits on a false point.

Neither loads the integral. The slip detector keeps running through the
Centre, Pull in and Confirm steps and restarts only at the first edge of a
measurement.

The base I0 of a measurement is the integral it starts with. On entry to
CDR_COARSE the sequencer loads I0 into the CDR: the current integral if
CDR_COARSE has been left for FFE_SLICER since the integral was last cleared
(IDLE or a restart), which is the case after loss of signal in FFE_SLICER,
MLSE or TRACK, and 0 otherwise. A measurement or Centre step after a failed
confirm starts from the integral as it stands and loads nothing. Every
CFG_ACQ and CFG_CENTRE field is taken at the first edge of each step, that
is, as it stands in the cycle before that edge, so a write during a step
acts from the next step. ACQ_REPEAT is the value taken at the first edge of
the measure that it judges. L_EXT is taken at c = 0 of the Centre step.
CTR_SLEW is taken one cycle earlier, from the sequencer's copy of the field
as it stood two cycles before c = 0, because the slew of edge c = 0 leaves
the sequencer from a register in the cycle before that edge. The step keeps
that S at every later edge, and the CDR's slew at c = 0 uses the same value.
A CTR_SLEW written at edge e therefore reaches a Centre step whose c = 0 is
edge e + 2 or later. The
confirm takes ACQ_CONFIRM, ACQ_MARGIN and CTR_TOL at its own c = 0. The slip detector uses ACQ_SMOOTH and ACQ_SPAN in every step, and FFE_SLICER, MLSE and
TRACK keep the values taken at the start of the last confirm.

The integral load follows the rules of every sequencer load: the value formed
at the last edge of a measurement is presented with ``seq_int_load`` in the
cycle after that edge, and the CDR takes it at the edge that ends that cycle.
That edge is c = 0 of the Centre step, or of the next measure after a
repeat, which therefore runs its first edge on the held integral. A
measurement whose last edge also leaves the state (loss of signal, timeout or
restart) loads nothing and starts no repeat.

The CDR controls follow the step of the coming edge: in the measure and
Centre steps ``seq_cdr_run`` and ``seq_cdr_integrate`` are low, in the pull-in
and confirm steps both are high, and ``seq_slew`` is S in the Centre step and
0 in every other step and state. So the CDR slews at exactly the edges c = 0
to the last edge of the Centre step.

The state ends by a passed confirm, by loss of signal, by its timeout or by a
restart, and any of these may fall in any step. An exit in the middle of a
Centre step drops it at that edge: the state's controls change in the cycle
after that edge, so the CDR slews for the last time at it, and the bins, SP,
R and T keep their values until the next Centre step clears or replaces
them. The sequencer uses none of them outside a Centre step and the confirm
that follows it. Every new entry to CDR_COARSE starts with a measurement. Either
reset clears SP, the bins, R and T.

At NSYM = 128 and the reset values (W = 1,024, pull-in 512, confirm 512, S = 4)
one measurement, one Centre step and one confirm take about 2,140 cycles, a
repeat adds 1,024 and a second Centre step about 1,100. Below NSYM = 128 the offset in codes per cycle scales with NSYM while a count still stands for 128 / W code
per cycle, so the same window gives a coarser relative measurement but the
same capture margin.

The Mueller-Muller detector can only hold a phase where its sum has a negative
slope and a negative lobe. With the main tap alone, on channels whose first
post-cursor is much larger than the first pre-cursor, the sum hardly falls
below zero at any phase, and the loop slips even at the right frequency. The
presets (shadow bank) must therefore equalize the channel roughly, and a
preset α of about 1/4 balances the detector. The burst sign needs the same.
A preset that over-equalizes the channel (the taps of a 20 dB channel on an
8 dB channel) moves the error peak to the early side of the lock point, and
N then has the wrong sign or is near zero. The acquisition is specified for
presets of the channel's own tap shape, and for one deliberately detuned
preset (a 20 dB channel behind a 14 dB tap shape).

erx_mon
-------

PRBS31 checker
~~~~~~~~~~~~~~

The checker follows x^31 + x^28 + 1, b(n) = b(n - 31) XOR b(n - 28), over the
bit bus in transmission order.

- In HUNT, a valid block seeds the generator with its last 31 bits. An all-zero
  seed is rejected, because zero is not a state of the sequence. The checker
  then stays in HUNT and shows the zero-seed status. A non-zero seed moves it
  to SYNC.
- In SYNC the generator advances by 2·NSYM bits every cycle, valid or not,
  because an invalid block still occupies one block of symbols. Each valid
  block adds 2·NSYM to the bit count and the number of differing bits to the
  error count and to the window error count.
- The window error count clears on entering SYNC and after every 16 valid
  blocks. When, after a block, it is at least PRBS_THRESHOLD, the checker
  returns to HUNT.
- The bit and error counts are 48 bits. When the bit count cannot take another
  block both counters stop together and a sticky saturation flag is set.

At NSYM < 16 a block holds fewer than 31 bits, so the seed is the last 31
bits of the stream, from a history that shifts every cycle and resets to zero.
A resync command in cycle c makes the block on the bus in cycle c the first
that HUNT sees. PRBS_EN clear holds the checker in HUNT with no counting and
clears the zero-seed status.

Event counters
~~~~~~~~~~~~~~

Each saturation point has a 32-bit saturating event counter: FFE output,
branch metric, CDR step clamp, integral bound, coefficient clip, AGC limit and
histogram bin. A counter snapshot command copies every event counter and both
PRBS counters into read registers in one cycle, and a clear command clears the
live counters, both PRBS counts and the saturation flags. When both come in
one write the snapshot takes the values from before the clear, and a count
arriving at the edge of a clear is kept after it.

SNR estimate
~~~~~~~~~~~~

The monitor adds the SNR sums from erx_adapt until 2^SNR_LOG2 positions are
collected (SNR_LOG2 from 8 to 20), then computes

.. code-block:: text

   lg(v)   = 64·p + LOG_TABLE[f]         p = position of the leading one of v
                                         f = the 6 bits below it (zero-filled)
   LOG_TABLE[f] = round(64 · log2(1 + f / 64))       f = 0..63
   snr     = (193 · (lg(S) - lg(N)) + 128) >>> 8     1/16 dB, 12-bit signed

with S the sum of E4^2 and N the sum of e4^2 over the measurement. Both are
44-bit and never clip, because e4^2 < 2^24 and a measurement has at most
2^20 + 15 positions. N = 0 gives snr = 2047, also when S = 0, and S = 0 with
N > 0 gives -2048. Any other snr lies in -2026..2026. 193/256 approximates
10·log10(2)/4 with an error below 0.2%, so the estimate reads about 0.05 dB
high at 30 dB. The monitor also reports the mean squared error
min(N >>> SNR_LOG2, 2^32 - 1) in units of 1/16 y^2, so a value of 16 is a mean
squared error of one y LSB squared. It can saturate only after SNR_LOG2 is
lowered in mid-measurement, and it counts no event. Each finished measurement
sets the SNR-done interrupt and starts the next. A block whose sums arrive with
SNR_EN clear, valid or not, discards the partial sums, so a measurement starts
again with the first block whose sums arrive with SNR_EN set. The count is
exact while D and SNR_LOG2 hold. After a change of either, the first block that
brings the count to 2^SNR_LOG2 or past it ends the measurement, and the MSE
shift uses the SNR_LOG2 of that block.

Histogram
~~~~~~~~~

The histogram counts y values in 512 bins of 16 bits (bin = y + 256). While it
runs, it takes one sample per valid y-block, from slice position HPOS, where
HPOS is a counter modulo NSYM that increments every cycle and resets with
either reset. A valid y-block b is sampled at the slice given by HPOS in cycle
b + 5. The bins saturate at 65535 and each saturated sample counts one
histogram event. The RAM is 128 words of 64 bits (four bins a word), 1R1W,
behind ``erx_ram_1r1w``, with a read-modify-write pipeline that forwards back
to back hits on one word.

After either reset and on a clear command a 128-cycle sweep zeroes the RAM.
During the sweep the busy bit is set and no sample is taken. The busy bit is
also set while either reset acts, because the RAM content is unknown until the
sweep, so a transfer whose data are taken in a reset cycle reads HIST_BUSY set.
The histogram runs while HIST_CTRL.RUN is set. When HIST_LEN is non-zero it
stops by itself after HIST_LEN samples, clears RUN and sets the histogram-done
interrupt. If the run's HIST_LEN-th sample is taken at edge s, RUN clears and
IRQ_RAW.HIST_DONE is set at edge s + 1, which takes no sample. A HIST_LEN
written at or below the count already taken stops the run in the same way at
its next sample. The sample count restarts whenever RUN is clear. A clear
command also clears RUN.

Monitor timing
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Result
     - Cycle
   * - PRBS sync status and events for bit word b
     - b + 27
   * - live PRBS counts include bit word b
     - b + 28
   * - an event count present at a unit port in cycle c is in the live counter
     - c + 1
   * - SNR, MSE and the SNR-done event after the measurement's last block in cycle y
     - y + 3
   * - HIST_DATA read answered when the histogram is idle
     - 2 cycles after the request
   * - zeroing sweep after a clear requested in cycle c
     - busy in cycles c + 1 .. c + 128
   * - zeroing sweep after a soft reset set at edge w and cleared at edge f
     - busy in cycles w + 3 .. f + 129 (from its first edge through 127 cycles past its last)
   * - zeroing sweep after rst_n, first normal edge r + 2
     - busy while the internal reset is asserted and through cycle r + 128

Resets
------

There is one clock domain and two resets.

``rst_n`` resets every register asynchronously. Its release is synchronized
by ``erx_rst_sync``, so if edge r is the first at which rst_n is sampled high,
the first edge at which any register leaves its reset value is r + 2. The
phase code resets to 0. While the internal reset is asserted PREADY is low.

The soft reset (CTRL.SOFT_RESET) resets every datapath unit (erx_ffe,
erx_mlse, erx_cdr, erx_adapt, erx_seq, erx_mon) synchronously and leaves the
register file, the shadow and committed banks and the interrupt registers
alone. The bit reaches the datapath registers through a reset tree of two
register stages, so that no net of it drives more than a group of registers.
The first stage is one copy per unit. erx_ffe adds a second copy per group
of 16 symbols (NSYM symbols at NSYM < 16) and one for the rest of the unit,
and erx_mlse one for the unit. The other units take both stages before their
port. Every datapath register therefore sees the bit two cycles late. If edge
w sets the bit and edge f clears it, the soft reset acts at every edge from
w + 3 up to and including f + 2, and these are its first and last edges
wherever this document refers to them. Because the phase interpolator clocks the
lane, the soft reset keeps the integer part of the phase accumulator and
clears only its fraction and the integral. Control state, valid bits, carries,
loop state, counters and banks take their reset values under either reset.
Pipeline data registers need not be reset (see Validity). The active bank resets to the default presets of the
interface document, the AGC integrator to AGC_INIT · 2^10, and the histogram
runs its zeroing sweep after the soft reset ends.

In cycles w + 1 and w + 2 the lane runs on. ADC words are captured as usual
and the bit bus carries the blocks captured before the bit was set. Edge w + 3
clears the valid bits of every block in flight, so the ADC words captured at
edges w + 1 up to f + 2 never reach a valid result. The capture register
holds invalid words from edge w + 3 through edge f + 2, and the bit bus is
invalid from cycle w + 3 until blocks captured from edge f + 3 on reach it.

An APB access to datapath-owned state completes with PSLVERR and changes
nothing if the bit is set in the cycle of its setup phase or in either of the
two cycles before it. For an access without wait states, completed at edge e,
the setup cycle is e - 2, the cycle whose values it reads (see the interface
document). The window thus runs from cycle w through
cycle f + 1, two cycles past the bit, and covers every cycle in which a
register of the reset tree or of the datapath holds the soft reset. A command
accepted outside the window acts at edge e + 1, which is never an edge at
which the soft reset acts. The interface document marks those registers.

Measured figures
----------------

These definitions are used by the tests that measure the requirements'
targets.

- SNR. The lane's figure is the SNR register. The reference is a
  floating-point least-squares 16-tap equalizer fitted to the same logged ADC
  samples and transmitted symbols, with the lane's m, U and converged α, whose
  SNR is the sum of squared targets over the sum of squared errors. The target
  is agreement within 0.5 dB after at most 50,000 cycles.
- SER. The MLSE symbol error ratio is counted against the transmitted symbols
  over 2 million symbols. The reference is an unwindowed floating-point
  Viterbi on the same logged y with the same levels and α, at a noise level
  where it gives 1e-4 to 1e-3. The target is a ratio of at most 1.25.
- CDR lock. The sampling phase error is the unwrapped sampling instant minus
  the transmitted symbol instant. The lock time is counted from CDR_COARSE
  entry to the first cycle after which the error stays within a 0.2 UI
  peak-to-peak band for 2,000 cycles. The target is 8,000 cycles from ±200 ppm
  and a random initial phase. The same target holds after a loss of signal or
  a restart, counted from the next CDR_COARSE entry.
- Jitter tracking. With 0.2 UI peak-to-peak sinusoidal jitter at 1 MHz, the
  rms of the sampling phase error against the floating-point model's optimum
  phase, which follows the jitter, is at most 0.03 UI in TRACK.
- Latency, as defined under Block timing.
- Clean data in lock. While ``rx_lock`` is high, the PCS sink stays aligned
  and counts at most N symbol errors in any 4,096 consecutive compared
  symbols, and a PRBS31 checker on the bit bus sees at most N errored symbols
  in the same span. N is 0 at channel noise σ up to 0.15, where the
  floating-point MMSE equalizer's SER at the best phase is below 1e-9 on each
  of the three test channels, so no error is expected in any run. N is 48 at
  the noise of the SER measurement, twice the 1e-9 Poisson quantile (24) of
  4,096 symbols at 1.25e-3, the highest SER the lane may show there, because
  MLSE errors come in short events. A bit word is left out when its FFE or
  MLSE inputs take ADC words that a test disturbs on purpose (loss of signal,
  a step of the signal level or of the frequency, forced samples), and so, for
  the PRBS checker, is a word not carrying the PRBS31 sequence. Every later
  word is judged, however the disturbance moved the loops. Every top-level
  test applies this rule.

Unit boundaries
---------------

Every unit has ``clk``, ``rst_n`` (the synchronized asynchronous reset) and
``soft_rst`` (the synchronous soft reset). At erx_cdr, erx_adapt, erx_seq and
erx_mon ``soft_rst`` is CTRL.SOFT_RESET delayed by two cycles. At erx_ffe and
erx_mlse it is delayed by one cycle, and the unit registers it once more
before use (see Resets). A ``soft_rst`` sampled high at edge e therefore resets
the registers of erx_ffe and erx_mlse at edge e + 1.
Each signal is named after the unit that drives it. Cycle offsets are those of
block b. Inputs marked "current" are used in the cycle they are present.
Multi-symbol buses hold symbol i in the i-th field from bit 0 up.
``erx_lane`` only connects units by name and holds the trace wires and the
soft-reset copies in front of the units (``erx_soft_rst_pipe``, one per unit).

erx_ffe
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``adc_valid``, ``adc_data``
     - in
     - 1, 7·NSYM
     - top-level ADC bus
   * - ``adp_bank``
     - in
     - 384
     - active bank A[c], accumulator k in bits [16k+15:16k]
   * - ``seq_main_cursor``
     - in
     - 3
     - m, already limited to 2..5 (2..4 at NSYM = 4), cycle b for y-block b
   * - ``cap_valid``, ``cap_data``
     - out
     - 1, 7·NSYM
     - captured ADC word, zeroed when invalid, cycle b
   * - ``ffe_y_valid``, ``ffe_y``
     - out
     - 1, 9·NSYM
     - y-block, cycle b + 5
   * - ``ffe_sat_count``
     - out
     - 8
     - saturated symbols of a valid y-block, cycle b + 5
   * - ``slc_valid``, ``slc_d``, ``slc_u``
     - out
     - 1, 2·NSYM, 10·NSYM
     - slicer decisions and u, cycle b + 7
   * - ``slc_d_last``, ``slc_u_last``
     - out
     - 2, 10
     - decision and u of the last symbol of block b - 1, cycle b + 7

erx_mlse
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``ffe_y_valid``, ``ffe_y``
     - in
     - 1, 9·NSYM
     - y-block, cycle b + 5
   * - ``adp_bank``
     - in
     - 384
     - active bank A[c]
   * - ``mlse_valid``, ``mlse_d``
     - out
     - 1, 2·NSYM
     - decisions (index 0..3), cycle b + 25
   * - ``mlse_bits``
     - out
     - 2·NSYM
     - Gray-coded bit word, cycle b + 25
   * - ``mlse_bm_sat_count``
     - out
     - 8
     - symbols of a valid y-block with every metric clipped, cycle b + 6

erx_cdr
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``slc_valid``, ``slc_d``, ``slc_u``, ``slc_d_last``, ``slc_u_last``
     - in
     - as erx_ffe
     - cycle b + 7
   * - ``adp_bank``, ``adp_epoch``, ``adp_pin_ok``
     - in
     - 384, 1, 1
     - bank, bank epoch and pin condition of cycle c (the CDR forms the pin of block b in cycle b)
   * - ``seq_main_cursor``
     - in
     - 3
     - m, current
   * - ``seq_target_u``, ``csr_err_threshold``
     - in
     - 6, 8
     - U and CFG_LOCK[11:4] for the slicer error count, current in cycle b + 7
   * - ``csr_cdr_cfg``
     - in
     - 24
     - CFG_CDR[23:0], current
   * - ``csr_pin_cfg``
     - in
     - 27
     - CFG_PIN[26:0], current
   * - ``seq_cdr_run``, ``seq_cdr_integrate``, ``seq_gain_track``
     - in
     - 1 each
     - proportional path open, integral integrates, tracking gain set, current
   * - ``seq_int_load``, ``seq_int_value``
     - in
     - 1, 22
     - load the integral at the next edge, current
   * - ``seq_slew``
     - in
     - 3
     - slew in codes per cycle (0, 1, 2 or 4), current
   * - ``pi_code``
     - out
     - 7
     - PHI[16:10], cycle b + 9
   * - ``cdr_phase``, ``cdr_int``
     - out
     - 17, 22
     - PHI and I, cycle b + 9
   * - ``cdr_z_valid``, ``cdr_z``, ``cdr_trans``
     - out
     - 1, 27, 8
     - loop input and transitions, cycle b + 8
   * - ``cdr_pd``, ``cdr_err``
     - out
     - 20, 8
     - detector sum z_pd without the pin, slicer error count, cycle b + 8
   * - ``cdr_step``
     - out
     - 27
     - P used at the last edge, cycle b + 9
   * - ``cdr_clamp_event``, ``cdr_bound_event``
     - out
     - 1, 1
     - step clamped, integral limited at the last edge, cycle b + 9

The loop-filter edge b + 9 uses the control inputs present in cycle b + 8.

erx_adapt
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``cap_valid``, ``cap_data``
     - in
     - 1, 7·NSYM
     - cycle b
   * - ``ffe_y_valid``, ``ffe_y``
     - in
     - 1, 9·NSYM
     - cycle b + 5
   * - ``slc_valid``, ``slc_d``, ``slc_d_last``
     - in
     - 1, 2·NSYM, 2
     - cycle b + 7
   * - ``mlse_valid``, ``mlse_d``
     - in
     - 1, 2·NSYM
     - cycle b + 25
   * - ``csr_shadow``, ``csr_committed``
     - in
     - 240, 240
     - coefficient k in bits [10k+9:10k], extended by sign (α by zero), current
   * - ``csr_bound_lo``, ``csr_bound_hi``
     - in
     - 240, 240
     - bounds, same packing, current
   * - ``csr_freeze``
     - in
     - 24
     - FREEZE, current
   * - ``csr_ctrl``
     - in
     - 6
     - CTRL[5:0], current (ADAPT_HOLD and PIN_EN are used)
   * - ``csr_mu_cfg``, ``csr_agc_cfg``, ``csr_los_cfg``
     - in
     - 32, 30, 16
     - CFG_MU, CFG_AGC[29:0], CFG_LOS[15:0], current
   * - ``csr_err_threshold``
     - in
     - 8
     - CFG_LOCK.ERR_THRESHOLD, current
   * - ``csr_load``, ``csr_capture``
     - in
     - 1, 1
     - software commands, cycle c
   * - ``seq_load``
     - in
     - 1
     - automatic LOAD, cycle c
   * - ``seq_main_cursor``, ``seq_decimation``, ``seq_target_u``
     - in
     - 3, 2, 6
     - static configuration, U already limited to 40, cycle b (the unit delays them to cycle b + 25)
   * - ``seq_hold``, ``seq_tap_en``, ``seq_alpha_en``, ``seq_level_en``, ``seq_thr_en``
     - in
     - 1 each
     - adaptation controls, current at the update edge
   * - ``seq_gain_track``, ``seq_mlse_decisions``
     - in
     - 1, 1
     - gain set at the update edge, decision source in cycle b + 25
   * - ``seq_agc_run``, ``seq_agc_level_hold``
     - in
     - 1, 1
     - AGC controls, cycle b + 7
   * - ``adp_bank``, ``adp_epoch``, ``adp_pin_ok``
     - out
     - 384, 1, 1
     - active bank, epoch and pin condition, cycle c
   * - ``adp_snapshot``
     - out
     - 384
     - snapshot bank
   * - ``vga_code``, ``adp_agc``
     - out
     - 6, 16
     - G[15:10] and G, cycle b + 8
   * - ``adp_agc_eval``, ``adp_agc_count``
     - out
     - 1, 8
     - slicer block b is valid and completes an AGC frame (not gated by ``seq_agc_run``), and the frame count, cycle b + 7
   * - ``adp_signal``
     - out
     - 1
     - ADC word b has signal, cycle b + 2
   * - ``adp_err_valid``, ``adp_err_count``
     - out
     - 1, 8
     - error count of a valid adapted block, cycle b + 27
   * - ``adp_snr_count``, ``adp_snr_err``, ``adp_snr_sig``
     - out
     - 8, 28, 28
     - positions, sum e4^2 and sum E4^2 of that block, cycle b + 27
   * - ``adp_clip_count``, ``adp_agc_event``
     - out
     - 5, 1
     - coefficients clipped at the last edge, AGC update limited at the last edge

``adp_pin_ok`` in cycle c is the pin condition of the phase detector: CTRL.PIN_EN,
``seq_tap_en``, not ``seq_hold``, not CTRL.ADAPT_HOLD, not FREEZE[m - 1], m
and the bounds of tap m - 1, all registered from cycle c - 1, and c_(m-1) of
A[c] equal to neither registered bound. ``adp_agc_eval`` is not gated by
``seq_agc_run``. erx_seq uses it only in the AGC state, in which
``seq_agc_run`` is always set. Every output of erx_adapt is a register or a
decode of its own registers.

erx_seq
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``csr_ctrl``, ``csr_manual``
     - in
     - 6, 10
     - CTRL and MANUAL, current for the state, cycle c - 1 for the controls of cycle c
   * - ``csr_ffe_cfg``
     - in
     - 18
     - CFG_FFE[17:0], current
   * - ``csr_lock_cfg``, ``csr_err_max``, ``csr_pv_max``, ``csr_acq_cfg``
     - in
     - 20, 16, 32, 32
     - CFG_LOCK[19:0], ERR_MAX, PV_MAX, CFG_ACQ, current
   * - ``csr_centre_cfg``
     - in
     - 14
     - CFG_CENTRE[13:0], current (CTR_SLEW also registered for the slew of c = 0)
   * - ``csr_timeouts``
     - in
     - 96
     - TIMEOUT2, TIMEOUT1, TIMEOUT0 concatenated, TIMEOUT0 in bits [31:0]
   * - ``csr_retry_limit``
     - in
     - 8
     - current, into REACH
   * - ``csr_los_cfg``, ``csr_agc_cfg``
     - in
     - 32, 30
     - CFG_LOS and CFG_AGC, current (LOS_BLOCKS into the LOS flag)
   * - ``csr_restart``
     - in
     - 1
     - CMD.RESTART, cycle c
   * - ``adp_signal``, ``adp_agc_eval``, ``adp_agc_count``, ``adp_err_valid``, ``adp_err_count``
     - in
     - as erx_adapt
     -
   * - ``adp_alpha``
     - in
     - 16
     - α accumulator of ``adp_bank`` (bits [319:304]), cycle c
   * - ``cdr_step``, ``cdr_int``
     - in
     - 27, 22
     - current
   * - ``cdr_z_valid``, ``cdr_pd``, ``cdr_err``
     - in
     - 1, 20, 8
     - slip detector inputs of block b, cycle b + 8
   * - ``seq_state``, ``seq_lock``, ``seq_los``, ``seq_retry_count``
     - out
     - 3, 1, 1, 8
     - registered state and flags
   * - ``seq_main_cursor``, ``seq_decimation``, ``seq_target_u``
     - out
     - 3, 2, 6
     - static configuration, limited
   * - ``seq_cdr_run``, ``seq_cdr_integrate``, ``seq_gain_track``, ``seq_int_load``, ``seq_int_value``, ``seq_slew``
     - out
     - 1, 1, 1, 1, 22, 3
     - CDR controls
   * - ``seq_acq_step``, ``seq_ctr_phase``, ``seq_ctr_pick``, ``seq_ctr_ref``
     - out
     - 2, 7, 7, 15
     - step of CDR_COARSE (0 outside it), SP, T and R, registered, for the trace points
   * - ``seq_hold``, ``seq_tap_en``, ``seq_alpha_en``, ``seq_level_en``, ``seq_thr_en``, ``seq_mlse_decisions``, ``seq_agc_run``, ``seq_agc_level_hold``
     - out
     - 1 each
     - adaptation controls
   * - ``seq_load``
     - out
     - 1
     - automatic LOAD request
   * - ``seq_lock_event``, ``seq_lol_event``, ``seq_los_event``, ``seq_retry_event``
     - out
     - 1 each
     - one-cycle interrupt events

All controls are decoded from the registered state and the copies of
CTRL.MANUAL and MANUAL, so a transition at edge e changes them in cycle e and
a write of CTRL.MANUAL or MANUAL at edge e changes them in cycle e + 1. The
automatic LOAD and the integral load are requested in the cycle that follows
the transition's edge. Every output of erx_seq is a register or a decode of
its own registers, so no path runs from an input port of the unit to an
output port.

erx_mon
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``mlse_valid``, ``mlse_bits``
     - in
     - 1, 2·NSYM
     - cycle b + 25
   * - ``ffe_y_valid``, ``ffe_y``
     - in
     - 1, 9·NSYM
     - cycle b + 5
   * - ``adp_err_valid``, ``adp_snr_count``, ``adp_snr_err``, ``adp_snr_sig``
     - in
     - as erx_adapt
     - cycle b + 27
   * - ``ffe_sat_count``, ``mlse_bm_sat_count``, ``cdr_clamp_event``, ``cdr_bound_event``, ``adp_clip_count``, ``adp_agc_event``
     - in
     - as the drivers
     - event inputs
   * - ``csr_mon_cfg``
     - in
     - 28
     - CFG_MON[27:0], current
   * - ``csr_hist_run``, ``csr_hist_len``
     - in
     - 1, 32
     - HIST_CTRL.RUN and HIST_LEN, current
   * - ``csr_cnt_snap``, ``csr_cnt_clr``, ``csr_hist_clear``, ``csr_prbs_resync``
     - in
     - 1 each
     - commands, cycle c
   * - ``csr_hist_read``, ``csr_hist_addr``
     - in
     - 1, 9
     - held high while a HIST_DATA read waits
   * - ``mon_hist_ready``, ``mon_hist_data``
     - out
     - 1, 16
     - one-cycle pulse that ends the read, with the count
   * - ``mon_hist_busy``, ``mon_hist_done``
     - out
     - 1, 1
     - zeroing sweep running, one-cycle stop after HIST_LEN samples
   * - ``mon_counters``
     - out
     - 224
     - snapshots of the seven event counters, in register order, CNT_FFE_SAT in bits [31:0]
   * - ``mon_prbs_bits``, ``mon_prbs_errs``
     - out
     - 48, 48
     - snapshots of the PRBS counts
   * - ``mon_prbs_sync``, ``mon_prbs_zero_seed``, ``mon_prbs_sat``, ``mon_cnt_sat``
     - out
     - 1 each
     - status bits
   * - ``mon_snr``, ``mon_mse``
     - out
     - 12, 32
     - last SNR estimate and mean squared error
   * - ``mon_prbs_lock_event``, ``mon_prbs_err_event``, ``mon_snr_event``, ``mon_sat_event``
     - out
     - 1 each
     - one-cycle interrupt events

erx_csr
~~~~~~~

The register file has the APB ports of the interface document and drives
every ``csr_`` signal above from its registers, the root of the soft-reset
tree from CTRL.SOFT_RESET and ``irq`` from IRQ_STATUS. It reads the ``seq_``,
``adp_``, ``cdr_`` and ``mon_`` status signals for its read-only registers and
takes the ``_event`` pulses and ``mon_hist_done`` into IRQ_RAW. It clears
HIST_CTRL.RUN on ``mon_hist_done`` unless an APB write to HIST_CTRL completes
at the same edge. Command outputs (``csr_load`` and the rest) are one-cycle
pulses in the cycle after the write completes.

erx_adccal, TI-ADC background calibration
------------------------------------------

erx_adccal is a second IP in this repository with its own top. It sits beside
the lane on the same ADC sample bus and clock and is never instantiated by
erx_lane. It estimates the offset, gain and timing skew of every ADC slice
from mission traffic and corrects them through the ADC's own per-slice trims,
so it adds nothing to the sample path. Its ports and registers are in the
interface document, chapter erx_adccal. Widths, fields and codes are repeated
in ``rtl/include/erx_adccal_params.vh`` and ``rtl/include/erx_adccal_regs.vh``.
The conventions of this document (``>>>``, cycles, edges) apply unchanged.

The block works in sweeps. A sweep estimates the offset and gain of the slices
one group of G at a time, each group in a round of 2^K ADC words, while the
sign agreement of every pair of neighbouring slices is counted in every round.
When every group has had a kept round, the loop steps each slice's three accumulators from the stored
estimates in one pass over the slice RAM, re-centres the gain and skew
accumulators in a second pass, and then writes every changed trim to the ADC.
After a settle time the next sweep begins. Estimation assumes zero-mean,
stationary PAM4 traffic.

We chose the following, and the rest of the chapter makes it exact:

- rounds stop while the loop updates and trims are written, so no round ever
  sums a sample taken under a trim that is still changing;
- one RAM word per slice, read and written at one slice per cycle, holds the
  slice's estimates and loop state, and no search over the RAM is made;
- every estimate is normalized by K before it is stored, so the loop gain does
  not change with the round length;
- the skew estimate of every slice averages all kept rounds of the sweep,
  because it costs only one counter per pair and a slice's skew would
  otherwise see one round in NGROUP;
- steps round half to even, and the re-centring mean rounds half up, so the
  sum of a re-centred kind is left in [-NSLICE/2, NSLICE/2).

Parameters and formats
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Parameter
     - Product
     - Other legal values
     - Meaning
   * - NSLICE
     - 128
     - 16, 4
     - ADC slices, one sample each per ADC word
   * - G
     - 16
     - NSLICE at NSLICE = 16 and 4
     - slices estimated side by side in one round
   * - NGROUP
     - 8
     - NSLICE / G
     - rounds per sweep when none is discarded
   * - L
     - 7
     - log2(NSLICE)
     - the re-centring shift

Any power of two from 4 to 128 for NSLICE with a power of two G dividing it
is also a legal build, and every rule below holds for it.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
     - Range used
   * - ADC sample x
     - 7-bit two's complement
     - -64..63
   * - round length exponent K
     - 4-bit field, values below 8 act as 8
     - 8..15
   * - offset estimate o (used by the round sums)
     - 7-bit signed, LSB
     - -64..63
   * - offset error e_o
     - 15-bit signed, units of 2^-8 LSB
     - -16384..16128
   * - gain error e_g
     - 16-bit signed, units of 2^-8 LSB
     - -32512..32512
   * - skew error e_s
     - 14-bit signed, units of 2^-12 of a sign-agreement fraction
     - -4096..4096
   * - pair count N_p of a round
     - K + 1 bits unsigned, 16 in the RTL
     - 0..2^K
   * - pair sum M_p of a sweep
     - K + 1 + NG bits unsigned, NG = log2(NGROUP)
     - 0..NGROUP·2^K
   * - accumulator acc
     - 16-bit signed, trim code in bits [15:10], fraction in [9:0]
     - -32768..32767
   * - trim code
     - 6-bit signed
     - -32..31
   * - step shift s
     - 5-bit unsigned
     - 0..31
   * - bounds LO, HI
     - 6-bit signed codes, per kind, common to every slice
     - -32..31

Kinds are numbered 0 (offset), 1 (gain) and 2 (skew) on every bus, field and
port.

Rounds and estimates
~~~~~~~~~~~~~~~~~~~~

Word w is the ADC word captured at edge w, as in the lane. In word w slice i
has the sample x_i(w). The loop starts a sweep by raising
``loop_sweep_run``. If it is high in cycle c and was low in cycle c - 1, the
first round of the sweep begins with word c + 1. A round that begins with word
s takes the words s..s + 2^K (2^K + 1 words). The next round begins with word
s + 2^K + 16, so 15 words between two rounds take part in neither. LOS_MAG
and LOS_MIN are taken as they stand in cycle s and hold for the whole round.
K is taken as it stands in cycle s of the sweep's first round and holds for
the whole sweep, so every round of a sweep has the same length and the pair
sums below add rounds of one length.

Rounds go to the groups in order 0, 1, ..., NGROUP - 1. Group g holds the
slices gG..gG + G - 1. A discarded round is repeated for the same group in the
next round. When the round of group NGROUP - 1 is kept, the sweep's estimation
ends and no further round begins until ``loop_sweep_run`` has fallen and risen
again.

Each slice keeps its offset estimate o_i in a register, 0 after either reset.
With d_i(w) = x_i(w) - o_i at 8 bits, where o_i is the value it holds in cycle
w, and b_i(w) = 1 when d_i(w) >= 0, the round of group g sums:

.. code-block:: text

   S_x,i  = sum over w = s..s+2^K-1 of x_i(w)                    i in group g
   S_a,i  = sum over w = s..s+2^K-1 of abs(d_i(w))               i in group g
   P_i    = count over w = s..s+2^K-1 of b_i(w) = 1              i in group g
   S_ref  = sum over w = s..s+2^K-1 and every slice j of abs(d_j(w))
   N_p    = count over w = s..s+2^K-1 of b_p(w) = b_(p+1)(w)     p = 0 .. NSLICE-1

Pair p is slices p and p + 1 of one word. Indices are taken modulo NSLICE, so
pair NSLICE - 1 is slice NSLICE - 1 of word w with slice 0 of word w + 1, and
pair -1 is that same pair. Every round counts all NSLICE pairs, whatever its
group. The last word s + 2^K enters only through slice 0 of pair NSLICE - 1
and through the discard rules.

Each pair also has a sweep sum M_p. The kept round of group 0 sets M_p = N_p,
and the kept round of every later group adds N_p to it. A discarded round
leaves M_p as it was. When the round of group NGROUP - 1 is kept, M_p holds
the pair's agreements over the NGROUP kept rounds of the sweep, NGROUP·2^K
words. With NGROUP = 1 it is the N_p of the one kept round.

A kept round gives, for every slice i of the group, with n = K - 8:

.. code-block:: text

   e_o,i = round(S_x,i / 2^n)                                  (S_x,i when n = 0)
   e_g,i = round((NSLICE · S_a,i - S_ref) / 2^(n + L))
   o_i   = (e_o,i + 128) >>> 8

The end of the sweep's estimation gives, for every slice i of the block, with
NG = log2(NGROUP):

.. code-block:: text

   e_s,i = round(16 · (M_(i-1) - M_i) / 2^(n + NG))            (16 · (M_(i-1) - M_i) when n + NG = 0)

round() is the lane's round half up, ``(v + 2^(m-1)) >>> m``. None of these
saturates: every result lies in the range of its format above. e_o is the
slice's mean in 1/256 LSB. e_g is the slice's mean absolute deviation less the
all-slice mean of the same round, so a common gain change between rounds,
such as an AGC step of the lane, cancels. e_s is C_(i-1) - C_i, with
C_p the fraction of the sweep's kept words whose two samples of pair p agree
in sign, in units of 2^-12. To first order it is proportional to R'(T)·(2δ_i - δ_(i-1) -
δ_(i+1)), with δ the slices' sampling skews and R the signal's correlation, and
the skew errors of all slices sum to zero around the ring.

The estimates go to the slice RAM one slice per cycle, each write with a bit
mask over the estimate half. With c = s + 2^K + 8, a kept round writes e_o and
e_g of slice gG + j in cycle c + j (``est_wr_valid`` high, mask over bits
[30:0]), and the RAM holds them from the next edge on. The new o_i of the
whole group take effect at edge c, before the next round's first word. When
the round kept was the sweep's last, its G writes are followed by two cycles
without a write and then by the skew stream, which writes e_s of slice i in
cycle c + G + 2 + i for i = 0..NSLICE - 1 (mask over bits [44:31]).
``est_sweep_done`` is high for one cycle, in cycle c + G + 2 + NSLICE. A
discarded round writes nothing and leaves every o_i and M_p as it was.

The loop reads the estimates from the RAM only, in MEASURE and APPLY, which
start after ``est_sweep_done``. So in a sweep's update every slice's e_o and
e_g come from its group's kept round and its e_s from the whole sweep. Between
two skew streams, readback shows the e_s of the last completed sweep beside
e_o and e_g of the current one.

Discarded rounds
~~~~~~~~~~~~~~~~

A round is discarded, and counted once under the first reason that applies,
if:

1. any of its 2^K + 1 words is not valid (``adc_valid`` low), counted in
   CNT_DISCARD_INVALID;
2. any of its 2^K + 1 words fails the amplitude rule, which is the lane's
   signal-detect rule with the block's own fields: the count of samples of the
   word with abs(x) >= LOS_MAG must be at least LOS_MIN. Counted in
   CNT_DISCARD_LOS;
3. any slice i of the group has P_i < 3·2^(K-3) or P_i > 5·2^(K-3), counted in
   CNT_DISCARD_BALANCE.

The first rule rejects a partial loss of signal in mid-round. The balance rule
rejects long runs of one level and patterns whose period divides NSLICE, which
would otherwise walk the trims to their bounds. The est unit signals the
outcome of every round in cycle s + 2^K + 8 with one pulse: ``est_round_kept``
or one of the three discard pulses. A round abandoned because
``loop_sweep_run`` fell signals nothing.

Loop update
~~~~~~~~~~~

Each slice has three 16-bit accumulators, acc_o, acc_g and acc_s, with the
trim code in the upper six bits, a pending bit per kind (the trim must still
be written to the ADC) and a freeze bit per kind, set by software. Per kind
the bounds LO and HI give the accumulator limits lo = LO · 2^10 and
hi = HI · 2^10 + 1023. A clamp to [lo, hi] is min(max(v, lo), hi), so LO
above HI gives hi.

Once ``est_sweep_done`` has been seen, the loop makes two passes over the
slices in ascending order, MEASURE and then APPLY. Both compute the same step
from the word as it stands before the update. For each kind k of slice i with
estimate e (for skew, -e_s when CTRL.POLARITY is set) and shift s_k:

.. code-block:: text

   v       = e · 2^8                                      24-bit signed
   step    = rne(v / 2^s_k)                               round half to even
   stepped = clamp(acc + step, lo_k, hi_k)                (clip if acc + step is outside)

rne(v / 2^s) is exact for s = 0. Otherwise, with q = v >>> s and r = v - q·2^s,
it is q + 1 when r > 2^(s-1), or r = 2^(s-1) and q is odd, and q when not. It
is unbiased on exact halves, so a loop with a zero-mean error does not drift.
A slice whose kind is disabled (CTRL.KIND_EN) or whose freeze bit for the kind
is set keeps its accumulator, with no clamp.

A positive estimate gives a positive step, and a positive code reduces a
positive error at the ADC (see the trim DACs below). So with the ADC model's
loop gain the offset loop corrects a fraction 2^(3 - s_o) of the offset error per
sweep, and the gain loop a fraction 0.128 · A · 2^(-s_g) of a relative gain
error, where A is the mean absolute sample in LSB. The skew loop gain follows
from the channel's R'(T).

MEASURE computes, per kind, the sum of the stepped accumulators over all slices
(23 bits at NSLICE = 128) and whether any slice is pinned: frozen, or with a
stepped accumulator equal to lo or hi. The pinned test is made per enabled
kind, and STATUS.PINNED is 0 for a kind that is not enabled. MEASURE writes
nothing. The mean of the gain and skew sums is m_k = (sum_k + NSLICE/2) >>> L.
A kind re-centres in this sweep if it is gain or skew, it is enabled and no
slice of it is pinned. Re-centring of a kind is suspended while any of its
slices is pinned, because pulling the others towards a frozen or clipped slice
every sweep would hold them off target while their steps cancel and the block
reads as converged. The offset kind is never re-centred.

While a kind stays suspended, its unpinned slices still step, and their
errors are measured against the other slices: e_g against the all-slice mean,
e_s as a second difference around the ring. So they settle at the pinned
slice's gain or skew rather than at their own zero, and a pinned slice far
from its own trim pulls the others towards their bounds, where more of them
clip. The targets hold for the unpinned slices only while the pinned one sits
near its own trim. Firmware that freezes a slice for long should therefore
leave the kind disabled, or freeze the slice at its converged code.

APPLY recomputes stepped for each slice and writes the slice's state back:

.. code-block:: text

   acc' = clamp(stepped - m_k, lo_k, hi_k)    kinds that re-centre (clip if outside)
   acc' = stepped                             other kinds

It sets pending_k when the code of acc' differs from the code of acc, and
keeps a pending bit that was already set. A slice counts one clip event of a
kind in APPLY if either of its clamps for that kind was active. MEASURE counts
nothing. The sweep counter advances when APPLY ends. A clip counter read during
APPLY returns a count between those before and after the update, and
SWEEP_COUNT and the clip counts are final from edge w + 1, APPLY ending at
edge w.

For a kind that re-centred with no clamp in APPLY, the new accumulators sum to
sum_k - NSLICE · m_k, which lies in [-NSLICE/2, NSLICE/2 - 1]. This is the
zero-sum invariant of the gain and skew trims. Such a sweep is one with no
pinned slice of the kind.

The trim code of a slice is acc[15:10]. Every change of a code, by the loop or
by software, goes to the ADC through a write pass.

The reset values of K and the shifts are those at which the residual targets
are met out of reset: K = 15 and shifts of 5 (offset), 6 (gain) and 2 (skew).
We took them from the convergence measurement of the model at NSLICE = 128
on the three test channels (``make targets``, ``dv/model/adccal_targets.py``),
where they meet every residual target. Shorter rounds or larger steps
converge in fewer cycles but average the estimates' noise over fewer words.
K = 10 with all shifts 6, for example, misses the offset target.

Trim writes and settling
~~~~~~~~~~~~~~~~~~~~~~~~

A write pass walks the slices from 0 to NSLICE - 1. It reads each slice's
word, and for a slice with any pending bit set it clears those bits and hands
the slice's codes with its pending mask to the trim unit, which writes them to
the ADC in kind order (offset, gain, skew), one transfer each. The trim port is
valid/ready. The ADC may hold ``trim_ready`` low for any time, and the request
holds every field stable until it is accepted.

The walk reads one slice a cycle. A slice with pending bits takes one more
cycle, in which the walk clears them and presents the record. The walk reads
the next slice only in a cycle in which no record is presented or the one
presented is taken at that cycle's edge. The pass ends at the first edge at
which the walk has handed over its last record and the trim unit has nothing
left to write. A pass that begins at edge p (its first cycle is cycle p),
clears C slices and never makes the walk wait ends at edge p + NSLICE + 2 + C,
or one edge after its last transfer is accepted if that is later.

A write pass follows every sweep's APPLY. An initial pass writes every trim of
every slice once, whatever its pending bits, and clears them. It runs after
either reset (after the RAM has been cleared) and whenever ENABLE is found set
while the loop is idle, because the ADC keeps its trims through a reset of
this block and the block and the ADC must agree before the loop moves.

After a pass, and only when CTRL.ENABLE is set, the loop waits SETTLE cycles
(CFG_SETTLE as it stands in the last cycle of the pass) and then starts the
next sweep. A SETTLE of 0 goes straight from the pass to the sweep.
If the pass ends at edge w, cycles w..w + SETTLE - 1 are settle cycles,
``loop_sweep_run`` rises in cycle w + SETTLE, and the sweep's first word is
w + SETTLE + 1. Every trim write was accepted at an edge a <= w - 1, so the
first round's first word is at least SETTLE + 2 edges after it.

A software trim write (TRIM_WRITE) clamps the code to the kind's bounds
(counting a clip event if it changed it), sets the slice's accumulator to
code · 2^10 (a cleared fraction) and sets its pending bit. The loop continues
from that value and the code reaches the ADC in the next write pass that reads
the slice, so readback, the loop and the ADC never disagree.

Sequence and timing
~~~~~~~~~~~~~~~~~~~

The loop's phase is visible in STATUS.PHASE.

.. list-table::
   :header-rows: 1

   * - Phase
     - Value
     - Activity
   * - IDLE
     - 0
     - nothing runs. ENABLE found set starts INIT.
   * - CLEAR
     - 1
     - the RAM is written with the reset word, one slice per cycle, NSLICE cycles
   * - INIT
     - 2
     - initial write pass of every trim
   * - SETTLE
     - 3
     - SETTLE cycles after a write pass
   * - SWEEP
     - 4
     - rounds run, ``loop_sweep_run`` is high
   * - MEASURE
     - 5
     - first pass, sums and pinned flags, no write
   * - APPLY
     - 6
     - second pass, steps, re-centring and write-back
   * - WRITE
     - 7
     - write pass of the changed trims

Either reset leads to CLEAR, then INIT. After INIT and after WRITE the loop
goes to SETTLE if ENABLE is set and to IDLE if not. ENABLE low in a SETTLE or
SWEEP cycle sends the loop to IDLE at the next edge, and a round in progress
is abandoned. MEASURE, APPLY and the write passes always complete. So an
ENABLE cleared and set again while they run has no effect, and otherwise
setting ENABLE always leads through INIT.

When a cleared ENABLE ends SWEEP at edge f, a round whose outcome is signalled
in cycle f or earlier (in the last SWEEP cycle or the one after it) is kept,
and its e_o and e_g writes complete. The skew stream stops when
``loop_sweep_run`` falls. Its writes in cycles up to f + 1 are made, and the
later slices are not written.

The loop takes CTRL.KIND_EN, CTRL.POLARITY, CFG_SHIFT, the three BOUND
registers and CFG_CONV as they stand in the first MEASURE cycle and holds them
until APPLY ends, so a sweep's update uses one value of each. MEASURE starts
in the cycle after ``est_sweep_done``. Each pass reads one slice per cycle
and takes NSLICE + 8 cycles, and APPLY starts when MEASURE ends. The write
pass starts when APPLY ends.

Converged status and interrupts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

At the end of every APPLY the loop takes the largest change of a trim code in
that sweep, abs(code(acc') - code(acc)) over every slice and every enabled
kind. If it is at most CFG_CONV.CONV_STEP the converged count increments,
saturating at 255, and otherwise it returns to 0. STATUS.CONVERGED is judged
at the same time and is set when the count is at least the CONV_SWEEPS taken
for that update (0 acts as 1), so a CFG_CONV write changes it at the end of the
next APPLY that takes the new value. The count and STATUS.CONVERGED are cleared
by either reset and by INIT. Software trim writes do not enter the measure.

.. list-table::
   :header-rows: 1

   * - Interrupt
     - Event
   * - CONVERGED
     - STATUS.CONVERGED rises
   * - BOUND
     - an APPLY ends with an accumulator of an enabled kind equal to its lo or hi
   * - STALL
     - a waiting cycle of a trim request whose wait, that cycle included, is at or above a non-zero STALL_LIMIT, once per request

STATUS.PINNED gives, per kind, the pinned flag of the last MEASURE, which is
the reason a kind's re-centring was suspended.

Rounding and saturation points
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Point
     - Rule
     - Event counter
   * - e_o, e_g, e_s, o
     - round half up, never saturates
     - none needed
   * - step
     - round half to even, never saturates (25 bits)
     - none needed
   * - acc + step
     - clamp to [lo, hi]
     - CNT_CLIP of the kind
   * - re-centring mean m
     - round half up, never saturates
     - none needed
   * - stepped - m
     - clamp to [lo, hi]
     - CNT_CLIP of the kind, once per slice with the step clamp
   * - software trim code
     - clamp to [LO, HI]
     - CNT_CLIP of the kind
   * - counters
     - saturate at their maximum
     - STATUS.CNT_SAT

Software access to the slices
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Software reaches the slice RAM through SLICE_INDEX, TRIM_WRITE, FREEZE_WRITE
and the readback registers RB_*. A write of SLICE_INDEX reads the slice's word
into the readback registers, and the write completes when they hold it, so
every RB_* register shows one word read at one edge. TRIM_WRITE and
FREEZE_WRITE change slice SLICE_INDEX and complete when the RAM holds the
change. They do not reload the readback registers.

The loop serves one such request at a time, under these rules:

- during CLEAR, MEASURE and APPLY none is served, and the access waits;
- any request waits while the write pass clears a slice's pending bits, and a
  write request also waits while the pass reads its slice at the same edge;
- a readback of the slice whose estimate ``est`` writes at the same edge waits
  one cycle;
- the write pass's own reads have precedence over a readback.

An access therefore waits at most 4·NSLICE + 24 cycles. MEASURE and APPLY take
2·(NSLICE + 8) cycles, and a write pass that clears every slice can then hold
the RAM for two cycles a slice, one to read it and one to clear it.

Resets
~~~~~~

``rst_n`` resets every register of the block asynchronously, and its release
is synchronized by ``erx_rst_sync`` as in the lane. While the internal reset
is asserted, PREADY is low and ``trim_valid`` is low.

The soft reset (CTRL.SOFT_RESET) resets est, loop and trim synchronously and
leaves the register file, the counters and the interrupt registers alone. It
acts at every edge after the edge that sets the bit, up to and including the
edge that clears it. While it acts the ADC bus is ignored and ``trim_valid`` is
low (a request not yet accepted is withdrawn, the one exception to its
stability). An APB access to a register marked "dp" completes with PSLVERR and
changes nothing when CTRL.SOFT_RESET is set in the cycle of its setup phase.

After either reset ends the loop clears the RAM (CLEAR), so every estimate,
accumulator, pending and freeze bit is 0, and then runs the initial write
pass, which writes code 0 to every trim. The offset estimates o_i and the
converged count are 0. rst_n also clears CTRL, so the loop then waits in
IDLE, while after a soft reset with ENABLE still set it settles and starts a
sweep.

Slice RAM
~~~~~~~~~

One word per slice, in two halves that are written separately and read
together.

.. list-table::
   :header-rows: 1

   * - Half
     - Bits
     - Field
   * - estimate
     - [14:0]
     - e_o
   * - estimate
     - [30:15]
     - e_g
   * - estimate
     - [44:31]
     - e_s
   * - state
     - [15:0]
     - acc_o
   * - state
     - [31:16]
     - acc_g
   * - state
     - [47:32]
     - acc_s
   * - state
     - [50:48]
     - pending bits, kind k in bit 48 + k
   * - state
     - [53:51]
     - freeze bits, kind k in bit 51 + k

The estimate half is written only by est (through the loop) and by CLEAR.
The state half is written by APPLY, the write pass, software requests and
CLEAR. Both halves are written with a bit mask, and CLEAR sets every bit. A read returns both halves of one slice in the cycle
after it is requested. A read and a write of the same slice at one edge never
happen, because the macro leaves that case undefined. At NSLICE = 128 each
half is an ASAP7 fakeregfile_128x64 macro (45 and 54 of 64 bits) in the layout
build, placed side by side. Every other build uses the behavioral model.

Trim DACs of the ADC model
~~~~~~~~~~~~~~~~~~~~~~~~~~

The testbench's ADC applies each slice's trims as below, c being the 6-bit
signed code last written for the slice and kind. Codes reach the ADC at the
edge that accepts them.

.. list-table::
   :header-rows: 1

   * - Kind
     - Step
     - Range
     - Effect of code c on slice i
   * - offset
     - 1/8 LSB
     - -4..+3.875 LSB
     - offset_i - c/8 LSB
   * - gain
     - 0.2 %
     - -6.4..+6.2 %
     - gain 1 + g_i - 0.002·c
   * - skew
     - 0.1 % UI
     - -3.2..+3.1 % UI
     - sampling instant delayed by δ_i - 0.001·c UI

A positive code reduces a positive error of each kind. The ranges cover the
mismatch the block is specified for: offsets up to ±3 LSB, gains up to ±4 %
and skews up to ±2 % UI. The residual targets after convergence are 0.15 LSB
rms of offset, 0.3 % rms of gain and 0.4 % UI rms of skew, the gain and skew
residuals being taken about their mean over the slices, which belongs to the
lane's AGC and CDR. Half a step of each DAC is well inside those targets.

erx_adccal unit boundaries
--------------------------

Every unit has ``clk``, ``rst_n`` (the synchronized asynchronous reset) and
``soft_rst`` (high while CTRL.SOFT_RESET is set), as in the lane. Each signal
is named after the unit that drives it, and ``erx_adccal`` only connects units
by name. Inputs from the register file are used as they stand in the cycle
the rules above name. Per-kind buses hold kind k in the k-th field from bit 0
up. SW = log2(NSLICE) is the slice index width.

erx_adccal_est
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``adc_valid``, ``adc_data``
     - in
     - 1, 7·NSLICE
     - top-level ADC bus, captured at every edge
   * - ``csr_round_k``
     - in
     - 4
     - CFG_ROUND.K, taken in the first cycle of a sweep's first round
   * - ``csr_los_mag``, ``csr_los_min``
     - in
     - 6, 8
     - CFG_ROUND.LOS_MAG and LOS_MIN, taken in the first cycle of a round
   * - ``loop_sweep_run``
     - in
     - 1
     - rounds run while high, a rise starts a sweep at group 0
   * - ``est_wr_valid``, ``est_wr_slice``, ``est_wr_data``, ``est_wr_mask``
     - out
     - 1, SW, 45, 45
     - estimate write of one slice, fields as the RAM's estimate half, bits with the mask set are written
   * - ``est_sweep_done``
     - out
     - 1
     - one-cycle pulse after the skew stream of a sweep is written
   * - ``est_round_kept``
     - out
     - 1
     - one-cycle pulse per kept round, cycle s + 2^K + 8
   * - ``est_discard_invalid``, ``est_discard_los``, ``est_discard_balance``
     - out
     - 1 each
     - one-cycle pulse per discarded round, one reason, cycle s + 2^K + 8

The unit captures the ADC word in its own register, so word w is there in
cycle w. The offset-corrected sample of every slice, its abs value and its
sign are registered at edge w + 1. A mux per group position then takes the
group's samples into registers at edge w + 2, and the NSLICE pair agreements
(one XNOR each) are registered beside them and counted by one incrementer per
pair. No multiplier is used.

The all-slice abs sum is a binary adder tree registered after its first three
levels and at its root, so a word's sum enters S_ref at edge w + 4. The group's
sums and the pair counts are complete at edge s + 2^K + 2 and S_ref at
s + 2^K + 3. The offset and gain estimates of all G slices are computed side by side in two registered stages and are
loaded, together with the group's new o, at edge s + 2^K + 8 into a register
that shifts one slice out per cycle. The shift register is needed because the
next round starts summing before the last estimate of this one is written.

The pair sums M_p are registers beside the pair counters, loaded or added at
the outcome edge of a kept round. For the skew stream they rotate by one pair
per cycle, so the difference M_(i-1) - M_i is always taken between the last
and the first register, and two registered stages scale and round it. A sweep
rotates them NSLICE times, which leaves every M_p back in its place.

A round is abandoned when ``loop_sweep_run`` is low in any cycle from s to
s + 2^K + 7. Once the outcome is signalled in cycle s + 2^K + 8, a kept round
writes all G estimates whatever ``loop_sweep_run`` does meanwhile. The skew
stream of the sweep's last round reads slice i in cycle c + G + i, and a
cycle among these with ``loop_sweep_run`` low stops it. That slice and the
later ones are not written, and ``est_sweep_done`` is not given. This happens
only when ENABLE is cleared in SWEEP, when the loop has already left the
sweep, and it keeps a late ``est_sweep_done`` out of the next sweep.

erx_adccal_loop
~~~~~~~~~~~~~~~

The loop holds the sequencer, the RAM port arbitration, the write-pass walk,
the converged measure and three instances of ``erx_adccal_step``, the step,
clamp and re-centring pipeline of one kind.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``csr_enable``, ``csr_kind_en``, ``csr_polarity``
     - in
     - 1, 3, 1
     - CTRL.ENABLE, KIND_EN and POLARITY
   * - ``csr_shift``
     - in
     - 15
     - CFG_SHIFT, kind k in bits [5k+4:5k]
   * - ``csr_bound_lo``, ``csr_bound_hi``
     - in
     - 18, 18
     - BOUND_*.LO and HI, kind k in bits [6k+5:6k]
   * - ``csr_settle``
     - in
     - 16
     - CFG_SETTLE, taken in the first settle cycle
   * - ``csr_conv_step``, ``csr_conv_sweeps``
     - in
     - 6, 8
     - CFG_CONV fields
   * - ``csr_slice_req``, ``csr_slice_op``, ``csr_slice_index``
     - in
     - 1, 2, SW
     - software slice request, held until acknowledged. op 0 reads, 1 writes a trim, 2 writes the freeze bits
   * - ``csr_slice_kind``, ``csr_slice_code``, ``csr_slice_freeze``
     - in
     - 2, 6, 3
     - TRIM_WRITE and FREEZE_WRITE fields of the request
   * - ``loop_slice_ack``
     - out
     - 1
     - one-cycle pulse, the request is done. csr_slice_req is low in the next cycle
   * - ``loop_slice_word``
     - out
     - 99
     - the slice's word for a read, estimate half in bits [44:0], state half in [98:45], valid with the ack
   * - ``est_wr_valid``, ``est_wr_slice``, ``est_wr_data``, ``est_wr_mask``
     - in
     - 1, SW, 45, 45
     - estimate writes, passed to the RAM in the same cycle
   * - ``est_sweep_done``
     - in
     - 1
     - the sweep's estimates are all written
   * - ``loop_sweep_run``
     - out
     - 1
     - high in SWEEP
   * - ``loop_rec_valid``, ``trim_rec_ready``
     - out, in
     - 1, 1
     - write-pass record handshake, taken at an edge where both are high
   * - ``loop_rec_slice``, ``loop_rec_code``, ``loop_rec_pending``
     - out
     - SW, 18, 3
     - the record: slice, codes (kind k in bits [6k+5:6k]) and kinds to write
   * - ``trim_idle``
     - in
     - 1
     - the trim unit holds no record and no request
   * - ``ram_rd_en``, ``ram_rd_slice``, ``ram_rd_data``
     - out, out, in
     - 1, SW, 99
     - RAM read, data in the next cycle
   * - ``ram_est_wr_en``, ``ram_est_wr_slice``, ``ram_est_wr_data``, ``ram_est_wr_mask``
     - out
     - 1, SW, 45, 45
     - estimate half write, bits with the mask set are written
   * - ``ram_state_wr_en``, ``ram_state_wr_slice``, ``ram_state_wr_data``, ``ram_state_wr_mask``
     - out
     - 1, SW, 54, 54
     - state half write, bits with the mask set are written
   * - ``loop_phase``
     - out
     - 3
     - STATUS.PHASE
   * - ``loop_converged``, ``loop_conv_count``, ``loop_pinned``
     - out
     - 1, 8, 3
     - STATUS fields
   * - ``loop_sweep_event``
     - out
     - 1
     - one-cycle pulse when APPLY ends
   * - ``loop_clip_event``
     - out
     - 3
     - one-cycle pulse per kind and clipped slice (APPLY or software write)
   * - ``loop_converged_event``, ``loop_bound_event``
     - out
     - 1, 1
     - one-cycle interrupt events

erx_adccal_trim
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``loop_rec_valid``, ``loop_rec_slice``, ``loop_rec_code``, ``loop_rec_pending``
     - in
     - 1, SW, 18, 3
     - write-pass record
   * - ``trim_rec_ready``
     - out
     - 1
     - high when the unit holds no record, so a record is taken whole
   * - ``trim_idle``
     - out
     - 1
     - no record held and no request. It is a register, low in the cycle after a record is taken and high in the cycle after the last transfer is accepted
   * - ``trim_valid``, ``trim_slice``, ``trim_kind``, ``trim_code``
     - out
     - 1, SW, 2, 6
     - top-level trim port, registered, stable until accepted
   * - ``trim_ready``
     - in
     - 1
     - top-level trim port
   * - ``csr_stall_limit``
     - in
     - 20
     - CFG_STALL.STALL_LIMIT, current
   * - ``trim_stall_event``
     - out
     - 1
     - one-cycle pulse for the stall event below
   * - ``trim_stalled``
     - out
     - 1
     - a request is waiting beyond the limit, STATUS.STALLED

A record with pending mask p is written as one transfer per set bit of p, in
kind order. The first transfer is presented in the cycle after the record is
taken and each following one in the cycle after the one before it is
accepted. The wait of a request counts the cycles in which ``trim_valid`` is
high and ``trim_ready`` low. In such a cycle the wait including that cycle is
compared with the current STALL_LIMIT, and the first cycle in which it is at
least STALL_LIMIT gives the stall event, at the next edge. A STALL_LIMIT
written below the wait already counted therefore gives the event in the next
waiting cycle. A STALL_LIMIT of 0 gives none.

``trim_rec_ready`` and ``trim_idle`` come from one register. A record is taken
only while the unit is idle, so the transfers of two records are separated by
one cycle with ``trim_valid`` low. A record with an empty pending mask is taken
and writes nothing. The wait count saturates at 2^20 - 1. ``trim_stalled`` is
set with the stall event and stays set until that request is accepted or
withdrawn by a reset, and a request gives no second event while it is set,
whatever STALL_LIMIT is written.

erx_adccal_csr
~~~~~~~~~~~~~~

The register file has the APB ports and ``irq`` of the interface document and
drives every ``csr_`` signal above from its registers, and ``soft_rst`` from
CTRL.SOFT_RESET. Its APB response and access registers are an instance of
``erx_apb_slave`` and its IRQ_RAW, IRQ_ENABLE and ``irq`` registers an
instance of ``erx_irq_reg``, the same modules the lane's ``erx_csr`` uses, so
each block's file list names both. It counts ``loop_sweep_event``, ``loop_clip_event`` and the
est discard pulses into the counter registers and takes the ``_event`` pulses
into IRQ_RAW. For SLICE_INDEX, TRIM_WRITE and FREEZE_WRITE it raises
``csr_slice_req`` in the cycle after the access phase begins and completes
the access in the cycle after ``loop_slice_ack``. On a read ack it loads the
readback registers from ``loop_slice_word``.

We settled these points, which the interface chapter leaves open:

- A write of SLICE_INDEX always reads a slice. With PSTRB[0] clear the index
  keeps its value and that slice is read. The index register takes its new
  value with the request, before the access completes, and no access can read
  it in between.
- A TRIM_WRITE whose PSTRB[1:0] are not both set, and a FREEZE_WRITE with
  PSTRB[0] clear, complete at once with no error and change nothing. KIND 3
  gives PSLVERR only when PSTRB[1] is set.
- Reads of CMD, TRIM_WRITE and FREEZE_WRITE complete with PSLVERR, as the APB
  rules of the interface chapter state. The lane's CMD reads as 0 instead.
- LO and HI of the BOUND registers read back as written, six bits each with no
  sign extension, as the reset value 0x00001F20 shows.
- CMD.CNT_CLR clears the counters at the edge that completes its write, so an
  event counted at that edge is lost. STATUS.CNT_SAT is set while any counter
  holds its maximum, so CNT_CLR clears it as well.
- The readback registers are cleared by ``rst_n`` only and keep their values
  through the soft reset.

erx_adccal_ram
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``rd_en``, ``rd_slice``, ``rd_data``
     - in, in, out
     - 1, SW, 99
     - read of both halves, data in the cycle after rd_en
   * - ``est_wr_en``, ``est_wr_slice``, ``est_wr_data``, ``est_wr_mask``
     - in
     - 1, SW, 45, 45
     - estimate half write with a bit mask
   * - ``state_wr_en``, ``state_wr_slice``, ``state_wr_data``, ``state_wr_mask``
     - in
     - 1, SW, 54, 54
     - state half write with a bit mask

It has ``clk`` only and no reset. Callers use ``rd_data`` only in the cycle
after rd_en, because the macro does not promise to hold it longer.
