#!/usr/bin/env python3
import argparse
import contextlib
import os
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
OPTIONS = "dv/coverage/coverage.f"
sys.path[:0] = [os.path.join(ROOT, "dv", "tests"), os.path.join(ROOT, "dv", "unit")]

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


# Every top-level simulation runs from the repository root, where they would all write the
# same coverage.dat, so each one is pointed at its own log folder.
run_top_one = run_top.run_one


def run_one_covered(binary, test, args):
    folder = os.path.join(args.build, "logs", test["name"])
    plusarg = "+verilator+coverage+file+" + os.path.join(folder, "coverage.dat")
    return run_top_one(binary, dict(test, plusargs=test["plusargs"] + [plusarg]), args)


def run_suite(name, main, argv, log):
    saved = sys.argv
    sys.argv = [name] + argv
    try:
        with open(log, "w") as handle, contextlib.redirect_stdout(Tee(sys.stdout, handle)):
            return main()
    finally:
        sys.argv = saved


def main():
    parser = argparse.ArgumentParser(description="Run the unit benches and the top-level suite with coverage.")
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "coverage"))
    parser.add_argument("--nsym", type=int, default=16)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--skip-unit", action="store_true")
    parser.add_argument("--skip-top", action="store_true")
    parser.add_argument("tests", nargs="*", help="top-level test names (default: the main suite)")
    args = parser.parse_args()
    build = os.path.abspath(args.build)
    os.makedirs(build, exist_ok=True)

    # unit benches, with their own runner's build and cases
    # run_unit.py takes no extra file list, so the options are added to its Verilator flags.
    status = 0
    if not args.skip_unit:
        run_unit.VERILATOR_FLAGS = run_unit.VERILATOR_FLAGS + ["-f", OPTIONS]
        unit_argv = ["--build", os.path.join(build, "unit"), "--quiet"]
        status |= run_suite("run_unit.py", run_unit.main, unit_argv, os.path.join(build, "unit.log")) or 0

    # top-level suite
    if not args.skip_top:
        run_top.run_one = run_one_covered
        top_argv = ["--build", os.path.join(build, "top"), "--extra", OPTIONS, "--nsym", str(args.nsym),
                    "--jobs", str(args.jobs)] + args.tests
        status |= run_suite("run_top.py", run_top.main, top_argv, os.path.join(build, "top.log")) or 0
    return 1 if status else 0


if __name__ == "__main__":
    sys.exit(main())
