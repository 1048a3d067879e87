#!/usr/bin/env python3
"""Proves a mutant row of the form miter:MODULE:NSYM equivalent to rtl/ with SymbiYosys."""
import argparse
import json
import os
import re
import shutil
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import mutants  # noqa: E402

ROOT = mutants.ROOT
HERE = os.path.join(ROOT, "dv", "mutants")


def row_by_id(name):
    for row in mutants.read_table():
        if row["id"] == name:
            return row
    sys.exit(f"miter: no row {name}")


def read_settings(path):
    """Reads the // free:, depth:, cover:, engine:, nsym:, groups: and timeout: lines of a harness file."""
    settings = {"free": [], "depth": None, "cover": "40", "timeout": "1800",
                "engine": "smtbmc bitwuzla", "nsym": "", "groups": None}
    with open(path) as handle:
        for text in handle:
            match = re.match(r"^\s*//\s*(free|depth|cover|timeout|engine|nsym|groups):\s*(.*?)\s*$", text)
            if match:
                key, value = match.groups()
                if key == "free":
                    settings["free"] += value.split()
                else:
                    settings[key] = value
    if settings["depth"] is None:
        sys.exit(f"miter: {path} gives no depth")
    return settings


def sanitize(name):
    return re.sub(r"[^A-Za-z0-9_]", "_", name.lstrip("\\"))


def escaped(name):
    if re.fullmatch(r"[A-Za-z_][A-Za-z0-9_$]*", name):
        return name
    return "\\" + name + " "


def build_gate(row, work):
    gate = os.path.join(work, "gate")
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(gate, "rtl"))
    target = os.path.join(gate, row["file"])
    with open(target) as handle:
        lines = handle.read().split("\n")
    index = mutants.locate(lines, row)
    if index is None:
        sys.exit(f"miter: {row['id']} line gone from {row['file']}")
    lines[index] = row["new"]
    with open(target, "w") as handle:
        handle.write("\n".join(lines))
    return gate


def rtl_files(base, top="erx_lane"):
    listing = "erx_adccal.f" if top.startswith("erx_adccal") else "erx_lane.f"
    with open(os.path.join(ROOT, "rtl", listing)) as handle:
        names = [text.strip() for text in handle if text.strip().endswith(".v")]
    return " ".join(os.path.join(base, name) for name in names)


def sizes(top, nsym, settings):
    """Parameters and their text. erx_adccal takes NSLICE and its group count G."""
    if top.startswith("erx_adccal"):
        groups = settings["groups"] or str(min(int(nsym), 16))
        return f"-G NSLICE={nsym} -G G={groups}", f"NSLICE = {nsym}, G = {groups}"
    return f"-G NSYM={nsym}", f"NSYM = {nsym}"


