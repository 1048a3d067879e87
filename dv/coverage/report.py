#!/usr/bin/env python3
import argparse
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
FILE_LIST = "rtl/erx_lane.f"
TEST_LIST = "dv/tests/cases/top_tests.txt"
ADCCAL_FILE_LIST = "rtl/erx_adccal.f"
ADCCAL_TEST_LIST = "dv/tests/cases/adccal_tests.txt"
EXCLUSIONS = "dv/coverage/exclusions.txt"
COVER_MISSED = "dv/coverage/cover_missed.txt"
COVER_SOURCE = "dv/sva/erx_lane_cover.sv"
COVER_INSTANCE = "u_erx_lane_cover"
ADCCAL_COVER_SOURCE = "dv/sva/erx_adccal_cover.sv"
ADCCAL_COVER_INSTANCE = "u_erx_adccal_cover"
LOG_TABLE_RTL = "rtl/erx_mon_log2.v"
LOG_TABLE_SCRIPT = "syn/erx_mon_log_table.py"
BRANCH_KINDS = ("if", "else", "elsif", "case")
TARGET = 90.0

sys.path.insert(0, os.path.join(ROOT, "dv", "unit"))
import run_unit  # noqa: E402

problems = []


def fail(text):
    problems.append(text)
    print("ERROR " + text)


# EXPECTED RUNS
def top_tests(path=TEST_LIST):
    names = []
    with open(os.path.join(ROOT, path)) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) >= 3 and not fields[0].startswith("#") and fields[1] == "main":
                names.append(fields[0])
    return names


def results(log):
    found = {}
    if not os.path.isfile(log):
        return found
    with open(log) as handle:
        for line in handle:
            match = re.match(r"(PASS|FAIL) (?:adccal\.)?(\w+)(?: NSYM=(\d+))?", line)
            if match:
                name = match.group(2) + ("@" + match.group(3) if match.group(3) else "")
                found[name] = match.group(1) == "PASS"
    return found


def data_files(build):
    files = []
    runs = [("top", name, os.path.join(build, "top", "logs", name)) for name in top_tests()]
    runs += [("unit", "%s@%d" % (case[0], case[2]), os.path.join(build, "unit", "%s_%d" % (case[0], case[2])))
             for case in run_unit.CASES]
    runs += [("adccal", name, os.path.join(build, "adccal", "logs", name)) for name in top_tests(ADCCAL_TEST_LIST)]
    passed = {suite: results(os.path.join(build, suite + ".log")) for suite in ("top", "unit", "adccal")}
    for suite, name, folder in runs:
        if name not in passed[suite]:
            fail("%s test %s has no result in %s.log" % (suite, name, suite))
        elif not passed[suite][name]:
            print("note: %s test %s failed, its coverage is left out" % (suite, name))
        elif not os.path.isfile(os.path.join(folder, "coverage.dat")):
            fail("%s test %s passed but wrote no coverage.dat" % (suite, name))
        else:
            files.append(os.path.join(folder, "coverage.dat"))
    return files


# COVERAGE DATA
def parse_key(key):
    fields = dict(re.findall(r"\x01([^\x02]+)\x02([^\x01]*)", key))
    if not all(name in fields for name in ("f", "l", "t")):
        return None
    return fields


def line_set(text):
    lines = set()
    for part in text.split(","):
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


