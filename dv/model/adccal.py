import argparse
import os
import sys

import numpy as np

if __package__ in (None, ""):
    sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
    __package__ = "dv.model"

from .logs import TraceError, read_columns

# REGISTERS
ID, PARAM, CTRL, CMD, STATUS = 0x000, 0x004, 0x008, 0x00C, 0x010
IRQ_RAW, IRQ_ENABLE, IRQ_STATUS = 0x014, 0x018, 0x01C
CFG_ROUND, CFG_SHIFT, BOUND0, CFG_SETTLE, CFG_STALL, CFG_CONV = 0x020, 0x024, 0x028, 0x034, 0x038, 0x03C
SWEEP_COUNT, CNT_CLIP0, CNT_DISCARD0 = 0x040, 0x044, 0x050
SLICE_INDEX, TRIM_WRITE, FREEZE_WRITE = 0x060, 0x064, 0x068
RB_EST0, RB_ACC0, RB_STATE = 0x070, 0x07C, 0x088
ID_VALUE = 0x41444343

CTRL_ENABLE, CTRL_SOFT_RESET, CTRL_POLARITY = 1 << 0, 1 << 1, 1 << 8
IRQ_CONVERGED, IRQ_BOUND, IRQ_STALL = 1, 2, 4

# address: (writable mask, reset value)
CONFIG = {
    CTRL: (0x173, 0x170),
    IRQ_ENABLE: (0x7, 0),
    CFG_ROUND: (0xFF3F0F, 0x0010080F),
    CFG_SHIFT: (0x1F1F1F, 0x00020605),
    BOUND0: (0x3F3F, 0x1F20),
    BOUND0 + 4: (0x3F3F, 0x1F20),
    BOUND0 + 8: (0x3F3F, 0x1F20),
    CFG_SETTLE: (0xFFFF, 0x40),
    CFG_STALL: (0xFFFFF, 0x1000),
    CFG_CONV: (0xFF3F, 0x0801),
}
DATAPATH = {STATUS, SLICE_INDEX, TRIM_WRITE, FREEZE_WRITE, RB_STATE} | {RB_EST0 + 4 * k for k in range(3)} | {
    RB_ACC0 + 4 * k for k in range(3)}
WRITE_ONLY = {CMD, TRIM_WRITE, FREEZE_WRITE}
READ_ONLY = {ID, PARAM, STATUS, IRQ_STATUS, SWEEP_COUNT, RB_STATE} | {CNT_CLIP0 + 4 * k for k in range(3)} | {
    CNT_DISCARD0 + 4 * k for k in range(3)} | {RB_EST0 + 4 * k for k in range(3)} | {
    RB_ACC0 + 4 * k for k in range(3)}

# LOOP PHASES
IDLE, CLEAR, INIT, SETTLE, SWEEP, MEASURE, APPLY, WRITE = range(8)
PASSES = (INIT, WRITE)

# Points the specification leaves to the cycle. A register read at edge e
# returns the value of one cycle in e - READ_WINDOW .. e, and an interrupt
# line is compared where the model's value has held for IRQ_SETTLED cycles.
READ_WINDOW = 4
IRQ_SETTLED = 4

EO_W, EG_W, ES_W = 15, 16, 14
ACC_FRAC = 10
# estimate-half write masks: offset and gain of a round, skew of the sweep
ROUND_MASK = (1 << (EO_W + EG_W)) - 1
SKEW_MASK = ((1 << ES_W) - 1) << (EO_W + EG_W)


