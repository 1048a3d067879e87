#!/usr/bin/env python3
"""Draws one-line RTL faults into mutants.tsv and runs them against their tests.

The table in mutants.tsv holds deliberate test bugs. Each row is applied to a
copy of the sources in the build folder, never to the product. A row's test
column names the test that catches it, or eqy:MODULE:NSYM where the row was
proved equivalent, and dv/mutants/waivers.txt holds the waived rows.
"""
import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys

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


def candidates(unit):
    pattern = re.compile(UNIT_FILES[unit])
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
                if mutate(text) is None:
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
    found = candidates(args.unit)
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


def run_row(row, work):
    """Applies one row to a copy of the sources and runs its test there."""
    # a copy of the sources, so every relative path of the runners stays inside it
    copy = os.path.join(work, row["id"])
    shutil.rmtree(copy, ignore_errors=True)
    for folder in ("rtl", "dv"):
        shutil.copytree(os.path.join(ROOT, folder), os.path.join(copy, folder),
                        ignore=shutil.ignore_patterns("__pycache__"))
    target = os.path.join(copy, row["file"])
    with open(target) as handle:
        lines = handle.read().split("\n")
    index = locate(lines, row)
    if index is None:
        return False, f"{row['id']} line-gone {row['file']}:{row['line']}"
    lines[index] = row["new"]
    with open(target, "w") as handle:
        handle.write("\n".join(lines))
    command = [sys.executable, os.path.join(copy, "dv", "run_tests.py"), "--only", row["test"],
               "--quiet", "--jobs", "1"]
    result = subprocess.run(command, cwd=copy, capture_output=True, text=True)
    if result.returncode == 2:
        return False, f"{row['id']} build-error {row['file']}:{row['line']}"
    if result.returncode != 0:
        shutil.rmtree(copy, ignore_errors=True)
        return True, f"{row['id']} killed by {row['test']}"
    return False, f"{row['id']} SURVIVED {row['test']} {row['file']}:{row['line']}"


def prove_row(row, work):
    """Runs eqy between rtl/ and a copy with the row applied, on the row's module."""
    top, nsym = row["test"].split(":")[1:3]
    copy = os.path.join(work, row["id"] + "_eqy")
    shutil.rmtree(copy, ignore_errors=True)
    os.makedirs(os.path.join(copy, "gate"))
    unit = row["file"].split("/")[-1].split("_")[1].split(".")[0]
    names = [name for name in sorted(os.listdir(os.path.join(ROOT, "rtl")))
             if re.match(UNIT_FILES[unit], name)]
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
    gold = " ".join(os.path.join(ROOT, "rtl", name) for name in names)
    gate = " ".join(os.path.join(copy, "gate", name) for name in names)
    with open(os.path.join(copy, "proof.eqy"), "w") as handle:
        for section, files in (("gold", gold), ("gate", gate)):
            handle.write(f"[{section}]\nread_slang -I{include} -G NSYM={nsym} {files} --top {top}\n"
                         f"prep -top {top}\n\n")
        handle.write("[strategy sby]\nuse sby\ndepth 4\nengine smtbmc bitwuzla\n")
    result = subprocess.run(["eqy", "-f", "proof.eqy"], cwd=copy, capture_output=True, text=True)
    if result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout:
        return True, f"{row['id']} proved equivalent by eqy on {top} at NSYM = {nsym}"
    return False, f"{row['id']} SURVIVED, eqy did not prove {top} equivalent"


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
    if not rows:
        sys.exit("mutants: no rows for the selected units")
    work = os.path.join(ROOT, "build", "mutants")
    waived = waivers()
    killed = survived = 0

    def one(row):
        if row["id"] in waived:
            return True, f"{row['id']} waived: {waived[row['id']]}"
        if row["test"].startswith("eqy:"):
            return prove_row(row, work)
        return run_row(row, work)

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for ok, text in pool.map(one, rows):
            print(text, flush=True)
            killed += ok
            survived += not ok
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
    running = sub.add_parser("run")
    running.add_argument("units", nargs="+")
    running.add_argument("--jobs", type=int, default=4)
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
