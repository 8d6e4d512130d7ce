#!/usr/bin/env python3

import argparse
import contextlib
import csv
import fcntl
import hashlib
import inspect
import json
import os
import re
import resource
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "mutants.tsv"
MAX_WAIVERS = 2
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
    """Unit name -> (file globs, catching tests cheapest first) from units.tsv."""
    table = {}
    with open(Path(__file__).resolve().parent / "units.tsv") as handle:
        for row in csv.reader(handle, delimiter="\t"):
            if not row or row[0].startswith("#"):
                continue
            table[row[0]] = (row[1].split(), row[2].split())
    return table


def unit_files(globs):
    return sorted({str(path.relative_to(ROOT)) for pattern in globs for path in ROOT.glob(pattern)})


def unit_of(name):
    """The unit whose files hold name."""
    found = [unit for unit, (globs, _) in units().items() if name in unit_files(globs)]
    if len(found) != 1:
        raise SystemExit(f"{name} is in {len(found)} units of units.tsv, it must be in exactly one")
    return found[0]


def changed_lines(name, since):
    """Line numbers of name that were added or changed since the revision since."""
    diff = subprocess.run(["git", "diff", "--unified=0", since, "--", name], cwd=ROOT, capture_output=True,
                          text=True, check=True).stdout
    lines = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        start, length = int(match.group(1)), int(match.group(2) or "1")
        lines.update(range(start, start + length))
    return lines


def read_table():
    if not TABLE.exists():
        return []
    with open(TABLE) as handle:
        return list(csv.DictReader((line for line in handle if not line.startswith("#")), delimiter="\t"))


