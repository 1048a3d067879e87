import argparse
import concurrent.futures
import os
import sys
import time

import numpy as np

if __package__ in (None, ""):
    sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
    __package__ = "dv.model"

from . import adccal_float
from . import closed_loop
from . import floating
from . import adccal
from .adccal import round_half_even, round_half_up

CASES = closed_loop.CASES
POINTS_PER_UI = closed_loop.POINTS_PER_UI
KINDS = ("offset", "gain", "skew")
TARGETS = (0.15, 0.3, 0.4)  # LSB, %, % UI rms
TRIM_STEPS = adccal_float.TRIM_STEPS
# sampling phases of the block tests, UI from the pulse peak
PHASES = {"08db": -0.023, "14db": -0.094, "20db": -0.180}
ROUND_GAP = 16
PASS_EXTRA = 3


# ADC OF THE TESTBENCH
# Slice i samples word w at w·NSLICE + i + start + skew_i, so its taps over
# the symbols before the instant are the same in every word. A word is then
# one product of a window of symbols with a banded matrix of every slice's
# taps, which gives the testbench's waveform without evaluating it point by
# point.

class FastAdc:
    def __init__(self, pulse_name, nslice, phase, noise=0.01, seed=1):
        pulse = floating.read_pulse(os.path.join(CASES, "pulse_%s.txt" % pulse_name))
        self.pulse = np.concatenate([pulse, [0.0, 0.0]])
        self.points = len(pulse)
        self.span = -(-self.points // POINTS_PER_UI)
        self.start = self.span + phase
        self.gain_base = closed_loop.read_fixed(pulse_name)["gain"]
        self.nslice = nslice
        self.noise = noise
        self.rng = np.random.default_rng(seed)
        self.offset = np.zeros(nslice)
        self.gain_error = np.zeros(nslice)
        self.skew = np.zeros(nslice)
        self.codes = np.zeros((3, nslice), dtype=np.int64)
        self.vga_gain = 1.0

    def residual(self, kind):
        base = (self.offset, self.gain_error, self.skew)[kind]
        return base - self.codes[kind] * TRIM_STEPS[kind]

    def taps(self, instant):
        whole = np.floor(instant)
        position = (instant - whole + np.arange(self.span + 1)) * POINTS_PER_UI
        base = np.floor(position).astype(np.int64)
        fraction = position - base
        inside = base < self.points
        base = np.where(inside, base, self.points)
        values = self.pulse[base] + fraction * (self.pulse[base + 1] - self.pulse[base])
        return int(whole), np.where(inside, values, 0.0)

    def words(self, count):
        """count consecutive ADC words under the present trims."""
        nslice = self.nslice
        width = self.span + 2
        skew = self.residual(2)
        wholes, taps = zip(*(self.taps(self.start + skew[i]) for i in range(nslice)))
        base = min(wholes)

        # column i holds slice i's taps against the window, oldest symbol first
        band = np.zeros((nslice + width, nslice))
        for i in range(nslice):
            shift = wholes[i] - base
            band[i + 1 + shift:i + width + shift, i] = taps[i][::-1]
        symbols = (2 * self.rng.integers(0, 4, (count + 1) * nslice + 2 * width) - 3).astype(np.float64)
        rows = np.lib.stride_tricks.as_strided(symbols, (count, nslice + width),
                                               (nslice * symbols.itemsize, symbols.itemsize))
        wave = np.ascontiguousarray(rows) @ band
        wave += self.noise * self.rng.standard_normal((count, nslice))
        gain = self.gain_base * self.vga_gain * (1.0 + self.residual(1))
        value = gain[None, :] * wave + self.residual(0)[None, :]
        return np.clip(np.floor(value + 0.5), -64, 63).astype(np.int64)


# BLOCK RULES
# Rounds, estimates, the loop update and the trim writes as the
# specification gives them, in integers. A discarded round is repeated, and
# the cycles between rounds and of the passes are counted, not simulated.

class Block:
    def __init__(self, nslice, group, k=12, shifts=(6, 6, 6), polarity=True, kind_en=7, bounds=(-32, 31),
                 los_mag=8, settle=64):
        self.nslice = nslice
        self.group = group
        self.k = max(k, 8)
        self.shifts = shifts
        self.polarity = polarity
        self.kind_en = kind_en
        self.lo = bounds[0] << 10
        self.hi = (bounds[1] << 10) + 1023
        self.los_mag = los_mag
        self.los_min = nslice // 8 if nslice >= 16 else 1
        self.settle = settle
        self.shift_l = nslice.bit_length() - 1
        self.shift_ng = (nslice // group).bit_length() - 1
        self.o = np.zeros(nslice, dtype=np.int64)
        self.pair_sums = np.zeros(nslice, dtype=np.int64)
        self.est = np.zeros((3, nslice), dtype=np.int64)
        self.acc = np.zeros((3, nslice), dtype=np.int64)
        self.discards = 0

    def round(self, words, group):
        """One round of 2^K + 1 words for a group. Returns False if it is discarded. Every round
        counts all pairs, and the last group's kept round gives every slice's skew estimate."""
        length = 1 << self.k
        slices = np.arange(group * self.group, (group + 1) * self.group)
        loud = np.count_nonzero(np.abs(words) >= self.los_mag, axis=1)
        difference = words - self.o[None, :]
        positive = difference >= 0
        counts = np.count_nonzero(positive[:length, slices], axis=0)
        if np.any(loud < self.los_min) or np.any(counts < 3 << (self.k - 3)) or np.any(counts > 5 << (self.k - 3)):
            self.discards += 1
            return False
        n = self.k - 8
        ring = positive.reshape(-1)
        agree = ring[:length * self.nslice] == ring[1:length * self.nslice + 1]
        pairs = np.count_nonzero(agree.reshape(length, self.nslice), axis=0).astype(np.int64)
        s_x = np.sum(words[:length, slices], axis=0)
        s_a = np.sum(np.abs(difference[:length, slices]), axis=0)
        s_ref = int(np.sum(np.abs(difference[:length])))
        self.pair_sums = pairs if group == 0 else self.pair_sums + pairs
        for j, i in enumerate(slices):
            self.est[0, i] = round_half_up(int(s_x[j]), n)
            self.est[1, i] = round_half_up(self.nslice * int(s_a[j]) - s_ref, n + self.shift_l)
        self.o[slices] = (self.est[0, slices] + 128) >> 8
        if group == self.nslice // self.group - 1:
            for i in range(self.nslice):
                difference = int(self.pair_sums[(i - 1) % self.nslice]) - int(self.pair_sums[i])
                self.est[2, i] = round_half_up(16 * difference, n + self.shift_ng)
        return True

    def update(self):
        """MEASURE and APPLY. Returns the largest code change."""
        old = self.acc.copy()
        stepped = self.acc.copy()
        pinned = [False, False, False]
        for kind in range(3):
            if not self.kind_en >> kind & 1:
                continue
            estimate = -self.est[kind] if kind == 2 and self.polarity else self.est[kind]
            for i in range(self.nslice):
                step = round_half_even(int(estimate[i]) << 8, self.shifts[kind])
                stepped[kind, i] = min(max(int(self.acc[kind, i]) + step, self.lo), self.hi)
            pinned[kind] = bool(np.any((stepped[kind] == self.lo) | (stepped[kind] == self.hi)))
        for kind in range(3):
            if not self.kind_en >> kind & 1:
                continue
            if kind and not pinned[kind]:
                mean = (int(np.sum(stepped[kind])) + self.nslice // 2) >> self.shift_l
                stepped[kind] = np.clip(stepped[kind] - mean, self.lo, self.hi)
            self.acc[kind] = stepped[kind]
        return int(np.max(np.abs((self.acc >> 10) - (old >> 10))))

    def codes(self):
        return self.acc >> 10

    def sweep_cycles(self, rounds, transfers):
        """Cycles from one sweep's first word to the next sweep's first word."""
        length = 1 << self.k
        estimation = (rounds - 1) * (length + ROUND_GAP) + length + 8 + self.group + 2 + self.nslice + 1
        passes = 2 * (self.nslice + 8)
        write = self.nslice + PASS_EXTRA + transfers
        return estimation + passes + write + self.settle + 1


def residuals(adc):
    offset = adc.residual(0)
    return (float(np.sqrt(np.mean(offset ** 2))), 100 * float(np.std(adc.residual(1))),
            100 * float(np.std(adc.residual(2))))


def run(pulse, nslice, group, k, shifts, sweeps, polarity=True, kind_en=7, seed=1, mismatch=(3.0, 0.04, 0.02),
        phase=None, settle=64, noise=0.01, report=None, schedule=()):
    """Closed loop from random mismatch. Returns the residual after every sweep and the cycles."""
    adc = FastAdc(pulse, nslice, PHASES[pulse] if phase is None else phase, noise, seed)
    drawn = adccal_float.Mismatch.random(nslice, *mismatch, seed=seed)
    adc.offset, adc.gain_error, adc.skew = drawn.offset, drawn.gain, drawn.skew
    block = Block(nslice, group, k, shifts, polarity, kind_en, settle=settle)
    history = [residuals(adc)]
    cycles = [0]
    for sweep in range(sweeps):
        # software moves SHIFT_SKEW up as the sweeps go, between two updates
        for shift, first in schedule:
            if sweep >= first:
                block.shifts = block.shifts[:2] + (shift,)
        rounds = 0
        group_index = 0
        while group_index < nslice // group:
            rounds += 1
            if block.round(adc.words((1 << block.k) + 1), group_index):
                group_index += 1
        block.update()
        codes = block.codes()
        transfers = int(np.count_nonzero(codes != adc.codes))
        adc.codes = codes.copy()
        history.append(residuals(adc))
        cycles.append(cycles[-1] + block.sweep_cycles(rounds, transfers))
        if report and len(history) % 10 == 1:
            report("    sweep %4d, cycle %9d: %.3f %.3f %.3f" % ((len(history) - 1, cycles[-1]) + history[-1]))
    return np.array(history), np.array(cycles), block


def reached(history, kinds=(0, 1, 2)):
    """First sweep from which every kind named stays within its target to the end of the run."""
    inside = np.all([history[:, kind] <= TARGETS[kind] for kind in kinds], axis=0)
    if not inside[-1]:
        return None
    outside = np.nonzero(~inside)[0]
    return int(outside[-1]) + 1 if len(outside) else 0


def check_trace(folder, k, shifts):
    """Runs the rules above on the ADC words of a testbench log and compares every sweep's
    accumulators with the bit-true model's replay of the same log."""
    trace = adccal.AdccalTrace(folder)
    model, errors = adccal.compare(folder)
    if errors:
        return "the log does not match the bit-true model: %s" % errors[0]
    block = Block(trace.nslice, trace.group, k, shifts)
    group = 0
    sweep = 0
    for cycle, kept, _ in model.expected_rounds:
        if not kept:
            continue
        start = cycle - (1 << block.k) - 8
        block.round(trace.adc[start:start + (1 << block.k) + 1].astype(np.int64), group)
        group += 1
        if group < trace.nslice // trace.group:
            continue
        group = 0
        block.update()
        if sweep >= len(model.sweeps) or not np.array_equal(np.array(model.sweeps[sweep][1]).T, block.acc):
            return "sweep %d differs from the bit-true model" % sweep
        sweep += 1
    return "%d sweeps equal to the bit-true model" % sweep if sweep else "no complete sweep in the log"


def measure(pulse, seed, args):
    group = args.group or min(args.nslice, 16)
    shifts = tuple(int(v) for v in args.shifts.split(","))
    kinds = [KINDS.index(name) for name in args.kinds.split(",")]
    label = "%s/%d" % (pulse, seed)
    report = (lambda text: print(label + text, flush=True)) if args.trace else None
    begin = time.time()
    schedule = [tuple(int(v) for v in step.split("@")) for step in args.schedule.split(",")] if args.schedule else ()
    history, cycles, _ = run(pulse, args.nslice, group, args.k, shifts, args.sweeps, not args.no_polarity,
                             sum(1 << kind for kind in kinds), seed, settle=args.settle, report=report,
                             schedule=schedule)
    tail = np.sqrt(np.mean(history[-args.tail:] ** 2, axis=0))
    sweeps = [reached(history, [kind]) if kind in kinds else None for kind in range(3)]
    first = reached(history, kinds)
    met = first is not None and all(tail[kind] <= TARGETS[kind] for kind in kinds)
    text = lambda value: "-" if value is None else str(value)
    return met, "%-5s %4d | %5.3f %5.3f %5.3f | %5.3f %5.3f %5.3f | %4s %4s %4s %4s | %9s | %-6s (%.0f s)" % (
        (pulse, seed) + tuple(history[0]) + tuple(tail) + tuple(text(v) for v in sweeps) +
        (text(first), text(None if first is None else cycles[first]), "met" if met else "MISSED",
         time.time() - begin))


def main():
    parser = argparse.ArgumentParser(description="Convergence of the TI-ADC calibration on the bit-true rules")
    parser.add_argument("--pulse", action="append", help="test channel (default: all three)")
    parser.add_argument("--nslice", type=int, default=128)
    parser.add_argument("--group", type=int, help="G (default: 16, or NSLICE below 16)")
    parser.add_argument("--k", type=int, default=15, help="round length exponent K")
    parser.add_argument("--shifts", default="5,6,2", help="SHIFT_OFFSET, SHIFT_GAIN, SHIFT_SKEW")
    parser.add_argument("--sweeps", type=int, default=200)
    parser.add_argument("--seeds", type=int, default=1, help="mismatch draws per channel")
    parser.add_argument("--kinds", default="offset,gain,skew", help="enabled kinds")
    parser.add_argument("--no-polarity", action="store_true", help="CTRL.POLARITY clear")
    parser.add_argument("--settle", type=int, default=64)
    parser.add_argument("--tail", type=int, default=20, help="last sweeps whose rms is the residual")
    parser.add_argument("--schedule", help="SHIFT_SKEW from a sweep on, e.g. 3@40,4@120 (after the --shifts value)")
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--trace", action="store_true", help="residuals after every tenth sweep, as the run goes")
    parser.add_argument("--check", metavar="LOG", help="compare the rules with the bit-true model on a testbench log "
                        "of a convergence test run with --k and --shifts")
    args = parser.parse_args()
    if args.check:
        text = check_trace(args.check, args.k, tuple(int(v) for v in args.shifts.split(",")))
        print(text)
        return 0 if text.endswith("model") else 1

    print("NSLICE %d, K %d, shifts %s%s, %d sweeps, POLARITY %d, kinds %s, residual over the last %d sweeps" % (
        args.nslice, args.k, args.shifts, " then SHIFT_SKEW " + args.schedule if args.schedule else "", args.sweeps,
        not args.no_polarity, args.kinds, args.tail))
    print("%-5s %4s | %-17s | %-17s | %-19s | %9s |" % ("pulse", "seed", "start o, g, s", "residual o, g, s",
                                                      "sweeps o, g, s, all", "cycles"))
    runs = [(pulse, seed) for pulse in (args.pulse or sorted(PHASES)) for seed in range(1, args.seeds + 1)]
    with concurrent.futures.ProcessPoolExecutor(max_workers=max(args.jobs, 1)) as pool:
        results = list(pool.map(measure, *zip(*runs), [args] * len(runs)))
    for _, line in results:
        print(line)
    missed = sum(1 for met, _ in results if not met)
    print("%d runs, %d within the targets" % (len(results), len(results) - missed))
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
