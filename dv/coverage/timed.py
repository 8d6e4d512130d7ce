#!/usr/bin/env python3
"""Run a command and append its wall time, CPU time and peak memory to a file, as one line."""

import resource
import subprocess
import sys
import time


def main():
    if len(sys.argv) < 4 or sys.argv[2] != "--":
        sys.exit("usage: timed.py TIMES_FILE -- COMMAND...")
    start = time.monotonic()
    status = subprocess.call(sys.argv[3:])
    wall = time.monotonic() - start
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    with open(sys.argv[1], "a") as handle:
        handle.write(f"{wall:.1f}\t{usage.ru_utime + usage.ru_stime:.1f}\t{usage.ru_maxrss // 1024}\t"
                     f"{status}\t{' '.join(sys.argv[3:])[:200]}\n")
    sys.exit(status)


if __name__ == "__main__":
    main()
