#!/usr/bin/env python3
"""Runs the model self-checks, the header check, the unit benches and the top-level tests."""
import argparse
import os
import re
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), ".."))
KNOWN = os.path.join(ROOT, "dv", "tests", "known_failures.txt")


def known_failures():
    known = {}
    with open(KNOWN) as handle:
        for line in handle:
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def top_test_names():
    with open(os.path.join(ROOT, "dv", "tests", "cases", "top_tests.txt")) as handle:
        return {line.split()[0] for line in handle if line.strip() and not line.startswith("#")}


def suites(args):
    """Each suite is (name, command); a suite prints PASS/FAIL lines per test."""
    python = sys.executable
    unit = [python, "dv/unit/run_unit.py", "--build", os.path.join(args.build, "unit")]
    # The main suite runs at NSYM = 16, because the full-size testbench takes
    # about a quarter of an hour to build; the target measurements run at 128.
    top = [python, "dv/tests/run_top.py", "--build", os.path.join(args.build, "top16"),
           "--jobs", str(args.jobs), "--nsym", "16"]
    if args.only:
        if args.only in top_test_names():
            return [("top", top + [args.only])]
        return [("unit", unit + ["--only", args.only, "--quiet"])]
    listed = [
        ("model", [python, "dv/model/test_model.py"]),
        ("header", [python, "dv/tests/check_header.py"]),
        ("unit", unit),
        ("top", top),
    ]
    if args.long:
        listed.append(("targets", [python, "dv/tests/run_top.py", "--build", os.path.join(args.build, "top128"),
                                   "--jobs", str(args.jobs), "--nsym", "128", "--long-only"]))
    return listed


RESULT = re.compile(r"^(PASS|FAIL)\s+([\w.-]+)(\s+NSYM=\d+)?", re.I)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "test"))
    parser.add_argument("--only", help="one test name, for the mutant runs")
    parser.add_argument("--long", action="store_true", help="add the long target measurements")
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2)))
    parser.add_argument("--quiet", action="store_true")
    args = parser.parse_args()
    args.build = os.path.abspath(args.build)
    os.makedirs(args.build, exist_ok=True)
    known = known_failures()

    results = {}
    build_error = False
    for name, command in suites(args):
        log = os.path.join(args.build, name + ".log")
        with open(log, "w") as handle:
            process = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
        with open(log) as handle:
            text = handle.read()
        seen = 0
        for line in text.splitlines():
            match = RESULT.match(line)
            if match:
                seen += 1
                key = match.group(2) + (match.group(3) or "").replace(" ", "@")
                results[key] = (match.group(1).upper() == "PASS", line)
                if not args.quiet:
                    print(line, flush=True)
        if process.returncode == 2 or "build failed" in text:
            build_error = True
        if seen == 0 and not args.only:
            # a suite without per-test lines counts as one test, judged by its exit code
            ok = process.returncode == 0
            results[name] = (ok, f"{'PASS' if ok else 'FAIL'} {name}: exit {process.returncode}, see {log}")
            if not args.quiet:
                print(results[name][1], flush=True)
        elif process.returncode not in (0, 1, 2):
            results[name] = (False, f"FAIL {name}: suite exit {process.returncode}, see {log}")

    if args.only and not results:
        print(f"unknown test {args.only}")
        return 2
    passed = sum(1 for ok, _ in results.values() if ok)
    expected = [name for name, (ok, _) in results.items() if not ok and name in known]
    failed = [name for name, (ok, _) in results.items() if not ok and name not in known]
    for name in expected:
        print(f"known failure {name}: {known[name]}")
    for name in sorted(set(known) & {n for n, (ok, _) in results.items() if ok}):
        print(f"note: {name} is listed as a known failure but passed")
    print(f"{passed} passed, {len(failed) + len(expected)} failed")
    if args.only:
        if build_error:
            return 2
        return 0 if passed == len(results) else 1
    if failed:
        print("unexpected failures: " + " ".join(sorted(failed)))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
