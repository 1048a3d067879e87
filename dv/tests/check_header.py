#!/usr/bin/env python3

import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
REG_W = 32
ACC_W = 16


class Mismatch(Exception):
    pass


def fail(message):
    raise Mismatch(message)


# RESTRUCTUREDTEXT TABLES

def list_tables(text):
    """Yield (title, rows) for every list-table, each row a list of cell strings."""
    lines = text.splitlines()
    i = 0
    while i < len(lines):
        match = re.match(r"\s*\.\. list-table::\s*(.*)$", lines[i])
        if not match:
            i += 1
            continue
        title = match.group(1).strip()
        rows = []
        i += 1
        while i < len(lines) and (not lines[i].strip() or lines[i].startswith(" ")):
            line = lines[i]
            row = re.match(r"\s*\* - (.*)$", line)
            cell = re.match(r"\s+- (.*)$", line)
            if row:
                rows.append([row.group(1).strip()])
            elif cell and rows:
                rows[-1].append(cell.group(1).strip())
            elif line.strip() and rows and not line.strip().startswith(":"):
                rows[-1][-1] += " " + line.strip()
            i += 1
        yield title, rows


def find_table(text, first_header=None, title=None, header_cell=None):
    for table_title, rows in list_tables(text):
        if not rows:
            continue
        if title is not None and table_title == title:
            return rows
        if first_header is not None and rows[0][0] == first_header:
            return rows
        if header_cell is not None and header_cell in rows[0]:
            return rows
    fail("table not found: %s" % (title or first_header or header_cell))


def split_top(text):
    """Split on commas that are not inside parentheses."""
    parts, depth, current = [], 0, ""
    for char in text:
        if char == "(":
            depth += 1
        elif char == ")":
            depth -= 1
        if char == "," and depth == 0:
            parts.append(current.strip())
            current = ""
        else:
            current += char
    parts.append(current.strip())
    return parts


def parse_fields(reg, text):
    """Return [(name, msb, lsb)] for the field text of one register."""
    fields = []
    for item in split_top(text):
        match = re.match(r"\[(\d+)(?::(\d+))?\]\s*(.*)$", item)
        if not match:
            continue
        msb = int(match.group(1))
        lsb = int(match.group(2)) if match.group(2) else msb
        rest = match.group(3)
        named = re.match(r"([A-Z][A-Z0-9_]*)\s*(\(.*\))?$", rest)
        if named:
            name = named.group(1)
        elif not fields:
            name = reg
        else:
            words = re.findall(r"[A-Za-z][A-Za-z0-9]*_[A-Za-z0-9_]+", rest)
            if not words:
                fail("%s: cannot name field '%s'" % (reg, item))
            name = words[-1].upper()
        fields.append((name, msb, lsb))
    return fields


def parse_int(text, where):
    try:
        return int(text.replace("−", "-"), 0)
    except ValueError:
        fail("%s: not a number: '%s'" % (where, text))


def parse_index_set(text, where):
    match = re.match(r"(\d+)\.\.(\d+)$", text)
    if match:
        return list(range(int(match.group(1)), int(match.group(2)) + 1))
    return [parse_int(part.strip(), where) for part in text.split(",")]


def parse_values(text, indices, where):
    """One value, one per index, or 'V for k = K, D otherwise'."""
    match = re.match(r"(-?\d+) for k = (\d+), (-?\d+) otherwise$", text)
    if match:
        special, value, other = int(match.group(2)), int(match.group(1)), int(match.group(3))
        return {k: (value if k == special else other) for k in indices}
    parts = [part.strip() for part in text.split(",")]
    if len(parts) == 1:
        return {k: parse_int(parts[0], where) for k in indices}
    if len(parts) != len(indices):
        fail("%s: %d values for %d indices" % (where, len(parts), len(indices)))
    return {k: parse_int(part, where) for k, part in zip(indices, parts)}


def extend(value, width, signed, target):
    value &= (1 << width) - 1
    if signed and value >> (width - 1):
        value |= ((1 << target) - 1) ^ ((1 << width) - 1)
    return value


# C HEADER

