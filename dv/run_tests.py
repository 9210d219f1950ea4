#!/usr/bin/env python3
# ============================================================================
# run_tests.py : run listed simulations and checks in parallel
# ============================================================================
"""Runs the rows of a test list and writes one result line per run.

A row is `name top filelists seeds [dut=MODULE] [timeout=S] [+plusarg ...]`,
where filelists and seeds are comma-separated. A row whose top is `-` is a
shell check: the rest of the line is the command, and exit 0 passes. A last
word `timeout=S` of a shell check sets its limit (600 s unless given).

The simulator command comes from the environment, so this script names no
tool: SBG_SIM is a template with {files}, {top}, {seed}, {init} and {args},
and SBG_INIT one with {seed} and {dut} for a random start state.
"""

import argparse
import concurrent.futures
import os
import pathlib
import shlex
import subprocess
import sys
import time

PASS_MARK = "TEST PASSED"


def parse_list(path, only):
    rows = []
    for raw in pathlib.Path(path).read_text().splitlines():
        line = raw.split("#", 1)[0].strip()
        if not line:
            continue
        words = line.split()
        name = words[0]
        if only and not any(name.startswith(prefix) for prefix in only):
            continue
        if words[1] == "-":
            timeout = 600
            if words[-1].startswith("timeout="):
                timeout = int(words.pop()[8:])
            rows.append({"name": name, "shell": " ".join(words[2:]), "seed": None,
                         "timeout": timeout})
            continue
        row = {"name": name, "top": words[1], "files": words[2].split(","),
               "dut": None, "timeout": 600, "args": []}
        for word in words[4:]:
            if word.startswith("dut="):
                row["dut"] = word[4:]
            elif word.startswith("timeout="):
                row["timeout"] = int(word[8:])
            else:
                row["args"].append(word)
        for seed in words[3].split(","):
            rows.append(dict(row, seed=int(seed)))
    return rows


def command_for(row):
    if "shell" in row:
        return row["shell"]
    files = " ".join(f"-f {shlex.quote(f)}" for f in row["files"])
    init = ""
    if row["dut"] and os.environ.get("SBG_INIT"):
        init = os.environ["SBG_INIT"].format(seed=row["seed"], dut=row["dut"])
    return os.environ["SBG_SIM"].format(files=files, top=row["top"], seed=row["seed"],
                                        init=init, args=" ".join(row["args"]))


def run(row, logdir):
    label = row["name"] if row["seed"] is None else f"{row['name']}.s{row['seed']}"
    log = logdir / f"{label}.log"
    start = time.monotonic()
    try:
        command = command_for(row)
    except KeyError as missing:
        log.write_text(f"environment variable {missing} is not set\n")
        return label, f"no {missing} in the environment", 0.0
    try:
        proc = subprocess.run(command, shell=True, stdout=subprocess.PIPE,
                              stderr=subprocess.STDOUT, timeout=row["timeout"], text=True,
                              errors="replace")
        output, code = proc.stdout, proc.returncode
        if code != 0:
            reason = f"exit {code}"
        elif "shell" not in row and PASS_MARK not in output:
            reason = "no pass line"
        else:
            reason = ""
    except subprocess.TimeoutExpired as expired:
        output = expired.stdout or ""
        if isinstance(output, bytes):
            output = output.decode(errors="replace")
        reason = f"timeout after {row['timeout']} s"
    log.write_text(output)
    return label, reason, time.monotonic() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("testlist")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--out", default="build/results")
    parser.add_argument("--only", nargs="*", default=[])
    parser.add_argument("--skip", nargs="*", default=[])
    options = parser.parse_args()

    rows = [row for row in parse_list(options.testlist, options.only)
            if not any(row["name"].startswith(prefix) for prefix in options.skip)]
    stem = pathlib.Path(options.testlist).stem
    logdir = pathlib.Path(options.out) / stem
    logdir.mkdir(parents=True, exist_ok=True)
    if not rows:
        print(f"FAIL {stem}: no test selected")
        sys.exit(1)

    known = set()
    known_path = pathlib.Path("dv/lists/known_issues.txt")
    if known_path.exists():
        for raw in known_path.read_text().splitlines():
            words = raw.split("#", 1)[0].split()
            if words:
                known.add(words[0])

    failed = 0
    unexpected = 0
    lines = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        futures = [pool.submit(run, row, logdir) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            label, reason, seconds = future.result()
            if reason:
                failed += 1
                if label.split(".s")[0] not in known:
                    unexpected += 1
                line = f"FAIL {label} ({reason}, log {logdir / (label + '.log')})"
            else:
                line = f"PASS {label} ({seconds:.0f} s)"
            print(line, flush=True)
            lines.append(line)

    pathlib.Path(options.out, f"{stem}.txt").write_text("\n".join(sorted(lines)) + "\n")
    print(f"{len(rows) - failed} passed, {failed} failed")
    sys.exit(1 if unexpected else 0)


if __name__ == "__main__":
    main()