def write_table(rows):
    with open(TABLE, "w", newline="") as handle:
        handle.write("# deliberate test bugs: each row is applied to a copy of the tree, never to the product\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow(row)


@contextlib.contextmanager
def table_lock():
    """Held while a process reads, changes and writes the table, so that processes keep each other's rows."""
    path = ROOT / "build" / "mutants" / "table.lock"
    path.parent.mkdir(parents=True, exist_ok=True)
    with open(path, "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        yield


def update_row(changed):
    """Writes one row into the table as it is on disk now."""
    with table_lock():
        rows = read_table()
        write_table([changed if row["id"] == changed["id"] else row for row in rows])


def shuf(items, seed):
    """Shuffle with coreutils shuf and a fixed random source."""
    source = ROOT / "build" / "mutants" / f"random_{seed}"
    source.parent.mkdir(parents=True, exist_ok=True)
    # a repeated text gave shuf the same order for every seed, so the source is a hash stream of the seed
    source.write_bytes(b"".join(hashlib.sha256(f"pergola-{seed}-{block}".encode()).digest() for block in range(2048)))
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(items) + "\n",
                            capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def candidates(files, since=None):
    found = []
    for name in files:
        chosen = changed_lines(name, since) if since else None
        for number, text in enumerate((ROOT / name).read_text().splitlines(), start=1):
            if chosen is not None and number not in chosen:
                continue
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


def draw(count, seed, only=None, names=None, since=None):
    with table_lock():
        draw_rows(count, seed, only, names, since)


def draw_rows(count, seed, only, names, since):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    table = {unit: entry for unit, entry in units().items() if not only or unit in only}
    if names:
        for name in names:
            unit_of(name)
    per_kind = {"control": count // 2, "data": count - count // 2}
    pool = {"control": [], "data": []}
    for unit, (globs, test) in table.items():
        files = [name for name in unit_files(globs) if not names or name in names]
        for place in candidates(files, since):
            name, number = place.rsplit(":", 1)
            line = (ROOT / name).read_text().splitlines()[int(number) - 1]
            kind = "control" if CONTROL_WORDS.search(line.split("//")[0].strip()) else "data"
            pool[kind].append(f"{unit}:{place}")
    # ids are never reused, also of rows that left the table
    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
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
                         "old": old.strip(), "new": new.strip(), "test": table[unit][1][0], "note": ""})
            taken.add((name, number))
            per_kind[kind] -= 1
            next_id += 1
    write_table(rows)
    short = [kind for kind in per_kind if per_kind[kind]]
    if short:
        print(f"too few candidate lines for {' and '.join(short)} rows")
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


def follow():
    """Moves each row whose line no longer holds its old text to the one line of its file that does.
    A row whose text is gone, or is now on several lines, is reported and left as it is."""
    status = 0
    with table_lock():
        rows = read_table()
        for row in rows:
            path = ROOT / row["file"]
            lines = [line.strip() for line in path.read_text().splitlines()] if path.exists() else []
            index = int(row["line"]) - 1
            if index < len(lines) and lines[index] == row["old"]:
                continue
            places = [number for number, text in enumerate(lines, start=1) if text == row["old"]]
            if len(places) == 1:
                print(f"{row['id']}: {row['file']} line {row['line']} -> {places[0]}")
                row["line"] = str(places[0])
            else:
                status = 1
                print(f"{row['id']}: {row['file']}:{row['line']}: the old text is on {len(places)} lines")
        write_table(rows)
    return status


def run_name(result, build):
    """Make target of one run from its result file."""
    parts = result.relative_to(build).with_suffix("").parts
    if parts[0] == "unit":
        return f"unit-{parts[-1]}"
    return f"test-{parts[-1]}-{parts[-2]}"


def descendants(pid):
    """Every process below pid, found through /proc."""
    children = {}
    for stat in Path("/proc").glob("[0-9]*/stat"):
        try:
            fields = stat.read_text().rpartition(")")[2].split()
        except OSError:
            continue
        children.setdefault(int(fields[1]), []).append(int(stat.parent.name))
    found, queue = [], [pid]
    while queue:
        for child in children.get(queue.pop(), []):
            found.append(child)
            queue.append(child)
    return found


# a mutant that fires an assertion in every cycle can write a log faster than a disk takes it
LOG_LIMIT = 1 << 30
LOG_LIMIT_HIT = "log limit"


def largest_log(folder):
    sizes = [path.stat().st_size for path in folder.rglob("*.log") if path.is_file()]
    return max(sizes, default=0)


def limited(command, folder, log_path, timeout, watched=None):
    """Exit code of a command run with a wall-clock limit, None when the limit ended it, or
    LOG_LIMIT_HIT when a log below watched grew past LOG_LIMIT."""
    # the make in the copy runs serially and without -k, whatever the calling make was given
    environment = {key: value for key, value in os.environ.items() if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, cwd=folder, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True, env=environment)
        deadline = time.monotonic() + timeout
        outcome = None
        while True:
            try:
                return process.wait(timeout=min(5, max(0.1, deadline - time.monotonic())))
            except subprocess.TimeoutExpired:
                if watched is not None and largest_log(watched) > LOG_LIMIT:
                    outcome = LOG_LIMIT_HIT
                    break
                if time.monotonic() >= deadline:
                    break
        # the simulator's time limit and the prover start their own process groups
        for pid in [process.pid] + descendants(process.pid):
            try:
                os.kill(pid, signal.SIGKILL)
            except ProcessLookupError:
                pass
        process.wait()
        return outcome


def proofs():
    """Row id -> (top module, parameters, modules cut out, options) for rows checked by a proof."""
    table = {}
    with open(Path(__file__).resolve().parent / "proofs.tsv") as handle:
        for row in csv.reader(handle, delimiter="\t"):
            if row and not row[0].startswith("#"):
                row += ["", "", ""]
                table[row[0]] = (row[1], row[2].split(), row[3].split(), row[4].split())
    return table


MODULE = re.compile(r"^\s*module\s+(\w+)", re.M)
INSTANCE = re.compile(r"^\s*(pg_\w+|fakeram\w+)\s*(?:#|\w+\s*\()", re.M)
DEFINE = re.compile(r"^\s*`define\s+(\w+)")
MACRO = re.compile(r"`(\w+)")


def rtl_sources(top=None, cut=()):
    """The RTL sources below top, without the cut modules. Without a top, every RTL source."""
    files = {}
    for path in sorted(ROOT.glob("rtl/*/*.v")):
        text = path.read_text()
        for name in MODULE.findall(text):
            files[name] = (path, set(INSTANCE.findall(text)))
    if top is None:
        return sorted({path for path, _ in files.values()})
    reached, queue = set(), [top]
    while queue:
        name = queue.pop()
        if name in reached or name not in files or name in cut:
            continue
        reached.add(name)
        queue.extend(files[name][1])
    return sorted({files[name][0] for name in reached})


def rtl_digest(top=None, cut=()):
    """Hash of the RTL sources below top, without the cut modules: the part a proof depends on.
    Without a top, every RTL source counts."""
    chosen = rtl_sources(top, cut)
    digest = hashlib.sha256()
    for path in chosen:
        digest.update(path.read_bytes())
    # of the include files, only the definitions that the chosen sources use count, so that a macro
    # added for other logic keeps a recorded verdict
    definitions = {}
    for path in sorted(ROOT.glob("rtl/include/*.vh")):
        for line in path.read_text().splitlines():
            match = DEFINE.match(line)
            if match:
                definitions[match.group(1)] = line.strip()
            elif line.strip() and not line.lstrip().startswith(("//", "`ifndef", "`endif")):
                # anything but a definition, a guard or a comment counts whole
                digest.update(line.encode())
    used, queue = set(), [name for path in chosen for name in MACRO.findall(path.read_text())]
    while queue:
        name = queue.pop()
        if name in used or name not in definitions:
            continue
        used.add(name)
        queue.extend(MACRO.findall(definitions[name].split(None, 2)[-1]))
    for name in sorted(used):
        digest.update(definitions[name].encode())
    return digest.hexdigest()


def tool_version():
    result = subprocess.run(["yosys", "-V"], capture_output=True, text=True)
    if result.returncode:
        raise SystemExit("yosys -V failed, so a proof key cannot be made")
    return result.stdout.strip()


def eqy_sources():
    """The eqy route and eqy's version, for the key of a row that eqy proves."""
    result = subprocess.run(["eqy", "--version"], capture_output=True, text=True)
    if result.returncode:
        raise SystemExit("eqy --version failed, so a proof key cannot be made")
    return [inspect.getsource(function) for function in (eqy_read_script, eqy_wrapper, eqy_config, eqy_outputs,
                                                          eqy_prove)] + [result.stdout.strip()]


def proof_key(row, top, parameters, cut, options):
    """Short key of a proof: the mutated line, the proof's settings, the RTL below its top, the code
    that builds and runs the proof, and the prover's version. A recorded verdict holds only under it."""
    digest = hashlib.sha256()
    for part in ([row["file"], row["line"], row["old"], row["new"], top] + list(parameters) + ["|"] + list(cut) +
                 ["|"] + list(options) +
                 [rtl_digest(top, cut), inspect.getsource(design_script), inspect.getsource(prove),
                  inspect.getsource(abc_proof), inspect.getsource(miter_bits), inspect.getsource(common_start),
                  tool_version()] + (eqy_sources() if "eqy" in options else [])):
        digest.update(part.encode() + b"\0")
    return digest.hexdigest()[:12]


def design_script(tree, top, parameters, cut, options, name):
    files = " ".join(str(path) for path in sorted(tree.glob("rtl/*/*.v")))
    chparams = " ".join(f"-chparam {pair.replace('=', ' ')}" for pair in parameters)
    defines = "".join(f" -D{option[len('define='):]}" for option in options if option.startswith("define="))
    script = f"read_verilog -sv{defines} -I {tree}/rtl/include {files}\nhierarchy -top {top} {chparams}\nproc\n"
    if cut:
        # instances of the cut modules are removed, and their ports become ports of the top; a name
        # matches the module and its parameterized copies, never a module whose name only starts with it
        names = [pattern.format(module) for module in cut for pattern in ("{}", "$paramod$*\\{}", "$paramod\\{}\\*")]
        script += (f"setattr -mod -set keep_hierarchy 1 {' '.join(names)}\nflatten\n"
                   f"expose -evert " + " ".join(f"{top}/t:{name}" for name in names) + "\n")
    return script + f"flatten\nmemory_map\nopt_clean\nrename {top} {name}\ndesign -stash {name}\n"


def abc_proof(folder, model, timeout):
    """PASS, FAIL or ERROR for the AIGER model's property, or None at the time limit."""
    started = time.monotonic()
    reduced = folder / "reduced.aig"
    commands = f"read_aiger {model}; fold; strash; scorr; dc2; scorr; print_stats; write_aiger {reduced}"
    if limited(["yosys-abc", "-c", commands], folder, folder / "abc_reduce.log", max(1, int(timeout))) is None:
        return None
    stats = re.search(r"lat\s*=\s*(\d+)", (folder / "abc_reduce.log").read_text(errors="replace"))
    if not stats or not reduced.exists():
        return "ERROR"
    # with no register left the property is a combinational one, which PDR does not take
    last = "sat" if stats.group(1) == "0" else "pdr"
    left = max(1, int(timeout - (time.monotonic() - started)))
    if limited(["yosys-abc", "-c", f"read_aiger {reduced}; {last}"], folder, folder / "abc.log", left) is None:
        return None
    text = (folder / "abc.log").read_text(errors="replace")
    if last == "sat":
        return "PASS" if "UNSATISFIABLE" in text else "FAIL" if "SATISFIABLE" in text else "ERROR"
    return "PASS" if "Property proved" in text else "FAIL" if "was asserted in frame" in text else "ERROR"


STATE_CELLS = ("$dff", "$adff")
COPY = re.compile(r"^(?:\$flatten\\)?(gold|gate)\.")


def miter_bits(module):
    """Flip-flop output bits of each copy of the flattened miter, with the names and offsets that the
    bits carry in their copy, and the cell that drives each bit. Other state cells are returned apart."""
    names = {"gold": {}, "gate": {}}
    for name, net in module["netnames"].items():
        match = COPY.match(name)
        if match:
            for offset, bit in enumerate(net["bits"]):
                names[match.group(1)].setdefault(bit, set()).add((name[match.end():], offset))
    state = {"gold": {}, "gate": {}}
    other = []
    for name, cell in module["cells"].items():
        match = COPY.match(name)
        if not cell["type"].startswith("$") or ("Q" not in cell["connections"] and
                                                not cell["type"].startswith("$mem")):
            continue
        if cell["type"] not in STATE_CELLS or not match:
            other.append(f"{cell['type']} {name}")
            continue
        for bit in cell["connections"]["Q"]:
            if isinstance(bit, int):
                state[match.group(1)][bit] = name
    return names, state, other


def common_start(module):
    """Frees every initial value of the miter and starts each gate flip-flop at the value of the gold
    flip-flop of the same name. Returns a summary for the proof's log.

    Each paired gate bit is read through a multiplexer that gives the gold bit while neither flip-flop
    has seen an edge of its own clock or its asynchronous reset, which a flag per clock and reset
    records. Every load of the gate bit, its own next state included, sees the gold value until then.
    Where both have the same clock and reset, the gate flip-flop's own initial value is never observed.
    Where the gold one is clocked first, the gate one shows its own free value, which only adds
    behaviour. A bit that pairs with no bit, or with several, keeps a free initial value of its own."""
    nets, cells = module["netnames"], module["cells"]
    freed = sum(net.get("attributes", {}).pop("init", None) is not None for net in nets.values())
    names, state, other = miter_bits(module)

    by_name = {}
    for bit in state["gold"]:
        for alias in names["gold"].get(bit, ()):
            by_name.setdefault(alias, set()).add(bit)
    pairs = {}
    for bit in state["gate"]:
        found = {gold for alias in names["gate"].get(bit, ()) for gold in by_name.get(alias, ())}
        if len(found) == 1:
            pairs[bit] = found.pop()
    claimed = {}
    for gold in pairs.values():
        claimed[gold] = claimed.get(gold, 0) + 1
    pairs = {gate: gold for gate, gold in pairs.items() if claimed[gold] == 1}

    counter = [max([bit for net in nets.values() for bit in net["bits"] if isinstance(bit, int)] +
                   [bit for cell in cells.values() for bits in cell["connections"].values()
                    for bit in bits if isinstance(bit, int)]) + 1]

    def number(value):
        return format(value, "032b")

    def net(label, width, init=None):
        bits = list(range(counter[0], counter[0] + width))
        counter[0] += width
        nets[f"start_{label}_{bits[0]}"] = {"hide_name": 0, "bits": bits,
                                            "attributes": {"init": init} if init else {}}
        return bits

    def add(kind, parameters, connections, outputs):
        directions = {port: "output" if port in outputs else "input" for port in connections}
        cells[f"$start${kind[1:]}${connections[outputs[0]][0]}"] = {
            "hide_name": 1, "type": kind, "parameters": parameters, "attributes": {},
            "port_directions": directions, "connections": connections}

    # first-edge flags, one per clock and asynchronous reset
    flags = {}

    def flag(cell):
        parameters, connections = cell["parameters"], cell["connections"]
        # a polarity is written with one bit or with 32
        key = (cell["type"], tuple(connections["CLK"]), int(parameters["CLK_POLARITY"], 2),
               tuple(connections.get("ARST", ())), int(parameters.get("ARST_POLARITY", "0"), 2))
        if key not in flags:
            bit = net("pending", 1, "1")
            fields = {"CLK_POLARITY": parameters["CLK_POLARITY"], "WIDTH": number(1)}
            ports = {"CLK": connections["CLK"], "D": ["0"], "Q": bit}
            if cell["type"] == "$adff":
                fields.update(ARST_POLARITY=parameters["ARST_POLARITY"], ARST_VALUE="0")
                ports["ARST"] = connections["ARST"]
            add(cell["type"], fields, ports, ("Q",))
            flags[key] = bit
        return flags[key]

    selects = {}

    def select(gate_flag, gold_flag):
        key = (gate_flag[0], gold_flag[0])
        if key not in selects:
            bit = net("select", 1)
            add("$and", {"A_SIGNED": number(0), "A_WIDTH": number(1), "B_SIGNED": number(0),
                         "B_WIDTH": number(1), "Y_WIDTH": number(1)},
                {"A": gate_flag, "B": gold_flag, "Y": bit}, ("Y",))
            selects[key] = bit
        return selects[key]

    # gate flip-flops read through the multiplexers
    for name in sorted({state["gate"][bit] for bit in pairs}):
        cell = cells[name]
        groups = {}
        output = cell["connections"]["Q"]
        for index, bit in enumerate(output):
            if bit in pairs:
                chosen = select(flag(cell), flag(cells[state["gold"][pairs[bit]]]))
                groups.setdefault(chosen[0], []).append(index)
        for chosen, indices in groups.items():
            raw = net("raw", len(indices))
            shown = [output[index] for index in indices]
            for index, bit in zip(indices, raw):
                output[index] = bit
            add("$mux", {"WIDTH": number(len(indices))},
                {"A": raw, "B": [pairs[bit] for bit in shown], "S": [chosen], "Y": shown}, ("Y",))

    lonely_gate = sorted({state["gate"][bit] for bit in state["gate"] if bit not in pairs})
    taken = set(pairs.values())
    lonely_gold = sorted({state["gold"][bit] for bit in state["gold"] if bit not in taken})
    lines = [f"initial values freed: {freed} nets",
             f"gate flip-flop bits starting at the gold value: {len(pairs)} of {len(state['gate'])}",
             f"gold flip-flop bits without a gate pair: {len(state['gold']) - len(pairs)}",
             f"first-edge flags: {len(flags)}"]
    lines += [f"gate cell with unpaired bits, free start: {name}" for name in lonely_gate]
    lines += [f"gold cell with unpaired bits, free start: {name}" for name in lonely_gold]
    lines += [f"other state cell, free start: {entry}" for entry in other]
    return "\n".join(lines) + "\n"


def prove(row, workdir, top, parameters, cut, options, timeout, gold=ROOT):
    """Sequential equivalence of the original (gold) and the mutated module, from one common free start.

    Both copies are flattened into one miter whose inputs are shared. Every flip-flop and memory word
    starts free, and each gate flip-flop starts at the value of the gold flip-flop of the same name
    (common_start). The wrapper holds rst_n low in the first cycle, undriven nets and undefined
    constants are zero in both copies, and the outputs are compared in every cycle, the first
    included. SymbiYosys checks the first cycle and writes the AIGER model, in which every free
    initial value is an input read in the first cycle only and every latch starts at zero, the form
    that ABC's fold, scorr and pdr take. ABC proves it: signal correspondence first merges the
    registers that hold the same value in both copies, and PDR then searches for an inductive
    invariant on what is left.
    """
    folder = workdir / "proof"
    folder.mkdir()
    key = proof_key(row, top, parameters, cut, options)
    script = (design_script(gold, top, parameters, cut, options, "gold") +
              design_script(workdir, top, parameters, cut, options, "gate") +
              "design -copy-from gold -as gold gold\ndesign -copy-from gate -as gate gate\n"
              "miter -equiv -flatten -make_assert gold gate miter\nhierarchy -top miter\n"
              "setundef -undriven -zero\ndffunmap\nwrite_json miter_free.json\n")
    (folder / "miter.ys").write_text(script)
    if subprocess.run(["yosys", "-q", "-l", "miter.log", "miter.ys"], cwd=folder, capture_output=True).returncode:
        return "no verdict: the miter did not build"
    design = json.loads((folder / "miter_free.json").read_text())
    module = design["modules"]["miter"]
    (folder / "start.log").write_text(common_start(module))
    (folder / "miter_start.json").write_text(json.dumps(design))
    (folder / "start.ys").write_text("read_json miter_start.json\nhierarchy -top miter\ncheck\n"
                                     "write_rtlil miter.il\n")
    if subprocess.run(["yosys", "-q", "-l", "start_build.log", "start.ys"], cwd=folder,
                      capture_output=True).returncode:
        return "no verdict: the miter with a common start did not build"
    ports = module["ports"]
    if "in_clk" not in ports:
        return f"no verdict: {top} has no clk"
    # a top without rst_n starts from its free common state alone
    reset = "in_rst_n" in ports
    inputs = [(name, len(port["bits"])) for name, port in ports.items()
              if port["direction"] == "input" and name not in ("in_clk", "in_rst_n")]
    wrapper = ["module proof (", "    input wire clk"] + (["    , input wire in_rst_n"] if reset else [])
    # escaped names, because ports of cut instances carry dots and brackets
    wrapper += [f"    , input wire [{width - 1}:0] \\{name} " for name, width in inputs]
    wrapper += [");", "  reg first = 1'b1;", "  always @(posedge clk) first <= 1'b0;", "  miter u_miter (",
                "      .in_clk(clk),"] + (["      .in_rst_n(in_rst_n && !first),"] if reset else [])
    wrapper += [f"      .\\{name} (\\{name} )," for name, _ in inputs]
    wrapper += ["      .trigger()", "  );", "endmodule", ""]
    (folder / "proof.sv").write_text("\n".join(wrapper))
    (folder / "proof.sby").write_text(
        "[options]\nmode bmc\ndepth 1\n" + ("multiclock on\n" if "multiclock" in options else "") +
        "\n[engines]\nabc bmc3\n\n[script]\nread_rtlil miter.il\n"
        "read_verilog -formal proof.sv\nprep -top proof\n\n[files]\nmiter.il\nproof.sv\n")
    started = time.monotonic()
    if limited(["sby", "-f", "proof.sby"], folder, folder / "sby.log", timeout) is None:
        return f"no verdict: proof time-out after {timeout} s"
    status = folder / "proof" / "status"
    verdict = status.read_text().split()[0] if status.exists() else "ERROR"
    model = folder / "proof" / "model" / "design_aiger.aig"
    if verdict == "PASS":
        if not model.exists():
            verdict = "ERROR"
        else:
            verdict = abc_proof(folder, model, timeout - (time.monotonic() - started))
            if verdict is None:
                return f"no verdict: proof time-out after {timeout} s"
    setting = f" without {' '.join(cut)}" if cut else ""
    setting += f" ({', '.join(list(parameters) + list(options))})" if parameters or options else ""
    if verdict == "PASS":
        start = "from a common free start and reset" if reset else "from a common free start"
        return f"equivalent: proven {start} on {top}{setting}, key {key}"
    if verdict == "FAIL":
        return f"not equivalent: the proof on {top}{setting} found a difference"
    return f"no verdict: proof on {top}{setting} ended {verdict}"


# a testbench reports a file or port that it cannot use as a failed check, which tells nothing of the design
SETUP_FAILURE = re.compile(r"\bcannot (open|write|listen)\b")


def failure_of(log, name, pattern):
    """Outcome of a failed run from its log: a kill only where a check of the testbench failed. The
    simulator's messages for a failed check and for its own faults are given by SIM_CHECK_PATTERN and
    SIM_NO_VERDICT_PATTERN."""
    checks = os.environ.get("SIM_CHECK_PATTERN")
    faults = os.environ.get("SIM_NO_VERDICT_PATTERN")
    if not checks or not faults:
        return "no verdict: SIM_CHECK_PATTERN or SIM_NO_VERDICT_PATTERN is not set, so a kill cannot be told"
    if re.search(pattern, log, re.M):
        return f"build error in {name}, not a kill"
    if re.search(faults, log, re.M):
        return f"no verdict: the simulator faulted or could not open a file in {name}"

    # a run ended by a signal (a crash, the kernel's out-of-memory killer) leaves no failed check
    first = re.search(checks, log, re.M)
    if not first:
        return f"no verdict: {name} failed with no failed check in its log"
    line = log[first.start():].partition("\n")[0]
    if SETUP_FAILURE.search(line):
        return f"no verdict: {name} could not open a file or port"
    return f"killed by {name}"


EQY_TOP = "eqy_top"
EQY_DESIGN = "u_design"


def eqy_read_script(tree, top, parameters, cut, options, name):
    """Reads one copy for eqy into name.il, cut and flattened as design_script() does. Undriven nets,
    undefined constants and registers without a start value are zero, so that eqy's gold copy holds
    no x, which it would take as a value that any gate value matches."""
    files = " ".join(str(path) for path in sorted(tree.glob("rtl/*/*.v")))
    chparams = " ".join(f"-chparam {pair.replace('=', ' ')}" for pair in parameters)
    defines = "".join(f" -D{option[len('define='):]}" for option in options if option.startswith("define="))
    script = (f"design -reset\nread_verilog -sv{defines} -I {tree}/rtl/include {files}\n"
              f"hierarchy -top {top} {chparams}\nproc\n")
    if cut:
        names = [pattern.format(module) for module in cut for pattern in ("{}", "$paramod$*\\{}", "$paramod\\{}\\*")]
        script += (f"setattr -mod -set keep_hierarchy 1 {' '.join(names)}\nflatten\n"
                   f"expose -evert " + " ".join(f"{top}/t:{name}" for name in names) + "\n")
    return script + ("flatten\nmemory_map\nopt_clean\nsetundef -undriven -zero\nsetundef -zero\n"
                     f"setundef -init -zero\nrename {top} eqy_design\nwrite_rtlil {name}.il\n")


def eqy_wrapper(ports, reset):
    """Top of both copies for eqy: the same ports, with rst_n held low in the first cycle."""
    lines = [f"module {EQY_TOP} ("]
    lines.append(",\n".join(f"    {port['direction']} wire [{len(port['bits']) - 1}:0] \\{name} "
                            for name, port in ports.items()))
    lines.append(");")
    # the start flag takes a name that no port has
    first = "eqy_first"
    while first in ports:
        first += "_"
    if reset:
        lines += [f"  reg {first} = 1'b1;", f"  always @(posedge clk) {first} <= 1'b0;"]
    connections = []
    for name in ports:
        value = f"rst_n && !{first}" if reset and name == "rst_n" else f"\\{name} "
        connections.append(f"      .\\{name} ({value})")
    lines += [f"  eqy_design {EQY_DESIGN} (", ",\n".join(connections), "  );", "endmodule", ""]
    return "\n".join(lines)


def eqy_config(options):
    """eqy job: only the ports of the top are match points, so the outputs are compared and no inner
    register is assumed equal in the two copies, and all outputs form one partition. Its sby strategy
    reduces the model as abc_proof() does before PDR, and runs without x-propagation, because neither
    copy holds an x."""
    body = "read_rtlil {}.il\nread_verilog wrapper.v\nhierarchy -top " + EQY_TOP + "\nproc\nflatten\n"
    # clk2fflogic makes every clock a free input, as multiclock does for SymbiYosys
    body += ("clk2fflogic\n" if "multiclock" in options else "") + "opt_clean\n"
    return (f"[gold]\n{body.format('gold')}\n[gate]\n{body.format('gate')}\n"
            f"[match *]\ngold-nomatch /{EQY_DESIGN}\\..*/\n\n[collect *]\ngroup *\n\n"
            "[strategy pdr]\nuse sby\nxprop off\nengine abc scorr; dc2; scorr; pdr\n")


def eqy_outputs(folder):
    """Outputs of the one partition that eqy made, or None where it made another number."""
    listing = folder / "mutant" / "partition.list"
    lines = listing.read_text().splitlines() if listing.exists() else []
    if len(lines) != 1:
        return None
    return {re.sub(r"\[\d+(:\d+)?\]$", "", name) for name in lines[0].partition(" : ")[2].split()}


def eqy_prove(row, workdir, top, parameters, cut, options, timeout):
    """Sequential equivalence of the original and the mutated module, from reset, by eqy.

    Both copies are read as prove() reads them and get the same wrapper, which holds rst_n low in
    the first cycle. Only the wrapper's ports match, so eqy compares the outputs alone and assumes
    no inner register equal, and its sby strategy proves the one partition with PDR. Any partition
    left unproved, or an output that no partition compares, is no verdict.
    """
    folder = workdir / "eqy"
    folder.mkdir()
    key = proof_key(row, top, parameters, cut, options)
    started = time.monotonic()
    (folder / "read.ys").write_text(eqy_read_script(ROOT, top, parameters, cut, options, "gold") +
                                    "write_json ports.json\n" +
                                    eqy_read_script(workdir, top, parameters, cut, options, "gate"))
    returncode = limited(["yosys", "-q", "-l", "read.log", "read.ys"], folder, folder / "read.out", timeout)
    if returncode is None:
        return f"no verdict: proof time-out after {timeout} s"
    if returncode != 0:
        return "no verdict: the copies were not read for eqy"
    ports = json.loads((folder / "ports.json").read_text())["modules"]["eqy_design"]["ports"]
    if "clk" not in ports:
        return f"no verdict: {top} has no clk"
    reset = "rst_n" in ports
    (folder / "wrapper.v").write_text(eqy_wrapper(ports, reset))
    (folder / "mutant.eqy").write_text(eqy_config(options))
    left = max(1, int(timeout - (time.monotonic() - started)))
    returncode = limited(["eqy", "-f", "-j", "1", "mutant.eqy"], folder, folder / "eqy.log", left)
    if returncode is None:
        return f"no verdict: proof time-out after {timeout} s"
    setting = f" without {' '.join(cut)}" if cut else ""
    setting += f" ({', '.join(list(parameters) + list(options))})" if parameters or options else ""
    log = folder / "mutant" / "logfile.txt"
    text = log.read_text(errors="replace") if log.exists() else ""
    compared = eqy_outputs(folder)
    missing = sorted(name for name, port in ports.items() if port["direction"] == "output" and
                     (compared is None or name not in compared))
    if "DONE (FAIL" in text:
        return f"not equivalent: eqy on {top}{setting} found a difference"
    if returncode != 0 or "DONE (PASS" not in text or "Successfully proved designs equivalent" not in text:
        return f"no verdict: eqy on {top}{setting} ended without a proof"
    if missing:
        return f"no verdict: eqy on {top}{setting} compared no partition for {' '.join(missing[:4])}"
    start = "from reset" if reset else "from the zero state"
    return f"equivalent: proven by eqy {start} on {top}{setting}, key {key}"


def run_test(workdir, test, timeout, pattern):
    """Outcome of one test in a mutated copy."""
    # the per-run limit of make is kept above the row's own limit, so that a time-out is always seen
    # here and never taken for a failing run. A copy runs one test, so it keeps no compiled model.
    build = workdir / "build"
    for result in build.rglob("*.result"):
        result.unlink()
    command = ["make", "-s", "BUILD=build", "DV_MODELS=", f"DV_TIMEOUT={timeout + 300}",
               f"UNIT_TIMEOUT={timeout + 300}", test]
    returncode = limited(command, workdir, workdir / "mutant.log", timeout, build)
    if returncode is None:
        return f"time-out after {timeout} s, not a kill"
    if returncode == LOG_LIMIT_HIT:
        for path in build.rglob("*.log"):
            if path.stat().st_size > LOG_LIMIT:
                path.unlink()
        return f"no verdict: a log passed {LOG_LIMIT >> 30} GiB and the run was stopped"

    failed = [path for path in sorted(build.rglob("*.result")) if path.read_text().strip() != "pass"]
    if returncode == 0:
        return "survived" if not failed else "no verdict: make passed with a failing run"
    if not failed:
        return "no verdict: make failed before any run"
    return failure_of(failed[0].with_suffix(".log").read_text(errors="replace"), run_name(failed[0], build), pattern)


# M25's PDR took from 643 s to 954 s of wall time, depending on the load, so a proof gets twice a test's limit
PROOF_LIMIT = 1800


def attempt(row, timeout, pattern, proof, cpu=True):
    """Outcome of one row, as written into its note. A proof's outcome ends with its wall time and,
    with cpu, the CPU time of its processes, which is only right while this process runs no other row."""
    workdir = ROOT / "build" / "mutants" / row["id"]
    if not apply(row, workdir):
        return "line gone, not run"
    if proof:
        started = time.monotonic()
        before = resource.getrusage(resource.RUSAGE_CHILDREN)
        outcome = (eqy_prove if "eqy" in proof[3] else prove)(row, workdir, *proof, max(timeout, PROOF_LIMIT))
        after = resource.getrusage(resource.RUSAGE_CHILDREN)
        outcome += f", {time.monotonic() - started:.0f} s wall"
        if cpu:
            used = after.ru_utime + after.ru_stime - before.ru_utime - before.ru_stime
            outcome += f", {used:.0f} s CPU"
        return outcome
    outcome = run_test(workdir, row["test"], timeout, pattern)
    # the compiled models are removed for their size
    shutil.rmtree(workdir / "build" / "models", ignore_errors=True)
    return outcome


def build_error_pattern():
    pattern = os.environ.get("SIM_BUILD_ERROR_PATTERN")
    if not pattern:
        print("SIM_BUILD_ERROR_PATTERN is not set, so build errors cannot be told from kills")
    return pattern


def pick(selected, tests, timeout):
    """Runs each row against candidate tests, cheapest first, and keeps the first that kills it."""
    pattern = build_error_pattern()
    if not pattern:
        return 2
    rows = read_table()
    table = units()
    proven = proofs()
    status = 0
    for row in [row for row in rows if row["id"] in selected]:
        if row["id"] in proven:
            print(f"{row['id']}: checked by a proof, not picked")
            continue
        order = tests or table[row["unit"]][1]
        workdir = ROOT / "build" / "mutants" / row["id"]
        if not apply(row, workdir):
            print(f"{row['id']}: line gone, not run")
            status = 1
            continue
        outcome = "survived"
        for test in order:
            result = run_test(workdir, test, timeout, pattern)
            print(f"{row['id']} {test}: {result}", flush=True)
            if result.startswith("killed"):
                outcome = result
                row["test"] = test
                break
            if not result.startswith(("survived", "no verdict: make failed before any run")):
                outcome = result
        shutil.rmtree(workdir / "build" / "models", ignore_errors=True)
        if not outcome.startswith("killed"):
            # a row that no candidate kills keeps the cheapest one, until a new test is written for it
            row["test"] = order[0]
        reason = waiver(row["note"])
        row["note"] = outcome + (f"; {reason}" if reason else "")
        update_row(row)
        print(f"{row['id']} {row['unit']} {row['file']}:{row['line']}: {row['test']}: {row['note']}", flush=True)
        if not outcome.startswith("killed"):
            status = 1
    return status


def waiver(note):
    """A waiver written after the outcome, kept across runs."""
    reason = note.partition("; ")[2]
    return reason if reason.startswith("waived") else ""


def kept_remark(note, outcome):
    """Text after the outcome that a new outcome keeps: a waiver, or the reason written beside an
    equivalence for as long as the row stays proved."""
    reason = note.partition("; ")[2]
    if reason.startswith("waived") or (note.startswith("equivalent") and outcome.startswith("equivalent")):
        return reason
    return ""


RECORDED_KEY = re.compile(r", key ([0-9a-f]+)(?:,|$)")
RECORDED_TIME = re.compile(r", (\d+) s wall(?:, (\d+) s CPU)?")


def recorded(row, proven):
    """The recorded verdict of a proved row when its key still matches."""
    if row["id"] not in proven or not row["note"].startswith("equivalent"):
        return None
    outcome = row["note"].partition("; ")[0]
    match = RECORDED_KEY.search(outcome)
    return outcome if match and match.group(1) == proof_key(row, *proven[row["id"]]) else None


def recorded_time(row):
    """Wall and CPU time of the last recorded proof of a row, as text."""
    match = RECORDED_TIME.search(row["note"].partition("; ")[0])
    if not match:
        return "no time recorded"
    return f"{match.group(1)} s wall" + (f", {match.group(2)} s CPU" if match.group(2) else "")


def recorded_wall(row):
    match = RECORDED_TIME.search(row["note"].partition("; ")[0])
    return int(match.group(1)) if match else None


def stale(rows, quiet):
    """Prints the proof rows whose recorded verdict no longer holds under their key."""
    proven = proofs()
    chosen = [row for row in rows if row["id"] in proven and not recorded(row, proven)]
    if quiet:
        print(" ".join(row["id"] for row in chosen))
        return 0
    if not chosen:
        print("mutant proofs: every recorded key matches")
        return 0
    print(f"mutant proofs: {len(chosen)} recorded keys no longer match (time of the last recorded proof):")
    for row in chosen:
        print(f"  {row['id']} {row['file']}:{row['line']} on {proven[row['id']][0]}: {recorded_time(row)}")
    return 0


def depending(names):
    """Proof rows whose key changes when one of the named files changes: the mutated file, or a
    source below the proof's top that is not cut out. An include file reaches every row."""
    paths = {(ROOT / name).resolve() for name in names}
    found = []
    for row in read_table():
        proof = proofs().get(row["id"])
        if not proof:
            continue
        reached = {path.resolve() for path in rtl_sources(proof[0], proof[2])}
        reached.add((ROOT / row["file"]).resolve())
        if paths & reached or any(path.suffix == ".vh" for path in paths):
            found.append(row["id"])
    print(" ".join(found))
    return 0


def outcome_of(row, timeout, pattern, proven, cpu=True):
    """Outcome of one row, from its proof where proofs.tsv has one and from its catching test otherwise.
    A recorded verdict is never taken over."""
    if row["test"] == "proof" and row["id"] not in proven:
        return "no verdict: the row names a proof and proofs.tsv has none for it"
    return attempt(row, timeout, pattern, proven.get(row["id"]), cpu)


def longest_first(rows, proven):
    """The rows that take longest, in the order to start them, and the others. Proofs come first,
    the longest recorded proof first and one with no recorded time ahead of them, then the tests at
    the larger builds."""
    proofs_first = sorted((row for row in rows if row["id"] in proven),
                          key=lambda row: -(recorded_wall(row) or float("inf")))
    larger = [row for row in rows if row["id"] not in proven and row["test"].endswith(("-default", "-maximal"))]
    long = proofs_first + larger
    return long, [row for row in rows if row not in long]


def selection(rows, selected):
    """Every row of the table, or the rows named in selected."""
    if selected:
        return [row for row in rows if row["id"] in selected]
    return list(rows)


def known_open():
    """Rows listed as mutant-ID in the known-failures file, with their reasons."""
    listed = {}
    path = ROOT / "dv" / "known_failures.txt"
    for line in path.read_text().splitlines() if path.exists() else []:
        name, _, reason = line.partition(" ")
        if name.startswith("mutant-M"):
            listed[name[len("mutant-"):]] = reason.strip()
    return listed


def summary(rows, chosen, outcomes, keep_times=False):
    """Writes the outcomes into the table, prints the counts and returns the exit code.
    A row left open fails, unless the known-failures file lists it. With keep_times, a proof whose
    verdict and key are as recorded keeps its recorded times, so that a run leaves the table as it was."""
    for row, outcome in zip(chosen, outcomes):
        if keep_times and RECORDED_TIME.sub("", outcome) == RECORDED_TIME.sub("", row["note"].partition("; ")[0]):
            continue
        reason = kept_remark(row["note"], outcome)
        row["note"] = outcome + (f"; {reason}" if reason else "")
    with table_lock():
        changed = {row["id"]: row for row in chosen}
        write_table([changed.get(row["id"], row) for row in read_table()])
    killed = sum(outcome.startswith("killed") for outcome in outcomes)
    equivalent = sum(outcome.startswith("equivalent") for outcome in outcomes)
    different = sum(outcome.startswith("not equivalent") for outcome in outcomes)
    survived = [row for row, outcome in zip(chosen, outcomes) if outcome == "survived"]
    waived = sum(bool(waiver(row["note"])) for row in survived)
    other = len(chosen) - killed - equivalent - different - len(survived)
    listed = known_open()
    unexpected = 0
    for row, outcome in zip(chosen, outcomes):
        closed = outcome.startswith(("killed", "equivalent")) or (outcome == "survived" and waiver(row["note"]))
        if closed and row["id"] in listed:
            print(f"LISTED ROW CLOSED {row['id']}: {outcome} (listed: {listed[row['id']]})")
        elif not closed and row["id"] in listed:
            print(f"KNOWN OPEN {row['id']} {row['file']}:{row['line']}: {outcome}; {listed[row['id']]}")
        elif not closed:
            unexpected += 1
            print(f"open: {row['id']} {row['unit']} {row['file']}:{row['line']}: {outcome}")
    known = sum(1 for row, outcome in zip(chosen, outcomes) if row["id"] in listed and not (
        outcome.startswith(("killed", "equivalent")) or (outcome == "survived" and waiver(row["note"]))))
    whole = "" if len(chosen) == len(rows) else f" of the {len(rows)} in the table"
    print(f"mutants: {len(chosen)} rows{whole}, {killed} killed, {equivalent} proven equivalent, "
          f"{len(survived)} survived ({waived} waived), {different} not equivalent, {other} without a verdict, "
          f"{known} open rows listed as known")
    return 0 if unexpected == 0 else 1


def checked_waivers(rows):
    waivers = [row["id"] for row in rows if waiver(row["note"])]
    if len(waivers) > MAX_WAIVERS:
        print(f"{len(waivers)} rows are waived ({' '.join(waivers)}), at most {MAX_WAIVERS} may be")
        return False
    return True


def checked_table(rows):
    """False, with the reasons printed, where an id is on several rows or a proof has no row, because
    then outcomes would be written to the wrong row or a row's count would be lost."""
    ids = [row["id"] for row in rows]
    repeated = sorted({name for name in ids if ids.count(name) > 1})
    if repeated:
        print(f"ids on more than one row of the table: {' '.join(repeated)}")
    orphans = sorted(set(proofs()) - set(ids))
    if orphans:
        print(f"proofs.tsv names rows that the table does not have: {' '.join(orphans)}")
    return not repeated and not orphans


def checked_selection(rows, selected):
    """The selected rows, or every row without a selection. None where an id is unknown or on several
    rows, or where too many rows are waived."""
    if not rows:
        print("the table has no rows")
        return []
    unknown = sorted(set(selected) - {row["id"] for row in rows})
    if unknown:
        print(f"no such rows: {' '.join(unknown)}")
        return []
    if not checked_table(rows) or not checked_waivers(rows):
        return []
    return selection(rows, selected)


def run(selected, timeout, jobs):
    pattern = build_error_pattern()
    if not pattern:
        return 2
    rows = read_table()
    chosen = checked_selection(rows, selected)
    if not chosen:
        return 2

    proven = proofs()
    # the catching tests must pass without a mutant, or their kills count for nothing
    failing = set()
    for test in sorted({row["test"] for row in chosen if row["id"] not in proven and row["test"] != "proof"}):
        if subprocess.run(["make", "-s", test], cwd=ROOT, capture_output=True).returncode:
            failing.add(test)
            print(f"{test} fails without a mutant, so its kills are no verdict")
    lock = threading.Lock()
    long, other = longest_first(chosen, proven)
    chosen = long + other

    def one(row):
        outcome = outcome_of(row, timeout, pattern, proven, jobs == 1)
        if outcome == f"killed by {row['test']}" and row["test"] in failing:
            outcome = f"no verdict: {row['test']} fails without the mutant"
        reason = kept_remark(row["note"], outcome)
        with lock:
            row["note"] = outcome + (f"; {reason}" if reason else "")
            update_row(row)
            print(f"{row['id']} {row['unit']} {row['file']}:{row['line']}: {row['note']}", flush=True)
        return outcome

    with ThreadPoolExecutor(max_workers=jobs) as pool:
        outcomes = list(pool.map(one, chosen))
    return summary(rows, chosen, outcomes)


def outcome_file(folder, row_id):
    return Path(folder) / f"{row_id}.outcome"


def run_one(row_id, timeout, folder):
    """One row, for a make target: the outcome goes into a file, and the table is left alone."""
    pattern = build_error_pattern()
    if not pattern:
        return 2
    rows = [row for row in read_table() if row["id"] == row_id]
    if not rows:
        print(f"{row_id}: no such row")
        return 2
    row = rows[0]
    outcome = outcome_of(row, timeout, pattern, proofs())
    path = outcome_file(folder, row_id)
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text(outcome + "\n")
    print(f"{row_id} {row['unit']} {row['file']}:{row['line']}: {outcome}", flush=True)
    return 0


def baseline_result(test, build):
    """Result file of a catching test run on the tree without a mutant."""
    match = re.fullmatch(r"test-(\w+)-(\w+)", test)
    if match:
        return Path(build) / "tb" / "sim" / match.group(2) / f"{match.group(1)}.result"
    return Path(build) / "unit" / f"{test[len('unit-'):]}.result"


def checked_kill(outcome, build):
    """A kill by a test that does not pass without the mutant is no kill."""
    match = re.fullmatch(r"killed by (\S+)", outcome)
    if not match:
        return outcome
    path = baseline_result(match.group(1), build)
    if not path.exists():
        return f"no verdict: {match.group(1)} did not run without the mutant"
    if path.read_text().strip() != "pass":
        return f"no verdict: {match.group(1)} fails without the mutant"
    return outcome


def record(selected, folder, build, keep_times):
    """Collects the outcome files of the selected rows, or of every row, into the table; a missing
    one is no verdict."""
    rows = read_table()
    chosen = checked_selection(rows, selected)
    if not chosen:
        return 2
    outcomes = []
    for row in chosen:
        path = outcome_file(folder, row["id"])
        outcome = path.read_text().strip() if path.exists() else "no verdict: the row did not run"
        outcomes.append(checked_kill(outcome, build) if build else outcome)
    return summary(rows, chosen, outcomes, keep_times)


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("count", type=int)
    draw_parser.add_argument("--seed", type=int, default=1)
    draw_parser.add_argument("--units", nargs="*", help="draw only in these units, for units added later")
    draw_parser.add_argument("--files", nargs="*", help="draw only in these files")
    draw_parser.add_argument("--since", help="draw only lines changed since this revision")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("ids", nargs="*")
    run_parser.add_argument("--timeout", type=int, default=900, help="wall-clock seconds per row")
    run_parser.add_argument("--jobs", type=int, default=4, help="rows run at once")
    list_parser = sub.add_parser("list", help="ids of every row, the longest first")
    list_parser.add_argument("--long", action="store_true", help="only the rows that are expected to run long")
    list_parser.add_argument("--baseline", help="result files, below this build folder, of the catching tests")
    stale_parser = sub.add_parser("stale", help="proof rows whose recorded key no longer matches")
    stale_parser.add_argument("--ids", action="store_true", help="only their ids, on one line")
    depends_parser = sub.add_parser("depends", help="proof rows whose key a change of these files changes")
    depends_parser.add_argument("files", nargs="+")
    sub.add_parser("follow", help="rows whose line moved follow their old text")
    pick_parser = sub.add_parser("pick", help="first test of the list, or of the unit, that kills each row")
    pick_parser.add_argument("ids", nargs="+")
    pick_parser.add_argument("--tests", nargs="*", help="candidate tests in order, instead of the unit's")
    pick_parser.add_argument("--timeout", type=int, default=900, help="wall-clock seconds per test")
    one_parser = sub.add_parser("one", help="one row, its outcome into OUTCOMES/ID.outcome")
    one_parser.add_argument("id")
    one_parser.add_argument("--outcomes", required=True)
    one_parser.add_argument("--timeout", type=int, default=900, help="wall-clock seconds")
    record_parser = sub.add_parser("record", help="outcome files of the selected rows into the table")
    record_parser.add_argument("ids", nargs="*")
    record_parser.add_argument("--outcomes", required=True)
    record_parser.add_argument("--baseline", help="build folder whose results of the catching tests, run "
                               "without a mutant, must pass for a kill to count")
    record_parser.add_argument("--keep-times", action="store_true",
                               help="keep the recorded times of a proof whose verdict and key are unchanged")
    args = parser.parse_args()
    if args.command == "draw":
        if args.since and not args.files:
            parser.error("--since needs --files")
        draw(args.count, args.seed, args.units, args.files, args.since)
        return 0
    if args.command == "list":
        rows = read_table()
        if not checked_table(rows):
            return 2
        proven = proofs()
        if args.baseline:
            tests = sorted({row["test"] for row in rows if row["id"] not in proven and row["test"] != "proof"})
            print(" ".join(str(baseline_result(test, args.baseline)) for test in tests))
            return 0
        long, other = longest_first(rows, proven)
        print(" ".join(row["id"] for row in (long if args.long else long + other)))
        return 0
    if args.command == "one":
        return run_one(args.id, args.timeout, args.outcomes)
    if args.command == "stale":
        return stale(read_table(), args.ids)
    if args.command == "depends":
        return depending(args.files)
    if args.command == "follow":
        return follow()
    if args.command == "pick":
        return pick(args.ids, args.tests, args.timeout)
    if args.command == "record":
        return record(args.ids, args.outcomes, args.baseline, args.keep_times)
    return run(args.ids, args.timeout, args.jobs)


if __name__ == "__main__":
    sys.exit(main())
