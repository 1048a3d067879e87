#!/usr/bin/env python3
import argparse
import glob
import os
import shutil
import subprocess
import sys
import time
import zlib

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

VERILATOR_FLAGS = ["--binary", "--timing", "--assert", "--timescale", "1ns/1ps", "--x-assign", "unique",
                   "--x-initial", "unique", "-Wno-fatal", "-Wno-lint", "-Wno-style", "-j", "2"]

# The FFE and MLSE benches run for seconds, so their C++ is compiled without
# optimization, which halves the build. The CDR sweep needs the optimizer.
NO_OPTIMIZE = ["-MAKEFLAGS", "OPT_FAST=-O0", "-MAKEFLAGS", "OPT_SLOW=-O0", "-MAKEFLAGS", "OPT_GLOBAL=-O0"]

BENCHES = {
    "ffe": dict(top="erx_ffe_tb", source="dv/unit/ffe/erx_ffe_tb.sv", generator="dv/unit/ffe/gen_ffe.py",
                bind="dv/sva/erx_ffe_bind.sv", flags=NO_OPTIMIZE),
    "mlse": dict(top="erx_mlse_tb", source="dv/unit/mlse/erx_mlse_tb.sv", generator="dv/unit/mlse/gen_mlse.py",
                 bind="dv/sva/erx_mlse_bind.sv", flags=NO_OPTIMIZE),
    "cdr": dict(top="erx_cdr_tb", source="dv/unit/cdr/erx_cdr_tb.sv", generator="dv/unit/cdr/gen_cdr.py",
                bind="dv/sva/erx_cdr_bind.sv", flags=[]),
}

# name, bench, NSYM
CASES = [
    ("ffe_cursor", "ffe", 16),
    ("ffe_cursor", "ffe", 4),
    ("ffe_sat", "ffe", 16),
    ("ffe_sat", "ffe", 4),
    ("ffe_slicer", "ffe", 16),
    ("ffe_slicer", "ffe", 4),
    ("ffe_gaps", "ffe", 16),
    ("ffe_gaps", "ffe", 4),
    ("ffe_cursor", "ffe", 128),
    ("mlse_random", "mlse", 16),
    ("mlse_random", "mlse", 4),
    ("mlse_alpha48", "mlse", 16),
    ("mlse_alpha48", "mlse", 4),
    ("mlse_gaps", "mlse", 16),
    ("mlse_gaps", "mlse", 4),
    ("ffe_gaps", "ffe", 8),
    ("mlse_random", "mlse", 8),
    ("mlse_gaps", "mlse", 8),
    ("cdr_pd", "cdr", 16),
    ("cdr_wrap", "cdr", 16),
    ("cdr_pd", "cdr", 128),
    ("cdr_sweep", "cdr", 128),
    ("cdr_sweep_track_x2", "cdr", 128),
]


def find_verilator():
    """Verilator from $VERILATOR or PATH, 5.x or later for --binary and --timing."""
    verilator = os.environ.get("VERILATOR") or shutil.which("verilator")
    if not verilator:
        return None, "verilator not found"
    try:
        version = subprocess.run([verilator, "--version"], capture_output=True, text=True).stdout.split()
        major = int(version[1].split(".")[0])
    except (OSError, IndexError, ValueError):
        return None, "cannot read the version of %s" % verilator
    if major < 5:
        return None, "%s is version %s, 5.x is needed" % (verilator, version[1])
    return verilator, None


def read_file_list(rtl):
    """Sources and include folders of DIR/erx_lane.f. Entries are taken
    relative to the folder that holds DIR, then to DIR itself, so a copy of
    rtl/ elsewhere is built from its own files."""
    listing = os.path.join(rtl, "erx_lane.f")
    if not os.path.isfile(listing):
        return None, None, "no file list %s" % listing
    bases = [os.path.dirname(os.path.abspath(rtl)), os.path.abspath(rtl)]

    def resolve(entry):
        for base in bases:
            path = os.path.join(base, entry)
            if os.path.exists(path):
                return path
        return None

    sources, includes = [], []
    with open(listing) as handle:
        for line in handle:
            entry = line.split("//")[0].strip()
            if not entry or entry.startswith("#"):
                continue
            if entry.startswith("+incdir+"):
                for folder in entry[len("+incdir+"):].split("+"):
                    path = resolve(folder)
                    if path is None:
                        return None, None, "include folder %s not found" % folder
                    includes.append(path)
            elif entry.startswith(("+", "-")):
                continue
            else:
                path = resolve(entry)
                if path is None:
                    return None, None, "source %s not found" % entry
                sources.append(path)
    if not sources:
        return None, None, "file list %s is empty" % listing
    return sources, includes, None