def read_points(path, sources):
    code, user = {}, {}
    with open(path, encoding="latin-1") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if number == 1 and line.startswith("# SystemC::Coverage"):
                continue
            match = re.match(r"C '(.*)' (\d+)$", line)
            fields = parse_key(match.group(1)) if match else None
            if fields is None:
                fail("unparsed line %d of %s" % (number, path))
                continue
            count = int(match.group(2))
            if os.path.isabs(fields["f"]):
                fields["f"] = os.path.relpath(fields["f"], ROOT)
            if fields["t"] == "user":
                for instance in (COVER_INSTANCE, ADCCAL_COVER_INSTANCE):
                    if instance in fields.get("h", ""):
                        points = user.setdefault(instance, {})
                        points[fields["o"]] = points.get(fields["o"], 0) + count
            elif fields["t"] in ("line", "branch") and fields["f"] in sources:
                # one point per construct, summed over instances and builds
                key = (fields["f"], int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
                lines = line_set(fields.get("S", ""))
                old = code.get(key, (0, lines))
                code[key] = (old[0] + count, old[1] | lines)
    return code, user


# EXCLUSIONS
# An entry names its block by the text of its first and last lines, so it follows the RTL
# as lines move. The first text must occur on exactly one line of the file.
def read_exclusions(sources):
    entries = []
    with open(os.path.join(ROOT, EXCLUSIONS)) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.startswith("#"):
                continue
            fields = [field.strip() for field in line.split(" | ")]
            if len(fields) != 4 or not all(fields):
                fail("unparsed line %d of %s" % (number, EXCLUSIONS))
                continue
            path, first_text, last_text, reason = fields
            if path not in sources:
                fail("%s line %d names %s, which is not in %s or %s" % (EXCLUSIONS, number, path, FILE_LIST,
                                                                         ADCCAL_FILE_LIST))
                continue
            with open(os.path.join(ROOT, path)) as source:
                lines = source.read().splitlines()
            starts = [index for index, text in enumerate(lines, 1) if first_text in text]
            ends = [index for index, text in enumerate(lines, 1) if last_text in text and starts and index >= starts[0]]
            if len(starts) != 1 or not ends:
                fail("%s line %d is stale: '%s' to '%s' is not one block of %s" % (EXCLUSIONS, number, first_text,
                                                                                   last_text, path))
                continue
            entries.append((path, starts[0], ends[0], reason))
    return entries


# The SNR log table is excluded from coverage, and its entries are compared with their
# generator here instead.
def check_log_table():
    pattern = r"6'd(\d+):\s*log_fraction = 6'd(\d+);"
    result = subprocess.run([sys.executable, LOG_TABLE_SCRIPT], cwd=ROOT, capture_output=True, text=True)
    with open(os.path.join(ROOT, LOG_TABLE_RTL)) as handle:
        table = re.findall(pattern, handle.read())
    generated = re.findall(pattern, result.stdout)
    if result.returncode != 0 or len(generated) != 64 or table != generated:
        fail("the log table of %s differs from %s" % (LOG_TABLE_RTL, LOG_TABLE_SCRIPT))
    else:
        print("log table: %d entries equal to %s" % (len(table), LOG_TABLE_SCRIPT))


# REPORT
def ranges(numbers):
    spans = []
    for number in sorted(numbers):
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return ",".join(str(a) if a == b else "%d-%d" % (a, b) for a, b in spans)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def file_sources(path):
    sources = []
    with open(os.path.join(ROOT, path)) as handle:
        for line in handle:
            entry = line.split("//")[0].strip()
            if entry.endswith(".v"):
                sources.append(entry)
    return sources


def cover_labels(path):
    with open(os.path.join(ROOT, path)) as handle:
        return re.findall(r"^\s*(c_\w+)\s*:\s*$", handle.read(), re.M)


def missed_reasons(labels):
    """A point that no test reaches yet is accepted only with its reason."""
    reasons = {}
    with open(os.path.join(ROOT, COVER_MISSED)) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            label, _, reason = line.partition(" ")
            if label not in labels or not reason.strip():
                fail("unparsed line %d of %s" % (number, COVER_MISSED))
                continue
            reasons[label] = reason.strip()
    return reasons


def check_block(title, sources, code, user, exclusions, labels, reasons):
    """Prints the figures of one design top and checks them against the targets."""
    def excluded(path, line):
        return any(path == e[0] and e[1] <= line <= e[2] for e in exclusions)

    # per-file line and branch figures
    print("%s\n" % title)
    print("%-28s %15s %8s %15s %8s" % ("file", "lines", "%", "branches", "%"))
    totals = [0, 0, 0, 0]
    gaps = []
    for path in sources:
        covered, seen = set(), set()
        branch_hit = branch_all = 0
        missed_branches = []
        for (source, line, _, kind), (count, lines) in code.items():
            if source != path or excluded(path, line):
                continue
            kept = {number for number in lines if not excluded(path, number)}
            seen |= kept
            if count:
                covered |= kept
            if kind in BRANCH_KINDS:
                branch_all += 1
                branch_hit += count > 0
                if not count:
                    missed_branches.append((line, kind))
        if not seen and not branch_all:
            print("%-28s %15s %8s %15s %8s" % (path, "-", "", "-", ""))
            continue
        line_hit = len(covered)
        totals = [totals[0] + line_hit, totals[1] + len(seen), totals[2] + branch_hit, totals[3] + branch_all]
        print("%-28s %7d / %5d %7.1f %7d / %5d %7.1f" % (path, line_hit, len(seen), percent(line_hit, len(seen)),
                                                         branch_hit, branch_all, percent(branch_hit, branch_all)))
        if seen - covered or missed_branches:
            gaps.append("%s: lines %s; branches %s" % (path, ranges(seen - covered) or "none",
                                                         ", ".join("%d %s" % branch for branch in
                                                                   sorted(missed_branches)) or "none"))
    line_total = percent(totals[0], totals[1])
    branch_total = percent(totals[2], totals[3])
    print("%-28s %7d / %5d %7.1f %7d / %5d %7.1f" % ("total", totals[0], totals[1], line_total, totals[2],
                                                     totals[3], branch_total))

    print("\nnot covered:")
    for gap in gaps:
        print("  " + gap)
    print("\nexclusions:")
    for path, first, last, reason in exclusions:
        if path not in sources:
            continue
        inside = [(kind, lines) for (source, line, _, kind), (_, lines) in code.items()
                  if source == path and first <= line <= last]
        lines = {number for _, numbers in inside for number in numbers if first <= number <= last}
        branches = sum(1 for kind, _ in inside if kind in BRANCH_KINDS)
        print("  %s:%d-%d (%d lines, %d branches) %s" % (path, first, last, len(lines), branches, reason))

    # cover points of the plan
    missing = [label for label in labels if label not in user]
    never = [label for label in labels if user.get(label) == 0]
    print("\ncover points: %d listed, %d hit" % (len(labels), len(labels) - len(missing) - len(never)))
    for label in missing:
        fail("cover point %s is not in the coverage data" % label)

    # A listed point that is hit must leave the list.
    for label in never:
        print("  never hit: %s%s" % (label, " (%s)" % reasons[label] if label in reasons else ""))
    for label in sorted(set(reasons) & set(labels) - set(never) - set(missing)):
        fail("cover point %s is hit but listed in %s" % (label, COVER_MISSED))
    never = [label for label in never if label not in reasons]

    if line_total < TARGET:
        fail("%s line coverage %.1f%% is below %.0f%%" % (title, line_total, TARGET))
    if branch_total < TARGET:
        fail("%s branch coverage %.1f%% is below %.0f%%" % (title, branch_total, TARGET))
    if never:
        fail("%d cover points never hit and not listed in %s" % (len(never), COVER_MISSED))
    print()


def main():
    parser = argparse.ArgumentParser(description="Merge the coverage data and check it against the targets.")
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "coverage"))
    args = parser.parse_args()
    build = os.path.abspath(args.build)

    lane_sources = file_sources(FILE_LIST)
    adccal_sources = [path for path in file_sources(ADCCAL_FILE_LIST)
                      if os.path.basename(path).startswith("erx_adccal")]
    sources = lane_sources + adccal_sources

    # merge
    files = data_files(build)
    tool = shutil.which("verilator_coverage", path="/usr/local/bin:" + os.environ.get("PATH", ""))
    merged = os.path.join(build, "merged.dat")
    if tool is None:
        fail("verilator_coverage not found")
    elif not files:
        fail("no coverage data to merge")
    else:
        if os.path.exists(merged):
            os.remove(merged)
        result = subprocess.run([tool, "--write", merged] + files, cwd=ROOT, capture_output=True, text=True)
        if result.returncode != 0 or not os.path.isfile(merged):
            fail("verilator_coverage could not merge: %s" % result.stderr.strip()[:300])
        else:
            subprocess.run([tool, "--annotate", os.path.join(build, "annotate"), merged], cwd=ROOT,
                           capture_output=True)
    if not os.path.isfile(merged):
        print("coverage: FAILED, %d problems" % len(problems))
        return 1
    code, user = read_points(merged, set(sources))
    exclusions = read_exclusions(set(sources))
    check_log_table()
    print()

    # The lane and the calibration block are separate tops, each with its own figures.
    lane_labels = cover_labels(COVER_SOURCE)
    adccal_labels = cover_labels(ADCCAL_COVER_SOURCE)
    reasons = missed_reasons(set(lane_labels) | set(adccal_labels))
    check_block("erx_lane (%s)" % FILE_LIST, lane_sources, code, user.get(COVER_INSTANCE, {}), exclusions,
                lane_labels, reasons)
    check_block("erx_adccal (%s)" % ADCCAL_FILE_LIST, adccal_sources, code, user.get(ADCCAL_COVER_INSTANCE, {}),
                exclusions, adccal_labels, reasons)
    print("coverage: %s" % ("FAILED, %d problems" % len(problems) if problems else "passed"))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
