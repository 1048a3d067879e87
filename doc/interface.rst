Espoo-RXDSP lane interface
==========================

The top module is ``erx_lane``. It has one parameter, ``NSYM`` (128, 16, 8 or
4), one clock and one asynchronous reset. Every output is driven from a
register. The arithmetic and the cycle timing behind each port are in the
specification (``doc/specification.rst``).

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - lane clock, 415 MHz in the product, derived from the phase interpolator
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low, release synchronized inside
   * - ``adc_valid``
     - in
     - 1
     - the ADC word is valid
   * - ``adc_data``
     - in
     - 7·NSYM
     - slice i in bits [7i+6:7i], two's complement, slice 0 earliest
   * - ``pi_code``
     - out
     - 7
     - phase code, 128 steps per UI, an increase of one delays sampling by 1/128 UI
   * - ``vga_code``
     - out
     - 6
     - VGA gain code
   * - ``rx_valid``
     - out
     - 1
     - the bit word is valid
   * - ``rx_data``
     - out
     - 2·NSYM
     - Gray-decoded bits, bit j is the j-th in transmission order (bit 2i is the MSB of symbol i)
   * - ``rx_lock``
     - out
     - 1
     - the sequencer is in TRACK
   * - ``apb_psel``
     - in
     - 1
     - APB4 select
   * - ``apb_penable``
     - in
     - 1
     - APB4 enable
   * - ``apb_pwrite``
     - in
     - 1
     - APB4 write
   * - ``apb_paddr``
     - in
     - 12
     - byte address, bits [1:0] ignored
   * - ``apb_pwdata``
     - in
     - 32
     - write data
   * - ``apb_pstrb``
     - in
     - 4
     - write byte strobes
   * - ``apb_pprot``
     - in
     - 3
     - accepted and ignored
   * - ``apb_prdata``
     - out
     - 32
     - read data, 0 on PSLVERR
   * - ``apb_pready``
     - out
     - 1
     - transfer complete
   * - ``apb_pslverr``
     - out
     - 1
     - transfer error
   * - ``irq``
     - out
     - 1
     - level, active high, OR of IRQ_STATUS

There is no ready on the ADC or bit bus. The lane takes one ADC word every
cycle and produces one bit word every cycle, with ``rx_valid`` telling which
are good. The ADC word and the bit word of block b are 25 cycles apart in every
build.

Outside devices
---------------

The phase interpolator and the ADC may add 0 to 6 cycles of latency: the ADC
word captured at edge e may be sampled with the code that ``pi_code`` held in
cycle e - 1 - L_ext, for a fixed L_ext of 0 to 6. The same holds for
``vga_code``. Firmware writes L_ext into CFG_CENTRE.L_EXT, from which the
acquisition's Centre step knows which phase sampled each block. The phase interpolator clocks the lane, so a code wrap from 127
to 0 moves the sampling instant by 1/128 UI and never adds or drops a symbol.

APB
---

The register file is an APB4 slave on ``clk``. The response is registered, so
a transfer completes with no wait state unless stated below.

- A write takes effect at the edge that completes its access phase (edge e).
  A register holds its new value in cycle e, and a command is requested in
  cycle e.
- Byte lanes with PSTRB clear are not written. For CMD and IRQ_RAW, bits in a
  lane with PSTRB clear do nothing.
- Unmapped addresses, writes to read-only registers and reads of nothing
  complete with PSLVERR, return 0 and change nothing. A read of CMD returns 0
  with no error outside the soft-reset window below. Inside it, a read of CMD
  completes with PSLVERR like every "dp" register.
- While the soft reset is set and for two cycles after it clears, an access
  to a register marked "dp" (owned by the datapath) completes with PSLVERR,
  returns 0 and changes nothing. An access whose setup phase is in cycle s
  is refused when CTRL.SOFT_RESET was set in any of cycles s - 2 to s,
  because the datapath registers take the soft reset two cycles after the
  bit. Without wait states s is e - 2, e being the completing edge.
- While the internal reset is asserted PREADY is low. An access whose setup
  phase falls in that time waits with PREADY low and is decoded at edge r + 2,
  r being the first edge at which ``rst_n`` is sampled high. The first access
  after either reset completes normally. For the soft reset this is the first
  access with its setup phase in cycle f + 2 or later, f being the edge that
  completes the write clearing CTRL.SOFT_RESET. An access to a "dp" register
  placed back to back with that write (setup in cycle f) completes with
  PSLVERR.
- A read of HIST_DATA completes after 1 to 8 wait states, and while the
  histogram's zeroing sweep runs it waits until the sweep ends. A read of
  HIST_DATA while HIST_CTRL.RUN is set completes with PSLVERR.

Read timing
~~~~~~~~~~~

The register file decodes an access at the edge that ends its setup phase,
so a read completed at edge e returns the values of cycle e - 2 (as they are
after edge e - 2). This holds for every register but HIST_DATA, at every
access, including the first after either reset.

