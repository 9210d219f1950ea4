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

# outputs that rst_ni may reach through the clear pin of the port enable flop
HANDSHAKE_PORTS = ("m_axi_arvalid_o", "m_axi_awvalid_o", "m_axi_wvalid_o",
                   "m_axi_bready_o", "m_axi_rready_o",
                   "s_axil_awready_o", "s_axil_wready_o", "s_axil_arready_o",
                   "s_axil_bvalid_o", "s_axil_rvalid_o")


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


def number(text, kind):
    try:
        return kind(text)
    except ValueError:
        return None


# 6_reset.txt holds the recovery and removal figures of the clear pins, the
# setup and hold figures from the synchronizer to the data pins of the edge
# flops, the paths through clear pins to the edge ports, the paths from the
# synchronizer to the handshake ports with the port enable held low, and the
# setup slack through clear pins to the AXI4 and register ports, from the
# synchronizer and from rst_ni. A line of any other form is kept as unread.
def reset_figures(path):
    if not path.exists():
        raise SystemExit(f"FAIL missing report {path}")
    figures = {"unread": [], "other": {}, "input": {}}
    for line in path.read_text().splitlines():
        words = line.split()
        if not words:
            continue
        if words[:3] == ["reset", "edge", "flops"] and len(words) == 4:
            figures["flops"] = number(words[3], int)
        elif (words[:3] == ["reset", "edge", "flops"] and len(words) == 9
              and words[5] == "timed" and words[7] == "worst"):
            figures[("flops", words[3], words[4])] = (number(words[6], int),
                                                      number(words[8], float))
        elif words[:3] == ["reset", "edge", "ports"] and len(words) == 4:
            figures["edge ports"] = number(words[3], int)
        elif (words[:2] == ["reset", "edge"] and len(words) == 5
              and words[3] == "clear_paths"):
            figures[("edge", words[2])] = number(words[4], int)
        elif words[:3] == ["reset", "other", "groups"] and len(words) == 4:
            figures["other groups"] = number(words[3], int)
        elif words[:3] == ["reset", "handshake", "ports"] and len(words) == 4:
            figures["handshake ports"] = tuple(words[3].split(","))
        elif (words[:2] == ["reset", "handshake"] and len(words) == 5
              and words[3] == "clear_paths"):
            figures[("handshake", words[2])] = number(words[4], int)
        elif other_figure(words) is not None:
            figures["other"].setdefault(words[2], {})[words[3]] = other_figure(words)
        elif (len(words) == 6 and words[:2] == ["reset", "input"]
              and words[3:5] == ["edge", "clear_paths"]):
            figures[("input edge", words[2])] = number(words[5], int)
        elif input_figure(words) is not None:
            figures["input"][words[2]] = input_figure(words)
        elif (len(words) == 12 and words[0] == "clear"
              and words[2:4] == ["recovery", "timed"] and words[5] == "worst"
              and words[7:9] == ["removal", "timed"] and words[10] == "worst"):
            figures[("clear", words[1], "recovery")] = (number(words[4], int),
                                                        number(words[6], float))
            figures[("clear", words[1], "removal")] = (number(words[9], int),
                                                       number(words[11], float))
        else:
            figures["unread"].append(line)
    return figures


# "reset other CORNER GROUP setup timed N worst SLACK port NAME", where GROUP
# is m_axi or s_axil and a group that no path reaches has the slack and the
# port "none"
def other_figure(words):
    if (len(words) != 11 or words[:2] != ["reset", "other"]
            or words[3] not in ("m_axi", "s_axil")
            or words[4:6] != ["setup", "timed"] or words[7] != "worst"
            or words[9] != "port"):
        return None
    timed, worst, port = number(words[6], int), words[8], words[10]
    if timed is None:
        return None
    if timed == 0:
        return (0, None, None) if (worst, port) == ("none", "none") else None
    worst = number(worst, float)
    return None if worst is None or port == "none" else (timed, worst, port)


