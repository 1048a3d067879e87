import argparse
import json
import multiprocessing
import os
import sys

import numpy as np

if __package__ in (None, ""):
    sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
    __package__ = "dv.model"

from . import closed_loop
from . import lane

TARGET = 8000
LOCK_WINDOW = 2000
SLIP_RANGE = 0.5  # UI of sampling phase after CDR_COARSE that counts as a slip
# the 20 dB channel behind the 14 dB channel's tap shape, a rough preset
DETUNED = ("20db", "14db", 16)
SETTINGS = ("window", "pull", "confirm", "smooth", "span", "repeat", "margin")
CENTRE_SETTINGS = ("slew", "passes", "tolerance")
# start code and the code of nominal amplitude, as in the agc_low and agc_high tests
STARTS = {"nominal": (32, 32), "low": (16, 54), "high": (48, 10)}
START_FRAMES = 3000  # AGC frames allowed before CDR_COARSE from a low or high start


def channel_presets(name):
    if name == "detuned":
        pulse, shape, alpha = DETUNED
    else:
        pulse, shape, alpha = name, name, 16
    return pulse, closed_loop.auto_presets(closed_loop.read_fixed(pulse), shape, alpha)


def set_start(loop, start):
    """Starts the VGA at the start's code with the amplitude that settles at its nominal code."""
    code, nominal = STARTS[start]
    loop.regs[closed_loop.reg.CFG_AGC] = loop.regs[closed_loop.reg.CFG_AGC] & ~(0x3F << 24) | code << 24
    loop.adc.amplitude = 10.0 ** ((32 - nominal) * 0.25 / 20.0)
    return nominal


def one(job):
    nsym, name, ppm, phase, sj_pp, settings, lext, centre, noise, reset_agc, start = job
    pulse, presets = channel_presets(name)
    cycles = 13000 if nsym == 128 else 24000
    if start != "nominal":
        cycles += START_FRAMES * lane.AGC_FRAME // nsym
    loop = closed_loop.ClosedLoop(nsym, pulse, ppm, phase, lext, noise=noise, sj_pp=sj_pp, cycles=cycles,
                                  coefficients=presets)
    if reset_agc:
        loop.regs[closed_loop.reg.CFG_AGC] = closed_loop.reg.CONFIG[closed_loop.reg.CFG_AGC][1]
    set_start(loop, start)
    loop.regs[closed_loop.reg.CFG_ACQ] = closed_loop.acq_register(nsym, **settings)
    loop.regs[closed_loop.reg.CFG_CENTRE] = closed_loop.centre_register(lext, **centre)
    loop.run()
    entry = loop.entry if loop.entry is not None else -1
    locked = closed_loop.lock_cycle(loop.phase_error, max(entry, 0), window=LOCK_WINDOW) if entry >= 0 else -1
    exit_cycle = loop.exit if loop.exit is not None else -1
    # a run that locked is judged even if it ends before entry + TARGET + LOCK_WINDOW
    short = entry < 0 or (locked < 0 and entry + TARGET + LOCK_WINDOW > len(loop.phase_error))

    # sampling phase after CDR_COARSE, and bursts the slip detector still flags
    slip = None
    bursts_after = 0
    if exit_cycle >= 0:
        after = loop.phase_error[exit_cycle:]
        slip = float(after.max() - after.min()) if len(after) else 0.0
        flags = loop.burst[exit_cycle:]
        bursts_after = int(np.count_nonzero(flags[1:] & ~flags[:-1]))

    # counts against the true offset, in bursts of one window
    window = 1 << ((loop.regs[closed_loop.reg.CFG_ACQ] & 7) + lane.ACQ_WIN_BASE)
    expected = window * ppm * 1e-6 * nsym
    confirms = [c for m in loop.measurements for c in m.get("confirms", [])]
    return dict(nsym=nsym, name=name, ppm=ppm, phase=phase, sj=sj_pp, lext=lext, entry=entry, exit=exit_cycle,
                lock=locked - entry if locked >= 0 and entry >= 0 else -1, short=short, slip=slip,
                bursts_after=bursts_after, expected=expected,
                counts=[m["bursts"] for m in loop.measurements],
                centres=len(loop.centres),
                confirms="".join("P" if not (c["burst"] or c["errors"] > c["limit"]) else "B" if c["burst"] else "L"
                                 for c in confirms))


def late(r):
    return r["exit"] < 0 or r["exit"] - r["entry"] > TARGET


def failure(r):
    """Reasons a run fails: no lock or no exit from CDR_COARSE within TARGET of entry, or a slip after it."""
    reasons = []
    if r["short"]:
        reasons.append("run too short")
    if r["lock"] < 0 or r["lock"] > TARGET:
        reasons.append("lock %d" % r["lock"])
    if late(r):
        reasons.append("exit %d" % (r["exit"] - r["entry"] if r["exit"] >= 0 else -1))
    if r["slip"] is not None and r["slip"] > SLIP_RANGE:
        reasons.append("slips %.2f UI after exit" % r["slip"])
    return reasons


