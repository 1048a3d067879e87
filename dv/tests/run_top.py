#!/usr/bin/env python3
import argparse
import concurrent.futures
import glob
import os
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TB_FILES = ["dv/tb/erx_tb_apb_if.sv", "dv/tb/erx_tb_pkg.sv", "dv/tb/erx_tb_apb.sv", "dv/tb/erx_tb_trace.sv",
            "dv/tb/erx_lane_tb.sv"]
TEST_LIST = "dv/tests/cases/top_tests.txt"
FILE_LIST = "rtl/erx_lane.f"
LIGHT_STREAMS = "out,loop,acq,bank,apb"
COVERAGE_OPTIONS = "dv/coverage/coverage.f"


def read_tests(path):
    tests = []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            tests.append(dict(name=fields[0], suite=fields[1], test=fields[2], plusargs=fields[3:]))
    return tests


def rtl_sources(rtl):
    # Entries of the file list are taken from the RTL folder given, so a
    # mutated copy of rtl/ is built instead of the original. An absolute
    # entry is taken as it stands.
    sources = []
    includes = []
    parent = os.path.dirname(rtl)
    with open(os.path.join(rtl, "erx_lane.f")) as handle:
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


def first_failure(text, returncode):
    """The error count and first error of a failed simulation log."""
    errors = [l for l in text.splitlines() if l.startswith(("ERROR", "%Error", "%Fatal"))]
    if errors:
        return "%d %s: %s" % (len(errors), "error" if len(errors) == 1 else "errors", errors[0])
    summary = [l for l in text.splitlines() if l.startswith("TEST FAILED")]
    return summary[0] if summary else "exit %d" % returncode


def build(args):
    binary = os.path.join(args.build, "obj", "erx_lane_tb")
    if args.no_build:
        return binary, None
    if not os.path.isfile(os.path.join(args.rtl, "erx_lane.f")):
        return None, "no RTL file list %s" % os.path.join(args.rtl, "erx_lane.f")
    verilator = shutil.which("verilator", path="/usr/local/bin:" + os.environ.get("PATH", ""))
    if verilator is None:
        return None, "verilator not found"
    sources, includes = rtl_sources(args.rtl)
    command = [verilator, "--binary", "--timing", "--assert", "--timescale", "1ps/1ps",
               "--x-assign", "unique", "--x-initial", "unique", "-Wno-fatal", "-Wno-lint", "-Wno-style",
               "-j", str(args.build_jobs), "--top-module", "erx_lane_tb", "-GNSYM=%d" % args.nsym, "-Idv/tb",
               "--Mdir", os.path.join(args.build, "obj"), "-o", "erx_lane_tb"]
    # One C++ file per model file, whatever the job count, so that a build
    # of a mutated copy compiles only the files its fault changed and takes
    # the rest from the compiler cache.
    command += ["--output-groups", "0"]

    # The test program becomes one coroutine of several MB, which gcc takes
    # minutes to optimize while the simulation spends little time in it. Fast
    # files over 4 MB are compiled without optimization, against the
    # unoptimized precompiled header.
    os.makedirs(args.build, exist_ok=True)
    large = os.path.join(args.build, "large_files.mk")
    with open(large, "w") as handle:
        handle.write("LARGE_FAST := $(patsubst %.cpp,%.o,$(shell find . -maxdepth 1 -name '*.cpp' "
                     "! -name '*Slow*' -size +4M -printf '%f\\n'))\n"
                     "$(LARGE_FAST): OPT_FAST :=\n"
                     "$(LARGE_FAST): VK_PCH_I_FAST = $(VK_PCH_I_SLOW)\n"
                     "$(LARGE_FAST): $(VK_PCH_H).slow.gch\n")
    command += ["-MAKEFLAGS", "-f", "-MAKEFLAGS", large]
    command += ["-I" + path for path in includes] + sources
    for extra in args.extra + ([COVERAGE_OPTIONS] if args.coverage else []):
        command += ["-f", extra]

    # bound checkers, modules before the binds
    if not args.no_sva:
        checkers = sorted(glob.glob(os.path.join(ROOT, "dv", "sva", "*.sv")))
        command += ["+define+ERX_SVA"] + [path for path in checkers if not path.endswith("_bind.sv")]
        command += [path for path in checkers if path.endswith("_bind.sv")]
    command += TB_FILES
    os.makedirs(args.build, exist_ok=True)
    log = os.path.join(args.build, "build.log")
    with open(log, "w") as handle:
        result = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    if result.returncode != 0 or not os.path.isfile(binary):
        return None, "build failed, see %s" % log
    return binary, None


