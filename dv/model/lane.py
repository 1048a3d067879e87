import math

import numpy as np

from . import datapath as dp
from . import readings
from . import registers as reg
from .prbs import prbs31

IDLE, SIGNAL_DETECT, AGC, CDR_COARSE, FFE_SLICER, MLSE, TRACK, LOS_HOLD = range(8)

LAT_Y = 5
LAT_BM = 6
LAT_SLICER = 7
LAT_PD = 8
LAT_LOOP = 9
LAT_AGC = 8
LAT_BITS = 25
UPDATE_LAT = 28
DISCARD = 27
SIGNAL_LAT = 2
SOURCE_CYCLE = 25
ERR_THRESHOLD_CYCLE = 25
THRESHOLD_MASK = (np.arange(24) >= 16) & (np.arange(24) < 19)

INT_MAX = 1835008
ACQ_WIN_BASE = 8
ACQ_STEP_BASE = 6
NET_STEP_MAX = 49152
ALPHA_SETTLE_UNIT = 64  # alpha accumulator LSBs per unit of CFG_LOCK.ALPHA_SETTLE, 1/16 of a step
QUIET_SHIFT = 3  # a lock window passes with fewer than L >> 3 blocks lacking data
ERROR_SUM_LIMIT = 1 << 16  # window sums stop at their first overflow and then miss their criterion
VARIANCE_SUM_LIMIT = 1 << 32
CTR_SLEW_MASK = 0x30
STEP_MAX = 8192
PIN_LIMIT = 16
PIN_SLEW = 128
PHI_MASK = (1 << 17) - 1
AGC_MAX = 65535
AGC_SETTLE = 32
AGC_SUM_LIMIT = 8  # block sum limit per unit of AGC_TOL
AGC_FRAME = 128
COUNT_MAX = (1 << 32) - 1
PRBS_MAX = (1 << 48) - 1
PRBS_STATE = (1 << 31) - 1
SNR_LAT = 3
VOTE_DELAY = 16384  # edges with the tracking gain set before the tracking votes apply
SOFT_RESET_STAGES = 2  # register stages from CTRL.SOFT_RESET to the datapath
HIST_BINS = 512
HIST_MAX = 65535
RUN_MAX = 255
LOG_TABLE = [int(math.floor(64 * math.log2(1 + f / 64) + 0.5)) for f in range(64)]


def sgn(value):
    return (value > 0) - (value < 0)


def agc_run_next(run, judged, count, reopen=False):
    """(comparisons, sum of the counts) of the AGC exit rule after one edge. A full block that
    did not settle the gain gives way to the next block at once, and so does a block at the
    edge of the first comparison counted with a new AGC_MAG."""
    comparisons, total = run
    if comparisons >= AGC_SETTLE or reopen:
        comparisons, total = 0, 0
    if judged:
        comparisons, total = comparisons + 1, total + count
    return comparisons, total


def agc_settled(run, tolerance, target):
    comparisons, total = run
    return comparisons >= AGC_SETTLE and abs(total - AGC_SETTLE * target) <= AGC_SUM_LIMIT * tolerance


def clamp(value, low, high):
    return low if value < low else high if value > high else value


def leading_log(value):
    # lg(v) = 64 p + LOG_TABLE[f], f the 6 bits below the leading one
    position = value.bit_length() - 1
    if position >= 6:
        fraction = (value >> (position - 6)) & 63
    else:
        fraction = (value << (6 - position)) & 63
    return 64 * position + LOG_TABLE[fraction]


def snr_code(signal, error):
    if error == 0:
        return 2047
    if signal == 0:
        return -2048
    return (193 * (leading_log(signal) - leading_log(error)) + 128) >> 8


def pin_slew(target, slew, tap, pin_target):
    """Applied target and slew count after an edge at which the pin was applied."""
    target = clamp(tap, min(target, pin_target), max(target, pin_target))
    slew = (slew + 1) % PIN_SLEW
    if slew == 0:
        target += sgn(pin_target - target)
    return target, slew


def pin_value(error, pin_cfg):
    """Pin term per transition from e_pin and CFG_PIN."""
    if abs(error) <= (pin_cfg >> 16) & 0xFF:
        return 0
    return clamp(error << ((pin_cfg >> 24) & 7), -PIN_LIMIT, PIN_LIMIT)


def loop_filter(phi, integral, z, opened, integrate, kp, ki, load=None, slew=0):
    """One loop-filter edge: (PHI, I, P, clamp event, bound event)."""
    proportional = z >> kp if opened else 0
    raw_step = proportional + (integral >> 8) + (slew << 10)
    step = clamp(raw_step, -STEP_MAX, STEP_MAX)
    phi = (phi + step) & PHI_MASK
    bounded = False
    if load is not None:
        integral = load
    elif opened and integrate:
        change = z >> ki
        if not (raw_step > STEP_MAX and change > 0) and not (raw_step < -STEP_MAX and change < 0):
            value = integral + change
            integral = clamp(value, -INT_MAX, INT_MAX)
            bounded = integral != value
    return phi, integral, proportional, step != raw_step, bounded


MEASURE, CENTRE, PULL_IN, CONFIRM = range(4)
CTR_BINS = 16
CTR_BIN_MAX = 4095
CTR_LOOP_DELAY = 10  # edges from a code to the error count of a block it sampled, without L_ext
CTR_PICK_LAT = 8
CTR_REF_LAT = 3


def acq_fields(config):
    """ACQ_WIN, ACQ_PULL, ACQ_CONFIRM, ACQ_SMOOTH and ACQ_SPAN of a CFG_ACQ value."""
    return config & 7, (config >> 4) & 0xF, (config >> 8) & 0xF, (config >> 12) & 7, (config >> 16) & 0xFF


def acq_repeat(config):
    """ACQ_REPEAT and ACQ_MARGIN of a CFG_ACQ value."""
    return (config >> 24) & 0xF, (config >> 28) & 0xF


def centre_fields(config):
    """L_EXT, log2 S, CTR_PASSES and CTR_TOL of a CFG_CENTRE value."""
    return config & 7, min((config >> 4) & 3, 2), (config >> 8) & 3, (config >> 12) & 3


def centre_pick(bins):
    """Smoothed bins, their minimum and the target slew phase T of the longest run at it."""
    n = len(bins)
    smoothed = [bins[j - 2] + 2 * bins[j - 1] + 2 * bins[j] + 2 * bins[(j + 1) % n] + bins[(j + 2) % n]
                for j in range(n)]
    low = min(smoothed)
    flags = [value == low for value in smoothed]
    if all(flags):
        start, length = 0, n
    else:
        start, length = 0, 0
        for j in range(n):
            if flags[j] and not flags[j - 1]:
                run = 0
                while run < n and flags[(j + run) % n]:
                    run += 1
                if run > length:
                    start, length = j, run
    return smoothed, low, 4 * ((2 * start + length) % 32)


class SlipDetector:
    """Smoothed slicer error count A and detector sum Z with the burst flag B."""

    __slots__ = ("errors", "detector", "low", "high", "burst", "start_sum")

    def __init__(self):
        self.errors = 0
        self.detector = 0
        self.low = 0
        self.high = 0
        self.burst = False
        self.start_sum = 0

    def start(self, valid, errors, z, smooth):
        self.errors = errors << smooth if valid else 0
        self.detector = z << smooth if valid else 0
        self.low = self.high = self.errors
        self.burst = False
        self.start_sum = 0

    def step(self, valid, errors, z, smooth, span):
        """One edge: (sign of a burst that ends at it or None, A - LO before it)."""
        smoothed, detector, low, high = self.errors, self.detector, self.low, self.high
        distance = smoothed - low
        width = high - low
        ended = None
        if not self.burst:
            if distance >= max(span << smooth, width >> 1):
                self.burst = True
                self.start_sum = detector
        elif distance < width >> 2:
            self.burst = False
            # a falling sum is a phase moving earlier, counted upwards
            ended = (detector < self.start_sum) - (detector > self.start_sum)
        if valid:
            self.errors = smoothed + errors - ((smoothed + (1 << smooth) - 1) >> smooth)
            self.detector = detector + z - (detector >> smooth)
        self.low = min(low, smoothed)
        self.high = max(high, smoothed)
        return ended, distance


