#!/usr/bin/env python3
import argparse
import os
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "dv"))

from model import datapath as dp  # noqa: E402
from model.lane import INT_MAX, loop_filter, pin_slew, pin_value  # noqa: E402

CASES = ("cdr_pd", "cdr_wrap", "cdr_sweep", "cdr_sweep_track_x2")
CYCLES = {4: 4000, 8: 4000, 16: 4000, 128: 600}
LAT_SLICER = 7
LAT_PD = 8
DEFAULT_CDR = 0x0010C4A3
STRETCH = 160

# closed loop
SWEEP_CHANNEL = "14db"
SWEEP_GAINS = (0.5, 0.71, 1.0, 1.41, 2.0)
# At the reset tracking gains these points sit above the loop's stability
# limit, so they run as a case of their own and cdr_sweep keeps the rest.
UNSTABLE_GAIN = 2.0
SWEEP_PPM = (200, -200)
SWEEP_LATENCY = 6
SWEEP_CYCLES = 3000
SWEEP_SETTLE = 1500
SWEEP_START_UI = 0.15
SWEEP_FREQUENCY_ERROR = 0.01
SWEEP_NOISE = 2.0
TABLE_PRE_UI = 7
TABLE_POST_UI = 15
POINTS_PER_UI = 128


def hexfield(value, width):
    return format(int(value) & ((1 << width) - 1), "0%dx" % (-(-width // 4)))


def packed(values, width):
    total = 0
    for index, value in enumerate(values):
        total |= (int(value) & ((1 << width) - 1)) << (width * index)
    return hexfield(total, width * len(values))


def cdr_config(kp_acq, ki_acq, kp_trk, ki_trk, trans_min):
    return kp_acq | ki_acq << 4 | kp_trk << 8 | ki_trk << 12 | trans_min << 16


def pin_config(target, deadband, shift):
    return (target & 0x3FF) | deadband << 16 | shift << 24


# TRAFFIC

class Traffic:
    """Inputs by cycle, except rst_n and soft, which are by edge. Line n of
    the stimulus holds cycle n - 1 and the resets of edge n. Slicer block b
    sits in cycle b + 7, its bank and pin condition in cycle b."""

    def __init__(self, nsym, cycles, rng):
        self.nsym = nsym
        self.cycles = cycles
        self.rst_n = np.ones(cycles, dtype=bool)
        self.soft = np.zeros(cycles, dtype=bool)
        self.slc_valid = np.ones(cycles, dtype=bool)
        self.slc_valid[:LAT_SLICER + 1] = False
        self.slc_d = rng.integers(0, 4, (cycles, nsym))
        self.slc_u = rng.integers(-448, 448, (cycles, nsym))
        self.d_last = np.zeros(cycles, dtype=np.int64)
        self.u_last = np.zeros(cycles, dtype=np.int64)
        self.bank = np.zeros((cycles, 24), dtype=np.int64)
        self.pin_ok = np.zeros(cycles, dtype=bool)
        self.epoch = np.zeros(cycles, dtype=np.int64)
        self.cursor = np.full(cycles, 3, dtype=np.int64)
        self.cdr_cfg = np.full(cycles, DEFAULT_CDR, dtype=np.int64)
        self.pin_cfg = np.zeros(cycles, dtype=np.int64)
        self.run = np.ones(cycles, dtype=bool)
        self.integrate = np.ones(cycles, dtype=bool)
        self.track = np.zeros(cycles, dtype=bool)
        self.int_load = np.zeros(cycles, dtype=bool)
        self.int_value = np.zeros(cycles, dtype=np.int64)
        self.target_u = np.full(cycles, 32, dtype=np.int64)
        self.err_threshold = np.full(cycles, 24, dtype=np.int64)

    def chain_last(self, rng, share):
        # the carried symbol is the last of the previous block, except for a
        # share of blocks where it is drawn freely
        self.d_last[1:] = self.slc_d[:-1, -1]
        self.u_last[1:] = self.slc_u[:-1, -1]
        free = rng.random(self.cycles) < share
        self.d_last[free] = rng.integers(0, 4, int(free.sum()))
        self.u_last[free] = rng.integers(-448, 448, int(free.sum()))

    def quiet_around_resets(self):
        # No slicer block in flight crosses a reset, as in the lane.
        reset = ~self.rst_n | self.soft
        for edge in np.nonzero(reset)[0]:
            self.slc_valid[max(0, edge - 2):edge + 9] = False


def random_runs(rng, cycles, share_on, longest):
    values = np.zeros(cycles, dtype=bool)
    cycle = 0
    while cycle < cycles:
        hold = int(rng.integers(1, longest + 1))
        values[cycle:cycle + hold] = rng.random() < share_on
        cycle += hold
    return values


def low_transition_blocks(rng, traffic, share):
    # runs of one level, or one or two level changes in the block
    nsym = traffic.nsym
    for b in np.nonzero(rng.random(traffic.cycles) < share)[0]:
        level = int(rng.integers(0, 4))
        row = np.full(nsym, level)
        for _ in range(int(rng.integers(0, 3))):
            row[int(rng.integers(0, nsym)):] = int(rng.integers(0, 4))
        traffic.slc_d[b] = row


def random_banks(rng, traffic):
    cycle = 0
    centre = None
    while cycle < traffic.cycles:
        # now and then a bank that holds long enough for the applied target to slew
        hold = int(rng.integers(1, 5)) if rng.random() > 0.05 else int(rng.integers(150, 400))
        bank = rng.integers(-32768, 32768, 24)
        if cycle > 0 and (cycle // 400) % 2 == 1:
            # every other stretch of 400 cycles keeps the taps within a few
            # steps of one set, so the pin error also stays inside its bound
            if centre is None:
                centre = traffic.bank[cycle - 1, :16].copy()
            bank[:16] = np.clip(centre + rng.integers(-8, 9, 16) * 64, -32768, 32767)
        else:
            centre = None
            if rng.random() < 0.3:
                # extreme taps, so the pin error reaches its 11-bit range
                bank[:16] = rng.choice([-512, 511], 16) * 64 + rng.integers(0, 64, 16)
        traffic.bank[cycle:cycle + hold] = bank
        cycle += hold


def static_stretches(rng, traffic, draw_cdr_config):
    """Configuration changes only inside gaps of invalid slicer blocks, so no
    valid block is in flight when it is written. Results of blocks in flight
    during a configuration write are not specified."""
    nsym = traffic.nsym
    cursors = [2, 3, 4, 5] if nsym > 4 else [2, 3, 4]
    for index, start in enumerate(range(0, traffic.cycles - STRETCH, STRETCH)):
        traffic.slc_valid[start:start + 20] = False
        change = start + 10
        traffic.cursor[change:] = cursors[index % len(cursors)]
        traffic.pin_cfg[change:] = pin_config(int(rng.integers(-512, 512)), int(rng.choice([0, 0, 1, 3, 40, 255])),
                                              int(rng.choice([0, 0, 0, 1, 2, 3, 7])))
        traffic.cdr_cfg[change:] = draw_cdr_config()


def random_gains(rng, nsym):
    trans_min = int(rng.choice([0, 1, nsym // 2, nsym - 1, nsym, nsym + 1, int(rng.integers(0, nsym + 2))]))
    if rng.random() < 0.5:
        return cdr_config(*[int(rng.integers(0, 16)) for _ in range(4)], trans_min)
    return cdr_config(int(rng.integers(0, 6)), int(rng.integers(2, 12)), int(rng.integers(0, 6)),
                      int(rng.integers(2, 12)), trans_min)


def slicer_error_settings(rng, traffic):
    # U and ERR_THRESHOLD change every few cycles, and their extremes are included
    changes = np.sort(rng.integers(0, traffic.cycles, 40))
    for change in changes:
        traffic.target_u[change:] = int(rng.choice([0, 63, int(rng.integers(0, 64))]))
        traffic.err_threshold[change:] = int(rng.choice([0, 255, int(rng.integers(0, 256))]))


def case_pd(rng, nsym, cycles):
    traffic = Traffic(nsym, cycles, rng)
    low_transition_blocks(rng, traffic, 0.15)
    traffic.chain_last(rng, 0.3)
    traffic.slc_valid &= rng.random(cycles) > 0.1
    random_banks(rng, traffic)
    traffic.pin_ok = random_runs(rng, cycles, 0.7, 150)
    traffic.epoch = np.cumsum(rng.random(cycles) < 0.01) & 1
    static_stretches(rng, traffic, lambda: random_gains(rng, nsym))
    slicer_error_settings(rng, traffic)

    # the gain set and the loop controls change every few cycles
    traffic.run = random_runs(rng, cycles, 0.8, 20)
    traffic.integrate = random_runs(rng, cycles, 0.7, 20)
    traffic.track = random_runs(rng, cycles, 0.5, 40)
    traffic.int_load = rng.random(cycles) < 0.02
    bound_values = [INT_MAX, -INT_MAX, INT_MAX - 1, -INT_MAX + 1, 0]
    for cycle in np.nonzero(traffic.int_load)[0]:
        traffic.int_value[cycle] = (int(rng.choice(bound_values)) if rng.random() < 0.3
                                    else int(rng.integers(-INT_MAX, INT_MAX + 1)))

    # one soft reset pulse, one longer soft reset and one rst_n pulse
    traffic.soft[cycles // 3] = True
    traffic.soft[cycles // 2:cycles // 2 + 3] = True
    traffic.rst_n[2 * cycles // 3:2 * cycles // 3 + 2] = False
    traffic.quiet_around_resets()
    return traffic


def case_wrap(rng, nsym, cycles):
    traffic = Traffic(nsym, cycles, rng)
    traffic.chain_last(rng, 0.0)
    random_banks(rng, traffic)
    def gains():
        # a small Kp clamps the step, a large Kp with a small Ki drives the
        # integral into its bound without a clamp
        if rng.random() < 0.5:
            return cdr_config(int(rng.integers(0, 4)), int(rng.integers(4, 9)), int(rng.integers(0, 4)),
                              int(rng.integers(4, 9)), 1)
        return cdr_config(int(rng.integers(6, 11)), int(rng.integers(1, 5)), int(rng.integers(6, 11)),
                          int(rng.integers(1, 5)), 1)

    static_stretches(rng, traffic, gains)
    traffic.run[:] = True
    traffic.integrate[:] = True
    traffic.track = random_runs(rng, cycles, 0.5, 200)

    # the integral near either bound, reloaded with the other sign now and then
    cycle = 1
    sign = 1
    while cycle < cycles:
        traffic.int_load[cycle] = True
        traffic.int_value[cycle] = sign * int(INT_MAX - rng.integers(0, int(rng.choice([200, 2000, 40000]))))
        sign = -sign
        cycle += int(rng.integers(150, 400))
    traffic.slc_valid &= rng.random(cycles) > 0.05
    traffic.soft[cycles // 2] = True
    traffic.quiet_around_resets()
    return traffic


# REFERENCE

def reference(traffic):
    nsym, cycles = traffic.nsym, traffic.cycles
    reset_edge = np.concatenate([~traffic.rst_n | traffic.soft, [False]])   # edge n, from line n
    hard_edge = np.concatenate([~traffic.rst_n, [False]])

    # phase detector per block, from the slicer outputs of cycle b + 7
    blocks = cycles - LAT_SLICER
    z = np.zeros(cycles, dtype=np.int64)
    z_pd = np.zeros(cycles, dtype=np.int64)
    err = np.zeros(cycles, dtype=np.int64)
    trans = np.zeros(cycles, dtype=np.int64)
    z_valid = np.zeros(cycles + 2, dtype=bool)       # by cycle, b + 8
    pin_term = np.zeros(cycles, dtype=np.int64)

    # applied target of each cycle, stepped at every edge from the cycle before
    applied = np.zeros(cycles, dtype=bool)
    target_at = np.zeros(cycles, dtype=np.int64)
    tap_at = np.zeros(cycles, dtype=np.int64)
    target = slew = epoch = 0
    for c in range(cycles):
        if reset_edge[c]:
            target = slew = epoch = 0
        tap_at[c] = int(traffic.bank[c, int(traffic.cursor[c]) - 1]) >> 6
        applied[c] = bool(traffic.pin_ok[c]) and int(traffic.epoch[c]) == epoch
        target_at[c] = target
        if applied[c]:
            goal = ((int(traffic.pin_cfg[c]) & 0x3FF) ^ 0x200) - 0x200
            target, slew = pin_slew(target, slew, int(tap_at[c]), goal)
        else:
            target, slew = int(tap_at[c]), 0
        epoch = int(traffic.epoch[c])

    for b in range(blocks):
        c = b + LAT_SLICER
        block_z, block_trans = dp.phase_detector(traffic.slc_d[c][None, :], traffic.slc_u[c][None, :],
                                                 int(traffic.d_last[c]), int(traffic.u_last[c]))
        z_pd[b] = int(block_z[0])
        # slicer errors against U (2 d - 3), U and the threshold of cycle b + 7
        levels = int(traffic.target_u[c]) * (2 * traffic.slc_d[c].astype(np.int64) - 3)
        err[b] = int(np.count_nonzero(np.abs(traffic.slc_u[c] - levels) > int(traffic.err_threshold[c])))
        trans[b] = int(block_trans[0])
        if applied[b]:
            pin_term[b] = pin_value(int(tap_at[b]) - int(target_at[b]), int(traffic.pin_cfg[b]))
        z[b] = z_pd[b] + trans[b] * pin_term[b]
        # registered at edge b + 8, in line b + 8
        z_valid[b + LAT_PD] = bool(traffic.slc_valid[c]) and not reset_edge[b + LAT_PD]

    # loop filter, edge by edge, with the controls of the cycle before
    out = {key: np.zeros(cycles, dtype=np.int64) for key in ("phase", "integral", "step", "clamp", "bound")}
    phase = integral = 0
    stats = dict(clamped=0, bounded=0, windup=0, frozen=0, low_transition=0, loads=0, opened=0, first_order=0)
    for n in range(cycles):
        if hard_edge[n]:
            phase, integral, step, clamped, bounded = 0, 0, 0, False, False
        elif reset_edge[n]:
            phase, integral, step, clamped, bounded = phase & ~1023, 0, 0, False, False
        else:
            control = n - 1                                  # cycle n - 1 is line n
            b = n - 9
            config = int(traffic.cdr_cfg[control]) if control >= 0 else DEFAULT_CDR
            track = control >= 0 and traffic.track[control]
            kp = (config >> (8 if track else 0)) & 0xF
            ki = (config >> (12 if track else 4)) & 0xF
            valid = b >= 0 and z_valid[n - 1]
            run = control >= 0 and traffic.run[control]
            integrate = control >= 0 and traffic.integrate[control]
            opened = run and valid and trans[b] >= (config >> 16) & 0xFF
            load = int(traffic.int_value[control]) if control >= 0 and traffic.int_load[control] else None
            block_z = int(z[b]) if b >= 0 else 0
            before = integral
            phase, integral, step, clamped, bounded = loop_filter(phase, integral, block_z, opened, integrate,
                                                                  kp, ki, load)
            stats["opened"] += int(opened)
            stats["frozen"] += int(valid and not run)
            stats["low_transition"] += int(valid and run and not opened)
            stats["first_order"] += int(opened and not integrate)
            stats["loads"] += int(load is not None)
            raw_step = (block_z >> kp) + (before >> 8)
            change = block_z >> ki
            stats["windup"] += int(opened and integrate and load is None
                                   and ((raw_step > 8192 and change > 0) or (raw_step < -8192 and change < 0)))
        stats["clamped"] += int(clamped)
        stats["bounded"] += int(bounded)
        out["phase"][n] = phase
        out["integral"][n] = integral
        out["step"][n] = step
        out["clamp"][n] = int(clamped)
        out["bound"][n] = int(bounded)

    stats["valid blocks"] = int(z_valid[:cycles].sum())
    stats["pin active blocks"] = int(np.count_nonzero(pin_term[:blocks] != 0))
    stats["pin bounded blocks"] = int(np.count_nonzero(np.abs(pin_term[:blocks]) == 16))
    stats["applied target steps"] = int(np.count_nonzero((target_at[1:] != target_at[:-1]) & applied[:-1]
                                                         & (target_at[1:] != tap_at[:-1])))
    codes = out["phase"] >> 10
    moves = (codes[1:] - codes[:-1]) % 128
    moves = np.where(hard_edge[1:cycles], 0, np.minimum(moves, 128 - moves))
    stats["wraps"] = int(np.count_nonzero(np.abs(codes[1:] - codes[:-1]) > 64))
    stats["largest code step"] = int(np.max(moves))
    return dict(z=z, z_pd=z_pd, err=err, trans=trans, z_valid=z_valid, out=out, stats=stats)


# OUTPUT

def write(folder, traffic, expected):
    nsym, cycles = traffic.nsym, traffic.cycles
    with open(os.path.join(folder, "stim.txt"), "w") as handle:
        for n in range(cycles):
            c = n - 1
            if c < 0:
                handle.write(" ".join(["1", "0", "0", packed([0] * nsym, 2), packed([0] * nsym, 10), "0", "000",
                                       packed([0] * 24, 16), "0", "0", "3", hexfield(DEFAULT_CDR, 24),
                                       hexfield(0, 27), "0", "0", "0", "0", hexfield(0, 22), "32", "24"]) + "\n")
                continue
            handle.write(" ".join([
                "%d" % traffic.rst_n[n], "%d" % traffic.soft[n], "%d" % traffic.slc_valid[c],
                packed(traffic.slc_d[c], 2), packed(traffic.slc_u[c], 10), "%d" % traffic.d_last[c],
                hexfield(traffic.u_last[c], 10), packed(traffic.bank[c], 16), "%d" % traffic.pin_ok[c], "%d" % traffic.epoch[c],
                "%d" % traffic.cursor[c], hexfield(traffic.cdr_cfg[c], 24), hexfield(traffic.pin_cfg[c], 27),
                "%d" % traffic.run[c], "%d" % traffic.integrate[c], "%d" % traffic.track[c],
                "%d" % traffic.int_load[c], hexfield(traffic.int_value[c], 22),
                "%d" % traffic.target_u[c], "%d" % traffic.err_threshold[c]]) + "\n")

    out = expected["out"]
    with open(os.path.join(folder, "expect.txt"), "w") as handle:
        for n in range(cycles):
            b = n - LAT_PD
            if b >= 0 and expected["z_valid"][n]:
                z_part = ["1", hexfield(expected["z"][b], 27), "%d" % expected["trans"][b],
                          hexfield(expected["z_pd"][b], 20), "%d" % expected["err"][b]]
            else:
                z_part = ["0", hexfield(0, 27), "0", hexfield(0, 20), "0"]
            handle.write(" ".join([hexfield(out["phase"][n], 17), hexfield(out["integral"][n], 22)] + z_part + [
                hexfield(out["step"][n], 27), "%d" % out["clamp"][n], "%d" % out["bound"][n],
                "%d" % (not traffic.rst_n[n])]) + "\n")
    with open(os.path.join(folder, "plusargs.txt"), "w") as handle:
        handle.write("+stim=stim.txt +expect=expect.txt +watchdog=%d\n" % (cycles + 200))


# CLOSED LOOP

def read_numbers(path):
    with open(path) as handle:
        return [line.split() for line in handle if line.strip() and not line.startswith("#")]


def equalized_pulse(channel):
    """The channel pulse through the fixed FFE taps of the same case, in y
    units per unit symbol, at 1/128 UI from TABLE_PRE_UI before the main
    cursor to TABLE_POST_UI after it."""
    cases = os.path.join(ROOT, "dv", "tests", "cases")
    pulse = np.array([float(row[0]) for row in read_numbers(os.path.join(cases, "pulse_%s.txt" % channel))])
    fixed = {}
    coefficients = {}
    for row in read_numbers(os.path.join(cases, "fixed_%s.txt" % channel)):
        if row[0] == "coef":
            coefficients[int(row[1])] = float(row[2])
        else:
            fixed[row[0]] = float(row[2])
    peak = 8 * POINTS_PER_UI
    cursor = int(fixed["main_cursor"])
    taps = np.array([coefficients[j] for j in range(16)])

    def channel_at(t):
        position = peak + t * POINTS_PER_UI
        index = np.floor(position).astype(int)
        fraction = position - index
        inside = (index >= 0) & (index < len(pulse) - 1)
        value = np.zeros(len(t))
        value[inside] = pulse[index[inside]] + fraction[inside] * (pulse[index[inside] + 1] - pulse[index[inside]])
        return value

    t = np.arange(-TABLE_PRE_UI * POINTS_PER_UI, TABLE_POST_UI * POINTS_PER_UI + 1) / POINTS_PER_UI
    shape = fixed["gain"] / 128.0 * sum(taps[j] * channel_at(t + cursor - j) for j in range(16))
    levels = np.array([coefficients[20 + i] for i in range(4)])
    return t, shape, int(coefficients[19]), levels, np.array([coefficients[16 + j] for j in range(3)])


def lock_point(t, shape, alpha, unit):
    """Phase (UI) where the expected MM output is zero, and its slope per code
    at NSYM = 128."""
    def at(x):
        return np.interp(x, t, shape)
    grid = np.linspace(-0.3, 0.3, 60001)
    error = (at(1 + grid) - alpha / 64.0 * unit) - at(-1 + grid)
    index = int(np.argmin(np.abs(error)))
    slope = np.gradient(error, grid)[index]
    return float(grid[index]), float(5 * 128 * slope / POINTS_PER_UI)


def sweep(folder, nsym, case):
    t, shape, alpha, levels, thresholds = equalized_pulse(SWEEP_CHANNEL)
    unit = int(levels[3] // 3)
    lock, slope = lock_point(t, shape, alpha, unit)
    config = cdr_config(3, 4, 2, 6, 16)
    with open(os.path.join(folder, "pulse.txt"), "w") as handle:
        handle.write("%d %d %d\n" % (TABLE_PRE_UI, TABLE_POST_UI, POINTS_PER_UI))
        for value in shape:
            handle.write("%d\n" % int(round(value * 65536)))
    points = 0
    grid = 0
    with open(os.path.join(folder, "sweep.txt"), "w") as handle:
        handle.write("%d %d %d %d %d %d %d %d %x\n" % (alpha, *levels, *thresholds, config))
        for track in (0, 1):
            for ppm in SWEEP_PPM:
                for gain in SWEEP_GAINS:
                    # start phase by position in the full grid
                    start = -SWEEP_START_UI if grid % 2 else SWEEP_START_UI
                    grid += 1
                    unstable = bool(track) and gain == UNSTABLE_GAIN
                    if unstable != (case == "cdr_sweep_track_x2"):
                        continue

                    # drift of the symbol instants in codes per cycle; the
                    # integral that cancels it is -drift * 2^18
                    drift = ppm * 1e-6 * nsym * POINTS_PER_UI
                    integral = int(round(-drift * (1 - SWEEP_FREQUENCY_ERROR) * 2 ** 18))
                    name = "%s_%+dppm_x%.2f" % ("track" if track else "acq", ppm, gain)
                    handle.write("%s %d %.4f %.6f %.4f %d %d %d %.6f %.2f %d\n" % (
                        name, track, gain, drift, start * POINTS_PER_UI, integral, SWEEP_CYCLES, SWEEP_SETTLE,
                        lock * POINTS_PER_UI, SWEEP_NOISE, SWEEP_LATENCY))
                    points += 1
    with open(os.path.join(folder, "plusargs.txt"), "w") as handle:
        handle.write("+sweep=sweep.txt +pulse=pulse.txt +watchdog=%d\n" % (points * (SWEEP_CYCLES + 20) + 200))
    print("gen_cdr: %s NSYM=%d channel %s alpha=%d lock point %.4f UI, nominal detector gain %.1f per code"
          " at NSYM = 128, %d points" % (case, nsym, SWEEP_CHANNEL, alpha, lock, abs(slope), points))


BUILDERS = dict(cdr_pd=case_pd, cdr_wrap=case_wrap)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case", choices=CASES)
    parser.add_argument("--nsym", type=int, default=16)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cycles", type=int)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)

    if args.case.startswith("cdr_sweep"):
        if args.nsym != 128:
            sys.exit("gen_cdr: the recommended gains are given at NSYM = 128, so %s runs there only" % args.case)
        sweep(args.out, args.nsym, args.case)
        return
    rng = np.random.default_rng(args.seed)
    cycles = args.cycles or CYCLES[args.nsym]
    traffic = BUILDERS[args.case](rng, args.nsym, cycles)
    expected = reference(traffic)
    write(args.out, traffic, expected)
    print("gen_cdr: %s NSYM=%d cycles=%d" % (args.case, args.nsym, cycles))
    for label, value in expected["stats"].items():
        print("  %s: %d" % (label.replace("_", " "), value))


if __name__ == "__main__":
    main()
