#!/usr/bin/env python3
import argparse
import json
import re
import sys
from collections import Counter
from pathlib import Path

HIGH_FANOUT = 64
SLICES = ("erx_ffe_symbol", "erx_mlse_window")
STAGES = ("acs_stage", "slicer_prefix", "pd_sum", "loop_filter", "soft_reset_tree")
CORNERS = ("WC", "BC")

STAT_NOISE = re.compile(r"^Found gzip magic in file `.*', decompressing using zlib\.$")
SUMMARY_LINE = re.compile(r"^(unit|stage|reset) (\S+) (max|min) (-?\d+\.\d+|none)$")
FANOUT_LINE = re.compile(r"^reset fanout (\d+) levels (\d+)$")
BLOCK_HEAD = re.compile(r"^### (unit|stage|reset) (\S+) (max|min)$")
STAGE_LINE = re.compile(
    r"^\s*(\d+)?\s+(-?\d+\.\d+)\s+(-?\d+\.\d+)\s+(-?\d+\.\d+) ([v^]) (\S+) \((\S+)\)$"
)
KNOWN_LINES = [
    re.compile(p)
    for p in (
        r"^$",
        r"^Startpoint: \S+$",
        r"^Endpoint: \S+$",
        r"^Startpoint: \S+ \(.*\)$",
        r"^Endpoint: \S+ \(.*\)$",
        r"^\s+\((rising|falling) edge-triggered flip-flop clocked by \S+\)$",
        r"^\s+\(input port clocked by \S+\)$",
        r"^\s+\(output port clocked by \S+\)$",
        r"^\s+\((recovery|removal) check against (rising|falling)-edge clock \S+\)$",
        r"^Path Group: \S+$",
        r"^Path Type: (max|min)$",
        r"^Fanout\s+Slew\s+Delay\s+Time\s+Description$",
        r"^-+$",
        r"^[\s\d.-]+clock \S+ \((rise|fall) edge\)$",
        r"^[\s\d.-]+clock network delay \((ideal|propagated)\)$",
        r"^[\s\d.-]+clock reconvergence pessimism$",
        r"^[\s\d.-]+([v^] )?(input|output) external delay$",
        r"^[\s\d.-]+library (setup|hold|recovery|removal) time$",
        r"^[\s\d.-]+data (arrival|required) time$",
        r"^\s+-?\d+\.\d+ [v^] \S+ \(\S+\)$",
        r"^\s+-?\d+\.\d+\s+-?\d+\.\d+ [v^] \S+(/\S+)? \(\S+\)$",
        r"^\s+-?\d+\.\d+ [v^] \S+$",
        r"^[\s\d.-]+[v^] \S+ \(in\)$",
        r"^[\s\d.-]+[v^] \S+ \(out\)$",
        r"^\s+-?\d+\.\d+\s+slack \((MET|VIOLATED)\)$",
    )
]


def fail(message):
    sys.exit(f"report: {message}")


def read(path):
    if not path.is_file():
        fail(f"missing report {path}")
    return path.read_text()


def read_stat(path, slice_modules):
    text = read(path)
    start = text.find("{")
    if start < 0:
        fail(f"{path}: no statistics")
    for line in text[:start].splitlines():
        if not STAT_NOISE.match(line):
            fail(f"{path}: unparsed line: {line}")
    modules = json.loads(text[start:])["modules"]
    units = {}
    slices = {}
    for name, entry in modules.items():
        module, _, path = name.lstrip("\\").partition("$")
        cells = entry["num_cells"]
        size = (int(cells["count"]), float(cells["area"]))
        if path.count(".") == 1:
            units[path.split(".")[1]] = size
        if module in slice_modules:
            slices[module] = size
    return units, slices


def read_summary(path, corner):
    lines = read(path).splitlines()
    if not lines or lines[0] != f"corner {corner}":
        fail(f"{path}: missing corner line")
    if lines[-1] != "end":
        fail(f"{path}: missing end line")
    slacks = {}
    for line in lines[1:-1]:
        fanout = FANOUT_LINE.match(line)
        if fanout:
            slacks["reset fanout"] = tuple(int(value) for value in fanout.groups())
            continue
        match = SUMMARY_LINE.match(line)
        if not match:
            fail(f"{path}: unparsed line: {line}")
        kind, name, delay, value = match.groups()
        slacks[(kind, name, delay)] = None if value == "none" else float(value)
    return slacks


def parse_block(path, lines):
    stages = []
    start = end = slack = None
    for line in lines:
        if line.startswith("Startpoint: "):
            start = line.split()[1]
            continue
        if line.startswith("Endpoint: "):
            end = line.split()[1]
            continue
        match = STAGE_LINE.match(line)
        if match:
            fanout, _, delay, _, _, pin, cell = match.groups()
            if fanout is not None:
                stages.append((int(fanout), float(delay), pin, cell))
            continue
        slack_match = re.match(r"^\s+(-?\d+\.\d+)\s+slack", line)
        if slack_match:
            slack = float(slack_match.group(1))
        if not any(pattern.match(line) for pattern in KNOWN_LINES):
            fail(f"{path}: unparsed line: {line}")
    if start is None or end is None or slack is None:
        fail(f"{path}: incomplete path")
    return start, end, slack, stages


