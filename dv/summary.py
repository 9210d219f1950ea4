#!/usr/bin/env python3
# ============================================================================
# summary.py : closing count over every result file
# ============================================================================

import pathlib
import sys

results = pathlib.Path(sys.argv[1] if len(sys.argv) > 1 else "build/results")
stages = sys.argv[2:]
known_path = pathlib.Path("dv/lists/known_issues.txt")
known = set()
if known_path.exists():
    for raw in known_path.read_text().splitlines():
        line = raw.split("#", 1)[0].strip()
        if line:
            known.add(line.split()[0])

passed = failed = expected = 0
for stage in stages:
    if not (results / f"{stage}.txt").exists():
        failed += 1
        print(f"FAIL {stage}: no results written")
# only the named result files count, so results of other targets are left out
paths = [results / f"{stage}.txt" for stage in stages] if stages else results.glob("*.txt")
for path in sorted(path for path in paths if path.exists()):
    for line in path.read_text().splitlines():
        words = line.split()
        if not words or words[0] not in ("PASS", "FAIL"):
            continue
        name = words[1]
        if words[0] == "PASS":
            passed += 1
        elif name in known or name.split(".s")[0] in known:
            expected += 1
            print(f"known issue: {line}")
        else:
            failed += 1
            print(line)

if passed + failed + expected == 0:
    print("no result found")
    failed = 1
if expected:
    print(f"{expected} known issues failed as listed in the README")
print(f"{passed} passed, {failed} failed")
sys.exit(1 if failed else 0)
