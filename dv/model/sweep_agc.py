import argparse
import multiprocessing
import os
import sys

import numpy as np

if __package__ in (None, ""):
    sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
    __package__ = "dv.model"

from . import closed_loop
from . import lane
from . import registers as reg
from . import sweep_acq

STARTS = sweep_acq.STARTS
SHARP = ("gauss45", "gauss50")
SHARP_NOISE = 0.05  # 0.8 LSB rms at 16 LSB per level unit


def consecutive_exit(differences, tolerance):
    """Comparison after which 32 consecutive counts lie within tolerance, or -1."""
    run = 0
    for index, difference in enumerate(differences):
        run = run + 1 if abs(difference) <= tolerance else 0
        if run >= lane.AGC_SETTLE:
            return index
    return -1


def mean_exit(differences, tolerance, share=1, walk=None):
    """Comparison that completes the first block of 32 whose mean lies within tolerance / share, and
    whose counts above and below the target differ by at most walk, or -1."""
    for end in range(lane.AGC_SETTLE, len(differences) + 1, lane.AGC_SETTLE):
        block = differences[end - lane.AGC_SETTLE:end]
        if abs(sum(block)) * share <= tolerance * lane.AGC_SETTLE and (
                walk is None or abs(sum(lane.sgn(d) for d in block)) <= walk):
            return end - 1
    return -1


def paired_exit(differences, tolerance):
    """Comparison that completes the second of two consecutive blocks whose means lie within tolerance / 4."""
    passed = False
    for end in range(lane.AGC_SETTLE, len(differences) + 1, lane.AGC_SETTLE):
        passing = abs(sum(differences[end - lane.AGC_SETTLE:end])) * 4 <= tolerance * lane.AGC_SETTLE
        if passing and passed:
            return end - 1
        passed = passing
    return -1


def model_exit(differences, tolerance):
    """The same with the model's own exit rule, at a target of 64."""
    run = (0, 0)
    for index, difference in enumerate(differences):
        run = lane.agc_run_next(run, True, difference + 64)
        if lane.agc_settled(run, tolerance, 64):
            return index
    return -1


RULES = {
    "consecutive": consecutive_exit,
    "mean": mean_exit,
    "mean/2": lambda differences, tolerance: mean_exit(differences, tolerance, 2),
    "mean/4": lambda differences, tolerance: mean_exit(differences, tolerance, 4),
    "mean/8": lambda differences, tolerance: mean_exit(differences, tolerance, 8),
    "walk16": lambda differences, tolerance: mean_exit(differences, tolerance, walk=16),
    "walk8": lambda differences, tolerance: mean_exit(differences, tolerance, walk=8),
    "paired": paired_exit,
    "model": model_exit,
}


def one(job):
    nsym, name, ppm, phase, start, frames, reset_agc = job
    pulse, presets = sweep_acq.channel_presets(name)
    noise = SHARP_NOISE if pulse in SHARP else 0.01
    cycles = frames * lane.AGC_FRAME // nsym + 64
    loop = closed_loop.ClosedLoop(nsym, pulse, ppm, phase, 0, noise=noise, cycles=cycles, coefficients=presets,
                                  agc_exit=False)
    if reset_agc or pulse in SHARP:
        loop.regs[reg.CFG_AGC] = reg.CONFIG[reg.CFG_AGC][1]
    nominal = sweep_acq.set_start(loop, start)
    loop.run()
    edges = [edge for edge, _ in loop.agc_comparisons]
    differences = [difference for _, difference in loop.agc_comparisons]
    settled = int(np.median(loop.vga[edges[-len(edges) // 8:]]))
    result = dict(nsym=nsym, name=name, ppm=ppm, phase=phase, start=start, settled=settled, nominal=nominal,
                  swing=(min(differences[len(differences) // 2:]), max(differences[len(differences) // 2:])))
    tolerance = (loop.regs[reg.CFG_AGC] >> 20) & 0xF
    for rule, find in RULES.items():
        exit_index = find(differences, tolerance)
        result[rule] = exit_index
        result[rule + "_code"] = int(loop.vga[edges[exit_index]]) if exit_index >= 0 else -1
        result[rule + "_least"] = next((t for t in range(16) if find(differences, t) >= 0), 16)
    return result


def main(argv=None):
    parser = argparse.ArgumentParser()
    parser.add_argument("--nsym", type=int, nargs="+", default=[128, 16])
    parser.add_argument("--channel", nargs="+", default=["gauss45", "gauss50", "08db", "14db", "20db", "detuned"])
    parser.add_argument("--ppm", type=float, nargs="+", default=[-200.0, 0.0, 200.0])
    parser.add_argument("--phases", type=int, default=4)
    parser.add_argument("--start", nargs="+", choices=sorted(STARTS), default=["nominal"])
    parser.add_argument("--frames", type=int, default=600, help="AGC frames per run")
    parser.add_argument("--reset-agc", action="store_true",
                        help="reset CFG_AGC on every channel, not only the sharp ones")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--verbose", action="store_true")
    args = parser.parse_args(argv)

    phases = [-0.5 + k / args.phases for k in range(args.phases)]
    jobs = [(nsym, name, ppm, phase, start, args.frames, args.reset_agc)
            for nsym in args.nsym for start in args.start for name in args.channel for ppm in args.ppm
            for phase in phases]
    with multiprocessing.Pool(args.jobs) as pool:
        results = pool.map(one, jobs, chunksize=1)

    failures = 0
    print("frames to exit at the programmed AGC_TOL (worst, -1 = none in %d frames), least AGC_TOL that exits,"
          " VGA code at exit against the settled code and against the code of nominal amplitude" % args.frames)
    for nsym in args.nsym:
        for start in args.start:
            for name in args.channel:
                for ppm in args.ppm:
                    point = (nsym, start, name, ppm)
                    rows = [r for r in results if (r["nsym"], r["start"], r["name"], r["ppm"]) == point]
                    text = []
                    for rule in RULES:
                        exits = [r[rule] for r in rows]
                        worst = -1 if min(exits) < 0 else max(exits) + 1
                        done = [r for r in rows if r[rule] >= 0]
                        offset = max(abs(r[rule + "_code"] - r["settled"]) for r in done) if done else -1
                        band = max(abs(r[rule + "_code"] - r["nominal"]) for r in done) if done else -1
                        text.append("%s %4d least %2d code %2d/%2d" % (
                            rule, worst, max(r[rule + "_least"] for r in rows), offset, band))
                    failures += min(r["model"] for r in rows) < 0
                    swing = (min(r["swing"][0] for r in rows), max(r["swing"][1] for r in rows))
                    print("NSYM %3d %-7s %-8s %+4.0f ppm: %s, count - target %+d..%+d" % (
                        nsym, start, name, ppm, ", ".join(text), *swing))
                    if args.verbose:
                        for r in rows:
                            print("    phase %+.3f %s, settled code %d" % (
                                r["phase"], ", ".join("%s %d" % (rule, r[rule]) for rule in RULES), r["settled"]))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