def read_paths(path):
    blocks = []
    current = None
    for line in read(path).splitlines():
        head = BLOCK_HEAD.match(line)
        if head:
            current = (head.groups(), [])
            blocks.append(current)
        elif current is None:
            fail(f"{path}: unparsed line: {line}")
        else:
            current[1].append(line)
    return [(key, parse_block(path, lines)) for key, lines in blocks]


def logic(stages):
    kinds = Counter(re.sub(r"x\d.*|_ASAP7.*", "", cell) for _, _, _, cell in stages[1:])
    return " ".join(f"{count}x{kind}" for kind, count in kinds.most_common(6))


def high_fanout(stages):
    delay = 0.0
    widest = 0
    for index, (fanout, stage_delay, _, _) in enumerate(stages):
        widest = max(widest, fanout)
        if fanout > HIGH_FANOUT:
            delay += stage_delay
            if index + 1 < len(stages):
                delay += stages[index + 1][1]
    return widest, delay


def text_slack(value):
    return "none" if value is None else f"{value:.0f}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--slices", nargs="*", default=SLICES)
    parser.add_argument("--stages", nargs="*", default=STAGES)
    parser.add_argument("build", type=Path)
    args = parser.parse_args()

    units, slices = read_stat(args.build / "stat.json", args.slices)
    summaries = {corner: read_summary(args.build / f"sta_{corner}.txt", corner) for corner in CORNERS}
    setup = summaries["WC"]
    hold = summaries["BC"]
    paths = read_paths(args.build / "paths_WC.txt")
    read_paths(args.build / "paths_BC.txt")
    if not units:
        fail("no unit in the statistics")

    # UNITS
    print(f"{'unit':10s} {'cells':>9s} {'area um2':>10s} {'WC setup ps':>12s} {'BC hold ps':>11s}")
    for unit in sorted(units):
        if ("unit", unit, "max") not in setup or ("unit", unit, "min") not in hold:
            fail(f"no timing for {unit}")
        cells, area = units[unit]
        print(
            f"{unit:10s} {cells:9d} {area:10.0f} "
            f"{text_slack(setup[('unit', unit, 'max')]):>12s} "
            f"{text_slack(hold[('unit', unit, 'min')]):>11s}"
        )
    total_cells = sum(cells for cells, _ in units.values())
    total_area = sum(area for _, area in units.values())
    print(f"{'total':10s} {total_cells:9d} {total_area:10.0f}")
    for group in ("top", "ports"):
        if ("unit", group, "max") not in setup or ("unit", group, "min") not in hold:
            fail(f"no timing for {group}")
        print(
            f"{group:10s} {'':9s} {'':10s} "
            f"{text_slack(setup[('unit', group, 'max')]):>12s} "
            f"{text_slack(hold[('unit', group, 'min')]):>11s}"
        )

    # REPLICATED SLICES
    if args.slices:
        print()
    for module in args.slices:
        if module not in slices:
            fail(f"no statistics for {module}")
        cells, area = slices[module]
        print(f"one {module}: {cells} cells, {area:.0f} um2")

    # REQUIRED STAGES
    if args.stages:
        print()
    for name in args.stages:
        value = setup.get(("stage", name, "max"))
        if value is None:
            fail(f"no timing for stage {name}")
        verdict = "meets" if value >= 0 else "fails"
        print(f"stage {name:14s} WC setup {value:6.0f} ps  {verdict}")

    # RESET RELEASE
    # A missing check fails the report, since the release is timed nowhere else.
    print()
    release = {}
    for corner in CORNERS:
        summary = summaries[corner]
        if "reset fanout" not in summary:
            fail(f"no reset release fan-out at {corner}")
        for delay, check in (("max", "recovery"), ("min", "removal")):
            value = summary.get(("reset", "release", delay))
            if value is None:
                fail(f"no {check} timing of the reset release at {corner}")
            release[(corner, check)] = value
    fanout, levels = setup["reset fanout"]
    verdict = "meets" if min(release.values()) >= 0 else "fails"
    print(
        "reset release "
        + "  ".join(f"{corner} {check} {release[(corner, check)]:5.0f} ps" for corner, check in release)
        + f"  {verdict}"
    )
    print(f"  {fanout} reset pins, taken as {levels} buffer levels and the driving cell")

    # WORST SETUP PATHS
    # Fanout above HIGH_FANOUT is left unbuffered before layout, and the delay of
    # those nets is shown apart so that logic depth can be told from fanout.
    print()
    for (kind, name, delay), (start, end, slack, stages) in paths:
        if delay != "max" or kind == "reset":
            continue
        widest, fanout_delay = high_fanout(stages)
        print(f"{kind} {name} slack {slack:.0f} ps, {len(stages) - 1} cells, max fanout {widest}")
        print(f"  from {start}")
        print(f"  to   {end}")
        if fanout_delay:
            print(f"  high-fanout delay {fanout_delay:.0f} ps")
        print(f"  logic {logic(stages)}")


if __name__ == "__main__":
    main()
