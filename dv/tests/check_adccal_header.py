#!/usr/bin/env python3

import re
import sys
from pathlib import Path

from check_header import Mismatch, evaluate, fail, find_table, parse_fields, parse_header, parse_int

ROOT = Path(__file__).resolve().parents[2]
REG_W = 32
PREFIX = "ERX_ADCCAL_"
TABLE = "erx_adccal registers"


def chapter(text):
    """The erx_adccal chapter of the interface document."""
    match = re.search(r"^erx_adccal\n-{10,}\n", text, flags=re.M)
    if not match:
        fail("interface: chapter erx_adccal not found")
    return text[match.end():]


def main(argv):
    interface = Path(argv[1]) if len(argv) > 1 else ROOT / "doc" / "interface.rst"
    header = Path(argv[2]) if len(argv) > 2 else ROOT / "sw" / "erx_adccal_regs.h"
    text = chapter(interface.read_text(encoding="utf-8"))
    objects, functions = parse_header(header.read_text(encoding="utf-8"))
    if functions:
        fail("header: unexpected function-like macro %s" % sorted(functions)[0])
    expected = {}

    # kind codes
    match = re.search(r"``trim_kind``\s+- out\s+- 2\s+- 0 offset, 1 gain, 2 skew", text)
    if not match:
        fail("interface: trim_kind codes not found")
    for name, value in (("OFFSET", 0), ("GAIN", 1), ("SKEW", 2)):
        expected[PREFIX + "KIND_" + name] = (value, "trim_kind")

    # register map
    rows = find_table(text, title=TABLE)
    if rows[0][:2] != ["Offset", "Name"] or "Reset" not in rows[0] or "Fields" not in rows[0]:
        fail("interface: register table header not recognised")
    column = {name: index for index, name in enumerate(rows[0])}
    for row in rows[1:]:
        offset, reg, reset, field_text = (row[column[c]] for c in ("Offset", "Name", "Reset", "Fields"))
        where = "register " + reg
        expected[PREFIX + reg + "_OFFSET"] = (parse_int(offset, where), where)
        if reset != "build":
            expected[PREFIX + reg + "_RESET"] = (parse_int(reset, where), where)
        fields = parse_fields(reg, field_text) or [(reg, REG_W - 1, 0)]
        for field, msb, lsb in fields:
            name = PREFIX + reg if field == reg else PREFIX + reg + "_" + field
            expected[name + "_SHIFT"] = (lsb, where)
            expected[name + "_MASK"] = (((1 << (msb - lsb + 1)) - 1) << lsb, where)

    # compare both ways
    for name, (value, where) in expected.items():
        if name not in objects:
            fail("%s: %s missing from the header" % (where, name))
        got = evaluate(objects[name], objects, name)
        if got != value:
            fail("%s: %s is 0x%X, expected 0x%X" % (where, name, got, value))
    for name in objects:
        if name not in expected and re.search(r"_(OFFSET|RESET|SHIFT|MASK)$|^ERX_ADCCAL_KIND_", name):
            fail("header: %s is not in the register map" % name)
    print("check_adccal_header: %d macros agree with the register map" % len(expected))
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main(sys.argv))
    except (Mismatch, OSError, UnicodeDecodeError) as error:
        print("check_adccal_header: %s" % error, file=sys.stderr)
        sys.exit(1)
