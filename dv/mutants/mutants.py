#!/usr/bin/env python3
"""Draws one-line RTL faults into mutants.tsv and runs them against their tests.

The table in mutants.tsv holds deliberate test bugs. Each row is applied to a
copy of the sources in the build folder, never to the product. A row's test
column names the test that catches it (adccal.NAME for a test of the
calibration block), or eqy:MODULE:NSYM or miter:MODULE:NSYM where the row was
proved equivalent (NSYM standing for NSLICE in erx_adccal), and
dv/mutants/waivers.txt holds the waived rows. A row
whose line left the design with the logic it was drawn on stays in the table
with "retired: reason" in its test column, and is listed but not run.
"""
import argparse
import concurrent.futures
import json
import os
import re
import shutil
import subprocess
import sys
import threading

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]

# Fixed operator list, tried in order on the expression part of a line.
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    (">=", ">"),
    ("<=", "<"),
    (" > ", " >= "),
    (" < ", " <= "),
    ("&&", "||"),
    ("||", "&&"),
    (" + ", " - "),
    (" - ", " + "),
    (">>>", ">>"),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("~", ""),
    ("!", ""),
]

CONTROL = re.compile(
    r"(state|valid|_en\b|enable|load|hold|freeze|run|busy|count|timeout|sync|"
    r"\bif\b|case|epoch|event|ready|sel|discard|sweep|window|capture)")
SKIP = re.compile(r"^\s*(//|input|output|wire|reg|localparam|parameter|integer|genvar|"
                  r"module|endmodule|`|\.|\)|assert|end\b|begin\b)")

# Loop headers and generate conditions shape the structure; they are not drawn.
GENERATE = re.compile(r"\bfor\s*\(|begin\s*:\s*\w+|level_count|\$clog2")

UNIT_FILES = {
    "ffe": r"erx_ffe.*\.v$",
    "mlse": r"erx_mlse.*\.v$",
    "cdr": r"erx_cdr.*\.v$",
    "adapt": r"erx_adapt.*\.v$",
    "seq": r"erx_seq.*\.v$",
    "mon": r"(erx_mon.*|erx_ram_1r1w)\.v$",
    "csr": r"erx_csr.*\.v$",
    "adccal": r"erx_adccal.*\.v$",
    "adccal_est": r"erx_adccal_est\.v$",
    "adccal_loop": r"erx_adccal_(loop|step|ram)\.v$",
    "adccal_trim": r"erx_adccal_trim\.v$",
    "adccal_csr": r"erx_adccal_csr\.v$",
}


def read_table():
    rows = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            for text in handle:
                if text.startswith("#") or not text.strip():
                    continue
                fields = text.rstrip("\n").split("\t")
                if len(fields) != len(COLUMNS):
                    sys.exit(f"mutants: unparsable row: {text!r}")
                rows.append(dict(zip(COLUMNS, fields)))
    return rows


def split_expression(text):
    """Returns (prefix, expression) so that faults never touch an assignment operator."""
    match = re.match(r"^(\s*(?:assign\s+)?[\w\[\]:\s{},+*-]+?\s*(?:<=|=)(?!=)\s*)(.*)$", text)
    if match and not re.match(r"^\s*(if|else|case|for)\b", text):
        return match.group(1), match.group(2)
    return "", text


def mutate(text):
    prefix, expression = split_expression(text)
    for old, new in OPERATORS:
        if old in expression:
            return prefix + expression.replace(old, new, 1)
    return None


def candidates(unit, match=None):
    pattern = re.compile(UNIT_FILES[unit])
    wanted = re.compile(match) if match else None
    found = []
    for name in sorted(os.listdir(os.path.join(ROOT, "rtl"))):
        if not pattern.match(name):
            continue
        path = os.path.join("rtl", name)
        with open(os.path.join(ROOT, path)) as handle:
            for number, text in enumerate(handle, 1):
                text = text.rstrip("\n")
                if SKIP.match(text) or "//" in text or GENERATE.search(text):
                    continue
                if mutate(text) is None or (wanted and not wanted.search(text)):
                    continue
                found.append((path, number, text))
    return found


