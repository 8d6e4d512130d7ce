#!/usr/bin/env python3
"""Keep the rtl/ points of a merged coverage file, drop the listed exclusions, sum per file, and list
the cover points (cover properties and covergroup bins) that no run reached. Every exclusion must still
stand on the lines that its key names, or nothing is measured."""

import argparse
import re
import sys
from collections import defaultdict

RECORD = re.compile(r"^C '(.*)' (\d+)$")
COUNTED = ("line", "branch")
# exit status when the figures were written but a cover point was not reached
MISSED_COVER = 3
CASE_TOKEN = re.compile(r"\bendcase\b|\bcase[zx]?\s*\(")
COMMENT = re.compile(r'"(?:\\.|[^"\\\n])*"|//[^\n]*|/\*.*?\*/', re.DOTALL)


def parse_key(key):
    fields = {}
    for item in key.split("\x01")[1:]:
        name, _, value = item.partition("\x02")
        fields[name] = value
    return fields


def uncomment(match):
    """A string stays, and a comment gives way to as many line ends as it held."""
    text = match.group()
    return text if text.startswith('"') else "\n" * text.count("\n")


def read_source(path):
    """Lines without comments, with their white space collapsed."""
    try:
        with open(path) as handle:
            text = COMMENT.sub(uncomment, handle.read())
    except OSError as error:
        sys.exit(f"{path}: {error.strerror}")
    return [" ".join(line.split()) for line in text.split("\n")]


def case_header(lines, index):
    """The header of the innermost case statement that is open at lines[index]."""
    depth = 0
    for number in range(index - 1, -1, -1):
        for match in reversed(list(CASE_TOKEN.finditer(lines[number]))):
            if match.group() == "endcase":
                depth += 1
            elif depth:
                depth -= 1
            else:
                return lines[number][match.start():]
    return None


def arm_text(lines, index):
    """The whole default arm that begins at lines[index]."""
    if not lines[index].startswith("default:"):
        return None
    text = ""
    for line in lines[index:]:
        text = f"{text} {line}".strip()
        body = text[len("default:"):].strip()
        if body.startswith("begin"):
            depth = 0
            for match in re.finditer(r"\b(begin|end)\b", body):
                depth += 1 if match.group() == "begin" else -1
                if depth == 0:
                    return f"default: {body[:match.end()]}"
        elif ";" in body:
            return f"default: {body[:body.index(';') + 1]}"
    return None


def key_span(key, lines, index):
    """First and last index of the lines that key names, if it names lines[index] onwards."""
    if key.startswith("function "):
        if not re.match(rf"function\b.*\b{re.escape(key[len('function '):])}\s*;", lines[index]):
            return None
        ends = [end for end in range(index, len(lines)) if re.match(r"endfunction\b", lines[end])]
        return (index, ends[0]) if ends else None
    if key.startswith("case "):
        header, _, arm = key.partition(" default:")
        if arm_text(lines, index) == f"default:{arm}" and case_header(lines, index) == header:
            return (index, index)
        return None
    return (index, index) if key in lines[index] else None


def check_key(entry, lines):
    """A row fits when its key names one place in the file, and that place is exactly the row's lines."""
    first, last = entry["first"] - 1, entry["last"] - 1
    found = [span for span in (key_span(entry["key"], lines, index) for index in range(len(lines))) if span]
    if found == [(first, last)]:
        return None
    where = ", ".join(f"{a + 1}" if a == b else f"{a + 1}-{b + 1}" for a, b in found)
    if (first, last) in found:
        return f"{entry['where']}: {entry['file']} {entry['lines']}: {entry['key']!r} is found at {where}, " \
            "and must name one place"
    return f"{entry['where']}: {entry['file']} {entry['lines']} does not hold {entry['key']!r}, " \
        + (f"found at {where}" if found else "found nowhere")


def read_exclusions(path):
    exclusions = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            if not text.strip() or text.startswith("#"):
                continue
            columns = text.rstrip("\n").split("\t")
            if len(columns) != 5 or not columns[3].strip() or not columns[4].strip():
                sys.exit(f"{path}:{number}: want file, lines, type, key and a reason, tab separated")
            file_name, lines, kind, key, reason = columns
            first, _, last = lines.partition("-")
            if kind not in COUNTED + ("any", "cover") and not kind.startswith("bin "):
                sys.exit(f"{path}:{number}: unknown point type {kind}")
            exclusions.append({"file": file_name, "lines": lines, "first": int(first), "last": int(last or first),
                               "type": kind, "key": " ".join(key.split()), "where": f"{path}:{number}", "used": 0,
                               "reason": reason.strip()})
    sources = {file_name: read_source(file_name) for file_name in {entry["file"] for entry in exclusions}}
    misfits = [problem for problem in (check_key(entry, sources[entry["file"]]) for entry in exclusions) if problem]
    if misfits:
        sys.exit("exclusions off their keys:\n  " + "\n  ".join(misfits))
    return exclusions


