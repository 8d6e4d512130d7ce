#!/usr/bin/env python3
"""Keep the rtl/ points of a merged coverage file, drop the listed exclusions, and sum per file."""

import argparse
import re
import sys
from collections import defaultdict

RECORD = re.compile(r"^C '(.*)' (\d+)$")
COUNTED = ("line", "branch")


def parse_key(key):
    fields = {}
    for item in key.split("\x01")[1:]:
        name, _, value = item.partition("\x02")
        fields[name] = value
    return fields


def read_exclusions(path):
    exclusions = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            if not text.strip() or text.startswith("#"):
                continue
            columns = text.rstrip("\n").split("\t")
            if len(columns) != 4 or not columns[3].strip():
                sys.exit(f"{path}:{number}: want file, lines, type and a reason, tab separated")
            file_name, lines, kind, reason = columns
            first, _, last = lines.partition("-")
            if kind not in COUNTED + ("any",):
                sys.exit(f"{path}:{number}: unknown point type {kind}")
            exclusions.append({"file": file_name, "first": int(first), "last": int(last or first),
                               "type": kind, "where": f"{path}:{number}", "used": 0})
    return exclusions


def excluded(exclusions, fields):
    line = int(fields["l"])
    for entry in exclusions:
        if entry["file"] == fields["f"] and entry["first"] <= line <= entry["last"] \
                and entry["type"] in ("any", fields["t"]):
            entry["used"] += 1
            return True
    return False


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("merged")
    parser.add_argument("exclusions")
    parser.add_argument("output")
    parser.add_argument("--prefix", default="rtl/")
    parser.add_argument("--table")
    args = parser.parse_args()

    exclusions = read_exclusions(args.exclusions)
    totals = defaultdict(lambda: defaultdict(lambda: [0, 0]))
    cover = []
    kept = []
    dropped = 0
    with open(args.merged, encoding="latin-1") as handle:
        header = handle.readline()
        if not header.startswith("# SystemC::Coverage"):
            sys.exit(f"{args.merged}: not a coverage file")
        for number, text in enumerate(handle, 2):
            match = RECORD.match(text.rstrip("\n"))
            if not match:
                sys.exit(f"{args.merged}:{number}: unparsed line")
            fields = parse_key(match.group(1))
            count = int(match.group(2))
            if fields.get("t") == "user":
                cover.append((fields["f"], fields["l"], fields.get("o", ""), count))
            if not fields.get("f", "").startswith(args.prefix) or fields.get("t") not in COUNTED:
                continue
            if excluded(exclusions, fields):
                dropped += 1
                continue
            kept.append(text)
            entry = totals[fields["f"]][fields["t"]]
            entry[0] += count > 0
            entry[1] += 1

    stale = [entry["where"] for entry in exclusions if not entry["used"]]
    if stale:
        sys.exit("exclusions that match no point: " + ", ".join(stale))
    if not kept:
        sys.exit(f"{args.merged}: no line or branch point under {args.prefix}")

    with open(args.output, "w", encoding="latin-1") as handle:
        handle.write(header)
        handle.writelines(kept)

    rows = ["file\tlines hit\tlines\tbranches hit\tbranches"]
    sums = {kind: [0, 0] for kind in COUNTED}
    for file_name in sorted(totals):
        row = [file_name]
        for kind in COUNTED:
            hit, total = totals[file_name][kind]
            sums[kind][0] += hit
            sums[kind][1] += total
            row += [str(hit), str(total)]
        rows.append("\t".join(row))
    rows.append("\t".join(["total", *(str(value) for kind in COUNTED for value in sums[kind])]))
    rows.append(f"excluded points\t{dropped}")
    reached = sum(1 for point in cover if point[3] > 0)
    rows.append(f"cover properties reached\t{reached} of {len(cover)}")
    rows += [f"  not reached\t{point[0]}:{point[1]}" for point in cover if point[3] == 0]
    text = "\n".join(rows) + "\n"
    if args.table:
        with open(args.table, "w") as handle:
            handle.write(text)
    sys.stdout.write(text)


if __name__ == "__main__":
    main()
