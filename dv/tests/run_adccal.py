#!/usr/bin/env python3
import argparse
import concurrent.futures
import glob
import os
import shutil
import subprocess
import sys
import time

from run_top import first_failure

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TB_FILES = ["dv/tb/erx_tb_apb_if.sv", "dv/tb/erx_tb_pkg.sv", "dv/tb/erx_tb_apb.sv", "dv/tb/erx_adccal_tb.sv"]
TEST_LIST = "dv/tests/cases/adccal_tests.txt"
FILE_LIST = "erx_adccal.f"
COVERAGE_OPTIONS = "dv/coverage/coverage.f"


def read_tests(path):
    tests = []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            tests.append(dict(name=fields[0], suite=fields[1], nslice=int(fields[2]), group=int(fields[3]),
                              test=fields[4], plusargs=fields[5:]))
    return tests


def rtl_sources(rtl):
    sources = []
    includes = []
    parent = os.path.dirname(rtl)
    with open(os.path.join(rtl, FILE_LIST)) as handle:
        for line in handle:
            entry = line.split("//")[0].strip()
            if not entry or entry.startswith("#"):
                continue
            if entry.startswith("+incdir+"):
                for folder in entry[len("+incdir+"):].split("+"):
                    local = os.path.join(parent, folder)
                    includes.append(local if os.path.isdir(local) else os.path.join(ROOT, folder))
                continue
            name = entry[4:] if entry.startswith("rtl/") else entry
            local = os.path.join(rtl, name)
            sources.append(local if os.path.isfile(local) else os.path.join(ROOT, entry))
    return sources, includes or [os.path.join(rtl, "include")]


def build(args, nslice, group):
    folder = os.path.join(args.build, "nslice%d_g%d" % (nslice, group))
    binary = os.path.join(folder, "obj", "erx_adccal_tb")
    if args.no_build:
        return binary, None
    if not os.path.isfile(os.path.join(args.rtl, FILE_LIST)):
        return None, "no RTL file list %s" % os.path.join(args.rtl, FILE_LIST)
    verilator = shutil.which("verilator", path="/usr/local/bin:" + os.environ.get("PATH", ""))
    if verilator is None:
        return None, "verilator not found"
    sources, includes = rtl_sources(args.rtl)
    missing = [path for path in sources if not os.path.isfile(path)]
    if missing:
        return None, "RTL file missing: %s" % os.path.relpath(missing[0], ROOT)
    command = [verilator, "--binary", "--timing", "--assert", "--timescale", "1ps/1ps",
               "--x-assign", "unique", "--x-initial", "unique", "-Wno-fatal", "-Wno-lint", "-Wno-style",
               "-j", str(args.build_jobs), "--top-module", "erx_adccal_tb", "-GNSLICE=%d" % nslice, "-GG=%d" % group,
               "-Idv/tb",
               "--Mdir", os.path.join(folder, "obj"), "-o", "erx_adccal_tb"]
    # Small C++ files, each compiled alone, so that a mutated copy of one RTL
    # file recompiles only the few files its fault changed and takes the test
    # program and the rest from the compiler cache.
    command += ["--output-groups", "0", "--output-split", "3000", "--output-split-cfuncs", "3000"]
    command += ["-I" + path for path in includes] + sources
    # bound checkers of the block, modules before the binds
    checkers = sorted(glob.glob(os.path.join(ROOT, "dv", "sva", "erx_adccal*.sv")))
    if checkers and not args.no_sva:
        command += ["+define+ERX_SVA"] + [path for path in checkers if not path.endswith("_bind.sv")]
        command += [path for path in checkers if path.endswith("_bind.sv")]
    for extra in args.extra + ([COVERAGE_OPTIONS] if args.coverage else []):
        command += ["-f", extra]
    command += TB_FILES
    os.makedirs(folder, exist_ok=True)
    log = os.path.join(folder, "build.log")
    with open(log, "w") as handle:
        result = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    if result.returncode != 0 or not os.path.isfile(binary):
        return None, "build failed, see %s" % log
    return binary, None


