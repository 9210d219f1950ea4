#!/usr/bin/env python3
# ============================================================================
# draw_mutants.py : draw one-line RTL faults into the mutant table
# ============================================================================
"""Draws lines of one unit with shuf and adds a row per line to mutants.tsv.

Usage: draw_mutants.py UNIT CONTROL DATA TEST
       draw_mutants.py --refresh
The rows are deliberate test bugs. Each is applied to a copy of rtl/ and run
against TEST; the product is never changed.
"""

import pathlib
import re
import subprocess
import sys

TABLE = pathlib.Path("dv/mutants/mutants.tsv")
HEADER = "id\tunit\tclass\tfile\tline\told\tnew\ttest\n"

# fixed operator list: (pattern, replacement)
OPERATORS = [
    (r" == ", " != "),
    (r" != ", " == "),
    (r" && ", " || "),
    (r" \|\| ", " && "),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r" >= ", " > "),
    (r" > ", " >= "),
    (r" < ", " <= "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?!=)", ""),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r"~", ""),
    (r"'0", "'1"),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case)\b|valid|ready|state|busy|full|empty|stall|gnt|grant|req|ack|done|"
    r"idle|pend|hit|miss|abort|load|flush|go\b|credit|lock|dirty|black|white|pass")
SKIP = re.compile(
    r"^\s*(//|\*|/\*|`|import|module|endmodule|input|output|parameter|localparam|typedef|"
    r"logic|function|endfunction|task|end\b|else\s*$|begin\s*$|default:\s*;)|"
    r"assert|assume|cover|property|\$|disable iff")


def candidates(unit):
    files = sorted(pathlib.Path("rtl").glob(f"sbg_{unit}.sv")) + sorted(
        pathlib.Path("rtl").glob(f"sbg_{unit}_*.sv"))
    rows = []
    for path in files:
        in_checks = False
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            if re.search(r"(Assertions|assertions|Checks)\s*$", text):
                in_checks = True
            if in_checks or SKIP.search(text) or not text.strip():
                continue
            code = text.split("//", 1)[0]
            if any(re.search(pattern, code) for pattern, _ in OPERATORS):
                kind = "control" if CONTROL_WORDS.search(code) else "data"
                rows.append(f"{path}:{number}:{kind}")
    return rows


def shuf(lines, count, seed):
    if count <= 0 or not lines:
        return []
    work = pathlib.Path("build/mutants")
    work.mkdir(parents=True, exist_ok=True)
    (work / "draw.txt").write_text("\n".join(lines) + "\n")
    source = subprocess.run(["bash", "-c", f"yes {seed} | head -c 1048576"],
                            capture_output=True, check=True).stdout
    (work / "seed.bin").write_bytes(source)
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={work / 'seed.bin'}",
                             str(work / "draw.txt")], capture_output=True, text=True, check=True)
    return result.stdout.split()


def mutate(text, number):
    code = text.split("//", 1)[0]
    options = [(p, r) for p, r in OPERATORS if re.search(p, code)]
    pattern, replacement = options[number % len(options)]
    match = re.search(pattern, code)
    return text[:match.start()] + replacement + text[match.end():]


def refresh():
    """Moves a row whose line has moved, and drops a row whose line is gone."""
    kept, dropped = [], []
    for line in TABLE.read_text().splitlines(keepends=True):
        fields = line.rstrip("\n").split("\t")
        if line.startswith("#") or fields[0] == "id" or len(fields) < 8:
            kept.append(line)
            continue
        path, number, old = pathlib.Path(fields[3]), int(fields[4]), fields[5]
        text = path.read_text().splitlines() if path.exists() else []
        places = [n for n, code in enumerate(text, start=1) if code.strip() == old]
        if not places:
            dropped.append(f"mutant_{fields[0]}")
            kept.append(f"# dropped, line gone: {fields[0]}\n")
            continue
        fields[4] = str(min(places, key=lambda n: abs(n - number)))
        kept.append("\t".join(fields) + "\n")
    TABLE.write_text("".join(kept))
    print("dropped, line gone:", " ".join(dropped) or "none")


def main():
    if sys.argv[1:] == ["--refresh"]:
        refresh()
        return
    unit, control, data, test = sys.argv[1], int(sys.argv[2]), int(sys.argv[3]), sys.argv[4]
    if not TABLE.exists():
        TABLE.write_text(HEADER)
    existing = [line.split("\t") for line in [l for l in TABLE.read_text().splitlines() if not l.startswith("#")][1:] if line]
    gone = re.findall(r"^# dropped, line gone: (\d+)$", TABLE.read_text(), re.M)
    next_id = 1 + max([int(row[0]) for row in existing] + [int(number) for number in gone],
                      default=0)
    taken = {(row[3], row[4]) for row in existing}

    pool = [c for c in candidates(unit) if tuple(c.split(":")[:2]) not in taken]
    chosen = shuf([c for c in pool if c.endswith(":control")], control, f"sbg-{unit}-control")
    chosen += shuf([c for c in pool if c.endswith(":data")], data, f"sbg-{unit}-data")

    with TABLE.open("a") as table:
        for entry in chosen:
            path, number, kind = entry.split(":")
            text = pathlib.Path(path).read_text().splitlines()[int(number) - 1]
            new = mutate(text, int(number))
            table.write(f"{next_id}\t{unit}\t{kind}\t{path}\t{number}\t{text.strip()}\t"
                        f"{new.strip()}\t{test}\n")
            next_id += 1


if __name__ == "__main__":
    main()