def main(argv=None):
    parser = argparse.ArgumentParser()
    parser.add_argument("--nsym", type=int, nargs="+", default=[128, 16])
    parser.add_argument("--channel", nargs="+", default=["08db", "14db", "20db", "detuned"])
    parser.add_argument("--ppm", type=float, nargs="+", default=[float(p) for p in range(-200, 201, 25)])
    parser.add_argument("--phases", type=int, default=8)
    parser.add_argument("--sj", type=float, nargs="+", default=[0.0],
                        help="sinusoidal jitter at 1 MHz, UI peak to peak")
    parser.add_argument("--lext", type=int, nargs="+", default=[0, 6])
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--noise", type=float, default=0.01, help="channel noise, level units rms")
    parser.add_argument("--reset-agc", action="store_true", help="CFG_AGC at its reset value")
    parser.add_argument("--start", choices=sorted(STARTS), default="nominal", help="VGA start, as in agc_high")
    for name in SETTINGS:
        parser.add_argument("--" + name, type=int, default=None, help="ACQ_%s" % name.upper())
    for name in CENTRE_SETTINGS:
        parser.add_argument("--" + name, type=int, default=None, help="CFG_CENTRE field")
    parser.add_argument("--verbose", action="store_true", help="every run, not only the failing ones")
    parser.add_argument("--progress", action="store_true", help="one line per finished run on stderr")
    parser.add_argument("--json", help="write every run's figures to this file")
    args = parser.parse_args(argv)

    settings = {key: getattr(args, key) for key in SETTINGS if getattr(args, key) is not None}
    centre = {key: getattr(args, key) for key in CENTRE_SETTINGS if getattr(args, key) is not None}
    phases = [-0.5 + k / args.phases for k in range(args.phases)]
    jobs = [(nsym, name, ppm, phase, sj, settings, lext, centre, args.noise, args.reset_agc, args.start)
            for nsym in args.nsym for sj in args.sj for lext in args.lext for name in args.channel
            for ppm in args.ppm for phase in phases]
    results = []
    with multiprocessing.Pool(args.jobs) as pool:
        for r in pool.imap_unordered(one, jobs, chunksize=1):
            results.append(r)
            if args.progress:
                print("%d/%d NSYM %d %s %+.0f ppm phase %+.3f L_ext %d SJ %.2f: %s" % (
                    len(results), len(jobs), r["nsym"], r["name"], r["ppm"], r["phase"], r["lext"], r["sj"],
                    ", ".join(failure(r)) or "pass"), file=sys.stderr, flush=True)
    results.sort(key=lambda r: (r["nsym"], r["sj"], r["lext"], r["name"], r["ppm"], r["phase"]))
    if args.json:
        with open(args.json, "w") as handle:
            json.dump(results, handle)

    failures = 0
    for nsym in args.nsym:
        print("NSYM %d, CFG_ACQ 0x%08X, CFG_CENTRE 0x%08X with L_EXT = L_ext" % (
            nsym, closed_loop.acq_register(nsym, **settings), closed_loop.centre_register(0, **centre)))
        for sj in args.sj:
            for lext in args.lext:
                print(" SJ %.2f UIpp, L_ext %d" % (sj, lext))
                for name in args.channel:
                    rows = [r for r in results if r["nsym"] == nsym and r["sj"] == sj and r["lext"] == lext
                            and r["name"] == name]
                    bad = [r for r in rows if failure(r)]
                    slips = [r for r in rows if r["slip"] is not None and r["slip"] > SLIP_RANGE]
                    locks = [r["lock"] for r in rows if r["lock"] >= 0]
                    print("  %-8s %d runs, %d fail (%d slip after CDR_COARSE), worst lock %d, median %d cycles "
                          "from CDR_COARSE entry, %d leave CDR_COARSE later than %d" % (
                              name, len(rows), len(bad), len(slips), max(locks) if locks else -1,
                              int(np.median(locks)) if locks else -1, sum(map(late, rows)), TARGET))
                    for r in rows if args.verbose else bad:
                        print("    %+5.0f ppm phase %+.3f: lock %d exit %d slip %s bursts after %d, N %s against "
                              "%.1f, %d centres, confirms %s%s" % (
                                  r["ppm"], r["phase"], r["lock"], r["exit"] - r["entry"] if r["exit"] >= 0 else -1,
                                  "-" if r["slip"] is None else "%.2f" % r["slip"], r["bursts_after"], r["counts"],
                                  r["expected"], r["centres"], r["confirms"] or "-",
                                  ", " + ", ".join(failure(r)) if failure(r) else ""))
                    failures += len(bad)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