def shuffled(items):
    """Orders the candidates with shuf, so the draw is made once and recorded."""
    lines = "\n".join(f"{index}" for index in range(len(items)))
    order = subprocess.run(["shuf"], input=lines, capture_output=True, text=True,
                           check=True).stdout.split()
    return [items[int(index)] for index in order]


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    found = candidates(args.unit, args.match)
    added = []
    for kind, count in (("control", args.control), ("data", args.data)):
        pool = [item for item in found if bool(CONTROL.search(item[2])) == (kind == "control")]
        for path, number, text in shuffled(pool):
            if count == 0:
                break
            if (path, str(number)) in taken:
                continue
            taken.add((path, str(number)))
            added.append({"unit": args.unit, "file": path, "line": str(number), "kind": kind,
                          "old": text, "new": mutate(text), "test": args.test})
            count -= 1
        if count:
            sys.exit(f"mutants: only {len(pool)} {kind} lines in {args.unit}")
    with open(TABLE, "a") as handle:
        if not rows:
            handle.write("# Deliberate test bugs. Each row is applied to a copy of rtl/ only.\n")
            handle.write("#" + "\t".join(COLUMNS) + "\n")
        for offset, row in enumerate(added):
            row["id"] = f"M{len(rows) + offset + 1:02d}"
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")
    print(f"mutants: drew {len(added)} rows for {args.unit}")


def locate(lines, row):
    """Finds the row's line by its text, nearest to the line it was drawn at.

    Edits above a drawn line move it; the row follows its text and is gone only
    when no line of the file carries that text any more.
    """
    drawn = int(row["line"]) - 1
    found = [index for index, text in enumerate(lines) if text == row["old"]]
    if not found:
        return None
    return min(found, key=lambda index: abs(index - drawn))


def top_test_names():
    with open(os.path.join(ROOT, "dv", "tests", "cases", "top_tests.txt")) as handle:
        return {line.split()[0] for line in handle if line.strip() and not line.startswith("#")}


def test_runs(test):
    """The runs of a row's test: a top-level test, or every size of a unit case, smallest first."""
    sys.path.insert(0, os.path.join(ROOT, "dv", "unit"))
    import run_unit
    sizes = sorted({case[2] for case in run_unit.CASES if case[0] == test})
    if test in top_test_names() or not sizes:
        return [test]
    return ["%s@%d" % (test, size) for size in sizes]


FILE_LISTS = ("erx_lane.f", "erx_adccal.f")
# register file parts that both blocks instantiate
SHARED_FILES = ("erx_apb_slave.v", "erx_irq_reg.v")


def mutant_rtl(row, copy):
    """Writes the mutated file and file lists that take every other file from rtl/.

    Only the mutated file has a new path, so the generated C++ of the rest is
    unchanged and comes from the compiler cache.
    """
    listings = {}
    for name in FILE_LISTS:
        with open(os.path.join(ROOT, "rtl", name)) as handle:
            listings[name] = handle.read().split("\n")
    listed = any(row["file"] in (entry.split("//")[0].strip() for entry in entries)
                 for entries in listings.values())
    folder = os.path.join(copy, "rtl")
    shutil.rmtree(copy, ignore_errors=True)
    if listed:
        os.makedirs(os.path.dirname(os.path.join(copy, row["file"])))
        shutil.copy(os.path.join(ROOT, row["file"]), os.path.join(copy, row["file"]))
        for name, entries in listings.items():
            kept = []
            for text in entries:
                entry = text.split("//")[0].strip()
                if entry.startswith("+incdir+"):
                    folders = entry[len("+incdir+"):].split("+")
                    kept.append("+incdir+" + "+".join(os.path.join(ROOT, path) for path in folders))
                elif entry and entry != row["file"] and not entry.startswith(("#", "+", "-")):
                    kept.append(os.path.join(ROOT, entry))
                else:
                    kept.append(text)
            with open(os.path.join(folder, name), "w") as handle:
                handle.write("\n".join(kept))
    else:
        shutil.copytree(os.path.join(ROOT, "rtl"), folder, ignore=shutil.ignore_patterns("__pycache__"))
    target = os.path.join(copy, row["file"])
    with open(target) as handle:
        lines = handle.read().split("\n")
    index = locate(lines, row)
    if index is None:
        return None
    lines[index] = row["new"]
    with open(target, "w") as handle:
        handle.write("\n".join(lines))
    return folder


def run_test(run, rtl, build):
    """One run of run_tests.py on an RTL folder: pass, fail, build-error or error.

    The build is the coverage build of make test, so that its objects come
    from the compiler cache. Only a run that reports its test failed counts
    as failed, a crash of the runner does not.
    """
    command = [sys.executable, os.path.join(ROOT, "dv", "run_tests.py"), "--only", run, "--quiet", "--jobs", "1",
               "--rtl", rtl, "--build", build, "--coverage"]
    result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    summary = re.search(r"^(\d+) passed, (\d+) failed$", result.stdout, re.M)
    if result.returncode == 2:
        return "build-error"
    if result.returncode == 1 and summary and int(summary.group(2)) > 0:
        return "fail"
    if result.returncode == 0 and summary and int(summary.group(2)) == 0 and int(summary.group(1)) > 0:
        return "pass"
    return "error"


