#!/usr/bin/env python3
import argparse
import os
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "dv"))

from model import datapath as dp  # noqa: E402
from model.lane import Lane  # noqa: E402

CASES = ("ffe_cursor", "ffe_sat", "ffe_slicer", "ffe_gaps")
CYCLES = {4: 2500, 8: 2500, 16: 2500, 128: 300}
LAT_Y = 5
LAT_SLICER = 7


def hexfield(value, width):
    return format(int(value) & ((1 << width) - 1), "0%dx" % (-(-width // 4)))


def packed(values, width):
    total = 0
    for index, value in enumerate(values):
        total |= (int(value) & ((1 << width) - 1)) << (width * index)
    return hexfield(total, width * len(values))


# BANKS

def bank_accumulators(rng, taps, thresholds, alpha, levels):
    # coefficient in the upper field, random fraction bits below it
    acc = np.empty(24, dtype=np.int64)
    acc[:16] = np.asarray(taps) * 64 + rng.integers(0, 64, 16)
    acc[16:19] = np.asarray(thresholds) * 128 + rng.integers(0, 128, 3)
    acc[19] = int(alpha) * 1024 + int(rng.integers(0, 1024))
    acc[20:24] = np.asarray(levels) * 128 + rng.integers(0, 128, 4)
    return acc


def fields(bank):
    return bank[:, :16] >> 6, bank[:, 16:19] >> 7, bank[:, 19] >> 10, bank[:, 20:24] >> 7


def held_banks(rng, cycles, draw, longest):
    # a new bank every 1..longest cycles
    banks = np.empty((cycles, 24), dtype=np.int64)
    cycle = 0
    while cycle < cycles:
        hold = int(rng.integers(1, longest + 1))
        banks[cycle:cycle + hold] = draw()
        cycle += hold
    return banks


def slicer_bank(rng, tap_draw):
    if rng.random() < 0.7:
        thresholds = np.sort(rng.integers(-200, 201, 3))
    else:
        thresholds = rng.integers(-256, 256, 3)
    roll = rng.random()
    alpha = 48 if roll < 0.2 else 0 if roll < 0.35 else int(rng.integers(0, 49))
    levels = rng.integers(-256, 256, 4)
    if rng.random() < 0.5:
        levels = np.sort(levels)
    return bank_accumulators(rng, tap_draw(), thresholds, alpha, levels)


# TRAFFIC

class Traffic:
    """Inputs by edge. Line n of the stimulus is driven before edge n, so the
    bank and cursor of cycle c sit in line c + 1 and block b uses row b + 1."""

    def __init__(self, nsym, cycles, rng):
        self.nsym = nsym
        self.cycles = cycles
        self.rst_n = np.ones(cycles, dtype=bool)
        self.soft = np.zeros(cycles, dtype=bool)
        self.adc_valid = np.ones(cycles, dtype=bool)
        self.adc = rng.integers(-64, 64, (cycles, nsym))
        self.bank = np.zeros((cycles + 1, 24), dtype=np.int64)
        self.cursor = np.full(cycles + 1, 3, dtype=np.int64)

    def reset_edges(self):
        # The unit registers soft_rst once more before use, so soft acts one
        # edge after its line. rst_n holds that copy clear, so soft in a line
        # with rst_n low is lost.
        held = np.zeros(self.cycles, dtype=bool)
        held[1:] = self.soft[:-1] & self.rst_n[:-1]
        return ~self.rst_n | held


def moderate_taps(rng):
    taps = rng.integers(-64, 65, 16)
    taps[int(rng.integers(0, 16))] = int(rng.integers(64, 257))
    if rng.random() < 0.1:
        taps = rng.integers(-512, 512, 16)
    return taps


def case_cursor(rng, nsym, cycles):
    traffic = Traffic(nsym, cycles, rng)
    cursors = [2, 3, 4, 5] if nsym > 4 else [2, 3, 4]
    span = cycles // len(cursors)

    # The cursor is static configuration, so it changes only inside a long
    # invalid gap that no valid block reads across.
    for index, m in enumerate(cursors):
        start = index * span
        traffic.adc_valid[start:start + 14] = False
        traffic.cursor[start + 8:] = m
    traffic.bank[:] = held_banks(rng, cycles + 1,
                                 lambda: bank_accumulators(rng, moderate_taps(rng), rng.integers(-200, 201, 3),
                                                           int(rng.integers(0, 49)), rng.integers(-256, 256, 4)), 6)
    return traffic


def case_sat(rng, nsym, cycles):
    traffic = Traffic(nsym, cycles, rng)
    full = rng.choice([-64, 63], (cycles, nsym))
    traffic.adc = np.where(rng.random((cycles, nsym)) < 0.5, full, traffic.adc)

    def taps():
        roll = rng.random()
        if roll < 0.4:
            return rng.integers(-512, 512, 16)
        taps = np.zeros(16, dtype=np.int64)
        big = rng.choice(16, 2, replace=False)
        taps[big[0]] = rng.choice([-512, -511, 510, 511])
        if roll < 0.8:
            # second tap moves the sum across the saturation bounds
            taps[big[1]] = int(rng.integers(-128, 128))
        return taps

    traffic.cursor[:] = int(rng.integers(2, 5))
    traffic.bank[:] = held_banks(rng, cycles + 1,
                                 lambda: bank_accumulators(rng, taps(), [-64, 0, 64], 0, [-96, -32, 32, 96]), 5)
    return traffic


def slicer_taps(rng, cursor):
    taps = rng.integers(-32, 33, 16)
    taps[cursor] = int(rng.integers(256, 512))
    return taps


def quiet_words(rng, traffic, share):
    # small samples give y near zero, where a large alpha makes each decision
    # flip with the previous one, so the carry reaches the end of the block
    quiet = rng.random(traffic.cycles) < share
    traffic.adc[quiet] = rng.integers(-4, 5, (int(quiet.sum()), traffic.nsym))


def alternating_bank(rng, cursor):
    levels = [rng.integers(-256, -150), rng.integers(-140, -60), rng.integers(60, 141), rng.integers(150, 256)]
    return bank_accumulators(rng, slicer_taps(rng, cursor), np.sort(rng.integers(-40, 41, 3)),
                             int(rng.integers(36, 49)), levels)


def case_slicer(rng, nsym, cycles):
    traffic = Traffic(nsym, cycles, rng)
    traffic.cursor[:] = 3
    quiet_words(rng, traffic, 0.2)

    def draw():
        if rng.random() < 0.25:
            return alternating_bank(rng, 3)
        return slicer_bank(rng, lambda: slicer_taps(rng, 3))

    traffic.bank[:] = held_banks(rng, cycles + 1, draw, 4)
    return traffic


def case_gaps(rng, nsym, cycles):
    traffic = Traffic(nsym, cycles, rng)
    traffic.cursor[:] = 2
    quiet_words(rng, traffic, 0.5)
    cycle = 20
    while cycle < cycles - 40:
        roll = rng.random()
        if roll < 0.45:
            traffic.adc_valid[cycle] = False
        elif roll < 0.8:
            traffic.adc_valid[cycle:cycle + int(rng.integers(2, 13))] = False
        elif roll < 0.95:
            traffic.soft[cycle:cycle + int(rng.integers(1, 4))] = True
        cycle += int(rng.integers(3, 40))
    middle = cycles // 2
    traffic.rst_n[middle:middle + 2] = False

    def draw():
        if rng.random() < 0.6:
            return alternating_bank(rng, 2)
        bank = slicer_bank(rng, lambda: slicer_taps(rng, 2))
        bank[19] = int(rng.integers(24, 49)) * 1024 + int(rng.integers(0, 1024))
        return bank

    traffic.bank[:] = held_banks(rng, cycles + 1, draw, 4)
    return traffic


# REFERENCE

def equalize(lane, traffic):
    nsym, cycles = traffic.nsym, traffic.cycles
    taps = fields(traffic.bank[1:])[0]
    cursor = traffic.cursor[1:]
    y = np.zeros((cycles, nsym), dtype=np.int64)
    saturated = np.zeros((cycles, nsym), dtype=bool)
    start = 0
    while start < cycles:
        stop = start + 1
        while stop < cycles and cursor[stop] == cursor[start]:
            stop += 1
        m = int(cursor[start])
        base = start * nsym + 16 - (dp.TAPS - 1)
        region = lane.padded[base:base + (stop - start) * nsym + dp.TAPS - 1 + m]
        y[start:stop], saturated[start:stop] = dp.ffe(region, taps[start:stop], m, nsym)
        start = stop
    return y, saturated


def sequential_slicer(y, thresholds, alpha, levels, y_valid):
    """Symbol-by-symbol slicer, the carry cleared after an invalid y-block."""
    blocks, nsym = y.shape
    alpha_level = (alpha[:, None] * levels + 32) >> 6
    decisions = np.zeros((blocks, nsym), dtype=np.int64)
    u = np.zeros((blocks, nsym), dtype=np.int64)
    carry = np.zeros((blocks, 2), dtype=np.int64)
    for b in range(blocks):
        if b > 0 and y_valid[b - 1]:
            carry[b] = decisions[b - 1, -1], u[b - 1, -1]
        previous = int(carry[b, 0])
        for i in range(nsym):
            value = int(y[b, i])
            current = sum(value >= int(thresholds[b, j]) + int(alpha_level[b, previous]) for j in range(3))
            u[b, i] = value - int(alpha_level[b, previous])
            decisions[b, i] = current
            previous = current
    return decisions, u, carry, alpha_level


def reference(traffic):
    nsym, cycles = traffic.nsym, traffic.cycles
    reset = traffic.reset_edges()
    lane = Lane(nsym)
    lane.prepare(reset, traffic.adc_valid, traffic.adc)
    y, saturated = equalize(lane, traffic)
    _, thresholds, alpha, levels = fields(traffic.bank[1:])
    decisions, u, carry, alpha_level = sequential_slicer(y, thresholds, alpha, levels, lane.y_valid)

    # the model's prefix slicer must agree block by block
    for b in range(cycles):
        d_model, u_model = dp.slicer(y[b:b + 1], thresholds[b:b + 1], alpha_level[b:b + 1], int(carry[b, 0]))
        if not (np.array_equal(d_model[0], decisions[b]) and np.array_equal(u_model[0], u[b])):
            sys.exit("gen_ffe: sequential and prefix slicers differ in block %d" % b)
    return dict(reset=reset, captured=lane.captured, samples=lane.samples, y_valid=lane.y_valid,
                slicer_valid=lane.slicer_valid, y=y, saturated=saturated.sum(axis=1), decisions=decisions,
                u=u, carry=carry)


# COVERAGE

def coverage(traffic, expected):
    y_valid = expected["y_valid"]
    slicer_valid = expected["slicer_valid"]
    y = expected["y"][y_valid]
    _, thresholds, alpha, levels = fields(traffic.bank[1:])
    unsorted = ~((thresholds[:, 0] <= thresholds[:, 1]) & (thresholds[:, 1] <= thresholds[:, 2]))

    # blocks whose compared result would change if an invalid y-block did not
    # clear the slicer carry
    kept = sequential_slicer(expected["y"], thresholds, alpha, levels, np.ones(traffic.cycles, dtype=bool))
    differs = np.any(kept[0] != expected["decisions"], axis=1) | (kept[2][:, 0] != expected["carry"][:, 0])
    cleared = sequential_slicer(expected["y"], thresholds, alpha, levels, np.zeros(traffic.cycles, dtype=bool))
    carried = np.any(cleared[0] != expected["decisions"], axis=1)
    return {
        "y at 255": int(np.count_nonzero(y == 255)),
        "y at -256": int(np.count_nonzero(y == -256)),
        "saturated symbols": int(expected["saturated"][y_valid].sum()),
        "slicer blocks with unsorted thresholds": int(np.count_nonzero(unsorted & slicer_valid)),
        "slicer blocks with alpha 48": int(np.count_nonzero((alpha == 48) & slicer_valid)),
        "slicer blocks that depend on the carry": int(np.count_nonzero(carried & slicer_valid)),
        "slicer blocks that need the carry rule": int(np.count_nonzero(differs & slicer_valid)),
        "bank changes": int(np.count_nonzero(np.any(traffic.bank[1:] != traffic.bank[:-1], axis=1))),
    }


# OUTPUT

def write(folder, traffic, expected):
    nsym = traffic.nsym
    with open(os.path.join(folder, "stim.txt"), "w") as handle:
        for n in range(traffic.cycles):
            handle.write(" ".join([
                "%d" % traffic.rst_n[n], "%d" % traffic.soft[n], "%d" % traffic.adc_valid[n],
                packed(traffic.adc[n], 7), packed(traffic.bank[n], 16), "%d" % traffic.cursor[n]]) + "\n")

    zero_y = packed([0] * nsym, 9)
    zero_d = packed([0] * nsym, 2)
    zero_u = packed([0] * nsym, 10)
    counts = dict(y=0, slicer=0)
    with open(os.path.join(folder, "expect.txt"), "w") as handle:
        for n in range(traffic.cycles):
            row = ["%d" % (1 if expected["reset"][n] else 2), "%d" % expected["captured"][n],
                   packed(expected["samples"][n], 7)]
            b = n - LAT_Y
            if b >= 0 and expected["y_valid"][b]:
                row += ["1", packed(expected["y"][b], 9), "%d" % expected["saturated"][b]]
                counts["y"] += 1
            else:
                row += ["0", zero_y, "0"]
            b = n - LAT_SLICER
            if b >= 0 and expected["slicer_valid"][b]:
                row += ["1", packed(expected["decisions"][b], 2), packed(expected["u"][b], 10),
                        "%d" % expected["carry"][b, 0], hexfield(expected["carry"][b, 1], 10)]
                counts["slicer"] += 1
            else:
                row += ["0", zero_d, zero_u, "0", "000"]
            handle.write(" ".join(row) + "\n")
    with open(os.path.join(folder, "plusargs.txt"), "w") as handle:
        handle.write("+stim=stim.txt +expect=expect.txt +watchdog=%d\n" % (traffic.cycles + 200))
    return counts


BUILDERS = dict(ffe_cursor=case_cursor, ffe_sat=case_sat, ffe_slicer=case_slicer, ffe_gaps=case_gaps)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case", choices=CASES)
    parser.add_argument("--nsym", type=int, default=16)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cycles", type=int)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    cycles = args.cycles or CYCLES[args.nsym]
    traffic = BUILDERS[args.case](rng, args.nsym, cycles)
    expected = reference(traffic)
    os.makedirs(args.out, exist_ok=True)
    counts = write(args.out, traffic, expected)
    print("gen_ffe: %s NSYM=%d cycles=%d valid y-blocks=%d slicer blocks=%d"
          % (args.case, args.nsym, cycles, counts["y"], counts["slicer"]))
    for label, value in coverage(traffic, expected).items():
        print("  %s: %d" % (label, value))


if __name__ == "__main__":
    main()