.. list-table::
   :header-rows: 1

   * - Registers
     - Read completed at edge e returns
   * - ID, PARAM
     - constants
   * - CTRL, CFG_FFE to CFG_MON, ERR_MAX, PV_MAX, TIMEOUT0 to TIMEOUT2, RETRY_LIMIT, MANUAL, FREEZE, HIST_LEN, HIST_ADDR, CFG_CENTRE, IRQ_ENABLE, SHADOW[k], BOUND[k]
     - the register in cycle e - 2, so a write completed at edge w is seen by the next access, which completes at edge w + 2 at the earliest
   * - HIST_CTRL
     - RUN in cycle e - 2. A histogram stop in cycle c clears RUN at edge c + 1
   * - IRQ_RAW, IRQ_STATUS
     - the bits in cycle e - 2. An event in cycle c sets its bit at edge c + 1, so the read shows the events of cycles up to e - 3
   * - STATUS
     - every field in cycle e - 2
   * - CDR_PHASE, CDR_INT
     - PHI and I in cycle e - 2, the values of ``trc_cdr_phase`` and ``trc_cdr_int`` in that cycle
   * - AGC_STATUS
     - the AGC integrator and ``vga_code`` in cycle e - 2
   * - SNR, MSE
     - the last finished measurement in cycle e - 2. Both are loaded at the edge before the one that sets IRQ_RAW.SNR_DONE, so a read that follows a read showing SNR_DONE returns that measurement or a later one
   * - CNT_FFE_SAT to CNT_HIST_SAT, PRBS_BITS_LO to PRBS_ERRS_HI
     - the snapshot registers in cycle e - 2, never the live counts
   * - ACTIVE[k]
     - the active bank in cycle e - 2 (A[e - 2])
   * - SNAPSHOT[k]
     - the snapshot bank in cycle e - 2
   * - CMD
     - 0
   * - HIST_DATA
     - the bin count from the histogram RAM in the cycle in which the monitor takes the request, with HIST_ADDR of that cycle (below)

A command written by an access completed at edge w is requested in cycle w
and changes the state it acts on at edge w + 1. The read that follows the
write back to back completes at edge w + 2 and still returns the state from
before the command. Any read completed at edge w + 3 or later sees it:

- CNT_SNAP: the CNT and PRBS snapshot registers hold the live counts of
  cycle w, which include the event counts present at the unit ports up to
  cycle w - 1.
- CNT_CLR: STATUS.CNT_SAT and STATUS.PRBS_SAT are clear in cycle w + 1. The
  snapshot registers keep their values.
- CAPTURE: SNAPSHOT[k] holds A[w].
- LOAD: ACTIVE[k] holds the shadow bank of cycle w, and STATUS.EPOCH has
  toggled.
- RESTART: STATUS.STATE and RETRY_COUNT show the restart (outside IDLE).
- HIST_CLEAR: HIST_CTRL.RUN is clear and STATUS.HIST_BUSY is set in cycles
  w + 1 to w + 128.
- PRBS_RESYNC: STATUS.PRBS_SYNC is clear in cycle w + 1.

A HIST_DATA read sets its request in the first cycle of its access phase. The
monitor takes the request in the first cycle t in which the zeroing sweep is
not running and no sample is in its pipeline, reads the RAM word of HIST_ADDR
as it is in cycle t, and the access completes at edge t + 4. The count includes
every sample taken before that cycle. While RUN is set the read is refused
(above), so no sample is taken between the request and the answer.

Register map
------------

