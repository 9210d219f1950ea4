#!/usr/bin/env python3
# ============================================================================
# check_layout.py : release checks read from the flow's reports
# ============================================================================
"""Prints one line per release check of a routed block and exits 1 on a miss.

Usage: check_layout.py WORK_DIR DESIGN
"""

import json
import pathlib
import re
import sys


def metrics(path):
    if not path.exists():
        raise SystemExit(f"FAIL missing report {path}")
    return json.loads(path.read_text())


def unrouted_nets(def_path):
    if not def_path.exists():
        raise SystemExit(f"FAIL missing layout {def_path}")
    text = def_path.read_text()
    section = re.search(r"^NETS \d+ ;(.*?)^END NETS", text, re.S | re.M)
    if not section:
        raise SystemExit(f"FAIL no NETS section in {def_path}")
    missing = []
    for net in section.group(1).split(";"):
        words = net.split()
        if len(words) < 2 or words[0] != "-":
            continue
        pins = net.count("(")
        if pins >= 2 and "ROUTED" not in net:
            missing.append(words[1])
    return missing


# 6_corners.txt holds "corner NAME setup SLACK hold SLACK" per corner
def corner_slacks(path):
    if not path.exists():
        raise SystemExit(f"FAIL missing report {path}")
    slacks = {}
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) == 6 and words[0] == "corner":
            slacks[words[1]] = {"setup": float(words[3]), "hold": float(words[5])}
    return slacks


# 6_gates.txt holds "gates N", "enable CORNER CHECK timed N worst SLACK"
# and "unclocked N"
def gate_figures(path):
    if not path.exists():
        raise SystemExit(f"FAIL missing report {path}")
    figures = {}
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) == 2 and words[0] in ("gates", "unclocked"):
            figures[words[0]] = int(words[1]) if words[1].isdigit() else words[1]
        elif len(words) == 7 and words[0] == "enable":
            worst = None if words[6] == "none" else float(words[6])
            figures[(words[1], words[2])] = (int(words[4]), worst)
    return figures


def netlist_gates(path):
    if not path.exists():
        raise SystemExit(f"FAIL missing netlist {path}")
    return len(re.findall(r"^\s*ICG\w+\s", path.read_text(), re.M))


def main():
    work, design = pathlib.Path(sys.argv[1]), sys.argv[2]
    logs = work / "logs" / "asap7" / design / "base"
    reports = work / "reports" / "asap7" / design / "base"
    results = work / "results" / "asap7" / design / "base"

    finish = metrics(logs / "6_report.json")
    route = metrics(logs / "5_2_route.json")
    finish_text = (reports / "6_finish.rpt").read_text()
    corners = sorted(set(re.findall(r"^Corner: (\w+)", finish_text, re.M)))
    missing = unrouted_nets(results / "6_final.def")
    slacks = corner_slacks(reports / "6_corners.txt")

    checks = [
        ("corners analysed", " ".join(corners), corners == ["BC", "WC"]),
        ("setup worst slack (ps)", finish["finish__timing__setup__ws"],
         finish["finish__timing__setup__ws"] >= 0),
        ("hold worst slack (ps)", finish["finish__timing__hold__ws"],
         finish["finish__timing__hold__ws"] >= 0),
    ]
    for corner in ("WC", "BC"):
        for check in ("setup", "hold"):
            slack = slacks.get(corner, {}).get(check)
            checks.append((f"{check} worst slack at {corner} (ps)", slack,
                           slack is not None and slack >= 0))
    gates = gate_figures(reports / "6_gates.txt")
    synthesis_gates = netlist_gates(results / "1_2_yosys.v")
    checks.append(("clock gates, synthesis and layout",
                   f"{synthesis_gates} {gates.get('gates')}",
                   gates.get("gates") == synthesis_gates))
    for corner in ("WC", "BC"):
        for check in ("setup", "hold"):
            timed, worst = gates.get((corner, check), (0, None))
            checks.append((f"gate enable {check} at {corner}, timed and worst (ps)",
                           f"{timed} {worst}",
                           timed == synthesis_gates and worst is not None and worst >= 0))
    checks.append(("registers without a clock", gates.get("unclocked"),
                   gates.get("unclocked") == 0))
    checks += [
        ("router DRC violations", route["detailedroute__route__drc_errors"],
         route["detailedroute__route__drc_errors"] == 0),
        ("nets without routing", len(missing), not missing),
    ]
    failed = 0
    for name, value, ok in checks:
        print(f"{'PASS' if ok else 'FAIL'} {name}: {value}")
        failed += not ok
    print(f"{len(checks) - failed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
