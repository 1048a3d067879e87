import argparse
import multiprocessing
import os
import sys

if __package__ in (None, ""):
    sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
    __package__ = "dv.model"

from . import closed_loop

TARGET = 8000


def one(job):
    nsym, pulse, ppm, phase, lext, settings, cycles = job
    loop = closed_loop.ClosedLoop(nsym, pulse, ppm, phase, lext, cycles=cycles)
    loop.regs.update(closed_loop.search_registers(nsym, **settings))
    loop.run()
    entry = loop.entry if loop.entry is not None else -1
    locked = closed_loop.lock_cycle(loop.phase_error, max(entry, 0)) if entry >= 0 else -1
    searches = len(loop.points)
    return dict(nsym=nsym, pulse=pulse, ppm=ppm, phase=phase, entry=entry, exit=loop.exit,
                lock=locked - entry if locked >= 0 else -1, start=locked, dwells=searches)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--nsym", type=int, nargs="+", default=[128, 16])
    parser.add_argument("--pulse", nargs="+", default=["08db", "14db", "20db"])
    parser.add_argument("--ppm", type=float, nargs="+", default=[float(p) for p in range(-200, 201, 25)])
    parser.add_argument("--phases", type=int, default=8)
    parser.add_argument("--lext", type=int, default=6)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--cycles", type=int, default=TARGET + 3000)
    parser.add_argument("--step", type=lambda text: int(text, 0), default=None, help="FS_STEP at NSYM = 128")
    parser.add_argument("--count", type=int, default=None)
    parser.add_argument("--dwell", type=int, default=None)
    parser.add_argument("--spread", dest="drift", type=int, default=None, help="FS_SPREAD")
    args = parser.parse_args()

    settings = {key: getattr(args, key) for key in ("step", "count", "dwell", "drift")
                if getattr(args, key) is not None}
    phases = [-0.5 + k / args.phases for k in range(args.phases)]
    jobs = [(nsym, pulse, ppm, phase, args.lext, settings, args.cycles)
            for nsym in args.nsym for pulse in args.pulse for ppm in args.ppm for phase in phases]
    with multiprocessing.Pool(min(args.jobs, 2)) as pool:
        results = pool.map(one, jobs, chunksize=1)

    failures = 0
    for nsym in args.nsym:
        for pulse in args.pulse:
            rows = [r for r in results if r["nsym"] == nsym and r["pulse"] == pulse]
            bad = [r for r in rows if r["lock"] < 0 or r["lock"] > TARGET]
            good = [r["lock"] for r in rows if r not in bad]
            worst_entry = max(good) if good else -1
            worst_start = max(r["start"] for r in rows if r not in bad) if good else -1
            print("NSYM %d %s: %d runs, %d fail, worst lock %d cycles from CDR_COARSE entry, %d from start"
                  % (nsym, pulse, len(rows), len(bad), worst_entry, worst_start))
            for r in bad:
                print("  fail ppm %+.0f phase %+.3f entry %d exit %s lock %d" % (
                    r["ppm"], r["phase"], r["entry"], r["exit"], r["lock"]))
            failures += len(bad)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
