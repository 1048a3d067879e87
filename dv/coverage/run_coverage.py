#!/usr/bin/env python3
import argparse
import contextlib
import json
import os
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
OPTIONS = "dv/coverage/coverage.f"
sys.path[:0] = [os.path.join(ROOT, "dv"), os.path.join(ROOT, "dv", "tests"), os.path.join(ROOT, "dv", "unit")]

import run_adccal  # noqa: E402
import run_tests  # noqa: E402
import run_top  # noqa: E402
import run_unit  # noqa: E402


class Tee:

    def __init__(self, *streams):
        self.streams = streams

    def write(self, text):
        for stream in self.streams:
            stream.write(text)
            stream.flush()

    def flush(self):
        for stream in self.streams:
            stream.flush()


def unit_runner(argv):
    # run_unit.py takes no extra file list, so the options are added to its Verilator flags.
    run_unit.VERILATOR_FLAGS = run_unit.VERILATOR_FLAGS + ["-f", OPTIONS]
    sys.argv = ["run_unit.py"] + argv
    return run_unit.main()


def run_suite(name, main, argv, log):
    saved = sys.argv
    sys.argv = [name] + argv
    try:
        with open(log, "w") as handle, contextlib.redirect_stdout(Tee(sys.stdout, handle)):
            return main()
    finally:
        sys.argv = saved


def reusable(folder, nsym):
    """The data left by make test counts only for this tree, test list and size."""
    path = os.path.join(folder, run_tests.COVERAGE_STAMP)
    if not os.path.isfile(path):
        return False, "no coverage data of make test in %s" % folder
    with open(path) as handle:
        try:
            stamp = json.load(handle)
        except ValueError:
            return False, "unreadable %s" % path
    wanted = run_tests.coverage_stamp(run_tests.tree_digest())
    wanted["nsym"] = nsym
    for key in ("digest", "nsym", "top", "unit", "adccal"):
        if stamp.get(key) != wanted[key]:
            return False, "the coverage data in %s is of another %s" % (folder, "tree" if key == "digest" else key)
    return True, "coverage data of make test in %s" % folder


def main():
    if sys.argv[1:2] == ["--unit-runner"]:
        return unit_runner(sys.argv[2:])
    parser = argparse.ArgumentParser(description="Run the unit benches and the top-level suite with coverage.")
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "coverage"))
    parser.add_argument("--nsym", type=int, default=16)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--skip-unit", action="store_true")
    parser.add_argument("--skip-top", action="store_true")
    parser.add_argument("--skip-adccal", action="store_true")
    parser.add_argument("--reuse", help="build folder of make test, whose data is read if it is of this tree")
    parser.add_argument("--report", action="store_true", help="merge and check the data with report.py")
    parser.add_argument("tests", nargs="*", help="top-level test names (default: the main suite)")
    args = parser.parse_args()
    build = os.path.abspath(args.build)
    os.makedirs(build, exist_ok=True)

    data = build
    ok, reason = False, "a subset of the suite was asked for"
    if args.reuse and not (args.tests or args.skip_unit or args.skip_top or args.skip_adccal):
        ok, reason = reusable(os.path.abspath(args.reuse), args.nsym)
    print("coverage: %s" % reason, flush=True)
    status = 0
    if ok:
        data = os.path.abspath(args.reuse)
    else:
        # unit benches, with their own runner's build and cases
        if not args.skip_unit:
            run_unit.VERILATOR_FLAGS = run_unit.VERILATOR_FLAGS + ["-f", OPTIONS]
            unit_argv = ["--build", os.path.join(build, "unit"), "--quiet"]
            status |= run_suite("run_unit.py", run_unit.main, unit_argv, os.path.join(build, "unit.log")) or 0

        # top-level suite
        if not args.skip_top:
            top_argv = ["--build", os.path.join(build, "top"), "--coverage", "--nsym", str(args.nsym),
                        "--jobs", str(args.jobs)] + args.tests
            status |= run_suite("run_top.py", run_top.main, top_argv, os.path.join(build, "top.log")) or 0

        # erx_adccal main suite, with the calibration block's own figures
        if not args.skip_adccal and not args.tests:
            adccal_argv = ["--build", os.path.join(build, "adccal"), "--coverage", "--jobs", str(args.jobs)]
            status |= run_suite("run_adccal.py", run_adccal.main, adccal_argv, os.path.join(build, "adccal.log")) or 0
    if not args.report:
        return 1 if status else 0

    # The verdict is the report's: a test that failed is left out of the data there.
    report = subprocess.run([sys.executable, os.path.join(ROOT, "dv", "coverage", "report.py"), "--build", data],
                            cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    with open(os.path.join(build, "report.txt"), "w") as handle:
        handle.write(report.stdout)
    print(report.stdout, end="", flush=True)
    return report.returncode


if __name__ == "__main__":
    sys.exit(main())