def parse_header(text):
    body = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    directives = [line.strip() for line in body.splitlines() if line.strip()]
    for line in directives:
        if not line.startswith("#"):
            fail("header: not a preprocessor line: '%s'" % line)
    if len(directives) < 3 or not directives[0].startswith("#ifndef ") or directives[-1] != "#endif":
        fail("header: no include guard")
    guard = directives[0].split()[1]
    if directives[1] != "#define " + guard:
        fail("header: include guard not defined")
    objects, functions = {}, {}
    for line in directives[2:-1]:
        match = re.match(r"#define\s+(\w+)\(([^)]*)\)\s+(.+)$", line)
        if match:
            functions[match.group(1)] = (match.group(2).strip(), match.group(3).strip())
            continue
        match = re.match(r"#define\s+(\w+)\s+(.+)$", line)
        if not match:
            fail("header: unexpected line '%s'" % line)
        objects[match.group(1)] = match.group(2).strip()
    return objects, functions


def evaluate(expr, objects, where):
    expr = re.sub(r"\b(0[xX][0-9A-Fa-f]+|\d+)[uU]\b", r"\1", expr)
    for _ in range(8):
        expr = re.sub(r"\b(ERX_\w+)\b", lambda m: "(%s)" % objects.get(m.group(1), m.group(1)), expr)
        expr = re.sub(r"\b(0[xX][0-9A-Fa-f]+|\d+)[uU]\b", r"\1", expr)
    if not re.fullmatch(r"[0-9A-Fa-fxX+\-*()<>| ]+", expr):
        fail("%s: cannot evaluate '%s'" % (where, expr))
    return eval(expr)  # only digits and operators remain


# CHECK