def test_nsym(test, default):
    # +nsym=N in a test's line builds it at that size instead of --nsym
    for plusarg in test["plusargs"]:
        if plusarg.startswith("+nsym="):
            return int(plusarg[len("+nsym="):])
    return default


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

    # A failed run is compared as well, as far as its traces reach.
    matched, comparison, detail = compare_model(folder, test, args)
    if result.returncode != 0 or "TEST PASSED" not in text:
        failure = first_failure(text, result.returncode)
        return False, "simulation failed (%.0f s), %s, %s%s" % (
            elapsed, comparison, failure, "; " + detail if detail else "")
    if not matched:
        return False, "%s (sim %.0f s): %s" % (comparison, elapsed, detail)
    if test["test"].startswith("target_") or test["test"] == "snr_est":
        try:
            ok, text = measure_target(test, folder)
        except Exception as error:
            return False, "target measurement failed: %s" % error
        return ok, "sim %.0f s, model match, %s" % (elapsed, text)
    return True, "sim %.0f s, model match" % elapsed


def compare_model(folder, test, args):
    """(matched, outcome, first problem) of the bit-true model over the trace points."""
    compare = os.path.join(ROOT, "dv", "model", "compare.py")
    if not os.path.isfile(compare):
        return False, "model not compared", "dv/model/compare.py missing"
    command = [sys.executable, compare, folder]
    if "+trace_light" in test["plusargs"]:
        command += ["--streams", LIGHT_STREAMS]
    with open(os.path.join(folder, "compare.log"), "w") as handle:
        result = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT, timeout=args.timeout)
    with open(os.path.join(folder, "compare.log")) as handle:
        text = handle.read()
    if result.returncode == 0:
        return True, "model match", ""
    lines = [l for l in text.splitlines() if l.startswith(("MISMATCH", "ERROR", "Traceback"))]
    first = lines[0] if lines else "exit %d" % result.returncode
    return False, "model mismatch" if result.returncode == 1 else "model not compared", first


# TARGET MEASUREMENTS
def read_channel(folder, trace):
    import numpy as np
    from model.logs import hex_fields, read_columns
    rows = read_columns(os.path.join(folder, "chan.trc"), 5)
    blocks = np.array([int(r[0], 16) for r in rows])
    instants = np.array([int(r[4], 16) for r in rows], dtype=object)
    instants = np.array([(v - (1 << 64) if v >> 63 else v) / 2.0 ** 32 for v in instants], dtype=float)
    rows = read_columns(os.path.join(folder, "sym.trc"), 2)
    first = int(rows[0][0], 16)
    levels = hex_fields([r[1] for r in rows], 2, trace.nsym, False, "sym.trc").reshape(-1)
    return blocks, instants, first, levels


def bank_values(bank):
    # the levels with the two fraction bits that the expected levels use, and alpha
    import numpy as np
    signed = np.where(bank >= 1 << 15, bank - (1 << 16), bank)
    levels = (signed[..., 20:24] >> 5) / 4.0
    alpha = (bank[..., 19] >> 10) / 64.0
    return levels, alpha


def snr_figures(trace, folder, start, stop):
    """The lane's SNR register, the float figure of the lane's own taps and the
    float least-squares figure, over the ADC words start to stop."""
    import numpy as np
    from model import floating
    meta = trace.meta
    nsym = trace.nsym
    cursor = int(meta["main_cursor"])
    unit = int(meta["target_u"])
    bank = trace.stream("bank")["bank"]
    blocks, instants, first, levels = read_channel(folder, trace)
    instant = dict(zip(blocks.tolist(), instants.tolist()))
    samples = trace.stimulus().adc[start:stop].reshape(-1).astype(float)
    # symbols[i] is the main symbol of sample start * nsym + i - 10,
    # so the fit finds its delay near 10
    offset = int(round(instant[start] - start * nsym - 8)) + 10
    index = start * nsym + offset - first
    symbols = levels[index:index + len(samples)] * 2 - 3
    _, alpha = bank_values(bank[stop])

    # The reference keeps the lane's alignment of tap m to the main
    # cursor, found as the delay at which the lane's own taps work best.
    signed = np.where(bank[stop] >= 1 << 15, bank[stop] - (1 << 16), bank[stop])
    taps = (signed[:16] >> 6) / 128.0
    centre = floating.find_delay(samples, symbols)
    own = max((floating.evaluate_taps(samples, symbols, taps, cursor, unit, alpha, d)
               for d in range(max(1, centre - 3), centre + 4)), key=lambda e: e.snr_db)
    reference = floating.mmse_from_samples(samples, symbols, cursor, unit=unit, alpha=alpha, delay=own.delay)
    lane = int(meta["snr_register"]) / 16.0
    return lane, own.snr_db, reference.snr_db, alpha


