#!/usr/bin/env python3
# ============================================================================
# coverage.py : merge and summarize Verilator coverage data
# ============================================================================
"""Merges the coverage files of every run and prints line and branch figures
per unit of the shipped RTL, and every cover point as hit or missed.

A point is counted once per source location, summed over every instance and
every testbench. The exclusion file has one `<glob>[:<lines>] <reason>` per
line, where lines is `first-last`, a single line, or `sim-only` for the
blocks under `ifndef SYNTHESIS`.

Every cover point is a check of its own. A missed point fails unless the
known-issues list names it (as `module.point`), and then it is reported as a
known miss.
"""

import argparse
import collections
import fnmatch
import pathlib
import re
import subprocess
import sys

SHIPPED_LIST = "rtl/sbg_top.f"
KNOWN_LIST = "dv/lists/known_issues.txt"
TARGET = 90.0


def expand_list(path, seen=None):
    files = []
    for raw in pathlib.Path(path).read_text().splitlines():
        line = raw.split("//", 1)[0].strip()
        if not line:
            continue
        if line.startswith("-f "):
            files += expand_list(line[3:].strip())
        else:
            files.append(line)
    return files


def unit_of_files():
    units = {}
    for flist in sorted(pathlib.Path("rtl").glob("sbg_*.f")):
        unit = flist.stem[len("sbg_"):]
        if unit in ("top", "sim"):
            continue
        for name in expand_list(flist):
            units.setdefault(name, unit)
    for name in expand_list("rtl/common.f"):
        units[name] = "common"
    return units


def sim_only_lines(path):
    lines = set()
    depth = 0
    for number, text in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        word = text.strip()
        if word.startswith("`ifndef SYNTHESIS"):
            depth += 1
        if depth:
            lines.add(number)
        if word.startswith("`endif") and depth:
            depth -= 1
    return lines


def read_exclusions(path):
    rules = []
    if not path or not pathlib.Path(path).exists():
        return rules
    for raw in pathlib.Path(path).read_text().splitlines():
        line = raw.split("#", 1)[0].strip()
        if not line:
            continue
        where, reason = (line.split(None, 1) + [""])[:2]
        if not reason:
            sys.exit(f"exclusion without a reason: {raw}")
        glob, _, span = where.partition(":")
        rules.append((glob, span, reason))
    return rules


def excluded(rules, name, number, sim_only):
    for glob, span, _ in rules:
        if not fnmatch.fnmatch(name, glob):
            continue
        if not span:
            return True
        if span == "sim-only":
            if number in sim_only.setdefault(name, sim_only_lines(name)):
                return True
            continue
        first, _, last = span.partition("-")
        if int(first) <= number <= int(last or first):
            return True
    return False


def read_known(path):
    known = set()
    if pathlib.Path(path).exists():
        for raw in pathlib.Path(path).read_text().splitlines():
            words = raw.split("#", 1)[0].split()
            if words:
                known.add(words[0])
    return known