class Baseline:
    """Each test run once on rtl/, before any row is judged by it.

    A row counts as killed only by a test that passes without the fault. A
    pass in the last make test counts when that run was of this tree.
    Otherwise the test runs here, and its build fills the compiler cache for
    the rows.
    """

    def __init__(self, work):
        self.work = work
        self.lock = threading.Lock()
        self.runs = {}
        self.tested = set()
        sys.path.insert(0, os.path.join(ROOT, "dv"))
        import run_tests
        folder = os.path.join(ROOT, "build", "test")
        try:
            with open(os.path.join(folder, run_tests.COVERAGE_STAMP)) as handle:
                current = json.load(handle).get("digest") == run_tests.tree_digest()
        except (OSError, ValueError):
            current = False
        for suite in ("top", "unit", "adccal") if current else ():
            if not os.path.isfile(os.path.join(folder, suite + ".log")):
                continue
            with open(os.path.join(folder, suite + ".log")) as handle:
                for line in handle:
                    match = re.match(r"PASS ([\w.]+)(?:: | NSYM=(\d+) )", line)
                    if match:
                        self.tested.add(match.group(1) + ("@" + match.group(2) if match.group(2) else ""))

    def passed(self, run):
        if run in self.tested:
            return True
        with self.lock:
            entry = self.runs.setdefault(run, [threading.Lock(), None])
        with entry[0]:
            if entry[1] is None:
                entry[1] = run_test(run, os.path.join(ROOT, "rtl"), os.path.join(self.work, "base", run))
        return entry[1] == "pass"


def run_row(row, work, baseline, first):
    """Applies one row to a copy of its file and runs its test there.

    A unit case runs at every size until one size kills the row, the size that
    killed it in the last run first.
    """
    copy = os.path.join(work, row["id"])
    rtl = mutant_rtl(row, copy)
    if rtl is None:
        return False, f"{row['id']} line-gone {row['file']}:{row['line']}", None
    runs = test_runs(row["test"])
    if first in runs:
        runs.remove(first)
        runs.insert(0, first)
    for run in runs:
        if not baseline.passed(run):
            return False, f"{row['id']} not judged: {run} fails without the fault, see {work}/base/{run}", None
        verdict = run_test(run, rtl, os.path.join(copy, "build"))
        if verdict == "build-error":
            return False, f"{row['id']} build-error {row['file']}:{row['line']}", None
        if verdict == "error":
            return False, f"{row['id']} error: {run} gave no verdict, see {copy}/build", None
        if verdict == "fail":
            shutil.rmtree(copy, ignore_errors=True)
            return True, f"{row['id']} killed by {run}", run
    return False, f"{row['id']} SURVIVED {row['test']} {row['file']}:{row['line']}", None


def prove_row(row, work, jobs):
    """Runs eqy between rtl/ and a copy with the row applied, on the row's module."""
    top, nsym = row["test"].split(":")[1:3]
    copy = os.path.join(work, row["id"] + "_eqy")
    shutil.rmtree(copy, ignore_errors=True)
    os.makedirs(os.path.join(copy, "gate"))
    unit = row["file"].split("/")[-1].split("_")[1].split(".")[0]
    names = [name for name in sorted(os.listdir(os.path.join(ROOT, "rtl")))
             if re.match(UNIT_FILES[unit], name) or name in SHARED_FILES]
    for name in names:
        shutil.copy(os.path.join(ROOT, "rtl", name), os.path.join(copy, "gate", name))
    target = os.path.join(copy, "gate", os.path.basename(row["file"]))
    with open(target) as handle:
        lines = handle.read().split("\n")
    index = locate(lines, row)
    if index is None:
        return False, f"{row['id']} line-gone {row['file']}:{row['line']}"
    lines[index] = row["new"]
    with open(target, "w") as handle:
        handle.write("\n".join(lines))
    include = os.path.join(ROOT, "rtl", "include")
    # erx_adccal is sized by NSLICE and its group count G, which is at most 16
    if unit == "adccal":
        sizes = f"-G NSLICE={nsym} -G G={min(int(nsym), 16)}"
        size_text = f"NSLICE = {nsym}"
    else:
        sizes = f"-G NSYM={nsym}"
        size_text = f"NSYM = {nsym}"
    gold = " ".join(os.path.join(ROOT, "rtl", name) for name in names)
    gate = " ".join(os.path.join(copy, "gate", name) for name in names)
    with open(os.path.join(copy, "proof.eqy"), "w") as handle:
        for section, files in (("gold", gold), ("gate", gate)):
            handle.write(f"[{section}]\nread_slang -I{include} {sizes} {files} --top {top}\n"
                         f"prep -top {top}\n\n")
        handle.write("[strategy sby]\nuse sby\ndepth 4\nengine smtbmc bitwuzla\n")
    # partitions are proved side by side
    result = subprocess.run(["eqy", "-f", "-j", str(jobs), "proof.eqy"], cwd=copy, capture_output=True, text=True)
    if result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout:
        return True, f"{row['id']} proved equivalent by eqy on {top} at {size_text}"
    return False, f"{row['id']} SURVIVED, eqy did not prove {top} equivalent"