Access types are RW (read and write), RO (read only), WO (write only, reads
as 0), W1C (write one to clear). Owner "csr" registers keep working during
the soft reset, "dp" registers do not. A register with one signed field
(SHADOW, ACTIVE, SNAPSHOT, CDR_INT, SNR) reads it sign-extended to 32 bits.
The LO and HI fields of BOUND are sign-extended within their own 10 bits, and
PIN_TARGET reads back as written. Unused bits read as 0.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Owner
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - csr
     - 0x45525844
     - [31:0] identifier
   * - 0x004
     - PARAM
     - RO
     - csr
     - build
     - [7:0] NSYM, [15:8] SEG, [23:16] LEAD
   * - 0x008
     - CTRL
     - RW
     - csr
     - 0
     - [0] ENABLE, [1] SOFT_RESET, [2] MANUAL, [3] SHADOW_EDIT, [4] ADAPT_HOLD, [5] PIN_EN
   * - 0x00C
     - CMD
     - WO
     - dp
     - 0
     - [0] LOAD, [1] CAPTURE, [2] RESTART, [3] CNT_SNAP, [4] CNT_CLR, [5] HIST_CLEAR, [6] PRBS_RESYNC
   * - 0x010
     - STATUS
     - RO
     - dp
     - 0x00000080
     - [2:0] STATE, [4] LOCK, [5] LOS, [6] EPOCH, [7] HIST_BUSY (set from a reset until its sweep ends), [8] PRBS_SYNC, [9] PRBS_ZERO_SEED, [10] PRBS_SAT, [11] CNT_SAT, [23:16] RETRY_COUNT
   * - 0x014
     - IRQ_RAW
     - W1C
     - csr
     - 0
     - [0] LOCK, [1] LOL, [2] LOS, [3] RETRY_LIMIT, [4] PRBS_LOCK, [5] PRBS_ERR, [6] HIST_DONE, [7] SNR_DONE, [8] CNT_SAT
   * - 0x018
     - IRQ_ENABLE
     - RW
     - csr
     - 0
     - [8:0] as IRQ_RAW
   * - 0x01C
     - IRQ_STATUS
     - RO
     - csr
     - 0
     - [8:0] IRQ_RAW & IRQ_ENABLE
   * - 0x020
     - CFG_FFE
     - RW
     - csr
     - 0x00002003
     - [2:0] MAIN_CURSOR (0 and 1 act as 2, 6 and 7 as 5), [13:8] TARGET_U, [17:16] DECIMATION (D = 8 · 2^v)
   * - 0x024
     - CFG_CDR
     - RW
     - csr
     - 0x00106222
     - [3:0] KP_ACQ, [7:4] KI_ACQ, [11:8] KP_TRK, [15:12] KI_TRK, [23:16] TRANS_MIN
   * - 0x028
     - CFG_PIN
     - RW
     - csr
     - 0x00010000
     - [9:0] PIN_TARGET (signed), [23:16] PIN_DEADBAND, [26:24] PIN_SHIFT
   * - 0x02C
     - CFG_MU
     - RW
     - csr
     - 0x28884110
     - [2:0] MU_TAP_ACQ, [6:4] MU_ALPHA_ACQ, [10:8] MU_LEVEL_ACQ, [14:12] MU_THR_ACQ, [18:16] MU_TAP_TRK, [19] TAP_VOTE_TRK, [22:20] MU_ALPHA_TRK, [23] ALPHA_VOTE_TRK, [26:24] MU_LEVEL_TRK, [27] ALPHA_SLOW_TRK, [30:28] MU_THR_TRK
   * - 0x030
     - CFG_AGC
     - RW
     - csr
     - 0x20C44020
     - [5:0] AGC_MAG, [15:8] AGC_TARGET (samples per 128), [18:16] MU_AGC, [23:20] AGC_TOL (samples per 128, the AGC exit holds the mean of 32 frames within AGC_TOL / 4), [29:24] AGC_INIT
   * - 0x034
     - CFG_LOS
     - RW
     - csr
     - 0x10101008
     - [5:0] LOS_MAG, [15:8] LOS_MIN, [23:16] LOS_BLOCKS (0 acts as 1), [31:24] SD_BLOCKS (0 acts as 1)
   * - 0x038
     - CFG_LOCK
     - RW
     - csr
     - 0x00084183
     - [3:0] LOCK_WIN (window 2^(v + 6) cycles, in MLSE 2^(v + 6 + X), X = max(DECIMATION - 1, 0) from the sequencer's copy of DECIMATION, which loads only in IDLE), [11:4] ERR_THRESHOLD, [15:12] LOL_COUNT, [19:16] ALPHA_SETTLE (an MLSE lock window passes only if α changed by at most this many 1/16 steps over it, 0 turns the check off)
   * - 0x03C
     - ERR_MAX
     - RW
     - csr
     - 0x00000200
     - [15:0] ERR_MAX
   * - 0x040
     - PV_MAX
     - RW
     - csr
     - 0x00080000
     - [31:0] PV_MAX (per 2^(LOCK_WIN + 6) cycles, compared as min(PV_MAX · 2^X, 2^32 - 1) over an MLSE window)
   * - 0x044
     - CFG_ACQ
     - RW
     - csr
     - 0x230C2332
     - [2:0] ACQ_WIN (measure window 2^(v + 8) cycles), [7:4] ACQ_PULL (pull-in 2^(v + 6) cycles), [11:8] ACQ_CONFIRM (confirm window 2^(v + 6) cycles), [14:12] ACQ_SMOOTH, [23:16] ACQ_SPAN (error counts per block), [27:24] ACQ_REPEAT (measure again while abs(N) >= v, 0 never), [31:28] ACQ_MARGIN (confirm level margin above the Centre reference, error counts per block)
   * - 0x048
     - TIMEOUT0
     - RW
     - csr
     - 0x00400040
     - [15:0] TO_SIGNAL_DETECT, units of 64 cycles, [31:16] TO_AGC, units of 64 AGC frames (64·128/NSYM cycles)
   * - 0x04C
     - TIMEOUT1
     - RW
     - csr
     - 0x00400100
     - [15:0] TO_CDR_COARSE, [31:16] TO_FFE_SLICER
   * - 0x050
     - TIMEOUT2
     - RW
     - csr
     - 0x00400100
     - [15:0] TO_MLSE (in units of 64 · 2^X cycles, X as for LOCK_WIN), [31:16] TO_LOS_HOLD
   * - 0x054
     - RETRY_LIMIT
     - RW
     - csr
     - 0x00000008
     - [7:0] RETRY_LIMIT (0 never fires)
   * - 0x058
     - MANUAL
     - RW
     - csr
     - 0
     - [0] CDR_RUN, [1] CDR_INTEGRATE, [2] GAIN_TRACK, [3] AGC_RUN, [4] AGC_LEVEL_HOLD, [5] TAP_EN, [6] ALPHA_EN, [7] LEVEL_EN, [8] THR_EN, [9] MLSE_DECISIONS
   * - 0x05C
     - FREEZE
     - RW
     - csr
     - 0
     - [23:0] one bit per coefficient index k
   * - 0x060
     - CFG_MON
     - RW
     - csr
     - 0x004000C0
     - [0] SNR_EN, [8:4] SNR_LOG2 (8..20, others act as the nearest), [12] PRBS_EN, [27:16] PRBS_THRESHOLD
   * - 0x064
     - HIST_CTRL
     - RW
     - csr
     - 0
     - [0] RUN, cleared by the lane when HIST_LEN samples are taken
   * - 0x068
     - HIST_LEN
     - RW
     - csr
     - 0
     - [31:0] samples per run, 0 runs until stopped
   * - 0x06C
     - HIST_ADDR
     - RW
     - csr
     - 0
     - [8:0] bin read by HIST_DATA
   * - 0x070
     - HIST_DATA
     - RO
     - dp
     - 0
     - [15:0] count of bin HIST_ADDR
   * - 0x074
     - CFG_CENTRE
     - RW
     - csr
     - 0x00001020
     - [2:0] L_EXT (latency of the phase interpolator and ADC, cycles), [5:4] CTR_SLEW (slew 2^v codes per cycle, 3 acts as 2), [9:8] CTR_PASSES (bins summed over 2^v UIs of slew), [13:12] CTR_TOL (confirm tolerance, reference >> (3 - v), 0 none)
   * - 0x080
     - CDR_PHASE
     - RO
     - dp
     - 0
     - [16:0] phase accumulator, [16:10] is pi_code
   * - 0x084
     - CDR_INT
     - RO
     - dp
     - 0
     - [21:0] integral I (signed)
   * - 0x088
     - AGC_STATUS
     - RO
     - dp
     - 0x00208000
     - [15:0] AGC integrator, [21:16] vga_code
   * - 0x08C
     - SNR
     - RO
     - dp
     - 0
     - [11:0] SNR estimate, 1/16 dB (signed)
   * - 0x090
     - MSE
     - RO
     - dp
     - 0
     - [31:0] mean squared detection error in 1/16 LSB² of y (16 reads as one LSB²), saturating
   * - 0x0A0
     - CNT_FFE_SAT
     - RO
     - dp
     - 0
     - snapshot of the FFE saturation counter
   * - 0x0A4
     - CNT_BM_SAT
     - RO
     - dp
     - 0
     - snapshot of the branch-metric saturation counter
   * - 0x0A8
     - CNT_CDR_CLAMP
     - RO
     - dp
     - 0
     - snapshot of the CDR step clamp counter
   * - 0x0AC
     - CNT_INT_BOUND
     - RO
     - dp
     - 0
     - snapshot of the integral bound counter
   * - 0x0B0
     - CNT_COEF_CLIP
     - RO
     - dp
     - 0
     - snapshot of the coefficient clip counter
   * - 0x0B4
     - CNT_AGC_LIMIT
     - RO
     - dp
     - 0
     - snapshot of the AGC limit counter
   * - 0x0B8
     - CNT_HIST_SAT
     - RO
     - dp
     - 0
     - snapshot of the histogram bin saturation counter
   * - 0x0C0
     - PRBS_BITS_LO
     - RO
     - dp
     - 0
     - snapshot, bits [31:0] of the PRBS bit count
   * - 0x0C4
     - PRBS_BITS_HI
     - RO
     - dp
     - 0
     - snapshot, [15:0] bits [47:32] of the PRBS bit count
   * - 0x0C8
     - PRBS_ERRS_LO
     - RO
     - dp
     - 0
     - snapshot, bits [31:0] of the PRBS error count
   * - 0x0CC
     - PRBS_ERRS_HI
     - RO
     - dp
     - 0
     - snapshot, [15:0] bits [47:32] of the PRBS error count
   * - 0x100 + 4k
     - SHADOW[k]
     - RW
     - csr
     - presets
     - coefficient k (k = 0..23) in its own width, signed except α
   * - 0x200 + 4k
     - BOUND[k]
     - RW
     - csr
     - bounds
     - [9:0] LO, [25:16] HI, in the coefficient's own width
   * - 0x300 + 4k
     - ACTIVE[k]
     - RO
     - dp
     - presets
     - [15:0] accumulator k of the active bank, signed except α
   * - 0x380 + 4k
     - SNAPSHOT[k]
     - RO
     - dp
     - 0
     - [15:0] accumulator k of the snapshot bank, signed except α

Coefficient index k is that of the specification: 0..15 taps, 16..18
thresholds, 19 α, 20..23 levels. Field widths are 10 bits for taps, 9 bits for
thresholds and levels and 6 bits for α. A write keeps the low bits of each
field, and a read returns the stored field, extended by its sign.

.. list-table:: Presets and bounds at reset
   :header-rows: 1

   * - k
     - SHADOW reset
     - LO reset
     - HI reset
   * - 0..15
     - 128 for k = 3, 0 otherwise
     - -512
     - 511
   * - 16, 17, 18
     - -64, 0, 64
     - -256
     - 255
   * - 19
     - 0
     - 0
     - 48
   * - 20, 21, 22, 23
     - -96, -32, 32, 96
     - -256
     - 255

The active bank takes the presets of this table, in the accumulator format
with a zero fraction, at either reset. The snapshot bank resets to zero.

PIN_TARGET sets the sampling phase that the CDR holds, through the first
pre-cursor tap c_(m-1). Firmware programs the c_(m-1) of a floating-point
MMSE equalizer with the lane's tap count and main cursor at the channel's best
sampling phase, in tap units at the AGC's working gain. Acquisition can run
with the value at the pulse peak, which lies close to where the phase detector
settles alone. The CDR does not apply PIN_TARGET directly. Its applied
target starts from the c_(m-1) of the bank whenever the pin comes on or a LOAD
takes effect, and walks to PIN_TARGET at one step per 128 cycles (specification,
erx_cdr). PIN_TARGET can therefore be written in one step at any time, also
while the lane is locked, and keeps its value across a restart.

Interrupts
----------

An event sets its IRQ_RAW bit whether or not it is enabled. ``irq`` is the OR
of IRQ_STATUS. When an event and a W1C of its bit fall in the same cycle the
bit stays set, so no event is lost.

.. list-table::
   :header-rows: 1

   * - Bit
     - Event
   * - LOCK
     - the sequencer enters TRACK
   * - LOL
     - the sequencer leaves TRACK on loss of lock
   * - LOS
     - loss of signal is asserted, also when LOS_BLOCKS is lowered from above the run without signal to the run or below
   * - RETRY_LIMIT
     - the retry count reaches RETRY_LIMIT, also when RETRY_LIMIT is lowered from above the count to the count or below
   * - PRBS_LOCK
     - the PRBS checker enters SYNC
   * - PRBS_ERR
     - a valid block in SYNC has at least one bit error
   * - HIST_DONE
     - the histogram stops after HIST_LEN samples
   * - SNR_DONE
     - an SNR measurement finishes
   * - CNT_SAT
     - an event counter or the PRBS bit count saturates

Commands and collisions
-----------------------

Commands are one-cycle requests in the cycle after the write's completing
edge. Several commands in one write all act in the same cycle, with these
outcomes:

.. list-table::
   :header-rows: 1

   * - Requests in one cycle
     - Outcome
   * - LOAD and CAPTURE
     - the snapshot holds the bank from before the LOAD
   * - LOAD and an adaptive update at the same edge
     - the LOAD is taken and the update is lost, and updates at the next 27 edges are discarded
   * - software LOAD and automatic LOAD
     - the software LOAD (shadow bank) is taken
   * - CAPTURE and an adaptive update
     - the snapshot holds the bank from before the update
   * - APB shadow write and any LOAD in the same cycle
     - the LOAD copies the shadow bank without that write, which a later LOAD sees
   * - RESTART and LOAD
     - the restart happens and its automatic LOAD loses to the software LOAD
   * - CNT_SNAP and CNT_CLR
     - the snapshot holds the counts from before the clear
   * - HIST_CLEAR while the histogram runs
     - RUN is cleared, the sweep runs, no HIST_DONE
   * - HIST_CLEAR during a sweep
     - the sweep restarts
   * - event and W1C of its IRQ_RAW bit
     - the bit stays set
   * - lane clears HIST_CTRL.RUN and APB writes HIST_CTRL
     - the APB write is taken
   * - PRBS_RESYNC
     - the checker goes to HUNT, counts unchanged

Software edits presets with CTRL.SHADOW_EDIT set, so a restart during the edit
loads the last committed presets. A software LOAD copies the shadow bank,
edited or not.

Every configuration register can be written under traffic. Each field is read
in one fixed cycle of a block or at one loop edge, so no block, loop update or
sequencer decision uses two values of a field. The specification (section
Configuration under traffic) gives that cycle for every field, and with it the
first block or edge that uses a new value. In short:

- m, D and U travel with the block from the cycle in which the sequencer's
  copy holds them, and in manual mode a CFG_FFE write changes them from the
  next block on.
- Loop fields (CDR gains, μ, FREEZE, BOUND, AGC step) act at the next update.
- Counting thresholds (AGC_MAG, LOS_MAG, LOS_MIN, TRANS_MIN, ERR_THRESHOLD)
  judge each block with one value.
- The AGC exit judges a block of 32 frame counts against the AGC_TARGET and
  AGC_TOL of its judging edge, and a new AGC_MAG starts a new block.
- Sequencer limits act at the next edge or window end, and a limit lowered
  below a running count or timer acts at once. CFG_ACQ and CFG_CENTRE fields are taken
  at the start of each step of CDR_COARSE, except CTR_SLEW, which is taken
  one cycle earlier.
- LOS_BLOCKS and RETRY_LIMIT are compared into registered flags, so a write
  at edge e changes STATUS.LOS and raises the LOS or RETRY_LIMIT event in
  cycle e + 1 at the earliest.
- A write of CTRL.MANUAL or MANUAL at edge e reaches the unit controls at
  edge e + 1. The sequencer goes to IDLE at that edge when CTRL.MANUAL is
  set.
- FREEZE, BOUND, CTRL.PIN_EN and CTRL.ADAPT_HOLD written at edge e reach
  the pin condition of the CDR from block e + 1 on.
- A HIST_LEN written at or below the samples already taken stops the run at
  its next sample.

Trace points
------------

The testbench observes these wires of ``erx_lane`` by hierarchical name. They
carry results of block b in the cycles of the specification's block timing.

.. list-table::
   :header-rows: 1

   * - Wire
     - Width
     - Content
   * - ``trc_y_valid``, ``trc_y``
     - 1, 9·NSYM
     - FFE output y-block, cycle b + 5
   * - ``trc_slc_valid``, ``trc_slc_d``, ``trc_slc_u``
     - 1, 2·NSYM, 10·NSYM
     - slicer decisions (index 0..3) and u, cycle b + 7
   * - ``trc_pd_valid``, ``trc_pd_z``, ``trc_pd_trans``
     - 1, 27, 8
     - loop input z and transition count, cycle b + 8
   * - ``trc_cdr_phase``, ``trc_cdr_int``
     - 17, 22
     - phase accumulator and integral, every cycle
   * - ``trc_agc``
     - 16
     - AGC integrator, every cycle
   * - ``trc_mlse_valid``, ``trc_mlse_d``
     - 1, 2·NSYM
     - MLSE decisions (index 0..3), cycle b + 25
   * - ``trc_bank``, ``trc_bank_epoch``
     - 24·16, 1
     - active bank accumulators (k in bits [16k+15:16k]) and epoch, every cycle
   * - ``trc_seq_state``
     - 3
     - sequencer state, every cycle
   * - ``trc_acq_step``
     - 2
     - step of CDR_COARSE that the next edge belongs to (0 Measure, 1 Centre, 2 Pull in, 3 Confirm), 0 in every other state, every cycle
   * - ``trc_ctr_phase``, ``trc_ctr_pick``, ``trc_ctr_ref``
     - 7, 7, 15
     - slew phase SP, target T and confirm reference R of the Centre step, every cycle

erx_adccal
----------

The calibration block's top module is ``erx_adccal``. It has the parameters
``NSLICE`` (128, 16 or 4) and ``G`` (16 at NSLICE = 128, NSLICE otherwise), one
clock and one asynchronous reset, and it shares the lane's ADC bus and clock.
Every output is driven from a register. Its arithmetic and cycle rules are in
the specification, chapter erx_adccal. SW = log2(NSLICE).

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - the lane clock
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low, release synchronized inside
   * - ``adc_valid``
     - in
     - 1
     - the ADC word is valid
   * - ``adc_data``
     - in
     - 7·NSLICE
     - slice i in bits [7i+6:7i], two's complement, slice 0 earliest
   * - ``trim_valid``
     - out
     - 1
     - a trim write is requested
   * - ``trim_ready``
     - in
     - 1
     - the ADC accepts the request at this edge, may stay low for any time
   * - ``trim_slice``
     - out
     - SW
     - slice index
   * - ``trim_kind``
     - out
     - 2
     - 0 offset, 1 gain, 2 skew
   * - ``trim_code``
     - out
     - 6
     - signed trim code, a positive code reduces a positive error
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1 each
     - APB4 select, enable, write
   * - ``apb_paddr``
     - in
     - 12
     - byte address, bits [1:0] ignored
   * - ``apb_pwdata``, ``apb_pstrb``, ``apb_pprot``
     - in
     - 32, 4, 3
     - write data, byte strobes, protection (accepted and ignored)
   * - ``apb_prdata``
     - out
     - 32
     - read data, 0 on PSLVERR
   * - ``apb_pready``, ``apb_pslverr``
     - out
     - 1, 1
     - transfer complete, transfer error
   * - ``irq``
     - out
     - 1
     - level, active high, OR of IRQ_STATUS

A trim transfer takes place at an edge where ``trim_valid`` and ``trim_ready``
are both high. Once ``trim_valid`` is high, it and ``trim_slice``,
``trim_kind`` and ``trim_code`` hold until that edge, except that either reset
withdraws the request. Transfers come in write passes, in ascending slice order
and within a slice in kind order, each trim at most once per pass. The
ADC's trim DACs, as modelled in the testbench, are given in the specification.

APB
~~~

The register file is an APB4 slave on ``clk`` with the lane's rules: a
registered response with no wait state unless stated, writes taking effect at
the completing edge, PSTRB byte lanes, PSLVERR with read data 0 and no change
for unmapped addresses, writes to read-only registers and reads of write-only
ones, PREADY low while the internal reset is asserted, and PSLVERR for every
"dp" register while CTRL.SOFT_RESET is set. As in the lane, a read completed
at edge e returns the values of cycle e - 2, and an event pulse of cycle c
sets its IRQ_RAW bit and counts in its counter at edge c + 1.

Accesses to SLICE_INDEX (write), TRIM_WRITE and FREEZE_WRITE reach the slice
RAM and wait for it. They complete 3 or more cycles after the access phase
begins, and at most 4·NSLICE + 24 cycles after it. A read of SLICE_INDEX does
not wait.

Register map
~~~~~~~~~~~~

Access types and owners are those of the lane, except that a read of a
write-only register (CMD, TRIM_WRITE, FREEZE_WRITE) completes with PSLVERR.
The RB_EST and RB_ACC registers read their signed field sign-extended to 32
bits. LO and HI of the BOUND registers read back as written, six bits each.
Unused bits read as 0. Kind k of a per-kind field is its bit k.

.. list-table:: erx_adccal registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Owner
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - csr
     - 0x41444343
     - [31:0] identifier
   * - 0x004
     - PARAM
     - RO
     - csr
     - build
     - [7:0] NSLICE, [15:8] G
   * - 0x008
     - CTRL
     - RW
     - csr
     - 0x00000170
     - [0] ENABLE, [1] SOFT_RESET, [6:4] KIND_EN, [8] POLARITY (set when R'(T) is negative)
   * - 0x00C
     - CMD
     - WO
     - csr
     - 0
     - [0] CNT_CLR
   * - 0x010
     - STATUS
     - RO
     - dp
     - 0x00000001
     - [2:0] PHASE, [4] CONVERGED, [5] STALLED, [6] CNT_SAT, [10:8] PINNED, [23:16] CONV_COUNT
   * - 0x014
     - IRQ_RAW
     - W1C
     - csr
     - 0
     - [0] CONVERGED, [1] BOUND, [2] STALL
   * - 0x018
     - IRQ_ENABLE
     - RW
     - csr
     - 0
     - [2:0] as IRQ_RAW
   * - 0x01C
     - IRQ_STATUS
     - RO
     - csr
     - 0
     - [2:0] IRQ_RAW & IRQ_ENABLE
   * - 0x020
     - CFG_ROUND
     - RW
     - csr
     - 0x0010080F
     - [3:0] K (round of 2^K words, values below 8 act as 8), [13:8] LOS_MAG, [23:16] LOS_MIN
   * - 0x024
     - CFG_SHIFT
     - RW
     - csr
     - 0x00020605
     - [4:0] SHIFT_OFFSET, [12:8] SHIFT_GAIN, [20:16] SHIFT_SKEW
   * - 0x028
     - BOUND_OFFSET
     - RW
     - csr
     - 0x00001F20
     - [5:0] LO, [13:8] HI
   * - 0x02C
     - BOUND_GAIN
     - RW
     - csr
     - 0x00001F20
     - [5:0] LO, [13:8] HI
   * - 0x030
     - BOUND_SKEW
     - RW
     - csr
     - 0x00001F20
     - [5:0] LO, [13:8] HI
   * - 0x034
     - CFG_SETTLE
     - RW
     - csr
     - 0x00000040
     - [15:0] settle time, cycles
   * - 0x038
     - CFG_STALL
     - RW
     - csr
     - 0x00001000
     - [19:0] stall limit, cycles (0 never fires)
   * - 0x03C
     - CFG_CONV
     - RW
     - csr
     - 0x00000801
     - [5:0] CONV_STEP, codes, [15:8] CONV_SWEEPS
   * - 0x040
     - SWEEP_COUNT
     - RO
     - csr
     - 0
     - [31:0] completed sweeps
   * - 0x044
     - CNT_CLIP_OFFSET
     - RO
     - csr
     - 0
     - [15:0] clip events of the offset kind
   * - 0x048
     - CNT_CLIP_GAIN
     - RO
     - csr
     - 0
     - [15:0] clip events of the gain kind
   * - 0x04C
     - CNT_CLIP_SKEW
     - RO
     - csr
     - 0
     - [15:0] clip events of the skew kind
   * - 0x050
     - CNT_DISCARD_INVALID
     - RO
     - csr
     - 0
     - [15:0] rounds discarded for an invalid word
   * - 0x054
     - CNT_DISCARD_LOS
     - RO
     - csr
     - 0
     - [15:0] rounds discarded by the amplitude rule
   * - 0x058
     - CNT_DISCARD_BALANCE
     - RO
     - csr
     - 0
     - [15:0] rounds discarded by the balance rule
   * - 0x060
     - SLICE_INDEX
     - RW
     - dp
     - 0
     - [6:0] slice index (bits from SW up are ignored and read 0)
   * - 0x064
     - TRIM_WRITE
     - WO
     - dp
     - 0
     - [5:0] CODE, [9:8] KIND
   * - 0x068
     - FREEZE_WRITE
     - WO
     - dp
     - 0
     - [2:0] freeze bits, kind k in bit k
   * - 0x070
     - RB_EST_OFFSET
     - RO
     - dp
     - 0
     - [14:0] e_o of the slice read
   * - 0x074
     - RB_EST_GAIN
     - RO
     - dp
     - 0
     - [15:0] e_g of the slice read
   * - 0x078
     - RB_EST_SKEW
     - RO
     - dp
     - 0
     - [13:0] e_s of the slice read
   * - 0x07C
     - RB_ACC_OFFSET
     - RO
     - dp
     - 0
     - [15:0] acc_o of the slice read, trim code in [15:10]
   * - 0x080
     - RB_ACC_GAIN
     - RO
     - dp
     - 0
     - [15:0] acc_g of the slice read, trim code in [15:10]
   * - 0x084
     - RB_ACC_SKEW
     - RO
     - dp
     - 0
     - [15:0] acc_s of the slice read, trim code in [15:10]
   * - 0x088
     - RB_STATE
     - RO
     - dp
     - 0
     - [2:0] PENDING, [6:4] FREEZE

Counters saturate at their maximum, which sets STATUS.CNT_SAT. CMD.CNT_CLR
clears every counter and CNT_SAT. SWEEP_COUNT counts the ends of APPLY, each
CNT_CLIP register one per clipped slice and sweep or per clamped software
write, and each CNT_DISCARD register one per discarded round under its first
reason.

Slice access
~~~~~~~~~~~~

- A write of SLICE_INDEX reads the indexed slice's RAM word into the RB registers
  and completes when they hold it. Firmware writes it again to refresh them.
- A TRIM_WRITE sets the accumulator of slice SLICE_INDEX and kind KIND to
  CODE · 2^10, with CODE clamped to the kind's bounds, and sets its pending
  bit. The code reaches the ADC in the next write pass that reads the slice.
  KIND 3 completes with PSLVERR and changes nothing.
- A FREEZE_WRITE sets the three freeze bits of slice SLICE_INDEX. A frozen
  slice and kind keeps its accumulator, and while any slice of the gain or
  skew kind is frozen, that kind is not re-centred.

Interrupts
~~~~~~~~~~

An event sets its IRQ_RAW bit whether or not it is enabled. ``irq`` is the OR
of IRQ_STATUS.

.. list-table::
   :header-rows: 1

   * - Bit
     - Event
   * - CONVERGED
     - STATUS.CONVERGED rises
   * - BOUND
     - a sweep ends with a trim of an enabled kind at its bound
   * - STALL
     - a trim request waits in a cycle (``trim_valid`` high, ``trim_ready`` low) in which its wait, that cycle included, is at or above STALL_LIMIT, once per request. A request accepted in its first cycle after STALL_LIMIT is lowered below its wait gives no event

Collisions
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - TRIM_WRITE or FREEZE_WRITE during MEASURE or APPLY
     - the access waits until APPLY ends, so the write replaces the sweep's update of that slice and kind, and goes out in the sweep's own write pass
   * - TRIM_WRITE during SWEEP, SETTLE or IDLE
     - the next update steps from the written code. The code goes out in the next write pass (while idle, in the INIT pass that follows ENABLE)
   * - TRIM_WRITE during a write pass
     - written once: in this pass if the walk has not read the slice yet, otherwise in the next
   * - TRIM_WRITE and the walk on one slice at one edge
     - the access waits one cycle and falls after the walk's read
   * - TRIM_WRITE to a frozen slice
     - taken, the loop keeps the written code
   * - SLICE_INDEX write during CLEAR, MEASURE or APPLY
     - waits until the phase ends
   * - SLICE_INDEX write and an estimate write of that slice at one edge
     - the read waits one cycle and returns the new estimate
   * - ENABLE cleared during SETTLE or SWEEP
     - the round in progress is abandoned, counted nowhere, the loop goes to IDLE
   * - ENABLE cleared during MEASURE, APPLY or a write pass
     - the phase completes, then the loop goes to IDLE
   * - ENABLE cleared and set again before a write pass ends
     - no effect, the sweeps go on
   * - ENABLE set while idle
     - INIT writes every trim once, then the settle time, then a sweep
   * - CFG_ROUND written in mid-round
     - the round keeps LOS_MAG and LOS_MIN of its first cycle, and the sweep keeps the K of its first round's first cycle
   * - CFG_SHIFT, BOUND, KIND_EN, POLARITY or CFG_CONV written in mid-update
     - the update keeps the values of the first MEASURE cycle
   * - BOUND written with codes outside the new bounds
     - the next APPLY clamps each unfrozen slice of an enabled kind and counts its clip
   * - CFG_SETTLE written during SETTLE
     - the settle time in progress keeps the length it had in the pass's last cycle
   * - SOFT_RESET during a write pass
     - the request is withdrawn, and after the reset the RAM is cleared and every trim written with code 0
   * - event and W1C of its IRQ_RAW bit
     - the bit stays set
   * - CNT_CLR and a counted event in one cycle
     - the counter reads 0 afterwards

Trace points
~~~~~~~~~~~~

The testbench observes these wires of ``erx_adccal`` by hierarchical name.

.. list-table::
   :header-rows: 1

   * - Wire
     - Width
     - Content
   * - ``trc_phase``
     - 3
     - the loop phase, every cycle
   * - ``trc_sweep_run``
     - 1
     - ``loop_sweep_run``
   * - ``trc_est_wr_valid``, ``trc_est_wr_slice``, ``trc_est_wr_data``, ``trc_est_wr_mask``
     - 1, SW, 45, 45
     - estimate writes and their bit masks
   * - ``trc_round_kept``, ``trc_round_discard``
     - 1, 3
     - round outcome pulses (invalid, amplitude, balance)
   * - ``trc_state_wr_en``, ``trc_state_wr_slice``, ``trc_state_wr_data``, ``trc_state_wr_mask``
     - 1, SW, 54, 54
     - state writes to the slice RAM, among them every APPLY result
