#!/usr/bin/env python3
# ============================================================================
# run_mutants.py : apply each mutant to a copy and run its test
# ============================================================================

import argparse
import concurrent.futures
import os
import pathlib
import shutil
import subprocess
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent))
import run_tests  # noqa: E402

TABLE = pathlib.Path("dv/mutants/mutants.tsv")
ACTIVE = pathlib.Path("dv/mutants/active_units.txt")
WORK = pathlib.Path("build/mutants")


def load_rows():
    active = {line.split("#", 1)[0].strip() for line in ACTIVE.read_text().splitlines()}
    active.discard("")
    rows = []
    for line in [l for l in TABLE.read_text().splitlines() if not l.startswith("#")][1:]:
        if line:
            fields = line.split("\t")
            row = dict(zip(["id", "unit", "class", "file", "line", "old", "new", "test"], fields))
            if row["unit"] in active:
                rows.append(row)
    return rows


def test_rows(name):
    return [row for row in run_tests.parse_list("dv/lists/test.list", [name])
            if row["name"] == name]


def run_one(row):
    copy = WORK / f"m{row['id']}"
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree("rtl", copy / "rtl")
    (copy / "dv").symlink_to(pathlib.Path("dv").resolve())
    (copy / "build").mkdir()
    (copy / "build" / "cases").symlink_to(pathlib.Path("build/cases").resolve())

    target = copy / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return row, "line gone"
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    target.write_text("".join(lines))

    build = subprocess.run(
        f"verilator --lint-only -Wno-fatal -Wno-lint -Wno-style rtl/sbg_pkg.sv -f rtl/common.f "
        f"-f rtl/models.f -f rtl/sbg_{row['unit']}.f --top-module sbg_{row['unit']}",
        shell=True, cwd=copy, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if build.returncode != 0:
        return row, "survived (build error is no kill)"

    runs = test_rows(row["test"])
    if not runs:
        return row, f"no test {row['test']}"
    for run in runs[:1]:
        command = run_tests.command_for(run)
        try:
            proc = subprocess.run(command, shell=True, cwd=copy, stdout=subprocess.PIPE,
                                  stderr=subprocess.STDOUT, text=True, errors="replace",
                                  timeout=run["timeout"])
        except subprocess.TimeoutExpired:
            return row, "survived (wall-clock time-out is no kill)"
        (copy / "test.log").write_text(proc.stdout)
        if proc.returncode != 0 or run_tests.PASS_MARK not in proc.stdout:
            return row, ""
    return row, "survived"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--out", default="build/results")
    options = parser.parse_args()

    rows = load_rows()
    WORK.mkdir(parents=True, exist_ok=True)
    waived = set()
    waiver_path = pathlib.Path("dv/mutants/waivers.txt")
    if waiver_path.exists():
        for line in waiver_path.read_text().splitlines():
            words = line.split("#", 1)[0].split()
            if words:
                waived.add(words[0])

    known = set()
    known_path = pathlib.Path("dv/lists/known_issues.txt")
    if known_path.exists():
        for line in known_path.read_text().splitlines():
            words = line.split("#", 1)[0].split()
            if words:
                known.add(words[0])

    proved = {}
    proof_path = pathlib.Path("dv/mutants/equivalent.txt")
    if proof_path.exists():
        for line in proof_path.read_text().splitlines():
            words = line.split("#", 1)[0].split()
            if len(words) >= 2:
                proved[words[0]] = words[1]

    lines = []
    failed = 0
    unexpected = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        for row, reason in pool.map(run_one, rows):
            label = f"mutant_{row['id']}"
            if reason and label in proved:
                line = f"PASS {label} {row['unit']} (equivalent, proof {proved[label]})"
            elif reason and label not in waived:
                failed += 1
                unexpected += label not in known
                line = f"FAIL {label} {row['unit']} {row['file']}:{row['line']} ({reason})"
            elif reason:
                line = f"PASS {label} {row['unit']} (waived: {reason})"
            else:
                line = f"PASS {label} {row['unit']} killed by {row['test']}"
            print(line, flush=True)
            lines.append(line)

    out = pathlib.Path(options.out)
    out.mkdir(parents=True, exist_ok=True)
    if not rows:
        lines.append("FAIL mutants (no active row in the table)")
    (out / "mutants.txt").write_text("\n".join(lines) + "\n")
    print(f"{len(rows) - failed} passed, {failed} failed")
    sys.exit(1 if unexpected or not rows else 0)


if __name__ == "__main__":
    main()
