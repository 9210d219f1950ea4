#!/usr/bin/env python3
# ============================================================================
# lec_netlist.py : routed netlist without physical-only cells
# ============================================================================
"""Copies a routed Verilog netlist without its tap, fill and decap cells.

Usage: lec_netlist.py ROUTED.v OUT.v [PATTERN ...]

Each PATTERN is a cell name with shell wildcards (default: the ASAP7 tap,
filler and decap cells). Prints how many instances of each were dropped.
"""

import collections
import fnmatch
import pathlib
import re
import sys

PHYSICAL_CELLS = ["TAPCELL*", "FILLER*", "DECAP*"]

STATEMENT = re.compile(r"\s*([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")


def main():
    if len(sys.argv) < 3:
        raise SystemExit(__doc__)
    source, target = pathlib.Path(sys.argv[1]), pathlib.Path(sys.argv[2])
    patterns = sys.argv[3:] or PHYSICAL_CELLS

    # Statements end at ';' outside escaped names, which hold no ';' in
    # the flow's netlists, so a plain split keeps every statement whole.
    text = source.read_text()
    dropped = collections.Counter()
    kept = []
    for statement in text.split(";"):
        match = STATEMENT.match(statement)
        cell = match.group(1) if match else None
        if cell and any(fnmatch.fnmatchcase(cell, pattern) for pattern in patterns):
            dropped[cell] += 1
            continue
        kept.append(statement)

    target.write_text(";".join(kept))
    for cell, count in sorted(dropped.items()):
        print(f"dropped {count} {cell}")
    if not dropped:
        print("dropped no cell")


if __name__ == "__main__":
    main()