def parse(path):
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for raw in pathlib.Path(path).read_text().splitlines():
        match = pattern.match(raw)
        if not match:
            continue
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        points.append((fields, int(match.group(2))))
    return points


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--exclude")
    parser.add_argument("--result")
    parser.add_argument("--known", default=KNOWN_LIST)
    options = parser.parse_args()

    out = pathlib.Path(options.out)
    out.mkdir(parents=True, exist_ok=True)
    runs = sorted(str(p) for p in pathlib.Path(options.data).glob("*") if p.stat().st_size)
    if not runs:
        print("FAIL coverage: no coverage data written")
        if options.result:
            pathlib.Path(options.result).write_text("FAIL coverage (no data)\n")
        sys.exit(1)

    merged = out / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + runs, check=True)
    subprocess.run(["verilator_coverage", "--annotate", str(out / "annotated"),
                    "--annotate-min", "1", str(merged)], check=True,
                   stdout=subprocess.DEVNULL)

    shipped = set(expand_list(SHIPPED_LIST))
    units = unit_of_files()
    rules = read_exclusions(options.exclude)
    sim_only = {}

    # sum every point over instances and testbenches
    code = collections.defaultdict(int)
    cover = collections.defaultdict(int)
    for fields, count in parse(merged):
        kind = fields.get("t")
        name = fields.get("f", "")
        if kind == "user":
            module = fields.get("page", "").split("/", 1)[-1].split("__", 1)[0]
            label = module + "." + fields.get("o", "")
            cover[label] += count
        elif kind in ("line", "branch") and name in shipped:
            key = (name, int(fields["l"]), fields.get("n", ""), kind, fields.get("o", ""))
            code[key] += count

    totals = collections.defaultdict(lambda: [0, 0, 0, 0])
    skipped = 0
    missed = []
    for (name, number, column, kind, comment), count in sorted(code.items()):
        if excluded(rules, name, number, sim_only):
            skipped += 1
            continue
        unit = units.get(name, "other")
        if name.endswith(("sbg_top.sv", "sbg_pkg.sv")):
            unit = "top"
        slot = 0 if kind == "line" else 2
        for row in (totals[unit], totals["total"]):
            row[slot + 1] += 1
            row[slot] += count > 0
        if count == 0:
            missed.append(f"{name}:{number} {kind} {comment}")

    # ------------------------------------------------------------------------
    # Report
    # ------------------------------------------------------------------------

    report = ["Unit        Lines            Branches", "----------  ---------------  ---------------"]
    for unit in sorted(u for u in totals if u != "total") + ["total"]:
        lhit, lall, bhit, ball = totals[unit]
        report.append(f"{unit:<10}  {lhit:>5}/{lall:<5} {percent(lhit, lall):5.1f}%"
                      f"  {bhit:>5}/{ball:<5} {percent(bhit, ball):5.1f}%")
    report.append(f"{skipped} points excluded, {len(runs)} runs merged")
    report.append("")
    report.append("Cover points")
    known = read_known(options.known)
    cover_lines = []
    for label, count in sorted(cover.items()):
        if count:
            mark = "HIT "
            cover_lines.append(f"PASS {label} ({count} hits)")
        else:
            mark = "MISS"
            cover_lines.append(f"FAIL {label} (cover point missed)")
        note = "  (known issue)" if label in known and not count else ""
        report.append(f"  {mark} {count:>9}  {label}{note}")
    hits = sum(count > 0 for count in cover.values())
    report.append(f"{hits} of {len(cover)} cover points hit")
    for label in sorted(known):
        if cover.get(label):
            report.append(f"{label} is hit: take it off the known-issues list")
    text = "\n".join(report) + "\n"
    print(text, end="")
    (out / "summary.txt").write_text(text)
    (out / "uncovered.txt").write_text("\n".join(missed) + "\n")

    lhit, lall, bhit, ball = totals["total"]
    # no point at all means the data did not reach the shipped RTL
    lines = [
        f"{'PASS' if lall and percent(lhit, lall) >= TARGET else 'FAIL'} coverage_line "
        f"({percent(lhit, lall):.1f}% of {lall})",
        f"{'PASS' if ball and percent(bhit, ball) >= TARGET else 'FAIL'} coverage_branch "
        f"({percent(bhit, ball):.1f}% of {ball})",
    ]
    if not cover:
        lines.append("FAIL coverage_cover (no cover point in the data)")
    lines += cover_lines
    if options.result:
        pathlib.Path(options.result).parent.mkdir(parents=True, exist_ok=True)
        pathlib.Path(options.result).write_text("\n".join(lines) + "\n")
    print("\n".join(lines[:2] + [line for line in lines[2:] if line.startswith("FAIL")]))
    failed = [line for line in lines
              if line.startswith("FAIL") and line.split()[1] not in known]
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