def sext(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def round_half_up(value, shift):
    return value if shift == 0 else (value + (1 << (shift - 1))) >> shift


def round_half_even(value, shift):
    if shift == 0:
        return value
    quotient = value >> shift
    remainder = value - (quotient << shift)
    half = 1 << (shift - 1)
    if remainder > half or (remainder == half and quotient & 1):
        return quotient + 1
    return quotient


def strobe_mask(strobe):
    return sum(0xFF << (8 * lane) for lane in range(4) if strobe >> lane & 1)


def code_of(acc):
    return acc >> ACC_FRAC


class Mismatch(Exception):
    pass


class SliceState:
    __slots__ = ("est", "acc", "pending", "freeze")

    def __init__(self):
        self.est = [0, 0, 0]
        self.acc = [0, 0, 0]
        self.pending = 0
        self.freeze = 0

    def state_word(self):
        word = 0
        for kind in range(3):
            word |= (self.acc[kind] & 0xFFFF) << (16 * kind)
        return word | self.pending << 48 | self.freeze << 51

    def estimate_word(self):
        return (self.est[0] & 0x7FFF) | (self.est[1] & 0xFFFF) << 15 | (self.est[2] & 0x3FFF) << 31

    def copy(self):
        other = SliceState()
        other.est, other.acc, other.pending, other.freeze = list(self.est), list(self.acc), self.pending, self.freeze
        return other


class History:
    """Values of one model quantity by cycle, for reads that may fall a few cycles either way."""

    def __init__(self, value):
        self.changes = [(-1, value)]

    def set(self, cycle, value):
        if value != self.changes[-1][1]:
            if self.changes[-1][0] == cycle:
                self.changes[-1] = (cycle, value)
            else:
                self.changes.append((cycle, value))

    def now(self):
        return self.changes[-1][1]

    def window(self, first, last):
        values = []
        for index, (cycle, value) in enumerate(self.changes):
            following = self.changes[index + 1][0] if index + 1 < len(self.changes) else 1 << 62
            if cycle <= last and following > first:
                values.append(value)
        return values


# TRACE
# The per-cycle streams have fixed-width lines, so they are decoded as byte
# arrays in chunks. A run of millions of cycles then fits in memory.

HEX = np.full(256, 255, dtype=np.uint8)
for _index, _digit in enumerate(b"0123456789abcdef"):
    HEX[_digit] = _index
    HEX[ord(chr(_digit).upper())] = _index


def fixed_columns(path, widths, chunk=1 << 18):
    """Yields, per chunk of lines, one array of hex digits (most significant first) per field."""
    if not os.path.isfile(path):
        raise TraceError("%s: missing" % path)
    length = sum(widths) + len(widths)
    raw = np.memmap(path, dtype=np.uint8, mode="r")
    if len(raw) % length:
        raise TraceError("%s: lines are not %d characters" % (path, length))
    lines = len(raw) // length
    for first in range(0, lines, chunk):
        block = HEX[np.asarray(raw[first * length:min(lines, first + chunk) * length]).reshape(-1, length)]
        fields = []
        position = 0
        for width in widths:
            digits = block[:, position:position + width]
            if np.any(digits == 255):
                raise TraceError("%s: field is not hex near line %d" % (path, first + 1))
            fields.append(digits)
            position += width + 1
        yield fields


def digits_value(digits):
    value = np.zeros(len(digits), dtype=np.int64)
    for column in range(digits.shape[1]):
        value = value * 16 + digits[:, column]
    return value


def digits_samples(digits, count, width=7):
    """Signed fields of width bits, field 0 in the LSBs, from hex digits."""
    bits = ((digits[:, :, None] >> np.array([3, 2, 1, 0], dtype=np.uint8)) & 1).reshape(len(digits), -1)[:, ::-1]
    weights = (1 << np.arange(width)).astype(np.int16)
    fields = bits[:, :count * width].reshape(len(digits), count, width).astype(np.int16) @ weights
    return np.where(fields >> (width - 1), fields - (1 << width), fields).astype(np.int8)


class AdccalTrace:
    def __init__(self, folder):
        self.folder = folder
        self.meta = {}
        with open(os.path.join(folder, "meta.trc")) as handle:
            for line in handle:
                parts = line.split(None, 1)
                if parts:
                    self.meta[parts[0]] = parts[1].strip() if len(parts) > 1 else ""
        self.nslice = int(self.meta["nslice"])
        self.group = int(self.meta["group"])
        digits = -(-7 * self.nslice // 4)
        parts = list(fixed_columns(os.path.join(folder, "adc.trc"), (8, 1, 1, digits)))
        cycles = np.concatenate([digits_value(p[0]) for p in parts])
        self.cycles = len(cycles)
        if not np.array_equal(cycles, np.arange(self.cycles)):
            raise TraceError("adc.trc: cycles are not 0, 1, 2, ...")
        self.rst_n = np.concatenate([p[1][:, 0] for p in parts]).astype(bool)
        self.adc_valid = np.concatenate([p[2][:, 0] for p in parts]).astype(bool)
        self.adc = np.concatenate([digits_samples(p[3], self.nslice) for p in parts])
        parts = list(fixed_columns(os.path.join(folder, "loop.trc"), (8, 1, 1, 1)))
        self.phase = np.concatenate([p[1][:, 0] for p in parts]).astype(np.int64)
        self.sweep_run = np.concatenate([p[2][:, 0] for p in parts]).astype(bool)
        self.irq = np.concatenate([p[3][:, 0] for p in parts]).astype(bool)
        parts = list(fixed_columns(os.path.join(folder, "port.trc"), (8, 1, 1, 2, 1, 2)))
        code = np.concatenate([digits_value(p[5]) for p in parts])
        self.port = dict(valid=np.concatenate([p[1][:, 0] for p in parts]).astype(bool),
                         ready=np.concatenate([p[2][:, 0] for p in parts]).astype(bool),
                         slice=np.concatenate([digits_value(p[3]) for p in parts]),
                         kind=np.concatenate([p[4][:, 0] for p in parts]).astype(np.int64),
                         code=np.where(code >= 32, code - 64, code))
        if len(self.phase) != self.cycles or len(self.port["valid"]) != self.cycles:
            raise TraceError("adc.trc, loop.trc and port.trc differ in length")
        self.est = self._events("est.trc", 4)
        self.rounds = self._events("round.trc", 3)
        self.state = self._events("state.trc", 4)
        self.transfers = [tuple(int(v, 16) for v in r) for r in self._rows("apb.trc", 9)]

    def _rows(self, name, columns):
        path = os.path.join(self.folder, name)
        if not os.path.isfile(path):
            raise TraceError("%s: missing" % path)
        if not os.path.getsize(path):
            return []
        return read_columns(path, columns)

    def _events(self, name, columns):
        return [tuple(int(v, 16) for v in r) for r in self._rows(name, columns)]


# MODEL

class Adccal:
    def __init__(self, trace, verbose=False):
        self.t = trace
        self.nslice = trace.nslice
        self.group = trace.group
        self.groups = self.nslice // self.group
        self.shift_l = self.nslice.bit_length() - 1
        self.shift_ng = self.groups.bit_length() - 1
        self.verbose = verbose
        self.errors = []
        self.sweeps = []  # (cycle, accumulators after APPLY)
        self.passes = []
        self.settle_length = 0
        self.was_converged = False
        self.ram_history = [History(SliceState()) for _ in range(self.nslice)]
        self.expected_est = []
        self.expected_rounds = []
        self.pending_est = []

    def error(self, cycle, text):
        self.errors.append("MISMATCH cycle %d: %s" % (cycle, text))
        if len(self.errors) > 50:
            raise Mismatch("too many mismatches")

    # RESETS

    def _resets(self):
        t = self.t
        rst = np.concatenate([[False, False], t.rst_n])
        self.hard = ~(rst[2:] & rst[1:-1] & rst[:-2])
        self.soft = np.zeros(t.cycles, dtype=bool)
        ctrl = 0
        writes = {}
        for transfer in t.transfers:
            edge, _, write, address, data, strobe, _, _, error = transfer
            if write and (address & 0xFFC) == CTRL and not error:
                writes.setdefault(edge, []).append((data, strobe))
        for edge in range(t.cycles):
            self.soft[edge] = bool(ctrl & CTRL_SOFT_RESET) and not self.hard[edge]
            if self.hard[edge]:
                ctrl = CONFIG[CTRL][1]
                continue
            for data, strobe in writes.get(edge, ()):
                mask = strobe_mask(strobe) & CONFIG[CTRL][0]
                ctrl = (ctrl & ~mask) | (data & mask)

    def _reset_block(self, cycle, hard):
        if hard:
            self.regs = {address: reset for address, (_, reset) in CONFIG.items()}
            self.counters = {address: 0 for address in [SWEEP_COUNT] + [CNT_CLIP0 + 4 * k for k in range(3)] +
                             [CNT_DISCARD0 + 4 * k for k in range(3)]}
            self.irq_raw = 0
            self.slice_index = 0
            self.readback = [SliceState()]
        self.slices = [SliceState() for _ in range(self.nslice)]
        for index in range(self.nslice):
            self._note(cycle, index)
        self.offset_estimate = np.zeros(self.nslice, dtype=np.int64)
        self.pair_sums = np.zeros(self.nslice, dtype=np.int64)
        self.sweep_k = None
        self.pending_est = []
        self.expected_est = [e for e in self.expected_est if e[0] < cycle]
        self.sweep = None
        self.conv_count = 0
        self.pinned = 0
        self.pass_open = None
        self.request_wait = 0
        self.stalled = False
        self.update = None
        self.done_cycle = None

    # REGISTER FILE

    @staticmethod
    def _limit(address):
        return 0xFFFFFFFF if address == SWEEP_COUNT else 0xFFFF

    def _counter(self, address, amount=1):
        self.counters[address] = min(self.counters[address] + amount, self._limit(address))

    def _status(self, cycle):
        saturated = any(value == self._limit(address) for address, value in self.counters.items())
        return (int(self.t.phase[cycle]) | (self._converged() << 4) | (self.stalled << 5) | (saturated << 6) |
                (self.pinned << 8) | (self.conv_count << 16))

    def _converged(self):
        sweeps = (self.regs[CFG_CONV] >> 8) & 0xFF
        return int(self.conv_count >= max(sweeps, 1))

    def _record(self, cycle):
        """Values that reads and the interrupt line are checked against."""
        converged = self._converged()
        if converged and not self.was_converged:
            self.irq_raw |= IRQ_CONVERGED
        self.was_converged = converged
        for address in self.counters:
            self.history[address].set(cycle, self.counters[address])
        self.history[STATUS].set(cycle, self._status(cycle))
        self.history[IRQ_RAW].set(cycle, self.irq_raw)
        self.history["irq"].set(cycle, int(bool(self.irq_raw & self.regs[IRQ_ENABLE])))

    def _read_value(self, address):
        regs = self.regs
        if address == ID:
            return ID_VALUE
        if address == PARAM:
            return self.nslice | self.group << 8
        if address in CONFIG:
            return regs[address]
        if address == IRQ_STATUS:
            return self.irq_raw & regs[IRQ_ENABLE]
        if address == SLICE_INDEX:
            return self.slice_index
        return None

    def _readback_values(self, address):
        values = set()
        for word in self.readback:
            if RB_EST0 <= address < RB_EST0 + 12:
                kind = (address - RB_EST0) // 4
                values.add(word.est[kind] & 0xFFFFFFFF)
            elif RB_ACC0 <= address < RB_ACC0 + 12:
                values.add(word.acc[(address - RB_ACC0) // 4] & 0xFFFFFFFF)
            else:
                values.add(word.pending | word.freeze << 4)
        return values

    def _apb(self, cycle, transfer):
        edge, setup, write, address, data, strobe, _, rdata, error = transfer
        address &= 0xFFC
        soft = bool(self.regs[CTRL] & CTRL_SOFT_RESET)
        # a TRIM_WRITE or FREEZE_WRITE without its byte lanes completes at once and does nothing
        lanes = (address == TRIM_WRITE and strobe & 3 == 3) or (address == FREEZE_WRITE and bool(strobe & 1))
        kind_three = address == TRIM_WRITE and (data >> 8) & 3 == 3 and bool(strobe & 2)
        slice_access = write and (address == SLICE_INDEX or lanes) and not kind_three
        waits = edge - setup - 1
        if np.any(self.hard[max(setup, 0):edge]):
            pass
        elif slice_access and not (soft and address in DATAPATH):
            if waits < 2:
                self.error(cycle, "slice access %03x completed after %d wait states, at least 2" % (address, waits))
        elif waits != 0:
            self.error(cycle, "access %03x completed after %d wait states, expected none" % (address, waits))

        known = address in CONFIG or address in READ_ONLY or address in WRITE_ONLY or address in (
            IRQ_RAW, SLICE_INDEX)
        expect_error = (not known or (write and address in READ_ONLY) or (not write and address in WRITE_ONLY) or
                        (soft and address in DATAPATH) or (write and kind_three))
        if bool(error) != expect_error:
            self.error(cycle, "%s %03x: PSLVERR %d, expected %d" % ("write" if write else "read", address, error,
                                                                   expect_error))
            return
        if error:
            if rdata:
                self.error(cycle, "read %03x with PSLVERR returned %08x" % (address, rdata))
            return

        if not write:
            value = self._read_value(address)
            if value is not None:
                if rdata != value:
                    self.error(cycle, "read %03x = %08x, expected %08x" % (address, rdata, value))
                return
            if address in self.counters:
                allowed = self.history[address].window(edge - READ_WINDOW, edge)
            elif address == STATUS:
                allowed = [v & ~7 | int(self.t.phase[c]) for v in self.history[STATUS].window(edge - READ_WINDOW, edge)
                           for c in range(max(edge - READ_WINDOW, 0), edge + 1)]
            elif address == IRQ_RAW:
                allowed = self.history[IRQ_RAW].window(edge - READ_WINDOW, edge)
            else:
                allowed = self._readback_values(address)
            if rdata not in allowed:
                self.error(cycle, "read %03x = %08x, expected one of %s" % (
                    address, rdata, " ".join("%08x" % v for v in sorted(allowed))))
            return

        # writes take effect at the completing edge
        mask = strobe_mask(strobe)
        if address in CONFIG:
            written = CONFIG[address][0] & mask
            self.regs[address] = (self.regs[address] & ~written) | (data & written)
        elif address == CMD:
            pass
        elif address == IRQ_RAW:
            self.irq_raw &= ~(data & mask & 7)
        elif address == SLICE_INDEX:
            if strobe & 1:
                self.slice_index = data & (self.nslice - 1)
            # the word is read after the access phase begins, at edge setup + 1 or later
            self.readback = self.ram_history[self.slice_index].window(setup + 1, edge)
        elif address == TRIM_WRITE:
            if lanes:
                self._software_trim(edge, (data >> 8) & 3, sext(data, 6))
        elif address == FREEZE_WRITE:
            if lanes:
                state = self.slices[self.slice_index]
                state.freeze = data & 7
                self._note(edge, self.slice_index)

    def _software_trim(self, edge, kind, code):
        bound = self.regs[BOUND0 + 4 * kind]
        lo, hi = sext(bound, 6), sext(bound >> 8, 6)
        clamped = min(max(code, lo), hi)
        if clamped != code:
            self._counter(CNT_CLIP0 + 4 * kind)
        state = self.slices[self.slice_index]
        state.acc[kind] = clamped << ACC_FRAC
        state.pending |= 1 << kind
        if self.pass_open is not None:
            self.pass_open["optional"].setdefault(self.slice_index, set()).add(kind)
        self._note(edge, self.slice_index)

    def _note(self, cycle, index):
        self.ram_history[index].set(cycle, self.slices[index].copy())

    # ESTIMATION

    def _start_round(self, start, group, first=False):
        self.sweep = dict(start=start, group=group, k=None, first=first)

    def _take_round_config(self):
        """K is taken in the first cycle of the sweep's first round, LOS_MAG and LOS_MIN in every round's."""
        value = self.regs[CFG_ROUND]
        if self.sweep["first"]:
            self.sweep_k = max(value & 0xF, 8)
        self.sweep.update(k=self.sweep_k, mag=(value >> 8) & 0x3F, minimum=(value >> 16) & 0xFF)

    def _finish_round(self, cycle):
        """Outcome of the round whose words have all arrived, at its outcome cycle."""
        t = self.t
        sweep = self.sweep
        s, k, group = sweep["start"], sweep["k"], sweep["group"]
        length = 1 << k
        words = t.adc[s:s + length + 1].astype(np.int64)
        valid = t.adc_valid[s:s + length + 1]
        slices = np.arange(group * self.group, (group + 1) * self.group)
        reason = None
        if not np.all(valid):
            reason = 0
        elif np.any(np.count_nonzero(np.abs(words) >= sweep["mag"], axis=1) < sweep["minimum"]):
            reason = 1
        difference = words - self.offset_estimate[None, :]
        positive = difference >= 0
        counts = np.count_nonzero(positive[:length, slices], axis=0)
        if reason is None and (np.any(counts < 3 << (k - 3)) or np.any(counts > 5 << (k - 3))):
            reason = 2
        expected_round = (cycle, int(reason is None), 0 if reason is None else 1 << reason)
        self.expected_rounds.append(expected_round)
        if reason is not None:
            self._counter(CNT_DISCARD0 + 4 * reason)
            self._start_round(s + length + 16, group)
            return

        n = k - 8
        ring = positive[:length + 1].reshape(-1)
        agree = ring[:length * self.nslice] == ring[1:length * self.nslice + 1]
        pairs = np.count_nonzero(agree.reshape(length, self.nslice), axis=0)
        s_x = np.sum(words[:length, slices], axis=0)
        s_a = np.sum(np.abs(difference[:length, slices]), axis=0)
        s_ref = int(np.sum(np.abs(difference[:length])))
        self.pair_sums = pairs.astype(np.int64) if group == 0 else self.pair_sums + pairs
        for j, i in enumerate(slices):
            e_o = round_half_up(int(s_x[j]), n)
            e_g = round_half_up(self.nslice * int(s_a[j]) - s_ref, n + self.shift_l)
            for value, width, name in ((e_o, EO_W, "e_o"), (e_g, EG_W, "e_g")):
                if sext(value, width) != value:
                    self.error(cycle, "slice %d: %s = %d outside its %d-bit format" % (i, name, value, width))
            word = SliceState.estimate_word(self._est_holder(e_o, e_g, 0))
            self.expected_est.append((cycle + j, int(i), word & ROUND_MASK, ROUND_MASK))
            self.pending_est.append((cycle + j + 1, int(i), {0: e_o, 1: e_g}))
            self.offset_estimate[i] = (e_o + 128) >> 8
        if group == self.groups - 1:
            self._skew_stream(cycle, n)
            self.sweep = None
        else:
            self._start_round(s + length + 16, group + 1)

    def _skew_stream(self, cycle, n):
        """e_s of every slice from the sweep's pair sums, slice i read in cycle c + G + i and
        written two cycles later. A read cycle with loop_sweep_run low stops the stream."""
        t = self.t
        shift = n + self.shift_ng
        for i in range(self.nslice):
            read = cycle + self.group + i
            if read >= t.cycles or not t.sweep_run[read]:
                return
            e_s = round_half_up(16 * (int(self.pair_sums[(i - 1) % self.nslice]) - int(self.pair_sums[i])), shift)
            if sext(e_s, ES_W) != e_s:
                self.error(cycle, "slice %d: e_s = %d outside its %d-bit format" % (i, e_s, ES_W))
            word = SliceState.estimate_word(self._est_holder(0, 0, e_s))
            self.expected_est.append((read + 2, i, word & SKEW_MASK, SKEW_MASK))
            self.pending_est.append((read + 3, i, {2: e_s}))
        self.done_cycle = cycle + self.group + 2 + self.nslice

    @staticmethod
    def _est_holder(e_o, e_g, e_s):
        holder = SliceState()
        holder.est = [e_o, e_g, e_s]
        return holder

    # LOOP UPDATE

    def _measure(self, cycle):
        regs = self.regs
        ctrl = regs[CTRL]
        enabled = (ctrl >> 4) & 7
        polarity = bool(ctrl & CTRL_POLARITY)
        shifts = [(regs[CFG_SHIFT] >> (8 * k)) & 0x1F for k in range(3)]
        bounds = []
        for k in range(3):
            lo, hi = sext(regs[BOUND0 + 4 * k], 6) << ACC_FRAC, (sext(regs[BOUND0 + 4 * k] >> 8, 6) << ACC_FRAC) + 1023
            bounds.append((lo, hi))
        stepped = [[0] * 3 for _ in range(self.nslice)]
        clipped = [[False] * 3 for _ in range(self.nslice)]
        moving = [[False] * 3 for _ in range(self.nslice)]
        pinned = 0
        for i, state in enumerate(self.slices):
            for k in range(3):
                lo, hi = bounds[k]
                if not (enabled >> k & 1) or state.freeze >> k & 1:
                    stepped[i][k] = state.acc[k]
                    if state.freeze >> k & 1:
                        pinned |= 1 << k
                    continue
                estimate = state.est[k]
                if k == 2 and polarity:
                    estimate = -estimate
                step = round_half_even(estimate << 8, shifts[k])
                raw = state.acc[k] + step
                value = min(max(raw, lo), hi)
                stepped[i][k] = value
                clipped[i][k] = value != raw
                moving[i][k] = True
                if value in (lo, hi):
                    pinned |= 1 << k
        means = [0, 0, 0]
        recentre = [False, False, False]
        for k in (1, 2):
            total = sum(stepped[i][k] for i in range(self.nslice))
            means[k] = (total + self.nslice // 2) >> self.shift_l
            recentre[k] = bool(enabled >> k & 1) and not (pinned >> k & 1)
        conv = regs[CFG_CONV]
        self.update = dict(cycle=cycle, stepped=stepped, clipped=clipped, moving=moving, means=means,
                           recentre=recentre, bounds=bounds, enabled=enabled, pinned=pinned, conv=conv)
        self.pinned = pinned

    def _apply(self, cycle):
        update = self.update
        largest = 0
        clips = [0, 0, 0]
        at_bound = False
        for i, state in enumerate(self.slices):
            for k in range(3):
                lo, hi = update["bounds"][k]
                old = state.acc[k]
                if update["moving"][i][k]:
                    value = update["stepped"][i][k]
                    clip = update["clipped"][i][k]
                    if update["recentre"][k]:
                        raw = value - update["means"][k]
                        value = min(max(raw, lo), hi)
                        clip = clip or value != raw
                    state.acc[k] = value
                    clips[k] += clip
                    if code_of(value) != code_of(old):
                        state.pending |= 1 << k
                    largest = max(largest, abs(code_of(value) - code_of(old)))
                if update["enabled"] >> k & 1 and state.acc[k] in (lo, hi):
                    at_bound = True
            self._note(cycle, i)
        for k in range(3):
            if clips[k]:
                self._counter(CNT_CLIP0 + 4 * k, clips[k])
        self._counter(SWEEP_COUNT)
        if largest <= (update["conv"] & 0x3F):
            self.conv_count = min(self.conv_count + 1, 255)
        else:
            self.conv_count = 0
        if at_bound:
            self.irq_raw |= IRQ_BOUND
        self.sweeps.append((cycle, [[state.acc[k] for k in range(3)] for state in self.slices]))
        self.update = None

    # WRITE PASSES

    def _open_pass(self, cycle, initial):
        expected = []
        for i, state in enumerate(self.slices):
            kinds = 7 if initial else state.pending
            for k in range(3):
                if kinds >> k & 1:
                    expected.append((i, k, code_of(state.acc[k])))
            state.pending = 0
            self._note(cycle, i)
        self.pass_open = dict(start=cycle, expected=expected, optional={}, initial=initial)

    def _close_pass(self, cycle, accepted, cut=False):
        """Compares the transfers of a pass with the model's list. A software trim write made during
        the pass may go out in it, with its new code, or stay pending for the next pass."""
        record = self.pass_open
        self.pass_open = None
        required = record["expected"]
        optional = record["optional"]
        position = 0
        for _, s, k, c in accepted:
            late = k in optional.get(s, ())
            current = code_of(self.slices[s].acc[k])
            if position < len(required) and required[position][:2] == (s, k) and (
                    required[position][2] == c or (late and c == current)):
                position += 1
            elif not (late and c == current):
                self.error(cycle, "write pass from cycle %d: transfer slice %d kind %d code %d, expected %s" % (
                    record["start"], s, k, c, "slice %d kind %d code %d" % required[position]
                    if position < len(required) else "none"))
                return
            if late and c == current:
                optional[s].discard(k)
                self.slices[s].pending &= ~(1 << k)
                self._note(cycle, s)
        if position < len(required) and not cut:
            self.error(cycle, "write pass from cycle %d: %d transfers missing, first slice %d kind %d code %d" % (
                (record["start"], len(required) - position) + required[position]))
        self.passes.append((record["start"], cycle, len(accepted), record["initial"]))

    # MAIN LOOP

    def run(self):
        t = self.t
        self._resets()
        self._reset_block(0, True)
        self.history = {address: History(0) for address in self.counters}
        self.history[STATUS] = History(0)
        self.history[IRQ_RAW] = History(0)
        self.history["irq"] = History(0)
        by_edge = {}
        for transfer in t.transfers:
            by_edge.setdefault(transfer[0], []).append(transfer)
        accepted = []
        ports = t.port
        self.mirror = [None] * self.nslice
        state_events = {}
        for cycle, index, data, mask in t.state:
            state_events.setdefault(cycle, []).append((index, data, mask))
        last_accept = -1
        phase_start = 0
        in_reset = True
        legal = {IDLE: (INIT,), CLEAR: (INIT,), INIT: (SETTLE, IDLE, SWEEP), SETTLE: (SWEEP, IDLE),
                 SWEEP: (MEASURE, IDLE), MEASURE: (APPLY,), APPLY: (WRITE,), WRITE: (SETTLE, IDLE, SWEEP)}

        for cycle in range(t.cycles):
            # CNT_CLR clears at its completing edge, so the events of the cycle before are lost
            for transfer in by_edge.get(cycle, ()):
                if transfer[2] and transfer[3] & 0xFFC == CMD and transfer[4] & transfer[5] & 1 and not transfer[8]:
                    for address in self.counters:
                        self.counters[address] = 0
            phase = int(t.phase[cycle])
            previous = int(t.phase[cycle - 1]) if cycle else CLEAR
            reset = self.hard[cycle] or self.soft[cycle]
            valid = bool(ports["valid"][cycle])

            # RAM writes of the previous cycle land at this edge
            for index, data, mask in state_events.get(cycle - 1, ()):
                old = self.mirror[index] or 0
                self.mirror[index] = (old & ~mask) | (data & mask)

            if reset:
                if not in_reset and self.pass_open is not None:
                    self._close_pass(cycle, accepted, cut=True)
                self._reset_block(cycle, bool(self.hard[cycle]))
                accepted = []
                in_reset = True
                if t.sweep_run[cycle]:
                    self.error(cycle, "loop_sweep_run high under reset")
                if valid:
                    self.error(cycle, "trim_valid high under reset")
                for transfer in by_edge.get(cycle, ()):
                    if self.hard[cycle] and (cycle == 0 or self.hard[cycle - 1]):
                        self.error(cycle, "APB transfer completed under the internal reset")
                    else:
                        self._apb(cycle, transfer)
                self._record(cycle)
                continue
            if in_reset:
                in_reset = False
                if phase != CLEAR:
                    self.error(cycle, "phase %d after reset, expected CLEAR" % phase)
                phase_start = cycle
                previous = CLEAR
                self.mirror = [None] * self.nslice

            # phase changes
            started = phase != previous
            if started:
                length = cycle - phase_start
                if previous in (MEASURE, APPLY) and length != self.nslice + 8:
                    self.error(cycle, "phase %d lasted %d cycles, expected %d" % (previous, length, self.nslice + 8))
                if previous == SETTLE and length != self.settle_length:
                    self.error(cycle, "SETTLE lasted %d cycles, expected %d" % (length, self.settle_length))
                if previous in PASSES and self.pass_open is not None:
                    if last_accept >= cycle:
                        self.error(cycle, "pass ended at %d with a transfer accepted at %d" % (cycle, last_accept))
                    nothing = not self.pass_open["expected"]
                    initial = self.pass_open["initial"]
                    self._close_pass(cycle, accepted)
                    accepted = []
                    if nothing and length != self.nslice + 3:
                        self.error(cycle, "a pass with nothing pending lasted %d edges, expected %d" % (
                            length, self.nslice + 3))
                    self._check_mirror(cycle, "after the write pass", initial)
                if previous == APPLY:
                    self._apply(cycle - 1)
                    self._check_mirror(cycle, "after APPLY")
                if previous == CLEAR:
                    for i in range(self.nslice):
                        if self.mirror[i] not in (None, 0):
                            self.error(cycle, "slice %d state %x after CLEAR" % (i, self.mirror[i]))
                if phase not in legal[previous]:
                    self.error(cycle, "phase %d followed %d" % (phase, previous))
                if phase in (SETTLE, SWEEP) and previous in PASSES and not self.regs[CTRL] & CTRL_ENABLE:
                    self.error(cycle, "phase %d after a pass with ENABLE clear" % phase)
                phase_start = cycle
                if phase in PASSES:
                    if phase == INIT:
                        self.conv_count = 0
                    self._open_pass(cycle, phase == INIT)
            if t.sweep_run[cycle] != (phase == SWEEP):
                self.error(cycle, "loop_sweep_run %d in phase %d" % (t.sweep_run[cycle], phase))

            # APB at the completing edge
            for transfer in by_edge.get(cycle, ()):
                self._apb(cycle, transfer)

            # values taken in the first cycle of a phase
            if started and phase == SETTLE:
                self.settle_length = self.regs[CFG_SETTLE]
            if started and phase == SWEEP and previous != SETTLE and self.regs[CFG_SETTLE] != 0:
                self.error(cycle, "SWEEP without the settle time")
            if started and phase == MEASURE:
                if self.done_cycle is None or cycle != self.done_cycle + 1:
                    self.error(cycle, "MEASURE began, the sweep's estimates were done in cycle %s" % (
                        self.done_cycle,))
                self.done_cycle = None
                self._measure(cycle)

            # estimates land in the RAM one edge after their write cycle
            while self.pending_est and self.pending_est[0][0] <= cycle:
                _, index, values = self.pending_est.pop(0)
                for kind, value in values.items():
                    self.slices[index].est[kind] = value
                self._note(cycle, index)

            # rounds
            if t.sweep_run[cycle] and (cycle == 0 or not t.sweep_run[cycle - 1]):
                self._start_round(cycle + 1, 0, first=True)
            # a round is abandoned if loop_sweep_run is low in any cycle from s to s + 2^K + 7
            if self.sweep is not None:
                finish = self.sweep["k"] is not None and cycle == self.sweep["start"] + (1 << self.sweep["k"]) + 8
                if finish:
                    self._finish_round(cycle)
                elif not t.sweep_run[cycle]:
                    self.sweep = None
                elif cycle == self.sweep["start"]:
                    self._take_round_config()

            # trim port: stall count and acceptances at the next edge
            if valid:
                if ports["ready"][cycle]:
                    accepted.append((cycle + 1, int(ports["slice"][cycle]), int(ports["kind"][cycle]),
                                     int(ports["code"][cycle])))
                    last_accept = cycle + 1
                    self.request_wait = 0
                    self.stalled = False
                else:
                    self.request_wait += 1
                    limit = self.regs[CFG_STALL]
                    # a limit written below the wait fires at once, and only once per request
                    if limit and self.request_wait >= limit and not self.stalled:
                        self.irq_raw |= IRQ_STALL
                        self.stalled = True
                if phase not in PASSES:
                    self.error(cycle, "trim_valid high in phase %d" % phase)
            self._record(cycle)

        self._compare_streams()
        self._compare_irq()
        return self.errors

    def _check_mirror(self, cycle, when, complete=False):
        for i, state in enumerate(self.slices):
            if complete and self.mirror[i] is None:
                self.error(cycle, "%s: slice %d never written since the reset" % (when, i))
                return
            if self.mirror[i] is not None and self.mirror[i] != state.state_word():
                self.error(cycle, "%s: slice %d state %014x in the RAM, model %014x" % (
                    when, i, self.mirror[i], state.state_word()))
                return

    def _compare_streams(self):
        # only the bits under a write's mask are defined
        seen = [(c, s, d & m, m) for (c, s, d, m) in self.t.est]
        expected = [e for e in self.expected_est if e[0] < self.t.cycles]
        if seen != expected:
            for index, (a, b) in enumerate(zip(seen, expected)):
                if a != b:
                    self.error(a[0], "estimate write %d: slice %d data %012x mask %012x at cycle %d, model slice %d "
                               "data %012x mask %012x at cycle %d" % (index, a[1], a[2], a[3], a[0], b[1], b[2], b[3],
                                                                      b[0]))
                    break
            else:
                self.error(0, "%d estimate writes, model %d" % (len(seen), len(expected)))
        seen = [tuple(r) for r in self.t.rounds]
        if seen != self.expected_rounds:
            for index, (a, b) in enumerate(zip(seen, self.expected_rounds)):
                if a != b:
                    self.error(a[0], "round outcome %d: %s, model %s (cycle, kept, discard)" % (index, a, b))
                    break
            else:
                self.error(0, "%d round outcomes, model %d" % (len(seen), len(self.expected_rounds)))

    def _compare_irq(self):
        line = self.history["irq"]
        for index, (start, value) in enumerate(line.changes):
            end = line.changes[index + 1][0] if index + 1 < len(line.changes) else self.t.cycles
            first = max(start + IRQ_SETTLED, 0)
            if first < end and np.any(self.t.irq[first:end] != bool(value)):
                wrong = first + int(np.argmax(self.t.irq[first:end] != bool(value)))
                self.error(wrong, "irq %d, model %d" % (self.t.irq[wrong], value))
                return


def compare(folder, verbose=False):
    model = Adccal(AdccalTrace(folder), verbose)
    try:
        errors = model.run()
    except Mismatch:
        errors = model.errors
    return model, errors


def main():
    parser = argparse.ArgumentParser(description="Replays an erx_adccal trace through the bit-true model.")
    parser.add_argument("folder")
    parser.add_argument("--sweeps", help="write the codes after every sweep to this file")
    args = parser.parse_args()
    try:
        model, errors = compare(args.folder)
    except (TraceError, KeyError, ValueError) as problem:
        print("ERROR trace: %s" % problem)
        return 2
    for line in errors[:20]:
        print(line)
    print("%d rounds, %d estimate writes, %d sweeps, %d write passes compared" % (
        len(model.expected_rounds), len(model.expected_est), len(model.sweeps), len(model.passes)))
    if args.sweeps:
        with open(args.sweeps, "w") as handle:
            for cycle, codes in model.sweeps:
                handle.write("%d %s\n" % (cycle, " ".join("%d,%d,%d" % tuple(code_of(a) for a in acc)
                                                          for acc in codes)))
    if errors:
        print("MODEL MISMATCH: %d" % len(errors))
        return 1
    print("model match")
    return 0


if __name__ == "__main__":
    sys.exit(main())
