#!/usr/bin/env python3
# ============================================================================
# split_units.py : top-level glue of a netlist with units kept apart
# ============================================================================
"""Writes the golden of the top-level glue check.

Usage: split_units.py NETLIST RTL_DIR OUT_DIR UNIT...

The netlist must hold each unit (sbg_UNIT) as a module of its own. Each unit
module is copied as sbg_UNIT_netlist, and a wrapper named sbg_UNIT is written
with the port list of the RTL module, holding that netlist module alone. The
RTL top level read with these wrappers is then the RTL glue around the very
units of the netlist. OUT_DIR gets units.v, wrappers.sv and glue.f, the file
list of that golden.

The candidate, candidate.v, is the netlist with the same level added: each
unit module renamed and held by a wrapper with the netlist's own ports, so
that a register has the same name on both sides.
"""

import pathlib
import re
import sys

MODULE = re.compile(r"module\s+([A-Za-z_][\w$]*)")


def netlist_modules(text):
    modules = {}
    name = None
    lines = []
    for line in text.splitlines(keepends=True):
        match = MODULE.match(line)
        if match and name is None:
            name, lines = match.group(1), []
        if name is not None:
            lines.append(line)
            if line.startswith("endmodule"):
                modules[name] = "".join(lines)
                name = None
    if name is not None:
        raise SystemExit(f"FAIL module {name} has no endmodule")
    return modules


# The RTL port list ends at the first line that starts with ");".
def rtl_header(rtl, name):
    path = next((folder / f"{name}.sv" for folder in (rtl, rtl / "common")
                 if (folder / f"{name}.sv").exists()), rtl / f"{name}.sv")
    lines = path.read_text().splitlines(keepends=True)
    start = next((i for i, line in enumerate(lines)
                  if re.match(rf"module\s+{name}\b", line)), None)
    if start is None:
        raise SystemExit(f"FAIL {path} declares no module {name}")
    end = next((i for i in range(start, len(lines)) if lines[i].startswith(");")), None)
    if end is None:
        raise SystemExit(f"FAIL the port list of {name} in {path} has no end")
    return "".join(lines[start:end + 1])


# packages that the units' file lists name, in their order
def packages(rtl, units):
    found = []
    for unit in units:
        files = rtl / f"{unit}.f"
        if not files.exists():
            continue
        for line in files.read_text().split():
            if line.endswith("_pkg.sv") and line not in found:
                found.append(line)
    return found


# netlist wrapper: the port declarations of the unit, and one instance
def netlist_wrapper(text, unit):
    head = text[:text.index(";") + 1]
    ports = re.findall(r"[A-Za-z_][\w$]*", head[head.index("(") + 1:])
    declarations = [line for line in text.splitlines()
                    if re.match(r"\s*(input|output|inout)\b", line)]
    if len(declarations) != len(ports):
        raise SystemExit(f"FAIL {unit}: {len(ports)} ports, {len(declarations)} declarations")
    connections = ",\n".join(f"    .{port}({port})" for port in ports)
    return (head + "\n" + "\n".join(declarations) + "\n"
            + f"  {unit}_netlist u_netlist (\n{connections}\n  );\nendmodule\n")


def main():
    if len(sys.argv) < 5:
        raise SystemExit(__doc__)
    netlist, rtl, out = map(pathlib.Path, sys.argv[1:4])
    units = ["sbg_" + unit for unit in sys.argv[4:]]
    modules = netlist_modules(netlist.read_text())
    missing = [unit for unit in units if unit not in modules]
    if missing:
        raise SystemExit(f"FAIL not kept apart in the netlist: {' '.join(missing)}")

    out.mkdir(parents=True, exist_ok=True)
    renamed = [MODULE.sub(f"module {unit}_netlist", modules[unit], count=1) for unit in units]
    (out / "units.v").write_text("".join(renamed))

    candidate = [text for name, text in modules.items() if name not in units]
    candidate += renamed + [netlist_wrapper(modules[unit], unit) for unit in units]
    (out / "candidate.v").write_text("".join(candidate))

    wrappers = []
    for unit in units:
        wrappers.append(rtl_header(rtl, unit))
        wrappers.append(f"\n  {unit}_netlist u_netlist (.*);\n\nendmodule\n\n")
    (out / "wrappers.sv").write_text("".join(wrappers))

    sources = [str(rtl / "sbg_pkg.sv")] + packages(rtl, units)
    sources += [str(rtl / "sbg_top.sv")]
    sources += [str(out / "wrappers.sv"), str(out / "units.v")]
    (out / "glue.f").write_text("\n".join(sources) + "\n")
    print(f"{len(units)} units split from {netlist}")


if __name__ == "__main__":
    main()
