#!/usr/bin/env python3
import argparse
import os
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "dv"))

from model import datapath as dp  # noqa: E402

CASES = ("mlse_random", "mlse_alpha48", "mlse_gaps")
CYCLES = {4: 2500, 8: 2500, 16: 2500, 128: 200}
LAT_Y = 5
LAT_BM = 6
LAT_BITS = 25
LEAD = 12


def hexfield(value, width):
    return format(int(value) & ((1 << width) - 1), "0%dx" % (-(-width // 4)))


def packed(values, width):
    total = 0
    for index, value in enumerate(values):
        total |= (int(value) & ((1 << width) - 1)) << (width * index)
    return hexfield(total, width * len(values))


class Geometry:
    def __init__(self, nsym):
        self.nsym = nsym
        self.segment = 4 if nsym == 4 else 8
        self.windows = nsym // self.segment
        self.lead_blocks = -(-LEAD // nsym)
        self.steps = 2 * LEAD + self.segment


# BANKS

def bank_accumulators(rng, alpha, levels):
    # taps and thresholds are random, the fields below each coefficient too
    acc = np.empty(24, dtype=np.int64)
    acc[:16] = rng.integers(-512, 512, 16) * 64 + rng.integers(0, 64, 16)
    acc[16:19] = rng.integers(-256, 256, 3) * 128 + rng.integers(0, 128, 3)
    acc[19] = int(alpha) * 1024 + int(rng.integers(0, 1024))
    acc[20:24] = np.asarray(levels) * 128 + rng.integers(0, 128, 4)
    return acc


def alpha_and_levels(bank):
    return bank[:, 19] >> 10, bank[:, 20:24] >> 7


def held_banks(rng, blocks, draw, longest):
    banks = np.empty((blocks, 24), dtype=np.int64)
    block = 0
    while block < blocks:
        hold = int(rng.integers(1, longest + 1))
        banks[block:block + hold] = draw()
        block += hold
    return banks


def nominal_levels(unit):
    return unit * np.array([-3, -1, 1, 3])


def random_bank(rng):
    roll = rng.random()
    alpha = 48 if roll < 0.15 else 0 if roll < 0.3 else int(rng.integers(0, 49))
    if rng.random() < 0.5:
        levels = nominal_levels(int(rng.integers(16, 41))) + rng.integers(-12, 13, 4)
    elif rng.random() < 0.5:
        levels = rng.integers(-256, 256, 4)
    else:
        # clustered levels, so a far y clips every metric
        levels = rng.integers(-30, 31, 4)
    return bank_accumulators(rng, alpha, levels)


# TRAFFIC

class Traffic:
    """y-block b is driven in cycle b + 5, which is line b + 6 of the
    stimulus, and the bank of cycle c in line c + 1. rst_n and soft are
    indexed by line. rst_n in line n resets the unit at edge n, and soft in
    line n at edge n + 1 (see reset_edges)."""

    def __init__(self, nsym, blocks):
        self.nsym = nsym
        self.blocks = blocks
        self.rst_n = np.ones(blocks, dtype=bool)
        self.soft = np.zeros(blocks, dtype=bool)
        self.y_valid = np.ones(blocks, dtype=bool)
        self.y = np.zeros((blocks, nsym), dtype=np.int64)
        self.bank = np.zeros((blocks, 24), dtype=np.int64)

    def reset_edges(self):
        # The unit registers soft_rst once more before use, so soft acts one
        # edge after its line. rst_n holds that copy clear, so soft in a line
        # with rst_n low is lost.
        held = np.zeros(self.blocks, dtype=bool)
        held[1:] = self.soft[:-1] & self.rst_n[:-1]
        return ~self.rst_n | held

    def quiet_around_resets(self):
        # Around a reset the lane has no valid y-block in flight, so none is
        # driven from one cycle before a reset edge to six after it.
        reset = self.reset_edges()
        for edge in np.nonzero(reset)[0]:
            first = max(0, edge - 1 - LAT_Y)
            self.y_valid[first:edge + 7 - LAT_Y] = False


def signal_y(rng, symbols, bank, nsym, noise):
    """y = L(a(k)) + AL(a(k-1)) + noise, with the bank of each block."""
    alpha, levels = alpha_and_levels(bank)
    alpha_level = dp.alpha_terms(alpha, levels)
    blocks = len(bank)
    flat = symbols.reshape(blocks, nsym)
    previous = np.concatenate([[0], symbols[:-1]]).reshape(blocks, nsym)
    rows = np.arange(blocks)[:, None]
    y = levels[rows, flat] + alpha_level[rows, previous]
    y = y + np.rint(rng.normal(0, 1, y.shape) * noise[:, None]).astype(np.int64)
    return np.clip(y, -256, 255)


def case_random(rng, nsym, blocks):
    traffic = Traffic(nsym, blocks)
    traffic.y_valid[:8] = False
    traffic.bank[:] = held_banks(rng, blocks, lambda: random_bank(rng), 6)
    symbols = rng.integers(0, 4, blocks * nsym)
    noise = rng.choice([0, 4, 12, 30], blocks)
    traffic.y = signal_y(rng, symbols, traffic.bank, nsym, noise)
    kind = rng.random(blocks)
    uniform = kind < 0.3
    traffic.y[uniform] = rng.integers(-256, 256, (int(uniform.sum()), nsym))
    far = (kind >= 0.3) & (kind < 0.4)
    traffic.y[far] = rng.choice([-256, -250, 240, 255], (int(far.sum()), nsym))
    return traffic


def outer_runs(rng, count):
    """PAM4 symbols with long runs of -3 and +3 between random stretches."""
    symbols = []
    while len(symbols) < count:
        if rng.random() < 0.6:
            symbols += [int(rng.choice([0, 3]))] * int(rng.integers(10, 200))
        else:
            symbols += list(rng.integers(0, 4, int(rng.integers(1, 40))))
    return np.array(symbols[:count])


def case_alpha48(rng, nsym, blocks):
    traffic = Traffic(nsym, blocks)
    traffic.y_valid[:8] = False
    units = [32, 40, 36, 24]
    span = -(-blocks // len(units))
    for index, unit in enumerate(units):
        levels = nominal_levels(unit)
        for block in range(index * span, min(blocks, (index + 1) * span)):
            traffic.bank[block] = bank_accumulators(rng, 48, levels)

    # y on the midpoint between the true expected level and a neighbour, and
    # one step either side of it, so metrics tie or nearly tie
    symbols = outer_runs(rng, blocks * nsym)
    alpha, levels = alpha_and_levels(traffic.bank)
    alpha_level = dp.alpha_terms(alpha, levels)
    expected = levels[:, None, :] + alpha_level[:, :, None]          # [block, p, c]
    block_of = np.arange(blocks * nsym) // nsym
    previous = np.concatenate([[0], symbols[:-1]])
    true_level = expected[block_of, previous, symbols]
    other_p = np.clip(previous + rng.choice([-1, 0, 1], len(symbols)), 0, 3)
    other_c = np.clip(symbols + rng.choice([-1, 0, 1], len(symbols)), 0, 3)
    other_level = expected[block_of, other_p, other_c]
    midpoint = (true_level + other_level) >> 1
    kind = rng.random(len(symbols))
    y = np.where(kind < 0.3, true_level, midpoint)
    y = y + np.where(kind > 0.8, rng.choice([-1, 1], len(symbols)), 0)
    traffic.y = np.clip(y, -256, 255).reshape(blocks, nsym)
    return traffic


def case_gaps(rng, nsym, blocks):
    traffic = Traffic(nsym, blocks)
    traffic.y_valid[:8] = False
    traffic.bank[:] = held_banks(rng, blocks, lambda: random_bank(rng), 6)
    symbols = rng.integers(0, 4, blocks * nsym)
    traffic.y = signal_y(rng, symbols, traffic.bank, nsym, rng.choice([2, 10], blocks))
    block = 20
    while block < blocks - 60:
        roll = rng.random()
        if roll < 0.45:
            traffic.y_valid[block] = False
        elif roll < 0.8:
            traffic.y_valid[block:block + int(rng.integers(2, 9))] = False
        elif roll < 0.95:
            traffic.soft[block:block + int(rng.integers(1, 4))] = True
        block += int(rng.integers(3, 50))
    middle = blocks // 2
    traffic.rst_n[middle:middle + 2] = False
    traffic.quiet_around_resets()
    return traffic


# REFERENCE

def modulo_order_less(a, b):
    # a before b in the 8-bit modulo order, strictly
    difference = (b - a) % 256
    return (difference > 0) & (difference < 128)


def modulo_windows(metrics, starts, segment, steps):
    """Windows run with 8-bit modulo path metrics and the written tie rules,
    as a check on the model. Returns decisions and the number of ties."""
    windows = len(starts)
    path = np.zeros((4, windows), dtype=np.int64)
    survivor = np.zeros((4, windows, segment), dtype=np.int64)
    ties = 0
    state = np.arange(4)[:, None]
    for step in range(steps):
        branch = metrics[starts + step].astype(np.int64)                      # [w, p, c]
        candidate = (path.T[:, :, None] + branch) % 256                          # [w, p, c]
        best = np.zeros((windows, 4), dtype=np.int64)
        for p in range(1, 4):
            chosen = np.take_along_axis(candidate, best[:, None, :], axis=1)[:, 0, :]
            best = np.where(modulo_order_less(candidate[:, p, :], chosen), p, best)
        chosen = np.take_along_axis(candidate, best[:, None, :], axis=1)[:, 0, :]
        ties += int(np.count_nonzero((candidate == chosen[:, None, :]).sum(axis=1) > 1))
        path = chosen.T
        survivor = survivor[best.T, np.arange(windows)[None, :]]
        if LEAD <= step < LEAD + segment:
            survivor[:, :, step - LEAD] = state
    final = np.zeros(windows, dtype=np.int64)
    for c in range(1, 4):
        final = np.where(modulo_order_less(path[c], path[final, np.arange(windows)]), c, final)
    return survivor[final, np.arange(windows)], ties


def reference(traffic):
    geometry = Geometry(traffic.nsym)
    nsym, blocks, w = traffic.nsym, traffic.blocks, geometry.lead_blocks
    alpha = traffic.bank[:, 19] >> 10
    level4 = dp.level_quarters(traffic.bank[:, 20:24])
    metrics, saturated = dp.branch_metrics(traffic.y, level4, dp.alpha_quarters(alpha, level4))

    # a reset edge at line n clears every block in flight at that edge
    reset = traffic.reset_edges()
    lines = np.arange(blocks)
    last_reset = np.maximum.accumulate(np.where(reset, lines, -1))

    def no_reset(first_line, last_line):
        return last_reset[np.clip(last_line, 0, blocks - 1)] < first_line

    bm_valid = traffic.y_valid & no_reset(lines + LAT_BM, lines + LAT_BM)
    mlse_valid = np.zeros(blocks, dtype=bool)
    for b in range(w, blocks - w):
        mlse_valid[b] = traffic.y_valid[b - w:b + w + 1].all() and no_reset(b - w + LAT_BM, b + LAT_BITS)

    decisions = np.zeros((blocks, nsym), dtype=np.int64)
    first, last = w, blocks - w
    starts = ((np.arange(first, last)[:, None] * nsym + geometry.segment * np.arange(geometry.windows)[None, :])
              - LEAD).reshape(-1)
    decided, spread = dp.mlse_windows(metrics.reshape(-1, 4, 4), starts, LEAD, geometry.segment, geometry.steps)
    decisions[first:last] = decided.reshape(last - first, nsym)
    if spread > 63:
        sys.exit("gen_mlse: path-metric spread %d exceeds 63" % spread)
    checked, ties = modulo_windows(metrics.reshape(-1, 4, 4), starts, geometry.segment, geometry.steps)
    if not np.array_equal(checked, decided):
        window = int(np.nonzero(np.any(checked != decided, axis=1))[0][0])
        sys.exit("gen_mlse: model and modulo check differ in window %d" % window)
    bits = dp.gray_bits(decisions)
    return dict(bm_valid=bm_valid, saturated=saturated.sum(axis=1), mlse_valid=mlse_valid,
                decisions=decisions, bits=bits, ties=ties)


# OUTPUT

def write(folder, traffic, expected):
    nsym, blocks = traffic.nsym, traffic.blocks
    lines = blocks + LAT_BITS + 2
    zero_y = packed([0] * nsym, 9)
    zero_bank = packed([0] * 24, 16)
    with open(os.path.join(folder, "stim.txt"), "w") as handle:
        for n in range(lines):
            b = n - LAT_Y - 1
            c = n - 1
            rst_n = traffic.rst_n[n] if n < blocks else True
            soft = traffic.soft[n] if n < blocks else False
            valid = 0 <= b < blocks and traffic.y_valid[b]
            y = packed(traffic.y[b], 9) if 0 <= b < blocks else zero_y
            bank = packed(traffic.bank[c], 16) if 0 <= c < blocks else zero_bank
            handle.write("%d %d %d %s %s\n" % (rst_n, soft, valid, y, bank))

    zero_d = packed([0] * nsym, 2)
    zero_bits = packed([0] * 2 * nsym, 1)
    with open(os.path.join(folder, "expect.txt"), "w") as handle:
        for n in range(lines):
            b = n - LAT_BITS
            if 0 <= b < blocks and expected["mlse_valid"][b]:
                row = ["1", packed(expected["decisions"][b], 2), packed(expected["bits"][b], 1)]
            else:
                row = ["0", zero_d, zero_bits]
            b = n - LAT_BM
            if 0 <= b < blocks and expected["bm_valid"][b]:
                row += ["1", "%d" % expected["saturated"][b]]
            else:
                row += ["0", "0"]
            handle.write(" ".join(row) + "\n")
    with open(os.path.join(folder, "plusargs.txt"), "w") as handle:
        handle.write("+stim=stim.txt +expect=expect.txt +watchdog=%d\n" % (lines + 200))


def coverage(traffic, expected):
    valid = expected["mlse_valid"]
    decisions = expected["decisions"][valid]
    alpha, _ = alpha_and_levels(traffic.bank)
    return {
        "valid MLSE blocks": int(valid.sum()),
        "invalid MLSE blocks after start": int((~valid[40:]).sum()),
        "valid blocks with alpha 48": int(np.count_nonzero((alpha == 48) & valid)),
        "symbols with every metric clipped": int(expected["saturated"][expected["bm_valid"]].sum()),
        "tied add-compare-select choices": expected["ties"],
        "decided symbols per level": int(min(np.count_nonzero(decisions == i) for i in range(4))),
    }


BUILDERS = dict(mlse_random=case_random, mlse_alpha48=case_alpha48, mlse_gaps=case_gaps)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case", choices=CASES)
    parser.add_argument("--nsym", type=int, default=16)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cycles", type=int)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    blocks = args.cycles or CYCLES[args.nsym]
    traffic = BUILDERS[args.case](rng, args.nsym, blocks)
    expected = reference(traffic)
    os.makedirs(args.out, exist_ok=True)
    write(args.out, traffic, expected)
    print("gen_mlse: %s NSYM=%d blocks=%d" % (args.case, args.nsym, blocks))
    for label, value in coverage(traffic, expected).items():
        print("  %s: %d" % (label, value))


if __name__ == "__main__":
    main()