def flatten(top, nsym, settings, gate, work):
    """Both copies flattened into one RTLIL file, with their registers as outputs."""
    steps = []
    for side, base in (("gold", ROOT), ("gate", gate)):
        steps += [
            f"read_slang --no-implicit-memories -I{os.path.join(base, 'rtl', 'include')} "
            f"{sizes(top, nsym, settings)[0]} {rtl_files(base, top)} --top {top}",
            f"hierarchy -top {top}",
            "proc",
            "flatten",
            "memory -nomap",
            "memory_map",
            "opt_clean",
            f"rename {top} miter_{side}",
            f"design -stash {side}",
        ]
    steps += [
        "design -copy-from gold -as miter_gold miter_gold",
        "design -copy-from gate -as miter_gate miter_gate",
        "expose -dff -shared miter_gold miter_gate",
        "write_rtlil design.il",
        "write_json design.json",
    ]
    with open(os.path.join(work, "flatten.ys"), "w") as handle:
        handle.write("\n".join(steps) + "\n")
    result = subprocess.run(["yosys", "-q", "-l", "flatten.log", "flatten.ys"], cwd=work,
                            capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit(f"miter: yosys failed, see {os.path.join(work, 'flatten.log')}")
    with open(os.path.join(work, "design.json")) as handle:
        modules = json.load(handle)["modules"]
    return modules["miter_gold"], modules["miter_gate"]


def harness(gold, gate, original, settings, invariants, parameters=()):
    ports = gold["ports"]
    if set(ports) != set(gate["ports"]):
        sys.exit("miter: the two copies expose different registers")
    inputs = [name for name in ports if ports[name]["direction"] == "input"]
    outputs = [name for name in ports if ports[name]["direction"] == "output"]
    registers = [name for name in outputs if name not in original]
    free = set(settings["free"])
    missing = free - {sanitize(name) for name in registers}
    if missing:
        sys.exit(f"miter: free registers not found: {' '.join(sorted(missing))}")
    seen = {}
    for name in ports:
        clash = seen.setdefault(sanitize(name), name)
        if clash != name:
            sys.exit(f"miter: {clash} and {name} share one harness name")

    def width(name):
        return len(ports[name]["bits"])

    lines = ["module miter_top ("]
    lines += [f"    input wire [{width(name) - 1}:0] {sanitize(name)}," for name in inputs]
    lines[-1] = lines[-1].rstrip(",")
    lines += [");", ""]
    for side in ("gold", "gate"):
        for name in outputs:
            lines.append(f"  wire [{width(name) - 1}:0] {side}_{sanitize(name)};")
    lines.append("")
    for side in ("gold", "gate"):
        lines.append(f"  miter_{side} u_{side} (")
        connections = [f"      .{escaped(name)}({sanitize(name)})" for name in inputs]
        connections += [f"      .{escaped(name)}({side}_{sanitize(name)})" for name in outputs]
        lines.append(",\n".join(connections))
        lines += ["  );", ""]

    lines += [
        "  // POWER-UP AND RESET",
        "  // Both copies start from the same state and in rst_n. A free register",
        "  // is left out, because its reset value reaches the output at once.",
        "  reg first = 1'b1;",
        "",
        "  always @(posedge clk) first <= 1'b0;",
        "",
        "  always @* begin",
        "    if (first) begin",
        "      assume (!rst_n);",
    ]
    for name in registers:
        if sanitize(name) not in free:
            lines.append(f"      assume (gold_{sanitize(name)} == gate_{sanitize(name)});")
    lines += ["    end", "  end", "", "  // OUTPUTS AND REGISTERS", "  always @* begin"]
    for name in outputs:
        if sanitize(name) not in free:
            lines.append(f"    assert (gold_{sanitize(name)} == gate_{sanitize(name)});")
    lines += ["  end", "", "  // INVARIANTS OF THE FREE REGISTERS"]
    lines += [f"  localparam integer {name} = {value};" for name, value in parameters]
    lines += [text.rstrip("\n") for text in invariants]
    lines += ["", "endmodule"]
    return "\n".join(lines) + "\n", len(registers)


def run_sby(work, name, tasks):
    status = {}
    for task in tasks:
        subprocess.run(["sby", "-f", f"{name}.sby", task], cwd=work, capture_output=True,
                       text=True, env=dict(os.environ, TMPDIR="/tmp"))
        try:
            with open(os.path.join(work, f"{name}_{task}", "status")) as handle:
                status[task] = handle.read().split()[0]
        except (OSError, IndexError):
            status[task] = "ERROR"
    return status


def prove_environment(row, nsym):
    """Proves on erx_lane what the miter harness assumes of the lane."""
    harness_file = os.path.join(HERE, f"miter_{row['id']}_env.sv")
    if not os.path.exists(harness_file):
        return True, []
    settings = read_settings(harness_file)
    lane_sizes = [nsym] + [size for size in settings.get("nsym", "").split() if size != nsym]
    reports = []
    proved = True
    for size in lane_sizes:
        work = os.path.join(ROOT, "build", "mutants", f"{row['id']}_env_{size}")
        shutil.rmtree(work, ignore_errors=True)
        os.makedirs(work)
        include = os.path.join(ROOT, "rtl", "include")
        with open(os.path.join(work, "env.sby"), "w") as handle:
            handle.write(
                "[tasks]\nprove\n\n"
                f"[options]\nmode prove\ndepth {settings['depth']}\ntimeout {settings['timeout']}\n\n"
                f"[engines]\n{settings['engine']}\n\n"
                f"[script]\nread_slang -I{include} -G NSYM={size} {rtl_files(ROOT)} "
                f"{harness_file} --top miter_env\nprep -top miter_env\n")
        status = run_sby(work, "env", ["prove"])["prove"]
        proved &= status == "PASS"
        reports.append(f"lane property at NSYM = {size} {status}")
    return proved, reports


def original_ports(top, nsym, settings, work):
    """The ports of the unflattened module, to tell them from exposed registers."""
    script = (f"read_slang -I{os.path.join(ROOT, 'rtl', 'include')} {sizes(top, nsym, settings)[0]} "
              f"{rtl_files(ROOT, top)} --top {top}; hierarchy -top {top}; write_json ports.json")
    result = subprocess.run(["yosys", "-q", "-p", script], cwd=work, capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit("miter: yosys could not read the module ports")
    with open(os.path.join(work, "ports.json")) as handle:
        return set(json.load(handle)["modules"][top]["ports"])


def prove_miter(row, top, nsym, settings, invariants, work):
    """Builds the harness of one size in work and runs its prove and cover tasks."""
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    gate = build_gate(row, work)
    original = original_ports(top, nsym, settings, work)
    gold_module, gate_module = flatten(top, nsym, settings, gate, work)
    parameters = re.findall(r"-G (\w+)=(\d+)", sizes(top, nsym, settings)[0])
    text, count = harness(gold_module, gate_module, original, settings, invariants, parameters)
    with open(os.path.join(work, "miter_top.sv"), "w") as handle:
        handle.write(text)

    with open(os.path.join(work, "miter.sby"), "w") as handle:
        handle.write(
            "[tasks]\nprove\ncover\n\n"
            "[options]\n"
            f"prove: mode prove\nprove: depth {settings['depth']}\n"
            f"cover: mode cover\ncover: depth {settings['cover']}\n"
            f"timeout {settings['timeout']}\n\n"
            f"[engines]\nprove: {settings['engine']}\ncover: smtbmc yices\n\n"
            "[script]\nread_rtlil design.il\nread_verilog -formal miter_top.sv\n"
            "prep -top miter_top\n\n"
            f"[files]\n{os.path.join(work, 'design.il')}\n{os.path.join(work, 'miter_top.sv')}\n")
    return run_sby(work, "miter", ["prove", "cover"]), count


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("row")
    parser.add_argument("--module", help="module to prove on, in place of the row's")
    parser.add_argument("--nsym", help="NSYM to prove at, in place of the row's")
    parser.add_argument("--invariants", help="invariant file, in place of miter_<id>.sv")
    args = parser.parse_args()

    row = row_by_id(args.row)
    fields = row["test"].split(":")
    if fields[0] != "miter" and not args.module:
        sys.exit(f"miter: {row['id']} is not a miter row")
    top = args.module or fields[1]
    nsym = args.nsym or fields[2]
    invariant_file = args.invariants or os.path.join(HERE, f"miter_{row['id']}.sv")
    settings = read_settings(invariant_file)
    with open(invariant_file) as handle:
        invariants = handle.readlines()

    # erx_adccal is proved at every group count the harness lists
    counts = (settings["groups"] or "").split() or [None]
    proved = True
    for groups in counts:
        once = dict(settings, groups=groups)
        name = f"{row['id']}_miter_{top}_{nsym}" + (f"_g{groups}" if groups else "")
        work = os.path.join(ROOT, "build", "mutants", name)
        status, count = prove_miter(row, top, nsym, once, invariants, work)
        lane_proved, lane_reports = prove_environment(row, nsym)
        passed = status["prove"] == "PASS" and status["cover"] == "PASS" and lane_proved
        proved &= passed
        print(f"{row['id']} {'PROVED' if passed else 'NOT PROVED'} on {top} at {sizes(top, nsym, once)[1]}: "
              f"k-induction at depth {settings['depth']} {status['prove']}, "
              f"cover {status['cover']}, {count} register pairs" +
              "".join(f", {text}" for text in lane_reports))
    if len(counts) > 1:
        print(f"{row['id']} {'PROVED' if proved else 'NOT PROVED'} on {top} at NSLICE = {nsym}, "
              f"G = {', '.join(counts)}")
    return 0 if proved else 1


if __name__ == "__main__":
    sys.exit(main())