class Acquisition:
    """CDR_COARSE: measure the offset with the loop open, centre the phase on the
    slicer error count, pull in, confirm."""

    CONTINUE, LOAD, PASS = range(3)

    def __init__(self, config, centre_config=None):
        self.slip = SlipDetector()
        self.config = config
        self.centre_config = reg.CONFIG[reg.CFG_CENTRE][1] if centre_config is None else centre_config
        self.history = []
        self.centres = []
        self.slew_phase = 0
        self.slew_shift = 0
        self.bins = [0] * CTR_BINS
        self.reference = 0
        self.reference_scale = 0
        self.target = 0
        self.pick_ready = False
        self.confirm_errors = 0
        self.enter()

    def enter(self):
        self.step_kind = MEASURE
        self.count = 0
        self.bursts = 0
        self.failed = False

    @property
    def measuring(self):
        return self.step_kind == MEASURE

    @property
    def closed(self):
        return self.step_kind in (PULL_IN, CONFIRM)

    def slew(self, centre_config):
        """Slew of the coming edge in codes per cycle, with CFG_CENTRE of the cycle before it."""
        if self.step_kind != CENTRE:
            return 0
        shift = centre_fields(centre_config)[1] if self.count == 0 else self.slew_shift
        return 1 << shift

    def watch(self, valid, errors, z):
        """One detector edge after CDR_COARSE: the burst flag B'."""
        _, _, _, smooth, span = acq_fields(self.config)
        self.slip.step(valid, errors, z, smooth, span)
        return self.slip.burst

    def _centre(self, valid, errors, edge):
        """One edge of the Centre step: True at its last edge."""
        count = self.count
        lext, shift, passes, _ = centre_fields(self.centre_config)
        slew = 1 << shift
        if count == 0:
            self.slew_shift = shift
            self.slew_phase = slew
            self.bins = [0] * CTR_BINS
            self.pick_ready = False
            self.centre_first = edge
        else:
            self.slew_phase = (self.slew_phase + slew) & 127
        delay = CTR_LOOP_DELAY + lext
        filled = delay + (128 << passes) // slew - 1
        if delay <= count <= filled:
            phase = (slew * (count - delay + 1)) & 127
            self.bins[phase >> 3] = min(self.bins[phase >> 3] + (errors if valid else 0), CTR_BIN_MAX)
        if count == filled:
            self.pending = centre_pick(self.bins)
        if count == filled + CTR_REF_LAT:
            self.reference = self.pending[1]
            self.reference_scale = shift - passes
        if count == filled + CTR_PICK_LAT:
            self.target = self.pending[2]
            self.pick_ready = True
            self.centres.append(dict(first=self.centre_first, bins=list(self.bins), smoothed=self.pending[0],
                                     reference=self.reference, target=self.target))
        if count > filled + CTR_PICK_LAT and self.slew_phase == self.target:
            self.centres[-1].update(end=edge)
            return True
        return False

    def edge(self, config, integral, valid, errors, z, edge=None, centre_config=None):
        """One edge in CDR_COARSE with CFG_ACQ, CFG_CENTRE and the integral of the cycle before it: (action, load)."""
        if self.count == 0:
            self.config = config
            if centre_config is not None:
                self.centre_config = centre_config
        window, pull, confirm, smooth, span = acq_fields(self.config)
        kind = self.step_kind
        if kind == MEASURE and self.count == 0:
            self.slip.start(valid, errors, z, smooth)
            self.bursts = 0
            self.first = edge
        else:
            ended, _ = self.slip.step(valid, errors, z, smooth, span)
            if kind == MEASURE and ended is not None:
                self.bursts += ended
            if kind == CONFIRM and self.slip.burst:
                self.burst_seen = True

        if kind == MEASURE:
            if self.count < (1 << (window + ACQ_WIN_BASE)) - 1:
                self.count += 1
                return self.CONTINUE, None
            load = clamp(integral + (self.bursts << (25 - ACQ_WIN_BASE - window)), -INT_MAX, INT_MAX)
            self.history.append(dict(first=self.first, base=integral, bursts=self.bursts, load=load))
            repeat = acq_repeat(self.config)[0]
            if repeat and abs(self.bursts) >= repeat:
                self.step_kind, self.count = MEASURE, 0
            else:
                self.step_kind, self.count = CENTRE, 0
            return self.LOAD, load
        if kind == CENTRE:
            if self._centre(valid, errors, edge):
                self.step_kind, self.count = PULL_IN, 0
            else:
                self.count += 1
            return self.CONTINUE, None
        if kind == PULL_IN:
            if self.count < (1 << (pull + ACQ_STEP_BASE)) - 1:
                self.count += 1
                return self.CONTINUE, None
            self.step_kind, self.count = CONFIRM, 0
            return self.CONTINUE, None

        # confirm: bursts at any edge, the error sum against the Centre reference at the last
        if self.count == 0:
            self.burst_seen = self.slip.burst
            self.confirm_errors = 0
            self.tolerance = centre_fields(self.centre_config)[3]
        if valid:
            self.confirm_errors += errors
        if self.count < (1 << (confirm + ACQ_STEP_BASE)) - 1:
            self.count += 1
            return self.CONTINUE, None
        shift = confirm + self.reference_scale
        scaled = self.reference << shift if shift >= 0 else self.reference >> -shift
        limit = scaled + (scaled >> (3 - self.tolerance) if self.tolerance else 0)
        limit += acq_repeat(self.config)[1] << (confirm + ACQ_STEP_BASE)
        level = self.confirm_errors > limit
        entry = self.history[-1] if self.history else {}
        entry.setdefault("confirms", []).append(dict(
            end=edge, burst=self.burst_seen, errors=self.confirm_errors, limit=limit))
        entry.update(confirmed=not (self.burst_seen or level), end=edge, low=self.slip.low, high=self.slip.high)
        if not (self.burst_seen or level):
            return self.PASS, None
        if self.burst_seen:
            self.enter()
        else:
            self.step_kind, self.count = CENTRE, 0
        return self.CONTINUE, None


class Transfer:
    def __init__(self, edge, write, address, data=0, strobe=0xF, setup=None):
        self.edge = edge
        self.write = bool(write)
        self.address = address & 0xFFC
        self.data = data & 0xFFFFFFFF
        self.strobe = strobe & 0xF
        self.setup = setup
        self.rdata = 0
        self.error = False


class Stimulus:
    def __init__(self, nsym, rst_n, adc_valid, adc, transfers=()):
        self.nsym = nsym
        self.rst_n = np.asarray(rst_n, dtype=bool)
        self.adc_valid = np.asarray(adc_valid, dtype=bool)
        self.adc = np.asarray(adc, dtype=np.int64).reshape(len(self.rst_n), nsym)
        self.transfers = sorted(transfers, key=lambda t: t.edge)


class Control:
    __slots__ = ("cdr_run", "integrate", "kp", "ki", "agc_run", "level_hold", "enable", "mu",
                 "seq_hold", "hold", "mlse_source", "freeze", "pin", "moving", "shift", "slew",
                 "tap_vote", "alpha_vote", "alpha_slow", "track")


