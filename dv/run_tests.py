#!/usr/bin/env python3
"""Runs the model self-checks, the header check, the unit benches and the top-level tests."""
import argparse
import concurrent.futures
import hashlib
import json
import os
import re
import subprocess
import sys
import threading

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), ".."))
KNOWN = os.path.join(ROOT, "dv", "tests", "known_failures.txt")
COVERAGE_STAMP = "coverage.stamp"
MAIN_NSYM = 16
ADCCAL_PREFIX = "adccal."


def known_failures():
    """name: (text that the failure line must contain, reason)"""
    known = {}
    with open(KNOWN) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = [field.strip() for field in line.split(" | ")]
            if len(fields) != 3 or not all(fields):
                raise SystemExit("%s:%d: expected name | failure text | reason" % (KNOWN, number))
            known[fields[0]] = (fields[1], fields[2])
    return known


def listed_text(text):
    """Pattern of a listed failure text, in which * stands for any text."""
    return re.compile(".*".join(re.escape(part) for part in text.split("*")))


def top_test_names():
    with open(os.path.join(ROOT, "dv", "tests", "cases", "top_tests.txt")) as handle:
        return {line.split()[0] for line in handle if line.strip() and not line.startswith("#")}


def all_test_names():
    """Every name that a result line of this runner can carry."""
    sys.path.insert(0, os.path.join(ROOT, "dv", "unit"))
    import run_unit
    with open(os.path.join(ROOT, "dv", "tests", "cases", "adccal_tests.txt")) as handle:
        adccal = {ADCCAL_PREFIX + line.split()[0] for line in handle if line.strip() and not line.startswith("#")}
    unit = {"%s@NSYM=%d" % (name, nsym) for name, _, nsym in run_unit.CASES}
    return top_test_names() | adccal | unit


def tree_digest():
    """Digest of rtl/ and dv/, which decide both the verdicts and the coverage data."""
    digest = hashlib.sha256()
    for folder in ("rtl", "dv"):
        for base, folders, files in os.walk(os.path.join(ROOT, folder)):
            folders[:] = sorted(name for name in folders if name != "__pycache__")
            for name in sorted(files):
                path = os.path.join(base, name)
                digest.update(os.path.relpath(path, ROOT).encode() + b"\0")
                with open(path, "rb") as handle:
                    digest.update(handle.read())
    return digest.hexdigest()


def coverage_stamp(digest):
    """What a coverage report needs to know of the run that left the data."""
    sys.path.insert(0, os.path.join(ROOT, "dv", "unit"))
    import run_unit
    with open(os.path.join(ROOT, "dv", "tests", "cases", "top_tests.txt")) as handle:
        main = [fields[0] for fields in (line.split() for line in handle)
                if len(fields) >= 3 and not fields[0].startswith("#") and fields[1] == "main"]
    unit = ["%s@%d" % (case[0], case[2]) for case in run_unit.CASES]
    return dict(digest=digest, nsym=MAIN_NSYM, top=main, unit=unit, adccal=adccal_main_tests())


def adccal_main_tests():
    with open(os.path.join(ROOT, "dv", "tests", "cases", "adccal_tests.txt")) as handle:
        return [fields[0] for fields in (line.split() for line in handle)
                if len(fields) >= 4 and not fields[0].startswith("#") and fields[1] == "main"]


def unit_groups(jobs):
    """Unit case names split by bench, one group per process."""
    sys.path.insert(0, os.path.join(ROOT, "dv", "unit"))
    import run_unit
    if jobs < 6:
        return [[]]
    groups = {}
    for name, bench, _ in run_unit.CASES:
        if name not in groups.setdefault(bench, []):
            groups[bench].append(name)
    return list(groups.values())


def suites(args):
    """Each suite is (name, commands); a suite prints PASS/FAIL lines per test.

    The commands of one suite run side by side and share its log.
    """
    python = sys.executable
    # The coverage build of the unit benches comes from the coverage runner,
    # which adds the coverage options to the unit runner's flags.
    if args.coverage:
        unit = [python, "dv/coverage/run_coverage.py", "--unit-runner"]
    else:
        unit = [python, "dv/unit/run_unit.py"]
    unit += ["--build", os.path.join(args.build, "unit"), "--rtl", args.rtl]
    # The main suite runs at NSYM = 16, because the full-size testbench takes
    # about a quarter of an hour to build; the target measurements run at 128.
    top = [python, "dv/tests/run_top.py", "--build", os.path.join(args.build, "top"), "--rtl", args.rtl,
           "--jobs", str(args.jobs), "--nsym", str(MAIN_NSYM)]
    if args.coverage:
        top.append("--coverage")
    # erx_adccal alone, and beside a lane on one ADC model at NSYM = 16
    adccal = [python, "dv/tests/run_adccal.py", "--build", os.path.join(args.build, "adccal"), "--rtl", args.rtl,
              "--jobs", str(args.jobs)]
    if args.coverage:
        adccal.append("--coverage")
    if args.only:
        if args.only.startswith(ADCCAL_PREFIX):
            return [("adccal", [adccal + [args.only[len(ADCCAL_PREFIX):]]])]
        if args.only in top_test_names():
            return [("top", [top + [args.only]])]
        return [("unit", [unit + ["--only", args.only, "--quiet"]])]
    cosim = [python, "dv/tests/run_top.py", "--build", os.path.join(args.build, "top_cosim"), "--rtl", args.rtl,
             "--jobs", str(args.jobs), "--nsym", str(MAIN_NSYM), "--extra", "dv/tb/erx_adccal_cosim.f"]
    listed = [
        ("model", [[python, "dv/model/test_model.py"]]),
        ("header", [[python, "dv/tests/check_header.py"], [python, "dv/tests/check_adccal_header.py"]]),
        ("unit", [unit + [option for name in group for option in ("--only", name)]
                  for group in unit_groups(args.jobs)]),
        ("top", [top]),
        # one build each, so the long runs join the main ones
        ("adccal", [adccal + (["--long"] if args.long else [])]),
        ("cosim", [cosim + ["adccal_snr_smoke"] + (["adccal_snr_14db"] if args.long else [])]),
    ]
    if args.long:
        listed.append(("targets", [[python, "dv/tests/run_top.py", "--build", os.path.join(args.build, "top128"),
                                    "--jobs", str(args.jobs), "--nsym", "128", "--long-only"]]))
    return listed