def prove_miter(row):
    """Runs dv/mutants/miter.py on the row; exit 0 means proved, anything else fails."""
    result = subprocess.run([sys.executable, os.path.join(ROOT, "dv", "mutants", "miter.py"), row["id"]],
                            cwd=ROOT, capture_output=True, text=True)
    text = (result.stdout.strip().splitlines() or [f"{row['id']} miter gave no result"])[-1]
    return result.returncode == 0, text


def waivers():
    listed = {}
    path = os.path.join(ROOT, "dv", "mutants", "waivers.txt")
    with open(path) as handle:
        for text in handle:
            if text.strip() and not text.startswith("#"):
                name, _, reason = text.strip().partition(" ")
                listed[name] = reason
    if len(listed) > 2:
        sys.exit("mutants: more than two waivers")
    return listed


def run(args):
    rows = [row for row in read_table() if row["unit"] in args.units]
    if args.rows:
        rows = [row for row in rows if row["id"] in args.rows.split(",")]
    if not rows:
        sys.exit("mutants: no rows for the selected units")
    work = os.path.join(ROOT, "build", "mutants")
    os.makedirs(work, exist_ok=True)
    waived = waivers()
    baseline = Baseline(work)
    killers_path = os.path.join(work, "killers.json")
    killers = {}
    if os.path.isfile(killers_path):
        with open(killers_path) as handle:
            killers = json.load(handle)
    killed = survived = 0
    for row in [row for row in rows if row["test"].startswith("retired:")]:
        print(f"{row['id']} {row['test']}", flush=True)
        rows.remove(row)

    def one(row):
        if row["id"] in waived:
            return True, f"{row['id']} waived: {waived[row['id']]}", None
        if row["test"].startswith("eqy:"):
            return prove_row(row, work, args.jobs) + (None,)
        if row["test"].startswith("miter:"):
            return prove_miter(row) + (None,)
        return run_row(row, work, baseline, killers.get(row["id"]))

    # The proofs take longest and start first. The other rows alternate
    # between tests, so that no two workers wait for the same first build.
    proofs = [row for row in rows if row["test"].startswith(("eqy:", "miter:"))]
    groups = {}
    for row in rows:
        if row not in proofs:
            groups.setdefault(row["test"], []).append(row)
    order = proofs[:]
    while any(groups.values()):
        for test in list(groups):
            if groups[test]:
                order.append(groups[test].pop(0))
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(one, row): row for row in order}
        for future in concurrent.futures.as_completed(futures):
            ok, text, run = future.result()
            print(text, flush=True)
            killed += ok
            survived += not ok
            if run:
                killers[futures[future]["id"]] = run
    with open(killers_path, "w") as handle:
        json.dump(killers, handle, indent=1, sort_keys=True)
    print(f"mutants: {killed} passed, {survived} failed")
    return 0 if survived == 0 else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    drawing = sub.add_parser("draw")
    drawing.add_argument("unit", choices=sorted(UNIT_FILES))
    drawing.add_argument("control", type=int)
    drawing.add_argument("data", type=int)
    drawing.add_argument("test")
    drawing.add_argument("--match", help="draw only lines whose text matches this regular expression")
    running = sub.add_parser("run")
    running.add_argument("units", nargs="+")
    running.add_argument("--jobs", type=int, default=os.cpu_count() or 2, help="rows at a time")
    running.add_argument("--rows", help="only these rows of the units, e.g. M43,M44")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
