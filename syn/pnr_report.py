#!/usr/bin/env python3
import glob
import json
import os
import re
import sys

SUMMARY_KEYS = ["cells", "area_um2", "nets", "routed_nets",
                "setup_WC_ps", "hold_WC_ps", "setup_BC_ps", "hold_BC_ps"]
SLACK_NAMES = ["setup WC", "hold WC", "setup BC", "hold BC"]
DRC_KEY = "detailedroute__route__drc_errors"
NSYM_UNITS = {"erx_ffe", "erx_mlse", "erx_cdr", "erx_adapt", "erx_mon"}
# Blocks laid out on their own, as part of the unit built at the given NSYM
PART_BLOCKS = {"erx_mlse_window": "erx_mlse_window, one window of erx_mlse at NSYM = %s",
               "erx_mlse_metric": "erx_mlse_metric, erx_mlse at NSYM = %s without its window"}
REQUIREMENT = "routed, no DRC, slack ≥ 0 at WC and BC"
CORE_PATTERN = re.compile(r"Core BBox: \(\s*([\d.]+)\s+([\d.]+)\s*\) \(\s*([\d.]+)\s+([\d.]+)\s*\)")
ERROR_PATTERN = re.compile(r"^\[ERROR (\S+)\]|^Error: (.*)$", re.MULTILINE)
RUN_PATTERN = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec.*Peak memory: (\d+)KB")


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


def read_words(path):
    with open(path) as handle:
        text = handle.read().split()
    if not text:
        raise ValueError("%s: empty" % path)
    return text


def read_core(path):
    with open(path) as handle:
        match = CORE_PATTERN.search(handle.read())
    if not match:
        raise ValueError("%s: no core box" % path)
    x0, y0, x1, y1 = (float(value) for value in match.groups())
    return x1 - x0, y1 - y0


# Wall time summed and peak memory over the steps run, and the last step
# that ended, with its first error if it failed
def read_run(log_folders):
    seconds = 0.0
    peak_kb = 0
    last = None
    for path in sorted(path for logs in log_folders for path in glob.glob(os.path.join(logs, "*.log"))):
        with open(path) as handle:
            text = handle.read()
        matches = list(RUN_PATTERN.finditer(text))
        for match in matches:
            hours, minutes, secs, memory = match.groups()
            seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
            peak_kb = max(peak_kb, int(memory))
        step = os.path.basename(path)[:-len(".log")]
        if matches and "measure" not in path:
            last = step
        if "exited with non-zero status" in text:
            error = ERROR_PATTERN.search(text)
            last = "%s%s, failed%s" % ("measure " if "measure" in path else "", step,
                                       " with " + (error.group(1) or error.group(2)) if error else "")
    return seconds, peak_kb, last


def block_name(unit, size):
    nsym, nslice = size[1], size[3]
    if unit == "erx_adccal":
        return "erx_adccal at NSLICE = %s, G = %s" % (nslice, "16" if nslice == "128" else nslice)
    if unit in PART_BLOCKS:
        return PART_BLOCKS[unit] % nsym
    if unit in NSYM_UNITS:
        return "%s at NSYM = %s" % (unit, nsym)
    return "%s at full size" % unit


def unit_row(build, unit):
    base = os.path.join(build, unit)
    flow = os.path.join("asap7", unit, "base")
    logs = os.path.join(base, "logs", flow)
    size = read_words(os.path.join(base, "size.txt"))
    row = dict(unit=unit, name=block_name(unit, size), passed=False,
               commit=" ".join(read_words(os.path.join(base, "rtl_commit.txt"))))
    row["seconds"], row["peak_kb"], row["last"] = read_run([logs, os.path.join(base, "measure", "logs")])
    if read_words(os.path.join(base, "flow_status.txt")) != ["passed"]:
        row["error"] = "a flow step failed"
        return row
    try:
        summary = read_summary(os.path.join(base, "reports", flow, "6_erx_summary.rpt"))
        drc = read_drc(os.path.join(logs, "5_2_route.json"))
        core = read_core(os.path.join(logs, "2_1_floorplan.log"))
    except (OSError, ValueError) as error:
        row["error"] = str(error)
        return row
    slacks = [float(summary[key]) for key in SUMMARY_KEYS[4:]]
    nets, routed = int(summary["nets"]), int(summary["routed_nets"])
    row.update(cells=int(summary["cells"]), area=float(summary["area_um2"]), core=core,
               nets=nets, routed=routed, drc=drc, slacks=slacks,
               passed=routed == nets and drc == 0 and min(slacks) >= 0.0)
    return row


# Whole picoseconds, and tenths below 10 ps
def slack_text(value):
    text = "%+.1f" % value if abs(value) < 10 else format(round(value), "+,")
    return text.replace("-", "\u2212") + " ps"


def measured(row):
    if "error" in row:
        return "not finished, last step %s" % (row["last"] or "none")
    routing = "every net routed" if row["routed"] == row["nets"] else \
        "%s of %s nets routed" % (format(row["routed"], ","), format(row["nets"], ","))
    slacks = ", ".join("%s %s" % (name, slack_text(value))
                       for name, value in zip(SLACK_NAMES, row["slacks"]))
    return "%s cells, %s µm², core %.0f x %.0f µm, %s, %d DRC; %s" % (
        format(row["cells"], ","), format(round(row["area"]), ","), row["core"][0],
        row["core"][1], routing, row["drc"], slacks)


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

    for row in rows:
        print("| Layout, %s | %s | %s | `make pnr` (PNR_UNITS=%s) |" % (
            row["name"], REQUIREMENT, measured(row), row["unit"]))
    print()
    for row in rows:
        print("%s: RTL %s, %.0f min over the flow's steps, peak %.1f GiB" % (
            row["unit"], row["commit"], row["seconds"] / 60, row["peak_kb"] / 2**20))
    for row in rows:
        if "error" in row:
            errors.append("%s: %s" % (row["unit"], row["error"]))
    for error in errors:
        print("ERROR %s" % error)
    failed = [row["unit"] for row in rows if not row["passed"]]
    if failed:
        print("FAILED %s" % " ".join(failed))
    return 1 if errors or failed else 0


if __name__ == "__main__":
    sys.exit(main())