def build(bench, nsym, args, verilator, sources, includes):
    spec = BENCHES[bench]
    folder = os.path.join(args.build, "obj_%s_%d" % (bench, nsym))
    binary = os.path.join(folder, spec["top"])
    log = os.path.join(args.build, "build_%s_%d.log" % (bench, nsym))
    checkers = sorted(glob.glob(os.path.join(ROOT, "dv", "sva", "*_sva.sv")))
    command = [verilator] + VERILATOR_FLAGS + spec["flags"] + [
        "--top-module", spec["top"], "-GNSYM=%d" % nsym, "--Mdir", folder, "-o", spec["top"]]
    command += ["-I" + path for path in includes]
    command += sources + checkers + [os.path.join(ROOT, spec["bind"]), os.path.join(ROOT, spec["source"])]
    if os.path.isdir(folder):
        shutil.rmtree(folder)
    start = time.time()
    with open(log, "w") as handle:
        handle.write(" ".join(command) + "\n")
        handle.flush()
        result = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    elapsed = time.time() - start
    if result.returncode != 0 or not os.path.isfile(binary):
        return None, elapsed, log
    return binary, elapsed, log


def case_seed(name, nsym, base):
    return (base * 7919 + zlib.crc32(("%s/%d" % (name, nsym)).encode())) % 1000003


def tail(path, lines):
    try:
        with open(path) as handle:
            return handle.read().splitlines()[-lines:]
    except OSError:
        return []


def run_case(case, binary, args):
    name, bench, nsym = case
    spec = BENCHES[bench]
    folder = os.path.join(args.build, "%s_%d" % (name, nsym))
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    seed = case_seed(name, nsym, args.seed)
    log = os.path.join(folder, "sim.log")
    start = time.time()

    # vectors
    generate = [sys.executable, os.path.join(ROOT, spec["generator"]), name, "--nsym", str(nsym),
                "--seed", str(seed), "--out", folder]
    with open(log, "w") as handle:
        result = subprocess.run(generate, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    if result.returncode != 0:
        return False, "vector generator failed", time.time() - start, log
    plusargs_file = os.path.join(folder, "plusargs.txt")
    if not os.path.isfile(plusargs_file):
        return False, "vector generator wrote no plusargs.txt", time.time() - start, log
    with open(plusargs_file) as handle:
        plusargs = handle.read().split()

    # simulation, from random initial state on a fixed seed
    command = [binary, "+case=%s" % name] + plusargs + [
        "+verilator+rand+reset+2", "+verilator+seed+%d" % (seed % 65521 + 1)]
    with open(log, "a") as handle:
        try:
            result = subprocess.run(command, cwd=folder, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=args.timeout)
        except subprocess.TimeoutExpired:
            return False, "timed out after %d s" % args.timeout, time.time() - start, log
    elapsed = time.time() - start
    passed = any(line.startswith("PASS %s" % name) for line in tail(log, 400))
    if result.returncode != 0 or not passed:
        failures = [line for line in tail(log, 400) if line.startswith(("MISMATCH", "FAIL", "%Error"))]
        reason = failures[0] if failures else "simulation exit %d" % result.returncode
        return False, reason, elapsed, log
    summary = [line for line in tail(log, 400) if line.startswith("PASS")]
    return True, summary[-1][5 + len(name):].strip() if summary else "", elapsed, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rtl", default=os.path.join(ROOT, "rtl"))
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "unit"))
    parser.add_argument("--only", action="append", default=[],
                        help="case name, or name@NSYM, may be repeated")
    parser.add_argument("--quiet", action="store_true")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()
    args.rtl = os.path.abspath(args.rtl)
    args.build = os.path.abspath(args.build)
    os.makedirs(args.build, exist_ok=True)

    cases = CASES
    if args.only:
        cases = [case for case in CASES
                 if case[0] in args.only or "%s@%d" % (case[0], case[2]) in args.only]
        if not cases:
            print("run_unit: no case matches %s" % ", ".join(args.only))
            print("0 passed, 1 failed")
            return 1

    passed = failed = 0
    unbuilt = False
    verilator, problem = find_verilator()
    if problem is None:
        sources, includes, problem = read_file_list(args.rtl)

    binaries = {}
    for case in cases:
        name, bench, nsym = case
        label = "%s NSYM=%d" % (name, nsym)
        key = (bench, nsym)
        if problem is None and key not in binaries:
            if not args.quiet:
                print("build %s NSYM=%d" % (bench, nsym), flush=True)
            binary, elapsed, log = build(bench, nsym, args, verilator, sources, includes)
            binaries[key] = binary
            if binary is None:
                unbuilt = True
                print("build %s NSYM=%d failed after %.0f s, see %s" % (bench, nsym, elapsed, log), flush=True)
                if not args.quiet:
                    for line in tail(log, 12):
                        print("  " + line)
            elif not args.quiet:
                print("build %s NSYM=%d took %.0f s" % (bench, nsym, elapsed), flush=True)
        if problem is not None:
            failed += 1
            unbuilt = True
            print("FAIL %s: %s" % (label, problem), flush=True)
            continue
        if binaries[key] is None:
            failed += 1
            print("FAIL %s: bench did not build" % label, flush=True)
            continue
        ok, detail, elapsed, log = run_case(case, binaries[key], args)
        if not args.quiet:
            for line in tail(log, 400):
                if line.startswith("POINT"):
                    print("  " + line)
        if ok:
            passed += 1
            print("PASS %s %.1f s %s" % (label, elapsed, detail), flush=True)
        else:
            failed += 1
            print("FAIL %s %.1f s: %s" % (label, elapsed, detail), flush=True)
            if not args.quiet:
                print("  log %s" % log)
    print("%d passed, %d failed" % (passed, failed))
    if unbuilt:
        return 2
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