def main(argv):
    interface = Path(argv[1]) if len(argv) > 1 else ROOT / "doc" / "interface.rst"
    specification = Path(argv[2]) if len(argv) > 2 else ROOT / "doc" / "specification.rst"
    header = Path(argv[3]) if len(argv) > 3 else ROOT / "sw" / "erx_lane_regs.h"
    iface_text = interface.read_text(encoding="utf-8")
    spec_text = specification.read_text(encoding="utf-8")
    objects, functions = parse_header(header.read_text(encoding="utf-8"))
    expected = {}

    def expect(name, value, where):
        expected[name] = (value, where)

    # coefficient index, widths and formats
    prose = " ".join(iface_text.split())
    match = re.search(r"(\d+)\.\.(\d+) taps, (\d+)\.\.(\d+) thresholds, (\d+) α, (\d+)\.\.(\d+) levels", prose)
    if not match:
        fail("interface: coefficient index sentence not found")
    tap0, tap_end, thr0, _, alpha, lvl0, lvl_end = (int(g) for g in match.groups())
    count = lvl_end + 1
    match = re.search(r"Field widths are (\d+) bits for taps, (\d+) bits for thresholds and levels and (\d+) bits for α", prose)
    if not match:
        fail("interface: field width sentence not found")
    tap_w, lvl_w, alpha_w = (int(g) for g in match.groups())
    for name, value in (("COUNT", count), ("TAP0", tap0), ("THR0", thr0), ("ALPHA", alpha), ("LVL0", lvl0),
                        ("TAP_WIDTH", tap_w), ("LVL_WIDTH", lvl_w), ("ALPHA_WIDTH", alpha_w)):
        expect("ERX_COEF_" + name, value, "coefficient table")
    width = {k: tap_w if k <= tap_end else alpha_w if k == alpha else lvl_w for k in range(count)}
    fraction = {}
    for row in find_table(spec_text, header_cell="Fraction bits")[1:]:
        for k in parse_index_set(row[0], "fraction table"):
            fraction[k] = parse_int(row[-1], "fraction table")
    if sorted(fraction) != list(range(count)):
        fail("specification: fraction bits do not cover every coefficient")

    # sequencer state codes
    for row in find_table(spec_text, header_cell="Code")[1:]:
        expect("ERX_STATE_" + row[0], parse_int(row[1], "state table"), "state table")

    # presets and bounds
    presets = {}
    for row in find_table(iface_text, title="Presets and bounds at reset")[1:]:
        indices = parse_index_set(row[0], "presets")
        shadow = parse_values(row[1], indices, "presets")
        low = parse_values(row[2], indices, "presets")
        high = parse_values(row[3], indices, "presets")
        for k in indices:
            presets[k] = (shadow[k], low[k], high[k])
    if sorted(presets) != list(range(count)):
        fail("interface: presets do not cover every coefficient")

    # register map
    rows = find_table(iface_text, first_header="Offset")
    if rows[0][:2] != ["Offset", "Name"] or "Reset" not in rows[0] or "Fields" not in rows[0]:
        fail("interface: register table header not recognised")
    column = {name: index for index, name in enumerate(rows[0])}
    for row in rows[1:]:
        offset, name, reset, field_text = (row[column[c]] for c in ("Offset", "Name", "Reset", "Fields"))
        array = re.match(r"(\w+)\[k\]$", name)
        reg = array.group(1) if array else name
        where = "register " + name
        if array:
            match = re.match(r"(0x[0-9A-Fa-f]+) \+ (\d+)k$", offset)
            if not match:
                fail("%s: offset '%s' not understood" % (where, offset))
            base, stride = int(match.group(1), 16), int(match.group(2))
            expect("ERX_%s_BASE" % reg, base, where)
            expect("ERX_%s_STRIDE" % reg, stride, where)
            macro = "ERX_%s_OFFSET" % reg
            if macro not in functions:
                fail("%s: %s(k) missing" % (where, macro))
            argument, body = functions[macro]
            for k in range(count):
                got = evaluate(re.sub(r"\b%s\b" % argument, str(k), body), objects, macro)
                if got != base + stride * k:
                    fail("%s(%d) = 0x%X, expected 0x%X" % (macro, k, got, base + stride * k))
        else:
            expect("ERX_%s_OFFSET" % reg, parse_int(offset, where), where)

        fields = parse_fields(reg, field_text)
        if not fields and not array:
            fields = [(reg, REG_W - 1, 0)]
        field_width = {field: msb - lsb + 1 for field, msb, lsb in fields}
        field_lsb = {field: lsb for field, msb, lsb in fields}

        if reset == "build":
            pass
        elif reset in ("presets", "bounds"):
            if not array:
                fail("%s: per-coefficient reset on a single register" % where)
            for k in range(count):
                shadow, low, high = presets[k]
                signed = k != alpha
                if reg == "BOUND":
                    low_w, high_w = field_width.get("LO"), field_width.get("HI")
                    if not low_w or not high_w:
                        fail("%s: LO and HI fields not found" % where)
                    value = (extend(high, width[k], signed, high_w) << field_lsb["HI"]) | \
                        (extend(low, width[k], signed, low_w) << field_lsb["LO"])
                elif reg == "ACTIVE":
                    value = extend(shadow << fraction[k], ACC_W, signed, REG_W)
                else:
                    value = extend(shadow, width[k], signed, REG_W)
                expect("ERX_%s_RESET_%d" % (reg, k), value, where)
        else:
            expect("ERX_%s_RESET" % reg, parse_int(reset, where), where)

        for field, msb, lsb in fields:
            prefix = "ERX_%s" % reg if field == reg else "ERX_%s_%s" % (reg, field)
            expect(prefix + "_SHIFT", lsb, where)
            expect(prefix + "_MASK", ((1 << (msb - lsb + 1)) - 1) << lsb, where)

    # compare both ways
    for name, (value, where) in expected.items():
        if name not in objects:
            fail("%s: %s missing from the header" % (where, name))
        got = evaluate(objects[name], objects, name)
        if got != value:
            fail("%s: %s is 0x%X, expected 0x%X" % (where, name, got, value))
    for name in objects:
        if re.search(r"_(OFFSET|BASE|STRIDE|RESET(_\d+)?|SHIFT|MASK)$", name) or name.startswith(("ERX_STATE_", "ERX_COEF_")):
            if name not in expected:
                fail("header: %s is not in the register map" % name)
    print("check_header: %d macros agree with the register map" % len(expected))
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main(sys.argv))
    except (Mismatch, OSError, UnicodeDecodeError) as error:
        print("check_header: %s" % error, file=sys.stderr)
        sys.exit(1)