RESULT = re.compile(r"^(PASS|FAIL)\s+([\w.-]+)(\s+NSYM=\d+)?", re.I)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "test"))
    parser.add_argument("--only", help="one test name, for the mutant runs (adccal.NAME for the calibration block)")
    parser.add_argument("--long", action="store_true", help="add the long target measurements")
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2)))
    parser.add_argument("--quiet", action="store_true")
    parser.add_argument("--rtl", default=os.path.join(ROOT, "rtl"), help="RTL folder with erx_lane.f")
    parser.add_argument("--coverage", action="store_true",
                        help="build with coverage and leave the data for make coverage")
    args = parser.parse_args()
    args.build = os.path.abspath(args.build)
    args.rtl = os.path.abspath(args.rtl)
    os.makedirs(args.build, exist_ok=True)
    known = known_failures()

    # The stamp goes first, so data of an older tree is never taken for this one.
    stamp = os.path.join(args.build, COVERAGE_STAMP)
    if os.path.exists(stamp):
        os.remove(stamp)
    digest = tree_digest() if args.coverage and not args.only else None

    results = {}
    state = dict(build_error=False)
    lock = threading.Lock()

    def run_command(command, log):
        with open(log, "w") as handle:
            return subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT).returncode

    def run_suite(suite):
        name, commands = suite
        log = os.path.join(args.build, name + ".log")
        if len(commands) == 1:
            codes = [run_command(commands[0], log)]
        else:
            parts = ["%s.%d.log" % (log[:-4], index) for index in range(len(commands))]
            with concurrent.futures.ThreadPoolExecutor(max_workers=len(commands)) as pool:
                codes = list(pool.map(run_command, commands, parts))
            with open(log, "w") as handle:
                for part in parts:
                    with open(part) as source:
                        handle.write(source.read())
                    os.remove(part)
        returncode = 2 if 2 in codes else max(codes, key=abs)
        with open(log) as handle:
            text = handle.read()
        with lock:
            seen = 0
            for line in text.splitlines():
                match = RESULT.match(line)
                if match:
                    seen += 1
                    key = match.group(2) + (match.group(3) or "").replace(" ", "@")
                    results[key] = (match.group(1).upper() == "PASS", line)
                    if not args.quiet:
                        print(line, flush=True)
            if returncode == 2 or "build failed" in text:
                state["build_error"] = True
            if seen == 0 and not args.only:
                # a suite without per-test lines counts as one test, judged by its exit code
                ok = returncode == 0
                results[name] = (ok, f"{'PASS' if ok else 'FAIL'} {name}: exit {returncode}, see {log}")
                if not args.quiet:
                    print(results[name][1], flush=True)
            elif returncode not in (0, 1, 2):
                results[name] = (False, f"FAIL {name}: suite exit {returncode}, see {log}")

    # With 4 jobs or more the suites run side by side.
    listed = suites(args)
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(listed) if args.jobs >= 4 else 1) as pool:
        list(pool.map(run_suite, listed))
    build_error = state["build_error"]

    if digest and not build_error and tree_digest() == digest:
        with open(stamp, "w") as handle:
            json.dump(coverage_stamp(digest), handle, indent=1)

    if args.only and not results:
        print(f"unknown test {args.only}")
        return 2
    # A listed test is an expected failure only while it fails with its listed text.
    passed = sum(1 for ok, _ in results.values() if ok)
    expected = sorted(name for name, (ok, line) in results.items()
                      if not ok and name in known and listed_text(known[name][0]).search(line))
    failed = sorted(name for name, (ok, _) in results.items() if not ok and name not in expected)
    fixed = sorted(name for name, (ok, _) in results.items() if ok and name in known)
    for name in expected:
        print(f"known failure {name}: {known[name][1]}")
    for name in failed:
        if name in known:
            print(f"{name} fails, but not with its listed text \"{known[name][0]}\"")
    for name in fixed:
        print(f"{name} is listed as a known failure but passed")
    print(f"{passed} passed, {len(failed) + len(expected)} failed")
    if args.only:
        if build_error:
            return 2
        return 0 if passed == len(results) else 1
    status = 0
    if failed:
        print("unexpected failures: " + " ".join(failed))
        status = 1
    # A pass on these fixed seeds is a real change, so the list and the known
    # issues must follow it before the suite passes again.
    if fixed:
        print("listed but passed: " + " ".join(fixed))
        status = 1
    stale = sorted(set(known) - all_test_names())
    if stale:
        print("listed in %s but no such test: %s" % (os.path.relpath(KNOWN, ROOT), " ".join(stale)))
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