# "reset input CORNER other timed N worst SLACK ports NAME,NAME,...", with
# the slack and the ports "none" where no path is found
def input_figure(words):
    if (len(words) != 10 or words[:2] != ["reset", "input"]
            or words[3:5] != ["other", "timed"] or words[6] != "worst"
            or words[8] != "ports"):
        return None
    timed, worst, ports = number(words[5], int), words[7], words[9]
    if timed is None:
        return None
    if timed == 0:
        return (0, None, ()) if (worst, ports) == ("none", "none") else None
    worst = number(worst, float)
    ports = tuple(ports.split(","))
    return None if worst is None or len(ports) != timed else (timed, worst, ports)


def timed_and_met(figure, least):
    timed, worst = figure
    return (timed is not None and timed >= max(least, 1)
            and worst is not None and worst >= 0)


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
    resets = reset_figures(reports / "6_reset.txt")
    flops = resets.get("flops")
    checks.append(("edge flops under the reset check", flops,
                   flops is not None and flops > 0))
    for corner in ("WC", "BC"):
        for check in ("setup", "hold"):
            figure = resets.get(("flops", corner, check), (None, None))
            checks.append((f"reset to edge flops {check} at {corner}, timed and worst (ps)",
                           f"{figure[0]} {figure[1]}",
                           timed_and_met(figure, flops or 0)))
    edge_ports = resets.get("edge ports")
    checks.append(("edge ports under the reset check", edge_ports,
                   edge_ports is not None and edge_ports > 0))
    for corner in ("WC", "BC"):
        paths = resets.get(("edge", corner))
        checks.append((f"paths through clear pins to edge ports at {corner}", paths,
                       paths == 0))
    handshakes = resets.get("handshake ports", ())
    checks.append(("handshake ports under the reset check", " ".join(handshakes) or "none",
                   sorted(handshakes) == sorted(HANDSHAKE_PORTS)))
    for corner in ("WC", "BC"):
        paths = resets.get(("handshake", corner))
        checks.append((f"paths through clear pins to handshake ports at {corner}, "
                       "port enable low", paths, paths == 0))
    groups = resets.get("other groups")
    for corner in ("WC", "BC"):
        figures = resets["other"].get(corner, {})
        for group, (timed, worst, port) in sorted(figures.items()):
            checks.append((f"reset through clear pins to {group} outputs other than "
                           f"handshakes at {corner}, timed, worst (ps) and port",
                           f"{timed} {worst} {port}", None))
        reached = sum(timed for timed, _, _ in figures.values())
        checks.append((f"output groups reached through clear pins at {corner}",
                       f"{len(figures)} of {groups}, {reached} paths",
                       groups is not None and len(figures) == groups and reached > 0))
    for corner in ("WC", "BC"):
        paths = resets.get(("input edge", corner))
        checks.append((f"paths from rst_ni through clear pins to edge ports at {corner}",
                       paths, paths == 0))
    for corner in ("WC", "BC"):
        timed, worst, ports = resets["input"].get(corner, (None, None, ()))
        checks.append((f"reset from rst_ni through clear pins at {corner}, "
                       "timed and worst (ps)", f"{timed} {worst}", None))
        checks.append((f"outputs reached from rst_ni through clear pins at {corner}",
                       " ".join(ports) or "none",
                       sorted(ports) == sorted(HANDSHAKE_PORTS)))
    for corner in ("WC", "BC"):
        for check in ("recovery", "removal"):
            figure = resets.get(("clear", corner, check), (None, None))
            checks.append((f"clear pin {check} at {corner}, timed and worst (ps)",
                           f"{figure[0]} {figure[1]}",
                           timed_and_met(figure, 1)))
    checks.append(("reset report lines unread", len(resets["unread"]),
                   not resets["unread"]))
    checks += [
        ("router DRC violations", route["detailedroute__route__drc_errors"],
         route["detailedroute__route__drc_errors"] == 0),
        ("nets without routing", len(missing), not missing),
    ]
    # A result of None is printed for information and is not counted.
    passed = failed = 0
    for name, value, ok in checks:
        if ok is None:
            print(f"INFO {name}: {value}")
            continue
        print(f"{'PASS' if ok else 'FAIL'} {name}: {value}")
        passed += bool(ok)
        failed += not ok
    print(f"{passed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