def measure_snr_estimate(trace, folder):
    # The lane's SNR register against the float figure of the lane's own taps
    # over the blocks of the same measurement. The float least-squares figure
    # is printed as well.
    meta = trace.meta
    # sums of block b reach the monitor at b + 27, the estimate 3 cycles later
    start, stop = int(meta["snr_first"]) - 30, int(meta["snr_last"]) - 30
    lane, own, reference, _ = snr_figures(trace, folder, start, stop)
    text = "SNR lane %.2f dB, lane taps in float %.2f dB, float least squares %.2f dB over %d blocks" % (
        lane, own, reference, stop - start)
    return abs(lane - own) <= 0.5, text


def measure_target(test, folder):
    import numpy as np
    sys.path.insert(0, os.path.join(ROOT, "dv"))
    from model import floating
    from model.logs import Trace
    trace = Trace(folder)
    if test["test"] == "snr_est":
        return measure_snr_estimate(trace, folder)
    meta = trace.meta
    nsym = trace.nsym
    locked = int(meta["locked_cycle"])
    cursor = int(meta["main_cursor"])
    unit = int(meta["target_u"])
    bank = trace.stream("bank")["bank"]
    blocks, instants, first, levels = read_channel(folder, trace)
    instant = dict(zip(blocks.tolist(), instants.tolist()))
    cycles = len(bank)

    if test["test"] == "target_snr":
        start, stop = max(locked, cycles - 10000), cycles - 2
        lane, own, reference, alpha = snr_figures(trace, folder, start, stop)
        text = "SNR lane %.2f dB, float MMSE %.2f dB, lane taps in float %.2f dB (alpha %.3f)" % (
            lane, reference, own, alpha)
        return abs(lane - reference) <= 0.5, text

    if test["test"] == "target_ser":
        y = trace.stream("y")
        mlse = trace.stream("mlse")
        first_block, last_block = locked + 500, cycles - 30
        count = last_block - first_block
        values = y["y"][first_block + 5:last_block + 5].reshape(-1).astype(float)
        decided = mlse["d"][first_block + 25:last_block + 25].reshape(-1)
        valid = np.repeat(mlse["valid"][first_block + 25:last_block + 25].astype(bool), nsym)
        position = (np.arange(first_block, last_block)[:, None] + 25) * nsym + np.arange(nsym)[None, :]
        sent = levels[position.reshape(-1) - int(meta["sink_delay"]) - first]
        level_values, alpha = bank_values(bank[(first_block + last_block) // 2])
        reference = floating.viterbi(values, level_values.astype(float), alpha)
        lane_ser = np.mean(decided[valid] != sent[valid])
        float_ser = np.mean(reference[valid] != sent[valid])
        text = "SER lane %.3g, float Viterbi %.3g over %d symbols" % (lane_ser, float_ser, int(valid.sum()))
        if count * nsym < 2000000 or not 1e-4 <= float_ser <= 1e-3:
            return False, text + ", outside the measurement conditions"
        return lane_ser <= 1.25 * float_ser, text

    if test["test"] == "target_jitter":
        loop = trace.stream("loop")
        out = trace.stream("out")
        settled = max(locked, int(meta.get("settled_cycle", locked)))
        track = [c for c in range(settled + 1000, cycles) if loop["state"][c] == 6 and c in instant]
        pulse = floating.read_pulse(os.path.join(ROOT, "dv", "tests", "cases", "pulse_%s.txt" % meta["pulse"]))
        gain = float(meta["gain"]) * 10 ** ((np.median(out["vga_code"][track]) - 32) * 0.25 / 20)
        noise = float(meta["noise"]) ** 2 + 1.0 / (12 * gain * gain)
        _, best = floating.phase_sweep(pulse, noise, cursor)
        phase = np.array([instant[c] * 128 for c in track])
        error = floating.phase_error_ui(phase % 128, best)
        rms = float(np.sqrt(np.mean(error ** 2)))
        text = "phase error rms %.4f UI against the optimum %d/128 over %d TRACK cycles" % (rms, best, len(track))
        return len(track) > 1000 and rms <= 0.03, text
    return True, ""


def main():
    parser = argparse.ArgumentParser(description="Build the lane testbench and run the top-level tests.")
    parser.add_argument("tests", nargs="*", help="test names (default: the main suite)")
    parser.add_argument("--only", help="one test name")
    parser.add_argument("--rtl", default=os.path.join(ROOT, "rtl"), help="RTL folder with erx_lane.f")
    parser.add_argument("--long", action="store_true", help="also run the long target tests")
    parser.add_argument("--long-only", action="store_true", help="run only the long target tests")
    parser.add_argument("--nsym", type=int, default=128)
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "top"))
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--no-build", action="store_true")
    parser.add_argument("--extra", action="append", default=[], help="extra Verilator file list")
    parser.add_argument("--no-sva", action="store_true", help="leave out the bound checkers in dv/sva")
    parser.add_argument("--plusarg", action="append", default=[], help="extra plusarg for every test")
    parser.add_argument("--coverage", action="store_true", help="build with line and cover-point coverage")
    parser.add_argument("--build-jobs", type=int, help="Verilator jobs (default: --jobs, at least 2)")
    parser.add_argument("--build-only", action="store_true", help="build the testbench and run no test")
    args = parser.parse_args()
    if args.build_jobs is None:
        args.build_jobs = max(2, args.jobs)
    args.build = os.path.abspath(args.build)
    args.rtl = os.path.abspath(args.rtl)
    if args.only:
        args.tests = [args.only]

    tests = read_tests(os.path.join(ROOT, TEST_LIST))
    if args.tests:
        known = {t["name"] for t in tests}
        unknown = [name for name in args.tests if name not in known]
        if unknown and args.only:
            print("0 passed, 0 failed")
            return 0
        if unknown:
            print("unknown test %s" % ", ".join(unknown))
            print("0 passed, %d failed" % len(unknown))
            return 1
        tests = [t for t in tests if t["name"] in args.tests]
    elif args.long_only:
        tests = [t for t in tests if t["suite"] == "long"]
    elif not args.long:
        tests = [t for t in tests if t["suite"] == "main"]

    # One build per size, the main one in --build and the others beside it.
    # Every run logs into the main build's folder.
    sizes = sorted({test_nsym(test, args.nsym) for test in tests} or {args.nsym})
    binaries = {}
    problems = {}
    for nsym in sizes:
        size_args = argparse.Namespace(**vars(args))
        size_args.nsym = nsym
        if nsym != args.nsym:
            size_args.build = os.path.join(args.build, "nsym%d" % nsym)
        binaries[nsym], problems[nsym] = build(size_args)
    problem = next((p for p in problems.values() if p), None)
    if args.build_only:
        print("build failed: %s" % problem if problem else "built %s" % " ".join(binaries.values()))
        return 2 if problem else 0
    results = {}
    if problem:
        for test in tests:
            results[test["name"]] = (False, problem)
    else:
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            futures = {pool.submit(run_one, binaries[test_nsym(test, args.nsym)], test, args): test["name"]
                       for test in tests}
            for future in concurrent.futures.as_completed(futures):
                name = futures[future]
                try:
                    results[name] = future.result()
                except subprocess.TimeoutExpired:
                    results[name] = (False, "timed out after %d s" % args.timeout)
                print("%s %s: %s" % ("PASS" if results[name][0] else "FAIL", name, results[name][1]), flush=True)
    if problem:
        for test in tests:
            print("FAIL %s: %s" % (test["name"], problem))

    passed = sum(1 for ok, _ in results.values() if ok)
    print("%d passed, %d failed" % (passed, len(results) - passed))
    if problem:
        return 2
    return 0 if passed == len(results) and results else 1


if __name__ == "__main__":
    sys.exit(main())
