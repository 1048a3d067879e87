#!/usr/bin/env python3
import glob
import os
import re
import sys

from pnr_report import SUMMARY_KEYS, read_drc, read_summary

DESIGN = "erx_adccal"
SLACK_NAMES = ["setup WC", "hold WC", "setup BC", "hold BC"]
REQUIREMENT = "routed, no DRC, slack ≥ 0 at WC and BC"
CORE_PATTERN = re.compile(r"Core BBox: \(\s*([\d.]+)\s+([\d.]+)\s*\) \(\s*([\d.]+)\s+([\d.]+)\s*\)")
ERROR_PATTERN = re.compile(r"^\[ERROR (\S+)\]", re.MULTILINE)
RUN_PATTERN = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec.*Peak memory: (\d+)KB")


def read_words(path):
    with open(path) as handle:
        text = handle.read().split()
    if not text:
        raise ValueError("%s: empty" % path)
    return " ".join(text)


def read_core(path):
    with open(path) as handle:
        match = CORE_PATTERN.search(handle.read())
    if not match:
        raise ValueError("%s: no core box" % path)
    x0, y0, x1, y1 = (float(value) for value in match.groups())
    return x1 - x0, y1 - y0


# Wall time summed and peak memory over the steps run so far, and the last
# step that ended, with its first error if it failed
def read_run(logs):
    seconds = 0.0
    peak_kb = 0
    last = None
    for path in sorted(glob.glob(os.path.join(logs, "*.log"))):
        with open(path) as handle:
            text = handle.read()
        matches = list(RUN_PATTERN.finditer(text))
        for match in matches:
            hours, minutes, secs, memory = match.groups()
            seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
            peak_kb = max(peak_kb, int(memory))
        if matches:
            last = os.path.basename(path)[:-len(".log")]
            error = ERROR_PATTERN.search(text)
            if "exited with non-zero status" in text and error:
                last = "%s, failed with %s" % (last, error.group(1))
    return seconds, peak_kb, last


def slack_text(value):
    text = "%+.1f" % value if abs(value) < 10 else format(round(value), "+,")
    return text.replace("-", "\u2212") + " ps"


def main():
    if len(sys.argv) != 2:
        print("usage: pnr_report_adccal.py WORK")
        return 2
    work = sys.argv[1]
    flow = os.path.join("asap7", DESIGN, "base")
    logs = os.path.join(work, "logs", flow)
    nslice = read_words(os.path.join(work, "nslice.txt"))
    group = "16" if nslice == "128" else nslice
    commit = read_words(os.path.join(work, "rtl_commit.txt"))
    seconds, peak_kb, last = read_run(logs)
    name = "Layout, %s at NSLICE = %s, G = %s" % (DESIGN, nslice, group)
    target = "`make pnr-adccal` (ADCCAL_PNR_NSLICE=%s)" % nslice
    run = "RTL %s, %.0f min over the flow's steps, peak %.1f GiB" % (
        commit, seconds / 60, peak_kb / 2**20)

    try:
        summary = read_summary(os.path.join(work, "reports", flow, "6_erx_summary.rpt"))
        drc = read_drc(os.path.join(logs, "5_2_route.json"))
        core = read_core(os.path.join(logs, "2_1_floorplan.log"))
    except (OSError, ValueError) as error:
        print("| %s | %s | not finished, last step %s | %s |" % (
            name, REQUIREMENT, last or "none", target))
        print()
        print(run)
        print("ERROR %s" % error)
        return 1

    slacks = [float(summary[key]) for key in SUMMARY_KEYS[4:]]
    nets, routed = int(summary["nets"]), int(summary["routed_nets"])
    routing = "every net routed" if routed == nets else \
        "%s of %s nets routed" % (format(routed, ","), format(nets, ","))
    measured = "%s cells, %s µm² on a %.0f x %.0f µm core, %s, %d DRC; %s" % (
        format(int(summary["cells"]), ","), format(round(float(summary["area_um2"])), ","),
        core[0], core[1], routing, drc,
        ", ".join("%s %s" % (label, slack_text(value))
                  for label, value in zip(SLACK_NAMES, slacks)))
    print("| %s | %s | %s | %s |" % (name, REQUIREMENT, measured, target))
    print()
    print(run)
    if routed != nets or drc != 0 or min(slacks) < 0.0:
        print("FAILED %s" % DESIGN)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
