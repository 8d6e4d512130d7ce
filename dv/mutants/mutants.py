#!/usr/bin/env python3
"""Draw and run one-line RTL mutants.

draw: picks lines with shuf (fixed random source) across the units, half of
them in control logic, applies one operator from a fixed list, and appends
the rows to mutants.tsv. Existing rows are never rewritten.

run: applies each selected row to a copy of the repository under the build
folder and runs the row's test there. A row is killed when the test fails;
a build error or a wall-clock time-out is not a kill.
"""

import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "mutants.tsv"
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "note"]

# fixed operator list, tried in this order of preference after shuffling
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])<=(?!=)", None),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r" < ", " <= "),
    (r" > ", " >= "),
    (r" >= ", " > "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r" \^ ", " & "),
    (r"~", ""),
    (r"!(?!=)", ""),
]

CONTROL_WORDS = re.compile(
    r"valid|ready|hold|stall|state|grant|busy|enable|last|halt|start|done|"
    r"error|interlock|redirect|pending|count|select|request|response|rst_n|^\s*(if|else if|case)\b")

SKIP = re.compile(r"^\s*(//|`|input|output|parameter|localparam|module|endmodule|wire\s|reg\s|genvar|end\b|begin\b|else\s*$|for\s*\()")


def units():
    """Unit name -> (file globs, catching test) from units.tsv."""
    table = {}
    with open(Path(__file__).resolve().parent / "units.tsv") as handle:
        for row in csv.reader(handle, delimiter="\t"):
            if not row or row[0].startswith("#"):
                continue
            table[row[0]] = (row[1].split(), row[2], row[3] == "yes")
    return table


def read_table():
    if not TABLE.exists():
        return []
    with open(TABLE) as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def write_table(rows):
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow(row)


def shuf(items, seed):
    """Shuffle with coreutils shuf and a fixed random source."""
    source = ROOT / "build" / "mutants" / f"random_{seed}"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes((f"pergola-{seed}\n" * 4096).encode())
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(items) + "\n",
                            capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def candidates(files):
    found = []
    for name in files:
        for number, text in enumerate((ROOT / name).read_text().splitlines(), start=1):
            code = text.split("//")[0]
            if not code.strip() or SKIP.match(code):
                continue
            if any(re.search(pattern, code) for pattern, _ in OPERATORS if pattern != r"(?<![<>=!])<=(?!=)"):
                found.append(f"{name}:{number}")
    return found


def mutate(text, seed):
    code, _, comment = text.partition("//")
    options = []
    for pattern, replacement in OPERATORS:
        if replacement is None:
            continue
        for match in re.finditer(pattern, code):
            options.append(f"{match.start()}|{match.end()}|{replacement}")
    if not options:
        return None
    start, end, replacement = shuf(options, seed)[0].split("|", 2)
    new = code[: int(start)] + replacement + code[int(end):]
    return new + ("//" + comment if comment else "")


def draw(count, seed):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    table = units()
    per_kind = {"control": count // 2, "data": count - count // 2}
    pool = {"control": [], "data": []}
    for unit, (globs, test, _) in table.items():
        files = sorted({str(path.relative_to(ROOT)) for pattern in globs for path in ROOT.glob(pattern)})
        for place in candidates(files):
            name, number = place.rsplit(":", 1)
            line = (ROOT / name).read_text().splitlines()[int(number) - 1]
            kind = "control" if CONTROL_WORDS.search(line.split("//")[0].strip()) else "data"
            pool[kind].append(f"{unit}:{place}")
    next_id = len(rows) + 1
    for kind in ("control", "data"):
        for entry in shuf(pool[kind], seed + len(rows)):
            if per_kind[kind] == 0:
                break
            unit, name, number = entry.split(":")
            if (name, number) in taken:
                continue
            old = (ROOT / name).read_text().splitlines()[int(number) - 1]
            new = mutate(old, seed + next_id)
            if new is None or new == old:
                continue
            rows.append({"id": f"M{next_id:02d}", "unit": unit, "kind": kind, "file": name, "line": number,
                         "old": old.strip(), "new": new.strip(), "test": table[unit][1], "note": ""})
            taken.add((name, number))
            per_kind[kind] -= 1
            next_id += 1
    write_table(rows)
    print(f"{len(rows)} rows in {TABLE.name}")


def apply(row, workdir):
    if workdir.exists():
        shutil.rmtree(workdir)
    shutil.copytree(ROOT, workdir, ignore=shutil.ignore_patterns("build", ".git"))
    target = workdir / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return False
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return True


def run(selected, timeout, run_all):
    rows = read_table()
    table = units()
    killed = survived = not_run = 0
    for row in rows:
        if selected and row["id"] not in selected:
            continue
        if not selected and not run_all and not table.get(row["unit"], (None, None, False))[2]:
            continue
        workdir = ROOT / "build" / "mutants" / row["id"]
        if not apply(row, workdir):
            print(f"{row['id']}: line changed, not run")
            not_run += 1
            continue
        try:
            result = subprocess.run(["make", "-s", "-j4", "BUILD=build", row["test"]], cwd=workdir,
                                    capture_output=True, text=True, timeout=timeout)
        except subprocess.TimeoutExpired:
            print(f"{row['id']}: wall-clock time-out, not a kill")
            not_run += 1
            continue
        log = result.stdout + result.stderr
        (workdir / "mutant.log").write_text(log)
        if result.returncode == 0:
            print(f"{row['id']}: SURVIVED ({row['file']}:{row['line']})")
            survived += 1
        elif "BUILD-ERROR" in log or "%Error" in log and "Exiting due to" in log:
            print(f"{row['id']}: build error, not a kill")
            not_run += 1
        else:
            print(f"{row['id']}: killed by {row['test']}")
            killed += 1
    print(f"mutants: {killed} killed, {survived} survived, {not_run} not run")
    return 0 if survived == 0 and not_run == 0 else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("count", type=int)
    draw_parser.add_argument("--seed", type=int, default=1)
    run_parser = sub.add_parser("run")
    run_parser.add_argument("ids", nargs="*")
    run_parser.add_argument("--timeout", type=int, default=900)
    run_parser.add_argument("--all", action="store_true")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args.count, args.seed)
        return 0
    return run(args.ids, args.timeout, args.all)


if __name__ == "__main__":
    sys.exit(main())
