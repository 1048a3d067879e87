#!/usr/bin/env python3
"""Applies each deliberate bug of dv/sva/planted.tsv to a copy of rtl/ and checks that its assertion fires.

A row whose test is adccal.NAME runs that test of the calibration block, the
others run a test of the lane.
"""
import argparse
import concurrent.futures
import os
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "sva", "planted.tsv")
COLUMNS = ("id", "file", "old", "new", "test", "assertion")
ADCCAL_PREFIX = "adccal."


def read_table():
    rows = []
    with open(TABLE) as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            fields = line.split("\t")
            if len(fields) != len(COLUMNS):
                sys.exit("planted: unparsed line %d of %s" % (number, TABLE))
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def run_row(row, args):
    work = os.path.join(args.build, row["id"])
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(work, "rtl"))

    # the old text must stand on exactly one line of the file
    target = os.path.join(work, row["file"])
    with open(target) as handle:
        lines = handle.read().split("\n")
    hits = [i for i, line in enumerate(lines) if line == row["old"]]
    if len(hits) != 1:
        return False, "old text found on %d lines of %s" % (len(hits), row["file"])
    lines[hits[0]] = row["new"]
    with open(target, "w") as handle:
        handle.write("\n".join(lines))

    if row["test"].startswith(ADCCAL_PREFIX):
        test = row["test"][len(ADCCAL_PREFIX):]
        folder = os.path.join(work, "adccal")
        command = [sys.executable, os.path.join(ROOT, "dv", "tests", "run_adccal.py"), "--rtl",
                   os.path.join(work, "rtl"), "--build", folder, "--jobs", "1", test]
    else:
        test = row["test"]
        folder = os.path.join(work, "top")
        command = [sys.executable, os.path.join(ROOT, "dv", "tests", "run_top.py"), "--rtl", os.path.join(work, "rtl"),
                   "--nsym", str(args.nsym), "--build", folder, "--jobs", "1", test]
    # Other checkers can fire at the same edge, so the run goes on past the first error.
    command += ["--plusarg=+verilator+error+limit+100000"]
    with open(os.path.join(work, "run.log"), "w") as handle:
        result = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    if result.returncode == 2:
        return False, "build failed, see %s" % os.path.join(work, "run.log")
    sim_log = os.path.join(folder, "logs", test, "sim.log")
    if not os.path.isfile(sim_log):
        return False, "no simulation log %s" % sim_log
    with open(sim_log) as handle:
        fired = [line for line in handle if row["assertion"] + ":" in line]
    if not fired:
        return False, "%s did not fire in %s" % (row["assertion"], row["test"])
    return True, fired[0].strip()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="*", help="rows to run (default: every row)")
    parser.add_argument("--nsym", type=int, default=16)
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "planted"))
    parser.add_argument("--jobs", type=int, default=1, help="rows at a time")
    args = parser.parse_args()
    args.build = os.path.abspath(args.build)

    rows = read_table()
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if not rows:
        sys.exit("planted: no rows to run")
    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_row, row, args): row for row in rows}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            ok, text = future.result()
            failed += not ok
            print("%s %s %s: %s" % ("FIRED" if ok else "FAIL", row["id"], row["assertion"], text), flush=True)
    print("%d fired, %d failed" % (len(rows) - failed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