def run_one(binary, test, args):
    folder = os.path.join(args.build, "logs", test["name"])
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    seed = args.seed + sum(ord(c) for c in test["name"])
    command = [binary, "+test=" + test["test"], "+seed=%d" % seed, "+trace=" + folder,
               "+verilator+rand+reset+2", "+verilator+seed+%d" % seed] + test["plusargs"] + args.plusarg
    # every run would write coverage.dat in the repository root otherwise
    if args.coverage:
        command.append("+verilator+coverage+file+" + os.path.join(folder, "coverage.dat"))
    start = time.time()
    with open(os.path.join(folder, "sim.log"), "w") as handle:
        result = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT, timeout=args.timeout)
    elapsed = time.time() - start
    with open(os.path.join(folder, "sim.log")) as handle:
        text = handle.read()
    figures = "; ".join(line[len("RESULT "):] for line in text.splitlines() if line.startswith("RESULT "))
    figures = (", " + figures) if figures else ""

    # A failed run is compared as well, as far as its traces reach.
    matched, comparison, detail = compare_model(folder, args)
    if result.returncode != 0 or "TEST PASSED" not in text:
        failure = first_failure(text, result.returncode)
        return False, "simulation failed (%.0f s), %s, %s%s%s" % (
            elapsed, comparison, failure, "; " + detail if detail else "", figures)
    if not matched:
        return False, "%s (sim %.0f s): %s%s" % (comparison, elapsed, detail, figures)
    return True, "sim %.0f s, model match%s" % (elapsed, figures)


def compare_model(folder, args):
    """(matched, outcome, first problem) of the bit-true model over the trace."""
    command = [sys.executable, os.path.join(ROOT, "dv", "model", "adccal.py"), folder,
               "--sweeps", os.path.join(folder, "sweeps.txt")]
    with open(os.path.join(folder, "compare.log"), "w") as handle:
        result = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT, timeout=args.timeout)
    with open(os.path.join(folder, "compare.log")) as handle:
        text = handle.read()
    if result.returncode == 0:
        return True, "model match", ""
    lines = [l for l in text.splitlines() if l.startswith(("MISMATCH", "ERROR", "Traceback"))]
    first = lines[0] if lines else "exit %d" % result.returncode
    return False, "model mismatch" if result.returncode == 1 else "model not compared", first


def main():
    parser = argparse.ArgumentParser(description="Build the erx_adccal testbench and run its tests.")
    parser.add_argument("tests", nargs="*", help="test names (default: the main suite)")
    parser.add_argument("--rtl", default=os.path.join(ROOT, "rtl"), help="RTL folder with erx_adccal.f")
    parser.add_argument("--long", action="store_true", help="also run the long target tests")
    parser.add_argument("--long-only", action="store_true", help="run only the long target tests")
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "adccal"))
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--no-build", action="store_true")
    parser.add_argument("--no-sva", action="store_true", help="leave out the bound checkers in dv/sva")
    parser.add_argument("--extra", action="append", default=[], help="extra Verilator file list")
    parser.add_argument("--plusarg", action="append", default=[], help="extra plusarg for every test")
    parser.add_argument("--coverage", action="store_true", help="build with line and cover-point coverage")
    parser.add_argument("--build-jobs", type=int, help="Verilator jobs (default: --jobs, at least 2)")
    args = parser.parse_args()
    if args.build_jobs is None:
        args.build_jobs = max(2, args.jobs)
    args.build = os.path.abspath(args.build)
    args.rtl = os.path.abspath(args.rtl)

    tests = read_tests(os.path.join(ROOT, TEST_LIST))
    if args.tests:
        unknown = [name for name in args.tests if name not in {t["name"] for t in tests}]
        if unknown:
            print("unknown test %s" % ", ".join(unknown))
            print("0 passed, %d failed" % len(unknown))
            return 1
        tests = [t for t in tests if t["name"] in args.tests]
    elif args.long_only:
        tests = [t for t in tests if t["suite"] == "long"]
    elif not args.long:
        tests = [t for t in tests if t["suite"] == "main"]

    binaries = {}
    for size in sorted({(t["nslice"], t["group"]) for t in tests}):
        binaries[size] = build(args, *size)
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {}
        for test in tests:
            binary, problem = binaries[(test["nslice"], test["group"])]
            if problem:
                results[test["name"]] = (False, problem)
                print("FAIL adccal.%s: %s" % (test["name"], problem), flush=True)
                continue
            futures[pool.submit(run_one, binary, test, args)] = test["name"]
        for future in concurrent.futures.as_completed(futures):
            name = futures[future]
            try:
                results[name] = future.result()
            except subprocess.TimeoutExpired:
                results[name] = (False, "timed out after %d s" % args.timeout)
            print("%s adccal.%s: %s" % ("PASS" if results[name][0] else "FAIL", name, results[name][1]), flush=True)
    passed = sum(1 for ok, _ in results.values() if ok)
    print("%d passed, %d failed" % (passed, len(results) - passed))
    if any(problem and "build failed" in problem for _, problem in binaries.values()):
        return 2
    return 0 if passed == len(results) and results else 1


if __name__ == "__main__":
    sys.exit(main())
