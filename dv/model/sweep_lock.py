import argparse
import concurrent.futures
import itertools
import json
import os
import sys

import numpy as np

if __package__ in (None, ""):
    sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
    __package__ = "dv.model"

from . import closed_loop
from . import datapath as dp
from . import lane
from . import lane_loop
from . import registers as reg

BURST_SYMBOLS = 4096


def worst_window(errors, nsym):
    """Most symbol errors in any run of BURST_SYMBOLS symbols, at block resolution."""
    blocks = max(BURST_SYMBOLS // nsym, 1)
    total = np.concatenate([[0], np.cumsum(errors)])
    if len(errors) <= blocks:
        return int(total[-1])
    return int((total[blocks:] - total[:-blocks]).max())


def coefficients(loop, edge):
    """Alpha, main tap, first post-cursor and outer levels of the bank of cycle edge, in coefficient units."""
    bank = loop.bank_at[edge]
    m = int(loop.cursor_at[edge])
    return dict(alpha=bank[reg.K_ALPHA] / 1024, main=bank[m] / 64, post=bank[m + 1] / 64,
                low=bank[reg.K_LVL0] / 128, high=bank[reg.K_LVL0 + 3] / 128)


def mlse_errors(loop, first, last, delay, banks=None, y=None):
    """Symbol errors per block of the MLSE on blocks first .. last - 1, with replaced banks or y."""
    nsym, lead = loop.nsym, loop.lead_blocks
    blocks = np.arange(first - lead, last + lead)
    banks = loop.bank_used[blocks] if banks is None else banks
    y = loop.y[blocks] if y is None else y
    alpha = banks[:, reg.K_ALPHA] >> 10
    level4 = dp.level_quarters(banks[:, reg.K_LVL0:])
    metrics, _ = dp.branch_metrics(y, level4, dp.alpha_quarters(alpha, level4))
    metrics = metrics.reshape(-1, 4, 4)
    starts = ((np.arange(first, last) - blocks[0])[:, None] * nsym
              + loop.segment * np.arange(loop.windows)[None, :] - loop.lead).reshape(-1)
    decided, _ = dp.mlse_windows(metrics, starts, loop.lead, loop.segment, loop.steps)
    decided = 2 * decided.reshape(last - first, nsym).astype(np.int64) - 3
    index = np.arange(first, last)[:, None] * nsym + np.arange(nsym)[None, :] + delay
    sent = loop.channel.levels[np.clip(index, 0, len(loop.channel.levels) - 1)]
    return np.count_nonzero(decided != sent, axis=1)


def decompose(loop, lock, span):
    """Errors of the first span blocks after lock with alpha, levels and taps replaced, one
    group at a time, by their mean over the last quarter of the run."""
    first = lock - lane.LAT_BITS
    last = first + span
    _, delay = loop.symbol_errors(first, last)
    settled = np.round(loop.bank_at[-loop.edges // 4:-64].mean(axis=0)).astype(np.int64)
    lead = loop.lead_blocks
    blocks = np.arange(first - lead, last + lead)
    groups = dict(alpha=[reg.K_ALPHA], levels=list(range(reg.K_LVL0, reg.K_LVL0 + 4)), taps=list(range(16)))
    result = dict(actual=int(mlse_errors(loop, first, last, delay).sum()))
    for name, fields in list(groups.items()) + [("target", groups["alpha"] + groups["levels"]),
                                                 ("all", list(range(reg.NCOEF)))]:
        banks = loop.bank_used[blocks].copy()
        banks[:, fields] = settled[fields]
        y = None
        if any(k < 16 for k in fields):
            taps = banks[:, :16] >> 6
            m = int(loop.cursor_at[first])
            base = blocks[0] * loop.nsym + 16 - (dp.TAPS - 1)
            region = loop.padded[base:base + len(blocks) * loop.nsym + dp.TAPS - 1 + m]
            y, _ = dp.ffe(region, taps, m, loop.nsym)
        result[name] = int(mlse_errors(loop, first, last, delay, banks, y).sum())
    return result


def run_point(point):
    nsym, pulse, ppm, noise, seed, phase, decimation, settle, cycles, overrides, diagnose = point
    fixed = closed_loop.read_fixed(pulse)
    overrides = dict(overrides)
    overrides.setdefault(reg.CFG_FFE, int(fixed["main_cursor"]) | int(fixed["target_u"]) << 8 | decimation << 16)
    if settle is not None:
        lock = closed_loop.auto_registers(nsym, fixed)[reg.CFG_LOCK]
        overrides.setdefault(reg.CFG_LOCK, lock & ~0xF0000 | settle << 16)
    loop = lane_loop.LaneLoop(nsym, pulse, ppm, phase, 0, noise, seed=seed, cycles=cycles, overrides=overrides)
    loop.run()
    states = loop.out["state"]
    changes = dict((name, edge) for edge, name in reversed(lane_loop.transitions(states)))
    result = dict(nsym=nsym, pulse=pulse, ppm=ppm, noise=noise, seed=seed, phase=phase, decimation=decimation,
                  settle=settle,
                  retries=int(loop.retry), mlse=changes.get("MLSE"), lock=None,
                  states=[(edge - loop.enabled, name) for edge, name in lane_loop.transitions(states)])
    if result["mlse"] is not None:
        result["mlse"] -= loop.enabled
    track = np.nonzero(states == lane.TRACK)[0]
    if len(track) == 0:
        return result
    lock = int(track[0])
    result["lock"] = lock - loop.enabled
    first = lock - lane.LAT_BITS
    last = loop.edges - 64
    errors, _ = loop.symbol_errors(first, last)
    locked = states[first + lane.LAT_BITS:last + lane.LAT_BITS] == lane.TRACK
    result["worst"] = worst_window(np.where(locked, errors, 0), nsym)
    result["first"] = int(errors[:max(BURST_SYMBOLS // nsym, 1)].sum())
    result["at_lock"] = coefficients(loop, lock)
    result["settled"] = coefficients(loop, loop.edges - 64)
    if diagnose:
        result["decompose"] = decompose(loop, lock, 8 * max(BURST_SYMBOLS // nsym, 1))
    return result


def main(argv=None):
    parser = argparse.ArgumentParser(description="Lock time and symbol errors in lock over channel points.")
    parser.add_argument("--nsym", type=int, nargs="+", default=[128])
    parser.add_argument("--pulse", nargs="+", default=["08db", "14db", "20db", "gauss45"])
    parser.add_argument("--ppm", type=float, nargs="+", default=[-200, -100, 50, 125, 200])
    parser.add_argument("--noise", type=float, nargs="+", default=[0.03, 0.15])
    parser.add_argument("--seed", type=int, nargs="+", default=[1])
    parser.add_argument("--phase", type=float, nargs="+", default=[0.0])
    parser.add_argument("--decimation", type=int, nargs="+", default=[0, 1], help="CFG_FFE.DECIMATION")
    parser.add_argument("--settle", type=int, nargs="+", default=[None], help="CFG_LOCK.ALPHA_SETTLE")
    parser.add_argument("--cycles", type=int, default=16000)
    parser.add_argument("--reg", action="append", default=[], help="ADDRESS=VALUE in hex, written after setup")
    parser.add_argument("--diagnose", action="store_true", help="replace coefficient groups by settled values")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--out", help="JSON lines file for the results")
    args = parser.parse_args(argv)
    overrides = {}
    for item in args.reg:
        address, value = item.split("=")
        overrides[int(address, 16)] = int(value, 16)
    points = [(n, p, f, s, seed, ph, d, settle, args.cycles, overrides, args.diagnose)
              for n, p, f, s, seed, ph, d, settle in itertools.product(
                  args.nsym, args.pulse, args.ppm, args.noise, args.seed, args.phase, args.decimation, args.settle)]
    failed = 0
    out = open(args.out, "a") if args.out else None
    with concurrent.futures.ProcessPoolExecutor(args.jobs) as pool:
        for result in pool.map(run_point, points):
            clean = result["lock"] is not None and result["worst"] == 0
            failed += not clean
            print(json.dumps(result), flush=True)
            if out:
                out.write(json.dumps(result) + "\n")
                out.flush()
    print("%d of %d points without a clean lock" % (failed, len(points)))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