class Lane:
    def __init__(self, nsym=128):
        if nsym not in (4, 8, 16, 128):
            raise ValueError("NSYM must be 128, 16, 8 or 4")
        self.nsym = nsym
        self.segment = 4 if nsym == 4 else 8
        self.windows = nsym // self.segment
        self.lead = 12
        self.steps = 2 * self.lead + self.segment
        self.history = -(-15 // nsym)
        self.lead_blocks = -(-12 // nsym)
        self.chunk = UPDATE_LAT - self.lead_blocks
        self.cursor_max = min(5, nsym)
        self.controls = {}
        self.predicted = {}

    # RESETS AND VALIDITY

    def _prepass(self, stim):
        edges = len(stim.rst_n)
        rst = np.concatenate([[False, False], stim.rst_n])
        hard = ~(rst[2:] & rst[1:-1] & rst[:-2])

        # CTRL alone decides the soft reset, so it is replayed first. The bit
        # of cycle c reaches the datapath through two register stages and
        # acts at edge c + 3, so a bit set at edge w acts at w + 3 to f + 2.
        soft = np.zeros(edges, dtype=bool)
        bit = np.zeros(edges, dtype=bool)
        writes = {}
        for transfer in stim.transfers:
            if transfer.write and transfer.address == reg.CTRL:
                writes.setdefault(transfer.edge, []).append(transfer)
        ctrl = 0
        for edge in range(edges):
            if hard[edge]:
                ctrl = 0
                continue
            for transfer in writes.get(edge, ()):
                mask = reg.strobe_mask(transfer.strobe) & reg.CONFIG[reg.CTRL][0]
                ctrl = (ctrl & ~mask) | (transfer.data & mask)
            bit[edge] = bool(ctrl & reg.CTRL_SOFT_RESET)
        for edge in range(edges):
            # the tree stages are reset by rst_n as well
            tree = edge - SOFT_RESET_STAGES - 1
            soft[edge] = (tree >= 0 and bit[tree] and not hard[edge]
                          and not np.any(hard[tree + 1:edge]))
        self.soft_bit = bit

        self.hard = hard
        self.soft = soft
        self.prepare(hard | soft, stim.adc_valid, stim.adc)

    def prepare(self, reset, adc_valid, adc):
        """Captured words and block validity from the reset edges and the ADC bus."""
        edges = len(reset)
        last_reset = np.maximum.accumulate(np.where(reset, np.arange(edges), -1))
        captured = adc_valid & ~reset
        self.reset = reset
        self.last_reset = last_reset
        self.captured = captured
        self.samples = np.where(captured[:, None], adc, 0).astype(np.int16)
        self.padded = np.concatenate([np.zeros(16, dtype=np.int64), self.samples.reshape(-1),
                                      np.zeros(2 * self.nsym + 16, dtype=np.int64)])
        self.edges = edges
        self.magnitude_counts = {}

        # block validity, from the ADC words each result reads
        blocks = np.arange(edges)
        good = np.concatenate([[0], np.cumsum(captured)])

        def words_valid(first, last):
            first_c = np.clip(first, 0, edges)
            last_c = np.clip(last + 1, 0, edges)
            count = good[last_c] - good[first_c]
            return (first >= 0) & (last < edges) & (count == last - first + 1)

        def no_reset(first_word, cycle):
            cycle_c = np.clip(cycle, 0, edges - 1)
            return last_reset[cycle_c] < first_word

        h, w = self.history, self.lead_blocks
        self.y_valid = words_valid(blocks - h, blocks + 1) & no_reset(blocks - h, blocks + LAT_Y)
        slicer_words = words_valid(blocks - 1 - h, blocks + 1)
        self.slicer_valid = slicer_words & no_reset(blocks - 1 - h, blocks + LAT_SLICER)
        self.pd_valid = slicer_words & no_reset(blocks - 1 - h, blocks + LAT_PD)
        self.mlse_valid = words_valid(blocks - w - h, blocks + w + 1) & no_reset(blocks - w - h, blocks + LAT_BITS)
        self.adapt_valid = (words_valid(blocks - w - 1 - h, blocks + w + 1)
                            & no_reset(blocks - w - 1 - h, blocks + UPDATE_LAT))

    def _magnitude_count(self, magnitude):
        counts = self.magnitude_counts.get(magnitude)
        if counts is None:
            counts = np.count_nonzero(np.abs(self.samples) >= magnitude, axis=1)
            self.magnitude_counts[magnitude] = counts
        return counts

    def since_reset(self, cycle):
        return cycle - self.last_reset[cycle]

    # CHUNKED DATAPATH

    def _allocate(self):
        edges, nsym = self.edges, self.nsym
        self.cursor_used = np.zeros(edges + 64, dtype=np.int64)  # main cursor each block was computed with
        self.y = np.zeros((edges, nsym), dtype=np.int16)
        self.y_saturated = np.zeros(edges, dtype=np.int64)
        self.decisions = np.zeros((edges, nsym), dtype=np.int8)
        self.u = np.zeros((edges, nsym), dtype=np.int16)
        self.z_pd = np.zeros(edges, dtype=np.int64)
        self.trans = np.zeros(edges, dtype=np.int64)
        self.bm_saturated = np.zeros(edges, dtype=np.int64)
        self.mlse = np.zeros((edges, nsym), dtype=np.int8)
        self.bank_used = np.zeros((edges, reg.NCOEF), dtype=np.int64)
        self.carry = np.zeros((edges, 2), dtype=np.int64)
        self.has_inner = np.zeros(edges, dtype=bool)
        self.has_outer = np.zeros(edges, dtype=bool)
        self.spread = 0
        self.computed = 0
        self.mlse_done = 0
        self.sums = {}

    def _fields(self, banks):
        taps = banks[:, :16] >> 6
        thresholds = banks[:, 16:19] >> 7
        alpha = banks[:, 19] >> 10
        levels = banks[:, 20:24] >> 7
        return taps, thresholds, alpha, levels

    def _compute(self, first, count, banks):
        nsym = self.nsym
        last = first + count
        self.bank_used[first:last] = banks
        self.cursor_used[first:last] = self.cursor_at[first:last]
        taps, thresholds, alpha, levels = self._fields(banks)
        alpha_level = dp.alpha_terms(alpha, levels)

        # FFE, one cursor position per run of blocks, that of cycle b
        cursors = self.cursor_at[first:last]
        flat = self.padded
        start = 0
        while start < count:
            stop = start + 1
            while stop < count and cursors[stop] == cursors[start]:
                stop += 1
            m = int(cursors[start])
            base = (first + start) * nsym + 16 - (dp.TAPS - 1)
            region = flat[base:base + (stop - start) * nsym + dp.TAPS - 1 + m]
            y, saturated = dp.ffe(region, taps[start:stop], m, nsym)
            self.y[first + start:first + stop] = y
            self.y_saturated[first + start:first + stop] = saturated.sum(axis=1)
            start = stop

        # slicer and phase detector, the carry cleared after an invalid y-block
        start = 0
        while start < count:
            block = first + start
            if block > 0 and self.y_valid[block - 1]:
                carry_d, carry_u = (int(v) for v in self.carry[block - 1])
            else:
                carry_d, carry_u = 0, 0
            stop = start + 1
            while stop < count and self.y_valid[first + stop - 1]:
                stop += 1
            y = self.y[first + start:first + stop]
            decisions, u = dp.slicer(y, thresholds[start:stop], alpha_level[start:stop], carry_d)
            z_pd, trans = dp.phase_detector(decisions, u, carry_d, carry_u)
            self.decisions[first + start:first + stop] = decisions
            self.u[first + start:first + stop] = u
            self.z_pd[first + start:first + stop] = z_pd
            self.trans[first + start:first + stop] = trans
            inner = np.any((decisions == 1) | (decisions == 2), axis=1)
            self.has_inner[first + start:first + stop] = inner
            self.has_outer[first + start:first + stop] = np.any((decisions == 0) | (decisions == 3), axis=1)
            self.carry[first + start:first + stop, 0] = decisions[:, -1]
            self.carry[first + start:first + stop, 1] = u[:, -1]
            start = stop

        self.computed = last
        self._mlse(min(self.mlse_done, max(0, first - self.lead_blocks)), last - self.lead_blocks)

    def _mlse(self, first, last):
        if last <= first:
            return
        nsym, w = self.nsym, self.lead_blocks
        low = first - w
        high = last + w
        pad_low = max(0, -low)
        blocks = np.arange(max(low, 0), high)
        banks = self.bank_used[blocks]
        alpha = banks[:, reg.K_ALPHA] >> 10
        level4 = dp.level_quarters(banks[:, reg.K_LVL0:])
        metrics, saturated = dp.branch_metrics(self.y[blocks], level4, dp.alpha_quarters(alpha, level4))
        self.bm_saturated[blocks] = saturated.sum(axis=1)
        metrics = metrics.reshape(-1, 4, 4)
        if pad_low:
            metrics = np.concatenate([np.zeros((pad_low * nsym, 4, 4), dtype=metrics.dtype), metrics])
        block_index = np.arange(first, last)
        starts = ((block_index - low)[:, None] * nsym + self.segment * np.arange(self.windows)[None, :]
                  - self.lead).reshape(-1)
        decided, spread = dp.mlse_windows(metrics, starts, self.lead, self.segment, self.steps)
        self.mlse[first:last] = decided.reshape(last - first, nsym)
        self.spread = max(self.spread, spread)
        self.mlse_done = last

    def _invalidate(self, block):
        self.predicted = {}
        self.computed = block
        self.mlse_done = min(self.mlse_done, max(0, block - self.lead_blocks))
        self.sums = {key: value for key, value in self.sums.items() if key[0] < self.mlse_done}

    # ADAPTATION SUMS OF ONE BLOCK

    def _adapt_sums(self, block, source, decimation, offset, cursor, unit):
        key = (block, source, decimation, offset, cursor, unit)
        cached = self.sums.get(key)
        if cached is None:
            self._adapt_batch(block, source, decimation, cursor, unit)
            cached = self.sums.get(key)
        if cached is None:
            self._adapt_batch(block, source, decimation, cursor, unit, offset)
            cached = self.sums[key]
        return cached

    def _adapt_batch(self, first, source, decimation, cursor, unit, offset=None):
        """Error sums of blocks from first on, for one set of parameters."""
        nsym = self.nsym
        last = max(first + 1, min(first + 64, self.mlse_done))
        blocks = np.arange(first, last)
        if offset is None:
            offsets = (blocks + SOURCE_CYCLE
                       - self.last_reset[np.minimum(blocks + SOURCE_CYCLE, self.edges - 1)]) & 63
        else:
            offsets = np.full(len(blocks), offset)
        decisions = self.mlse if source else self.decisions
        grid = decisions[first:last].astype(np.int64)
        before = decisions[max(first - 1, 0):last - 1, -1].astype(np.int64)
        if first == 0:
            before = np.concatenate([[0], before])
        previous_grid = np.concatenate([before[:, None], grid[:, :-1]], axis=1)

        # decimated positions, in block order
        mask = (np.arange(nsym)[None, :] % decimation) == (offsets[:, None] % decimation)
        row, position = np.nonzero(mask)
        current = grid[row, position]
        previous = previous_grid[row, position]

        bank = self.bank_used[first:last]
        alpha = bank[:, reg.K_ALPHA] >> 10
        level4 = dp.level_quarters(bank[:, reg.K_LVL0:])
        alpha4 = dp.alpha_quarters(alpha, level4)
        level = 2 * current - 3
        previous_level = 2 * previous - 3
        y = self.y[first:last][row, position].astype(np.int64)
        target = unit * level + dp.rounded_shift(alpha[row] * unit * previous_level, 6)
        error_sign = np.sign(y - target)

        # detection error in 1/4 y units, shared by the levels, the error count and the SNR sums
        expected = level4[row, current] + alpha4[row, previous]
        detection = 4 * y - expected

        # sample signs x(n + m - j), zero outside the log
        flat = self.samples.reshape(-1)
        symbol = (first + row) * nsym + position
        index = symbol[:, None] + cursor - np.arange(16)[None, :]
        inside = (index >= 0) & (index < len(flat))
        sample_sign = np.where(inside, np.sign(flat[np.clip(index, 0, len(flat) - 1)]), 0)

        # positions whose tap span holds one sign only do not learn, nor do
        # blocks whose decisions, with the one before, hold one level only
        mixed = np.any(sample_sign > 0, axis=1) & np.any(sample_sign < 0, axis=1)
        levels_seen = np.any(grid != before[:, None], axis=1)
        mixed = mixed & levels_seen[row]
        error_sign = error_sign * mixed

        # per-block sums through a one-hot block matrix
        onehot = (row[None, :] == np.arange(len(blocks))[:, None]).astype(np.int64)
        taps = onehot @ (error_sign[:, None] * sample_sign)
        alpha_sum = onehot @ (error_sign * np.sign(previous_level))
        detection_sign = np.sign(detection) * mixed
        level_sums = np.stack([onehot @ (detection_sign * (current == i)) for i in range(4)], axis=1)
        error_power = onehot @ (detection * detection)
        signal_power = onehot @ (expected * expected)
        counts = onehot.sum(axis=1)
        starts = np.concatenate([[0], np.cumsum(counts)])
        magnitude = np.abs(detection)
        steps = np.zeros((len(blocks), reg.NCOEF), dtype=np.int64)
        steps[:, :16] = -taps
        steps[:, reg.K_ALPHA] = alpha_sum
        steps[:, reg.K_LVL0:] = level_sums
        for i, block in enumerate(blocks):
            key = (int(block), source, decimation, int(offsets[i]), cursor, unit)
            self.sums[key] = (
                steps[i],
                None,
                None,
                magnitude[starts[i]:starts[i + 1]],
                int(error_power[i]),
                int(signal_power[i]),
                int(counts[i]),
            )

    # CONTROLS OF THE CURRENT CYCLE

    def _control(self):
        ctrl = self.regs[reg.CTRL]
        cdr = self.regs[reg.CFG_CDR]
        mu = self.regs[reg.CFG_MU]
        coarse = self.state == CDR_COARSE
        opened = coarse and not self.acquisition.closed
        slew = self.acquisition.slew(self._centre_config()) if coarse else 0
        voting = self.track_edges >= VOTE_DELAY
        manual_mode, manual = self.manual_copy
        key = (self.state, opened, slew, ctrl, cdr, mu, manual_mode, manual, self.regs[reg.FREEZE], voting)
        cached = self.controls.get(key)
        if cached is not None:
            return cached
        c = Control()
        c.slew = 0
        if manual_mode:
            c.cdr_run = bool(manual & reg.MAN_CDR_RUN)
            c.integrate = bool(manual & reg.MAN_CDR_INTEGRATE)
            track = bool(manual & reg.MAN_GAIN_TRACK)
            c.agc_run = bool(manual & reg.MAN_AGC_RUN)
            c.level_hold = bool(manual & reg.MAN_AGC_LEVEL_HOLD)
            c.enable = (bool(manual & reg.MAN_TAP_EN), bool(manual & reg.MAN_ALPHA_EN),
                        bool(manual & reg.MAN_LEVEL_EN), bool(manual & reg.MAN_THR_EN))
            c.seq_hold = False
            c.mlse_source = 1 if manual & reg.MAN_MLSE_DEC else 0
        else:
            state = self.state
            c.cdr_run = CDR_COARSE <= state <= TRACK and not opened
            c.slew = slew
            c.integrate = c.cdr_run
            track = state == TRACK
            c.agc_run = AGC <= state <= MLSE
            c.level_hold = state != AGC
            adapting = FFE_SLICER <= state <= TRACK
            c.enable = (adapting, state in (MLSE, TRACK), adapting, adapting)
            c.seq_hold = not adapting
            c.mlse_source = 1 if state in (MLSE, TRACK, LOS_HOLD) else 0
        shift = 16 if track else 0
        c.kp = (cdr >> (8 if track else 0)) & 0xF
        c.ki = (cdr >> (12 if track else 4)) & 0xF
        c.mu = tuple((mu >> (shift + 4 * group)) & 7 for group in range(4))
        c.track = track
        c.tap_vote = track and voting and bool(mu & reg.MU_TAP_VOTE_TRK)
        c.alpha_vote = track and voting and bool(mu & reg.MU_ALPHA_VOTE_TRK)
        c.alpha_slow = track and voting and bool(mu & reg.MU_ALPHA_SLOW_TRK)
        c.hold = c.seq_hold or bool(ctrl & reg.CTRL_ADAPT_HOLD)
        c.freeze = self.regs[reg.FREEZE]
        c.pin = bool(ctrl & reg.CTRL_PIN_EN) and c.enable[0] and not c.hold
        group = np.array([0] * 16 + [3] * 3 + [1] + [2] * 4)
        frozen = (c.freeze >> np.arange(reg.NCOEF)) & 1
        c.moving = np.array(c.enable)[group] & (frozen == 0)
        c.shift = np.array(c.mu)[group]
        self.controls[key] = c
        return c

    def _centre_config(self):
        """CFG_CENTRE of the cycle before the coming edge, with CTR_SLEW from the cycle before that."""
        return (self.regs[reg.CFG_CENTRE] & ~CTR_SLEW_MASK) | (self.centre_copy & CTR_SLEW_MASK)

    def _copy_registers(self):
        # registered copies in erx_seq, taken at every edge but an rst_n edge
        self.manual_copy = (bool(self.regs[reg.CTRL] & reg.CTRL_MANUAL), self.regs[reg.MANUAL])
        self.centre_copy = self.regs[reg.CFG_CENTRE]

    def _static_config(self):
        ffe = self.regs[reg.CFG_FFE]
        cursor = clamp(ffe & 7, 2, 5)
        cursor = min(cursor, self.cursor_max)
        unit = (ffe >> 8) & 0x3F
        unit = min(unit, 40) if unit else readings.TARGET_U_ZERO
        decimation = 8 << ((ffe >> 16) & 3)
        return cursor, unit, decimation

    # BANK UPDATE AT ONE EDGE

    def _update(self, bank, block, control, source, decimation, offset, cursor, unit):
        """Bank after the adaptive write of block, and the clip count."""
        sums = self._adapt_sums(block, source, decimation, offset, cursor, unit)
        step = sums[0].copy()
        moving = control.moving
        if not sums[6] and readings.THRESHOLD_NEEDS_POSITION:
            moving = moving & ~THRESHOLD_MASK
        if control.enable[3]:
            levels = bank[20:24] >> 7
            step[16:19] = np.sign(((levels[:3] + levels[1:]) >> 1) - (bank[16:19] >> 7))

        # tracking votes, and alpha on one block in 64
        if control.tap_vote:
            step[:16] = np.sign(step[:16])
        if control.alpha_vote:
            step[reg.K_ALPHA] = np.sign(step[reg.K_ALPHA])
        if control.alpha_slow and offset != 0:
            step[reg.K_ALPHA] = 0
            moving = moving & (np.arange(reg.NCOEF) != reg.K_ALPHA)

        value = bank + (step << control.shift)
        limited = np.clip(value, self.low_limit, self.high_limit)
        clips = int(np.count_nonzero(moving & (limited != value)))

        # an alpha vote that changes the code lands in the middle of the new code
        alpha = limited[reg.K_ALPHA]
        if control.alpha_vote and alpha >> 10 != bank[reg.K_ALPHA] >> 10:
            limited[reg.K_ALPHA] = (alpha >> 10 << 10) | 512
        return np.where(moving, limited, bank), clips

    # RESET VALUES

    def _reset_csr(self):
        self.regs = {address: value for address, (_, value) in reg.CONFIG.items()}
        self.regs[reg.IRQ_RAW] = 0
        self.pulses = 0
        self.shadow = [reg.field_bits(int(v), k) for k, v in enumerate(reg.PRESETS)]
        self.committed = list(self.shadow)
        self.bound_lo = [reg.field_bits(int(v), k) for k, v in enumerate(reg.BOUND_LO)]
        self.bound_hi = [reg.field_bits(int(v), k) for k, v in enumerate(reg.BOUND_HI)]
        self._decode_bounds()
        self.cmd = 0
        self.manual_copy = (False, 0)
        self.centre_copy = reg.CONFIG[reg.CFG_CENTRE][1]

    def _decode_bounds(self):
        self.bounds = [(reg.field_value(self.bound_lo[k], k), reg.field_value(self.bound_hi[k], k))
                       for k in range(reg.NCOEF)]
        limits = np.array([reg.accumulator_limits(k, low, high) for k, (low, high) in enumerate(self.bounds)])
        self.low_limit = limits[:, 0]
        self.high_limit = limits[:, 1]

    def _reset_datapath(self, keep_phase):
        self.bank = reg.PRESETS.astype(np.int64) << reg.FRACTION
        self.epoch = 0
        self.epoch_before = 0
        self.pin_target = 0
        self.pin_slew = 0
        # the gate register of erx_adapt clears at either reset
        self.pin_gate = (False, 2, 0, 0)
        self.snapshot = np.zeros(reg.NCOEF, dtype=np.int64)
        self.discard_until = -1
        self.phi = (self.phi & ~1023) if keep_phase else 0
        self.integral = 0
        self.agc = ((self.regs[reg.CFG_AGC] >> 24) & 0x3F) << 10
        self.state = IDLE
        self.timer = 0
        self.window_count = 0
        self.window_errors = 0
        self.window_variance = 0
        self.window_net = 0
        self.window_burst = False
        self.window_quiet = 0
        self.window_pass = False
        self.window_fail = False
        self.window_lock = 0
        self.window_alpha = 0
        self.alpha_input = 0
        self.settle_input = (reg.CONFIG[reg.CFG_LOCK][1] >> 16) & 0xF
        self.lol_fails = 0
        self.agc_run = (0, 0)
        self.agc_frame = (0, 0, False, False, 0)
        self.acquisition = Acquisition(reg.CONFIG[reg.CFG_ACQ][1], reg.CONFIG[reg.CFG_CENTRE][1])
        self.coarse_passed = False
        self.retry = 0
        self.run_signal = 0
        self.run_quiet = 0
        self.lost = False
        self.reached = False
        self.reached_before = False
        self.action_load = False
        self.action_integral = None
        self.static = (3, 32, 8)
        self.events = [0] * 7
        self.event_snapshot = [0] * 7
        self.count_saturated = False
        self.prbs_sync = False
        self.prbs_zero_seed = False
        self.prbs_saturated = False
        self.prbs_rows = np.zeros((0, 2 * self.nsym), dtype=np.int64)
        self.prbs_state = 0
        self.prbs_history = 0
        self.prbs_pending = (0, 0)
        self.snr_pending = []
        self.prbs_bits = 0
        self.prbs_errors = 0
        self.prbs_window = 0
        self.prbs_blocks = 0
        self.prbs_snapshot = (0, 0)
        self.snr_sum = [0, 0, 0]
        self.snr_value = 0
        self.mse_value = 0
        self.hist = [0] * HIST_BINS
        self.hist_samples = 0
        self.sweep_end = -1
        self.late_events = [0] * 7
        self.last_step = 0
        self.track_edges = 0
        self.hist_done = False

    # RUN

    def run(self, stim):
        if stim.nsym != self.nsym:
            raise ValueError("stimulus NSYM %d, model NSYM %d" % (stim.nsym, self.nsym))
        self._prepass(stim)
        self._allocate()
        edges = self.edges
        self.cursor_at = np.full(edges + 64, 3, dtype=np.int64)
        self.unit_at = np.full(edges + 64, 32, dtype=np.int64)
        self.decimation_at = np.full(edges + 64, 8, dtype=np.int64)
        self.source_at = np.zeros(edges + 64, dtype=np.int64)
        self.pin_at = np.zeros(edges, dtype=np.int64)
        self.pin_ok_at = np.zeros(edges, dtype=bool)
        self.pin_target_at = np.zeros(edges, dtype=np.int64)
        self.pin_cfg_at = np.zeros(edges, dtype=np.int64)
        self.agc_cfg_at = np.zeros(edges, dtype=np.int64)
        self.los_cfg_at = np.zeros(edges, dtype=np.int64)
        self.lock_cfg_at = np.zeros(edges, dtype=np.int64)
        self.mon_cfg_at = np.zeros(edges, dtype=np.int64)
        self.bank_at = np.zeros((edges, reg.NCOEF), dtype=np.int64)
        self.out = {
            "phase": np.zeros(edges, dtype=np.int64),
            "integral": np.zeros(edges, dtype=np.int64),
            "agc": np.zeros(edges, dtype=np.int64),
            "epoch": np.zeros(edges, dtype=np.int64),
            "state": np.zeros(edges, dtype=np.int64),
            "irq": np.zeros(edges, dtype=np.int64),
            "acq_step": np.zeros(edges, dtype=np.int64),
            "ctr_phase": np.zeros(edges, dtype=np.int64),
            "ctr_pick": np.zeros(edges, dtype=np.int64),
            "ctr_ref": np.zeros(edges, dtype=np.int64),
        }
        self.transfers = stim.transfers
        self.deposits = {}
        for cycle, kind, index, value in getattr(stim, "deposits", ()):
            self.deposits.setdefault(cycle, []).append((kind, index, value))
        self.by_edge = {}
        self.by_sample = {}
        for transfer in stim.transfers:
            self.by_edge.setdefault(transfer.edge, []).append(transfer)
            self.by_sample.setdefault(transfer.edge + readings.APB_SAMPLE, []).append(transfer)

        self.phi = 0
        self.sweeps = []
        self._reset_csr()
        self._reset_datapath(False)
        self.lost_before = False
        self.stepped = -1

        # The datapath runs ahead on banks predicted with the controls frozen.
        # A bank that turns out different re-runs the datapath from that block.
        while self.stepped < edges - 1:
            first = self.computed
            count = min(self.chunk, edges - first)
            if count > 0 and first <= self.stepped + LAT_SLICER + 1:
                self._compute(first, count, self._predict(first, count))
            limit = min(edges - 1, self.computed + LAT_Y)
            while self.stepped < limit:
                edge = self.stepped + 1
                self._step(edge)
                self._deposit(edge)
                self.stepped = edge
                if edge < self.computed and (not np.array_equal(self.bank_used[edge], self.bank_at[edge])
                                             or self.cursor_used[edge] != self.cursor_at[edge]):
                    self._invalidate(edge)
                    break

        # blocks the loops never needed, for the traces
        while self.computed < edges:
            first = self.computed
            count = min(self.chunk, edges - first)
            self._compute(first, count, self.bank_at[first:first + count])
        return self

    def _deposit(self, edge):
        # counters forced by the testbench in the cycle after this edge
        for kind, index, value in self.deposits.get(edge, ()):
            if kind == "event":
                self.events[index] = value & COUNT_MAX
            elif kind == "prbs_bits":
                self.prbs_bits = value & PRBS_MAX
            elif kind == "prbs_errs":
                self.prbs_errors = value & PRBS_MAX
            else:
                self.hist[index] = value & HIST_MAX

    def _predict(self, first, count):
        banks = np.zeros((count, reg.NCOEF), dtype=np.int64)
        known = min(self.stepped, first + count - 1)
        if known >= first:
            banks[:known - first + 1] = self.bank_at[first:known + 1]
        bank = self.bank.copy()
        control = self._control()
        cursor, unit, decimation = self.static
        source = control.mlse_source
        # blocks ahead of the loops take the main cursor of now
        self.cursor_at[self.stepped + 1:first + count] = cursor
        for edge in range(max(known, first - 1) + 1, first + count):
            if edge > self.stepped:
                bank = self._edge_bank(edge, bank, control, source, decimation, cursor, unit, predicting=True)
            if edge >= first:
                banks[edge - first] = bank
        return banks

    def _edge_bank(self, edge, bank, control, source, decimation, cursor, unit, predicting):
        if not predicting:
            self.clips = 0
        block = edge - UPDATE_LAT
        if (block < 0 or not self.adapt_valid[block] or control.hold or edge <= self.discard_until
                or not any(control.enable)):
            return bank
        chosen = block + SOURCE_CYCLE
        if chosen <= self.stepped:
            source = int(self.source_at[chosen])
        config = block + readings.STATIC_CONFIG_CYCLE
        if config <= self.stepped:
            decimation = int(self.decimation_at[config])
            cursor = int(self.cursor_at[config])
            unit = int(self.unit_at[config])
        offset = int(self.since_reset(chosen)) & 63

        # the stepped edge usually repeats its prediction
        key = (edge, bank.tobytes(), id(control), source, decimation, offset, cursor, unit)
        found = self.predicted.get(key)
        if found is None:
            found = self._update(bank, block, control, source, decimation, offset, cursor, unit)
        if predicting:
            self.predicted[key] = found
        else:
            self.clips = found[1]
            self.predicted = {k: v for k, v in self.predicted.items() if k[0] > edge}
        return found[0]

    # ONE EDGE

    def _step(self, edge):
        self.w1c = 0
        if self.hard[edge]:
            self.phi = 0
            self._reset_csr()
            self._reset_datapath(False)
            # only rst_n clears the loss of signal of the cycle before
            self.lost_before = False
            # busy from the reset on and, as after a soft reset, for 128
            # cycles from its last edge
            self.sweep_start, self.sweep_end = edge, edge + readings.SWEEP_CYCLES - 1
            self.sweeps.append((self.sweep_start, self.sweep_end))
            self._finish(edge, 0)
            return
        command = self.cmd
        self.cmd = 0
        if self.soft[edge]:
            # the sequencer's copies keep following their sources under the soft reset
            copies = (int(self.bank[reg.K_ALPHA]), (self.regs[reg.CFG_LOCK] >> 16) & 0xF)
            self._reset_datapath(True)
            self.alpha_input, self.settle_input = copies
            self.sweep_start, self.sweep_end = edge, edge + readings.SWEEP_CYCLES - 1
            self.sweeps.append((self.sweep_start, self.sweep_end))
            self._copy_registers()
            self._apb(edge)
            self._finish(edge, self._rising_events())
            return

        regs = self.regs
        control = self._control()
        events = self.events
        self.events_before = list(events)
        self.prbs_before = (self.prbs_bits, self.prbs_errors)
        irq = 0

        # flags registered at the last edge count at this one
        late = [0] * 7
        for index, value in enumerate(self.late_events):
            events[index] += value

        # PIN TERM
        # The bank, condition, applied target, tap position and CFG_PIN are those of cycle b.
        block = edge - LAT_PD
        if block >= 0 and self.pin_ok_at[block]:
            tap = int(self.bank_at[block, self.cursor_at[block] - 1]) >> 6
            self.pin_at[block] = pin_value(tap - int(self.pin_target_at[block]), int(self.pin_cfg_at[block]))

        # CDR LOOP
        block = edge - LAT_LOOP
        opened = False
        z = 0
        if block >= 0:
            z = int(self.z_pd[block]) + int(self.trans[block]) * int(self.pin_at[block])
            opened = (control.cdr_run and bool(self.pd_valid[block])
                      and int(self.trans[block]) >= (regs[reg.CFG_CDR] >> 16) & 0xFF)
        phi, integral, proportional, clamped, bounded = loop_filter(
            self.phi, self.integral, z, opened, control.integrate, control.kp, control.ki, self.action_integral,
            control.slew)
        late[reg.EVENT_CDR_CLAMP] = int(clamped)
        late[reg.EVENT_INT_BOUND] = int(bounded)

        # AGC
        # A frame is 128 samples of evaluated blocks, and a stopped AGC drops its partial frame.
        agc_cfg = regs[reg.CFG_AGC]
        block = edge - LAT_AGC
        agc_updated = False
        agc_count = 0
        # word b counted with another AGC_MAG than word b - 1 restarts the exit block at edge b + 8
        agc_reopen = block >= 1 and (int(self.agc_cfg_at[block]) ^ int(self.agc_cfg_at[block - 1])) & 0x3F != 0
        agc = self.agc
        frame = self.agc_frame
        if not control.agc_run:
            frame = (0, 0, False, False, 0)
        elif block >= 0 and self.slicer_valid[block]:
            blocks, count, inner, outer, magnitude = frame
            # AGC_MAG of cycle b counts word b, and a new value starts a new frame
            block_magnitude = int(self.agc_cfg_at[block]) & 0x3F
            if blocks and block_magnitude != magnitude:
                blocks, count, inner, outer = 0, 0, False, False
            blocks += 1
            count += int(self._magnitude_count(block_magnitude)[block])
            inner = inner or bool(self.has_inner[block])
            outer = outer or bool(self.has_outer[block])
            frame = (blocks, count, inner, outer, block_magnitude)
            if blocks * self.nsym >= AGC_FRAME:
                frame = (0, 0, False, False, 0)
                target = (agc_cfg >> 8) & 0xFF
                agc_updated = True
                agc_count = count
                if not control.level_hold or (inner and outer):
                    value = agc - (sgn(count - target) << ((agc_cfg >> 16) & 7))
                    agc = clamp(value, 0, AGC_MAX)
                    late[reg.EVENT_AGC_LIMIT] = int(agc != value)

        # SIGNAL DETECTION
        # LOS_MAG of cycle b counts word b, and LOS_MIN of cycle b + 1 judges the count
        block = edge - SIGNAL_LAT - 1
        signal = (block >= 0 and bool(self.captured[block]) and
                  int(self._magnitude_count(int(self.los_cfg_at[block]) & 0x3F)[block])
                  >= (int(self.los_cfg_at[block + 1]) >> 8) & 0xFF)
        run_signal = min(self.run_signal + 1, RUN_MAX) if signal else 0
        run_quiet = 0 if signal else min(self.run_quiet + 1, RUN_MAX)

        # ADAPTATION STATISTICS AND BANK WRITE
        block = edge - UPDATE_LAT
        errors = 0
        stats = None
        if block >= 0 and self.adapt_valid[block]:
            chosen = block + SOURCE_CYCLE
            offset = int(self.since_reset(chosen)) & 63
            config = block + readings.STATIC_CONFIG_CYCLE
            stats = self._adapt_sums(block, int(self.source_at[chosen]), int(self.decimation_at[config]), offset,
                                     int(self.cursor_at[config]), int(self.unit_at[config]))
            threshold = (int(self.lock_cfg_at[block + ERR_THRESHOLD_CYCLE]) >> 4) & 0xFF
            errors = int(np.count_nonzero(stats[3] > 4 * threshold))
        bank = self._edge_bank(edge, self.bank, control, 0, 8, 3, 32, predicting=False)
        self.track_edges = min(self.track_edges + 1, VOTE_DELAY) if control.track else 0
        late[reg.EVENT_COEF_CLIP] = self.clips
        if command & reg.CMD_CAPTURE:
            self.snapshot = self.bank.copy()
        if command & reg.CMD_LOAD or self.action_load:
            source = self.shadow if command & reg.CMD_LOAD else self.committed
            bank = np.array([reg.field_value(source[k], k) for k in range(reg.NCOEF)], dtype=np.int64) << reg.FRACTION
            self.epoch ^= 1
            self.discard_until = edge + DISCARD
            late[reg.EVENT_COEF_CLIP] = 0
        if not regs[reg.CTRL] & reg.CTRL_SHADOW_EDIT:
            self.committed = list(self.shadow)

        # SEQUENCER
        irq |= self._sequence(edge, control, command, self.last_step, errors, agc_updated, agc_count, agc_reopen,
                              integral)
        self.last_step = proportional
        self.run_signal = run_signal
        self.run_quiet = run_quiet

        # LOS and REACH from the run and count this edge leaves, against the limits of the cycle before it
        self.lost = run_quiet >= max((regs[reg.CFG_LOS] >> 16) & 0xFF, 1)
        limit = regs[reg.RETRY_LIMIT] & 0xFF
        self.reached = limit != 0 and self.retry >= limit

        # MONITOR
        irq |= self._monitor(edge, command, stats)

        self.phi = phi
        self.integral = integral
        self.agc = agc
        self.agc_frame = frame
        self.bank = bank
        self.late_events = late
        self._copy_registers()
        self._apb(edge)
        irq |= self._rising_events()
        self._finish(edge, irq)

    def _slip_input(self, edge):
        """Valid bit, slicer error count and detector sum that erx_cdr presents before edge."""
        block = edge - LAT_LOOP
        if block < 0 or not self.pd_valid[block]:
            return False, 0, 0
        threshold = (int(self.lock_cfg_at[block + LAT_SLICER]) >> 4) & 0xFF
        levels = int(self.unit_at[block + LAT_SLICER]) * (2 * self.decisions[block].astype(np.int64) - 3)
        errors = int(np.count_nonzero(np.abs(self.u[block] - levels) > threshold))
        return True, errors, int(self.z_pd[block])

    def _carries_data(self, edge):
        """Whether the block that erx_cdr presents before edge is valid and has NSYM / 8
        transitions, at least one."""
        block = edge - LAT_LOOP
        return (block >= 0 and bool(self.pd_valid[block])
                and int(self.trans[block]) >= max(self.nsym // 8, 1))

    def _sequence(self, edge, control, command, proportional, errors, agc_updated, agc_count, agc_reopen, integral):
        regs = self.regs
        ctrl = regs[reg.CTRL]
        los_cfg = regs[reg.CFG_LOS]
        lock_cfg = regs[reg.CFG_LOCK]
        state = self.state
        irq = 0

        # slip detector and acquisition steps
        action, value, burst = Acquisition.CONTINUE, None, False
        if state == CDR_COARSE:
            action, value = self.acquisition.edge(regs[reg.CFG_ACQ], self.integral, *self._slip_input(edge),
                                                  edge=edge, centre_config=self._centre_config())
        elif FFE_SLICER <= state <= TRACK:
            burst = self.acquisition.watch(*self._slip_input(edge))

        # The flags are formed at every judged edge with the limits of that edge,
        # and the last edge of the window takes the flags of the edge before it.
        # A window ended by a LOCK_WIN change was judged against the old length and
        # never passes.
        length = self._window_length(state)
        window_end = self.window_count >= length - 1
        passes = self.window_pass and self.window_lock == lock_cfg & 0xF
        fails = self.window_fail
        if not window_end:
            sums = (self.window_errors + errors, self.window_variance + min(abs(proportional) >> 4, 255) ** 2,
                    self.window_net + proportional, self.window_burst or burst,
                    self.window_quiet + (0 if self._carries_data(edge) else 1))
            # PV_MAX is a limit per 2^(LOCK_WIN + 6) cycles, so it scales with the MLSE window
            variance_max = regs[reg.PV_MAX] << (self._mlse_scale() if state == MLSE else 0)
            loops = (sums[0] <= regs[reg.ERR_MAX] and sums[0] < ERROR_SUM_LIMIT
                     and sums[1] <= variance_max and sums[1] < VARIANCE_SUM_LIMIT
                     and abs(sums[2]) <= NET_STEP_MAX and not sums[3])
            flag = loops and sums[4] < length >> QUIET_SHIFT
            # An MLSE window passes only once alpha has stopped moving, because the
            # MLSE errs on a converging alpha while rx_lock is high.
            alpha = self.alpha_input
            start = alpha if self.window_count == 0 else self.window_alpha
            if state == MLSE and self.settle_input and abs(alpha - start) > self.settle_input * ALPHA_SETTLE_UNIT:
                flag = False
        # a limit of 0 acts as 1, and loss of signal is the flag registered at the last edge
        detected = self.run_signal >= max((los_cfg >> 24) & 0xFF, 1)
        lost = self.lost
        # only comparisons made in AGC count, and every entry clears the run
        agc_run = agc_run_next(self.agc_run, agc_updated and state == AGC, agc_count, agc_reopen)

        timeouts = {
            SIGNAL_DETECT: regs[reg.TIMEOUT0] & 0xFFFF, AGC: regs[reg.TIMEOUT0] >> 16,
            CDR_COARSE: regs[reg.TIMEOUT1] & 0xFFFF, FFE_SLICER: regs[reg.TIMEOUT1] >> 16,
            MLSE: regs[reg.TIMEOUT2] & 0xFFFF, LOS_HOLD: regs[reg.TIMEOUT2] >> 16,
        }
        # AGC counts its timeout in frame periods of 128 / NSYM cycles, MLSE in 2^X cycles
        unit = 64
        if state == AGC:
            unit = 64 * AGC_FRAME // self.nsym
        elif state == MLSE:
            unit = 64 << self._mlse_scale()
        timed_out = state in timeouts and self.timer >= max(timeouts[state], 1) * unit - 1 + readings.TIMEOUT_EXTRA

        following = state
        restart = False
        load = False
        clear = False
        new_point = None
        lol_fails = self.lol_fails
        if not ctrl & reg.CTRL_ENABLE or ctrl & reg.CTRL_MANUAL:
            following = IDLE
        elif lost and AGC <= state <= TRACK:
            following = LOS_HOLD
        elif timed_out or (command & reg.CMD_RESTART and state != IDLE):
            restart = True
        elif state == IDLE:
            following, load, clear = SIGNAL_DETECT, True, True
        elif state == SIGNAL_DETECT and detected:
            following = AGC
        elif state == AGC and agc_settled(self.agc_run, (regs[reg.CFG_AGC] >> 20) & 0xF, (regs[reg.CFG_AGC] >> 8) & 0xFF):
            following = CDR_COARSE
        elif state == CDR_COARSE:
            if action == Acquisition.PASS:
                following = FFE_SLICER
            elif action == Acquisition.LOAD:
                new_point = value
        elif state in (FFE_SLICER, MLSE) and window_end and passes:
            following = MLSE if state == FFE_SLICER else TRACK
        elif state == TRACK and window_end:
            # a window short of data that no loop criterion failed keeps the run as it is
            lol_fails = 0 if passes else lol_fails + 1 if fails else lol_fails
            if fails and lol_fails >= (((lock_cfg >> 12) & 0xF) or readings.ZERO_COUNT):
                restart = True
                irq |= reg.IRQ_LOL
        elif state == LOS_HOLD and detected:
            following, load = AGC, True

        if restart:
            following, load, clear = SIGNAL_DETECT, True, True
            self.retry = min(self.retry + 1, 255)

        # a software LOAD requested in this cycle wins over the automatic one
        self.action_load = load and not command & reg.CMD_LOAD
        self.action_integral = 0 if clear else None
        if clear:
            self.coarse_passed = False
        elif state == CDR_COARSE and following == FFE_SLICER:
            self.coarse_passed = True
        if following != state or restart:
            if following == TRACK:
                irq |= reg.IRQ_LOCK
            self.state = following
            self.timer = 0
            self._clear_window()
            self.lol_fails = 0
            self.agc_run = (0, 0)
            if following == CDR_COARSE:
                self.acquisition.enter()
                self.action_integral = self.integral if self.coarse_passed else 0
        else:
            self.timer = min(self.timer + 1, 1 << 28)
            self.agc_run = agc_run
            self.lol_fails = lol_fails
            if window_end:
                self._clear_window()
            else:
                self.window_count += 1
                (self.window_errors, self.window_variance, self.window_net, self.window_burst,
                 self.window_quiet) = sums
                self.window_pass = flag
                self.window_fail = not loops
                self.window_lock = lock_cfg & 0xF
                self.window_alpha = start
            if new_point is not None:
                self.action_integral = new_point

        if state == IDLE:
            self.static = self._static_config()
        # erx_seq registers adp_alpha and ALPHA_SETTLE at its inputs, so edge u judges
        # alpha with the shift of cycle u - 2
        self.alpha_input = int(self.bank[reg.K_ALPHA])
        self.settle_input = (lock_cfg >> 16) & 0xF
        return irq

    def _mlse_scale(self):
        """X = max(DECIMATION - 1, 0), from the sequencer's copy of the decimation."""
        code = (self.static[2] // 8).bit_length() - 1
        return max(code - 1, 0)

    def _window_length(self, state):
        """Lock window length L of state, with the current LOCK_WIN."""
        shift = (self.regs[reg.CFG_LOCK] & 0xF) + 6
        if state == MLSE:
            shift += self._mlse_scale()
        return 1 << shift

    def _clear_window(self):
        self.window_count = 0
        self.window_errors = 0
        self.window_variance = 0
        self.window_net = 0
        self.window_burst = False
        self.window_quiet = 0
        self.window_pass = False
        self.window_fail = False
        self.window_lock = 0
        self.window_alpha = 0

    def _monitor(self, edge, command, stats):
        regs = self.regs
        events = self.events
        irq = 0
        mon_cfg = regs[reg.CFG_MON]

        # saturation events of the datapath
        block = edge - LAT_Y - 1
        if block >= 0 and self.y_valid[block]:
            events[reg.EVENT_FFE_SAT] += int(self.y_saturated[block])
        block = edge - LAT_BM - 1
        if block >= 0 and self.y_valid[block]:
            events[reg.EVENT_BM_SAT] += int(self.bm_saturated[block])

        # histogram, stopped by its own count before RUN clears at the next edge
        if self.hist_done:
            regs[reg.HIST_CTRL] &= ~1
            self.hist_done = False
        running = bool(regs[reg.HIST_CTRL] & 1)
        if not running:
            self.hist_samples = 0
        block = edge - LAT_Y - 1
        busy = self.sweep_start <= edge - 1 <= self.sweep_end
        # a length lowered below the count stops the run at its next sample
        length = regs[reg.HIST_LEN]
        if block >= 0 and running and not busy and self.y_valid[block]:
            position = int(self.since_reset(edge - 1)) % self.nsym
            bin_index = int(self.y[block, position]) + 256
            if self.hist[bin_index] < HIST_MAX:
                self.hist[bin_index] += 1
            else:
                events[reg.EVENT_HIST_SAT] += 1
            self.hist_samples += 1
            if length and self.hist_samples >= length:
                self.hist_done = True
                irq |= reg.IRQ_HIST_DONE

        # PRBS counts of the word checked at the last edge
        arriving = self.prbs_pending
        incoming = arriving
        self.prbs_pending = (0, 0)
        if arriving[0]:
            if self.prbs_bits + arriving[0] > PRBS_MAX:
                if not self.prbs_saturated:
                    irq |= reg.IRQ_CNT_SAT
                self.prbs_saturated = True
                arriving = (0, 0)
            else:
                self.prbs_bits += arriving[0]
                self.prbs_errors += arriving[1]

        # PRBS checker, status and events of bit word b at b + 27
        block = edge - LAT_BITS - 2
        if block >= 0:
            irq |= self._prbs(block, mon_cfg)

        # SNR estimate, registers and event 3 cycles after the last sums
        if mon_cfg & 1:
            if stats is not None:
                self.snr_sum[0] += stats[5]
                self.snr_sum[1] += stats[4]
                self.snr_sum[2] += stats[6]
                log2 = clamp((mon_cfg >> 4) & 0x1F, 8, 20)
                if self.snr_sum[2] >= 1 << log2:
                    signal, error = self.snr_sum[0], self.snr_sum[1]
                    self.snr_pending.append((edge + SNR_LAT - 1, snr_code(signal, error),
                                             min(error >> log2, COUNT_MAX)))
                    self.snr_sum = [0, 0, 0]
        elif readings.SNR_CLEAR_WHEN_DISABLED:
            self.snr_sum = [0, 0, 0]
        if self.snr_pending and self.snr_pending[0][0] == edge:
            _, self.snr_value, self.mse_value = self.snr_pending.pop(0)
            irq |= reg.IRQ_SNR_DONE

        # counter saturation, snapshot and clear
        increments = [now - before for now, before in zip(events, self.events_before)]
        for index, value in enumerate(events):
            if value >= COUNT_MAX:
                events[index] = COUNT_MAX
                if not self.count_saturated:
                    irq |= reg.IRQ_CNT_SAT
                self.count_saturated = True
        if command & reg.CMD_CNT_SNAP:
            self.event_snapshot = list(self.events_before)
            self.prbs_snapshot = self.prbs_before

        # counts arriving at the edge of a clear are kept, even by a
        # saturated counter
        if command & reg.CMD_CNT_CLR:
            self.events = increments
            self.prbs_bits, self.prbs_errors = incoming
            self.count_saturated = False
            self.prbs_saturated = False
        if command & reg.CMD_HIST_CLEAR:
            self.hist = [0] * HIST_BINS
            self.sweep_start, self.sweep_end = edge, edge + readings.SWEEP_CYCLES - 1
            self.sweeps.append((self.sweep_start, self.sweep_end))
            regs[reg.HIST_CTRL] &= ~1
            irq &= ~reg.IRQ_HIST_DONE
            self.hist_done = False
            self.hist_samples = 0

        # the word on the bus in the command's cycle is the first HUNT sees
        if command & reg.CMD_PRBS_RESYNC:
            self.prbs_sync = False
        return irq

    def _prbs(self, block, mon_cfg):
        width = 2 * self.nsym
        bits = dp.GRAY[self.mlse[block]].reshape(-1)
        tail = min(width, 31)
        self.prbs_history = ((self.prbs_history << tail) | int(bits[-tail:] @ (1 << np.arange(tail - 1, -1, -1)))) \
            & PRBS_STATE
        # PRBS_EN of the cycle in which the word is on the bus
        if not int(self.mon_cfg_at[block + LAT_BITS]) & (1 << 12):
            self.prbs_sync = False
            self.prbs_zero_seed = False
            return 0
        valid = bool(self.mlse_valid[block])
        irq = 0
        if not self.prbs_sync:
            if valid:
                self.prbs_zero_seed = self.prbs_history == 0
                if not self.prbs_zero_seed:
                    self.prbs_state = self.prbs_history
                    self.prbs_rows = np.zeros((0, width), dtype=np.int64)
                    self.prbs_sync = True
                    self.prbs_window = 0
                    self.prbs_blocks = 0
                    irq |= reg.IRQ_PRBS_LOCK
            return irq

        # the generator advances every cycle, valid or not
        if not len(self.prbs_rows):
            sequence = prbs31(31 + 1024 * width, self.prbs_state)
            self.prbs_rows = sequence[31:].reshape(1024, width)
            self.prbs_state = int(sequence[-31:] @ (1 << np.arange(30, -1, -1)))
        expected = self.prbs_rows[0]
        self.prbs_rows = self.prbs_rows[1:]
        if not valid:
            return 0
        wrong = int(np.count_nonzero(bits != expected))
        self.prbs_pending = (width, wrong)
        if wrong:
            irq |= reg.IRQ_PRBS_ERR
        self.prbs_window += wrong
        self.prbs_blocks += 1
        if self.prbs_window >= (mon_cfg >> 16) & 0xFFF:
            self.prbs_sync = False
        elif self.prbs_blocks >= 16:
            self.prbs_window = 0
            self.prbs_blocks = 0
        return irq

    # CYCLE END

    def _finish(self, edge, irq):
        # event pulses of this cycle reach IRQ_RAW at the next edge
        self.cycle = edge
        regs = self.regs
        regs[reg.IRQ_RAW] = (regs[reg.IRQ_RAW] & ~self.w1c) | self.pulses
        self.pulses = irq
        out = self.out
        out["phase"][edge] = self.phi
        out["integral"][edge] = self.integral
        out["agc"][edge] = self.agc
        out["epoch"][edge] = self.epoch
        out["state"][edge] = self.state
        acquisition = self.acquisition
        out["acq_step"][edge] = acquisition.step_kind if self.state == CDR_COARSE else 0
        out["ctr_phase"][edge] = acquisition.slew_phase
        out["ctr_pick"][edge] = acquisition.target
        out["ctr_ref"][edge] = acquisition.reference
        out["irq"][edge] = int(bool(regs[reg.IRQ_RAW] & regs[reg.IRQ_ENABLE]))
        self.bank_at[edge] = self.bank

        control = self._control()
        cursor, unit, decimation = self.static
        self.cursor_at[edge] = cursor
        self.unit_at[edge] = unit
        self.decimation_at[edge] = decimation
        self.source_at[edge] = control.mlse_source

        # pin condition of this cycle, which travels with block edge
        # The gate, m and the bounds come from the cycle before, c_(m-1) from this bank.
        gate, k, low, high = self.pin_gate
        held = int(self.bank[k]) >> 6
        applied = gate and held != low and held != high and self.epoch == self.epoch_before
        self.pin_ok_at[edge] = applied
        k = cursor - 1
        self.pin_gate = (control.pin and not control.freeze >> k & 1, k) + self.bounds[k]
        tap = int(self.bank[k]) >> 6
        self.pin_cfg_at[edge] = regs[reg.CFG_PIN]
        self.pin_target_at[edge] = self.pin_target
        # applied target and slew count at the next edge
        if applied:
            self.pin_target, self.pin_slew = pin_slew(self.pin_target, self.pin_slew, tap,
                                                      reg.sign_extend(regs[reg.CFG_PIN] & 0x3FF, 10))
        else:
            self.pin_target, self.pin_slew = tap, 0
        self.epoch_before = self.epoch
        self.agc_cfg_at[edge] = regs[reg.CFG_AGC]
        self.los_cfg_at[edge] = regs[reg.CFG_LOS]
        self.lock_cfg_at[edge] = regs[reg.CFG_LOCK]
        self.mon_cfg_at[edge] = regs[reg.CFG_MON]

        for transfer in self.by_sample.get(edge, ()):
            self._respond(transfer, edge)

    def _respond(self, transfer, cycle):
        address = transfer.address
        # refused while the bit is set in the cycle read or the two before
        window = self.soft_bit[max(cycle - SOFT_RESET_STAGES, 0):cycle + 1]
        soft = bool(np.any(window))
        datapath = address in reg.DATAPATH_OWNED or address >= reg.ACTIVE0
        if soft and datapath:
            transfer.error, transfer.rdata = True, 0
        elif transfer.write:
            transfer.error, transfer.rdata = not self._writable(address), 0
        elif address == reg.HIST_DATA and self.regs[reg.HIST_CTRL] & 1:
            transfer.error, transfer.rdata = True, 0
        else:
            value = self._read(address)
            transfer.error = value is None
            transfer.rdata = 0 if value is None else reg.to_u32(value)

    def _writable(self, address):
        if address in reg.CONFIG or address in (reg.CMD, reg.IRQ_RAW):
            return True
        for base in (reg.SHADOW0, reg.BOUND0):
            if base <= address < base + 4 * reg.NCOEF:
                return True
        return False

    def _read(self, address):
        regs = self.regs
        if address in reg.CONFIG:
            return regs[address]
        k = (address & 0xFF) >> 2
        if reg.SHADOW0 <= address < reg.SHADOW0 + 4 * reg.NCOEF:
            return reg.field_value(self.shadow[k], k)
        if reg.BOUND0 <= address < reg.BOUND0 + 4 * reg.NCOEF:
            low = reg.field_value(self.bound_lo[k], k) & 0x3FF
            high = reg.field_value(self.bound_hi[k], k) & 0x3FF
            return low | high << 16
        if reg.ACTIVE0 <= address < reg.ACTIVE0 + 4 * reg.NCOEF:
            return self._accumulator(int(self.bank[k]), k)
        k = (address - reg.SNAPSHOT0) >> 2
        if reg.SNAPSHOT0 <= address < reg.SNAPSHOT0 + 4 * reg.NCOEF:
            return self._accumulator(int(self.snapshot[k]), k)
        if address in reg.COUNTERS:
            return self.event_snapshot[reg.COUNTERS.index(address)]
        busy = self.sweep_start <= self.cycle <= self.sweep_end
        values = {
            reg.ID: reg.ID_VALUE,
            reg.PARAM: self.nsym | self.segment << 8 | self.lead << 16,
            reg.CMD: 0,
            reg.STATUS: (self.state | (self.state == TRACK) << 4 | self._los() << 5 | self.epoch << 6
                         | busy << 7 | self.prbs_sync << 8 | self.prbs_zero_seed << 9
                         | self.prbs_saturated << 10 | self.count_saturated << 11 | self.retry << 16),
            reg.IRQ_RAW: regs[reg.IRQ_RAW],
            reg.IRQ_STATUS: regs[reg.IRQ_RAW] & regs[reg.IRQ_ENABLE],
            reg.HIST_DATA: self.hist[regs[reg.HIST_ADDR] & 0x1FF],
            reg.CDR_PHASE: self.phi,
            reg.CDR_INT: self.integral,
            reg.AGC_STATUS: self.agc | (self.agc >> 10) << 16,
            reg.SNR: self.snr_value,
            reg.MSE: self.mse_value,
            reg.PRBS_BITS_LO: self.prbs_snapshot[0] & 0xFFFFFFFF,
            reg.PRBS_BITS_HI: self.prbs_snapshot[0] >> 32,
            reg.PRBS_ERRS_LO: self.prbs_snapshot[1] & 0xFFFFFFFF,
            reg.PRBS_ERRS_HI: self.prbs_snapshot[1] >> 32,
        }
        return values.get(address)

    def _accumulator(self, value, k):
        return value & 0xFFFF if k == reg.K_ALPHA else reg.sign_extend(value, 16)

    def _los(self):
        return int(self.lost)

    def _rising_events(self):
        # LOS and RETRY_LIMIT fire in the cycle in which their registered flag rises
        irq = (reg.IRQ_LOS if self.lost and not self.lost_before else 0) | \
            (reg.IRQ_RETRY_LIMIT if self.reached and not self.reached_before else 0)
        self.lost_before = self.lost
        self.reached_before = self.reached
        return irq

    def _apb(self, edge):
        for transfer in self.by_edge.get(edge, ()):
            if not transfer.write or transfer.error:
                continue
            address = transfer.address
            mask = reg.strobe_mask(transfer.strobe)
            data = transfer.data
            regs = self.regs
            if address == reg.CMD:
                self.cmd = data & mask & 0x7F
            elif address == reg.IRQ_RAW:
                self.w1c = data & mask & 0x1FF
            elif address in reg.CONFIG:
                writable = mask & reg.CONFIG[address][0]
                regs[address] = (regs[address] & ~writable) | (data & writable)
            elif reg.SHADOW0 <= address < reg.SHADOW0 + 4 * reg.NCOEF:
                k = (address - reg.SHADOW0) >> 2
                merged = (self.shadow[k] & ~mask) | (data & mask)
                self.shadow[k] = reg.field_bits(merged, k)
            elif reg.BOUND0 <= address < reg.BOUND0 + 4 * reg.NCOEF:
                k = (address - reg.BOUND0) >> 2
                image = self.bound_lo[k] | self.bound_hi[k] << 16
                merged = (image & ~mask) | (data & mask)
                self.bound_lo[k] = reg.field_bits(merged & 0x3FF, k)
                self.bound_hi[k] = reg.field_bits((merged >> 16) & 0x3FF, k)
                self._decode_bounds()
                # predicted updates were limited with the old bounds
                self.predicted = {}

    # TRACE STREAMS, ONE ROW PER CYCLE

    def streams(self, names=None):
        edges = self.edges

        def delayed(values, latency, fill=0):
            shifted = np.full((edges,) + values.shape[1:], fill, dtype=np.int64)
            if latency < edges:
                shifted[latency:] = values[:edges - latency]
            return shifted

        rx_valid = delayed(self.mlse_valid.astype(np.int64), LAT_BITS)
        out = self.out
        makers = {
            "out": lambda: {
                "pi_code": out["phase"] >> 10,
                "vga_code": out["agc"] >> 10,
                "rx_valid": rx_valid,
                "rx_data": delayed(dp.gray_bits(self.mlse), LAT_BITS),
                "rx_lock": (out["state"] == TRACK).astype(np.int64),
                "irq": delayed(out["irq"], 1) if readings.IRQ_REGISTERED else out["irq"],
            },
            "loop": lambda: {
                "phase": out["phase"],
                "integral": out["integral"],
                "agc": out["agc"],
                "state": out["state"],
                "epoch": out["epoch"],
            },
            "acq": lambda: {"step": out["acq_step"], "slew_phase": out["ctr_phase"], "pick": out["ctr_pick"],
                            "reference": out["ctr_ref"]},
            "bank": lambda: {"bank": self.bank_at & 0xFFFF},
            "y": lambda: {"valid": delayed(self.y_valid.astype(np.int64), LAT_Y), "y": delayed(self.y, LAT_Y)},
            "slc": lambda: {"valid": delayed(self.slicer_valid.astype(np.int64), LAT_SLICER),
                            "d": delayed(self.decisions, LAT_SLICER), "u": delayed(self.u, LAT_SLICER)},
            "pd": lambda: {"valid": delayed(self.pd_valid.astype(np.int64), LAT_PD),
                           "z": delayed(self.z_pd + self.trans * self.pin_at, LAT_PD),
                           "trans": delayed(self.trans, LAT_PD)},
            "mlse": lambda: {"valid": rx_valid, "d": delayed(self.mlse, LAT_BITS)},
        }
        if names is None:
            names = list(makers)
        return {name: makers[name]() for name in names}
