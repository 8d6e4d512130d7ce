#!/usr/bin/env python3

import shutil
import sys

import mutants

CASES = mutants.ROOT / "dv" / "tests" / "cases" / "proof_start"
TOP = "pg_start_check"

# case, proof options, outcome that the proof must give
CHECKS = [
    ("zero_start", [], "not equivalent:"),
    ("zero_start", ["multiclock"], "not equivalent:"),
    ("common_start", [], "equivalent:"),
    ("common_start", ["multiclock"], "equivalent:"),
]


def tree(folder, source):
    """A tree that holds one design file where the proof reads its sources."""
    (folder / "rtl" / "include").mkdir(parents=True)
    (folder / "rtl" / "check").mkdir()
    shutil.copy(source, folder / "rtl" / "check" / f"{TOP}.v")
    return folder


def main():
    failed = 0
    for case, options, expected in CHECKS:
        name = "_".join([case] + options)
        folder = mutants.ROOT / "build" / "mutants" / "proof_check" / name
        if folder.exists():
            shutil.rmtree(folder)
        gold = tree(folder / "gold", CASES / case / "gold.v")
        gate = tree(folder / "gate", CASES / case / "gate.v")
        row = {"file": f"{case}/gate.v", "line": "0", "old": "", "new": ""}
        outcome = mutants.prove(row, gate, TOP, [], [], options, 300, gold=gold)
        passed = outcome.startswith(expected)
        failed += not passed
        print(f"{'pass' if passed else 'FAIL'} {name}: expected {expected[:-1]}, got {outcome}", flush=True)
    print(f"{len(CHECKS) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