def excluded(exclusions, fields):
    line = int(fields["l"])
    for entry in exclusions:
        if entry["file"] == fields["f"] and entry["first"] <= line <= entry["last"] \
                and entry["type"] in ("any", fields["t"]):
            entry["used"] += 1
            return True
    return False


def cover_key(fields):
    """A cover point counts once over every instance and parameter set of its checker."""
    if fields["t"] == "user":
        return (fields["f"], fields["l"], fields.get("o", "cover"))
    return (fields["f"], fields["l"], fields.get("h", fields.get("bin", "")))


def cover_reason(exclusions, key):
    file_name, line, name = key
    for entry in exclusions:
        if entry["file"] != file_name or not entry["first"] <= int(line) <= entry["last"]:
            continue
        if entry["type"] == "cover" or (entry["type"].startswith("bin ") and name.endswith("." + entry["type"][4:])):
            entry["used"] += 1
            return entry["reason"]
    return None


def read_known(path):
    """Cover points that are known not to be reached, with their reasons."""
    known = {}
    with open(path) as handle:
        for text in handle:
            if text.startswith("cover-"):
                name, _, reason = text[len("cover-"):].rstrip("\n").partition(" ")
                known[name] = reason.strip()
    return known


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("merged", nargs="?")
    parser.add_argument("exclusions", nargs="?")
    parser.add_argument("output", nargs="?")
    parser.add_argument("--check", metavar="EXCLUSIONS", help="only check that every row stands on its key's lines")
    parser.add_argument("--prefix", default="rtl/")
    parser.add_argument("--table")
    parser.add_argument("--partial", action="store_true", help="one build's runs, so unused exclusions are allowed")
    parser.add_argument("--known", help="known-failures file: cover-FILE:LINE entries are reported, not failed")
    args = parser.parse_args()
    if args.check:
        print(f"{args.check}: {len(read_exclusions(args.check))} rows, each on the lines of its key")
        return
    if not args.output:
        parser.error("want the merged coverage file, the exclusions and the output file")
    known = read_known(args.known) if args.known else {}

    exclusions = read_exclusions(args.exclusions)
    totals = defaultdict(lambda: defaultdict(lambda: [0, 0]))
    cover = defaultdict(int)
    # a point counts once per source location, over every parameter set and build that has it
    kept = {}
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
            if fields.get("t") in ("user", "covergroup"):
                cover[cover_key(fields)] += count
            if not fields.get("f", "").startswith(args.prefix) or fields.get("t") not in COUNTED:
                continue
            if excluded(exclusions, fields):
                dropped += 1
                continue
            location = tuple(fields.get(name, "") for name in ("f", "l", "n", "t", "o"))
            if location not in kept:
                kept[location] = [match.group(1), 0, fields]
            kept[location][1] += count

    for key, count, fields in kept.values():
        entry = totals[fields["f"]][fields["t"]]
        entry[0] += count > 0
        entry[1] += 1

    unreachable = {key: cover_reason(exclusions, key) for key in cover}
    stale = [entry["where"] for entry in exclusions if not entry["used"]]
    stale += [f"{key[0]}:{key[1]} {key[2]} (reached)" for key in cover if cover[key] and unreachable[key]]
    if stale and not args.partial:
        sys.exit("exclusions that match no point: " + ", ".join(stale))
    if not kept:
        sys.exit(f"{args.merged}: no line or branch point under {args.prefix}")

    with open(args.output, "w", encoding="latin-1") as handle:
        handle.write(header)
        handle.writelines(f"C '{key}' {count}\n" for key, count, fields in kept.values())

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
    reached = sum(1 for count in cover.values() if count > 0)
    missed = [key for key in sorted(cover) if cover[key] == 0 and unreachable[key] is None
              and f"{key[0]}:{key[1]}" not in known]
    known_missed = [key for key in sorted(cover) if cover[key] == 0 and f"{key[0]}:{key[1]}" in known]
    listed = [key for key in sorted(cover) if cover[key] == 0 and unreachable[key] is not None]
    rows.append(f"cover points reached\t{reached} of {len(cover)}")
    rows += [f"  not reached\t{key[0]}:{key[1]} {key[2]}" for key in missed]
    rows += [f"  unreachable\t{key[0]}:{key[1]} {key[2]}: {unreachable[key]}" for key in listed]
    rows += [f"  known miss\t{key[0]}:{key[1]} {key[2]}: {known[f'{key[0]}:{key[1]}']}" for key in known_missed]
    text = "\n".join(rows) + "\n"
    if args.table:
        with open(args.table, "w") as handle:
            handle.write(text)
    sys.stdout.write(text)
    if missed:
        sys.exit(MISSED_COVER)


if __name__ == "__main__":
    main()
