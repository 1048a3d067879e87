#!/usr/bin/env python3
import json
import os
import sys

SUMMARY_KEYS = ["cells", "area_um2", "nets", "routed_nets",
                "setup_WC_ps", "hold_WC_ps", "setup_BC_ps", "hold_BC_ps"]
DRC_KEY = "detailedroute__route__drc_errors"
NSYM_UNITS = {"erx_ffe", "erx_mlse", "erx_cdr", "erx_adapt", "erx_mon"}
# Blocks laid out on their own, as part of the unit built at the given NSYM
PART_BLOCKS = {"erx_mlse_window": "one window of erx_mlse at NSYM = %s"}


def read_summary(path):
    values = {}
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if len(fields) != 2:
                raise ValueError("%s: unparsed line %r" % (path, line.rstrip()))
            values[fields[0]] = fields[1]
    missing = [key for key in SUMMARY_KEYS if key not in values]
    if missing:
        raise ValueError("%s: missing %s" % (path, ", ".join(missing)))
    return values


def read_drc(path):
    with open(path) as handle:
        metrics = json.load(handle)
    if DRC_KEY not in metrics:
        raise ValueError("%s: missing %s" % (path, DRC_KEY))
    return int(metrics[DRC_KEY])


def read_commit(path):
    with open(path) as handle:
        text = handle.read().split()
    if not text:
        raise ValueError("%s: empty" % path)
    return " ".join(text)


def unit_row(build, unit):
    base = os.path.join(build, unit)
    flow = os.path.join("asap7", unit, "base")
    summary = read_summary(os.path.join(base, "reports", flow, "6_erx_summary.rpt"))
    drc = read_drc(os.path.join(base, "logs", flow, "5_2_route.json"))
    commit = read_commit(os.path.join(base, "rtl_commit.txt"))
    nsym = read_commit(os.path.join(base, "nsym.txt"))
    if unit in PART_BLOCKS:
        size = PART_BLOCKS[unit] % nsym
    elif unit in NSYM_UNITS:
        size = "NSYM = %s" % nsym
    else:
        size = "full size"
    slacks = [float(summary[key]) for key in SUMMARY_KEYS[4:]]
    routed = int(summary["routed_nets"]) == int(summary["nets"])
    passed = routed and drc == 0 and min(slacks) >= 0.0
    return dict(unit=unit, size=size,
                cells=int(summary["cells"]), area=float(summary["area_um2"]),
                nets="%s / %s" % (summary["routed_nets"], summary["nets"]), drc=drc,
                slacks=slacks, commit=commit, passed=passed)


def main():
    if len(sys.argv) < 3:
        print("usage: pnr_report.py BUILD UNIT...")
        return 2
    build, units = sys.argv[1], sys.argv[2:]
    rows = []
    errors = []
    for unit in units:
        try:
            rows.append(unit_row(build, unit))
        except (OSError, ValueError) as error:
            errors.append("%s: %s" % (unit, error))

    print("| Unit | Size | Cells | Area (um²) | Nets routed | DRC | Setup WC | Hold WC | Setup BC | Hold BC | RTL |")
    print("| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |")
    for row in rows:
        slacks = " | ".join("%+.0f ps" % value for value in row["slacks"])
        print("| %s | %s | %d | %.0f | %s | %d | %s | %s |" % (
            row["unit"], row["size"], row["cells"], row["area"], row["nets"], row["drc"], slacks, row["commit"]))
    for error in errors:
        print("ERROR %s" % error)
    failed = [row["unit"] for row in rows if not row["passed"]]
    if failed:
        print("FAILED %s" % " ".join(failed))
    return 1 if errors or failed else 0


if __name__ == "__main__":
    sys.exit(main())
