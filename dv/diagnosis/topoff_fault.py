#!/usr/bin/env python3
"""A shifter netlist with one stuck net that only the top-off patterns find, for a top-level boot run.

It loads the synthesized shifter as make diagnosis does, simulates the stuck-at faults of the output
nets of its single-output cells (holding such a net is the fault), and takes the first net, by name,
whose fault the shifter session finds with its top-off patterns and not with its corner, walk and
random patterns alone. It writes that netlist again as module pg_shifter_faulty with
the net held at the stuck value, and a file list with the kit's cell models for the simulator.

usage: topoff_fault.py --liberty LIB.. --netlist pg_shifter.v --patterns LISTING --cells MODEL.v..
                       --out FOLDER
"""

import argparse
import os
import re
import sys

import diagnosis as d


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument('--liberty', nargs='+', required=True)
    parser.add_argument('--netlist', required=True)
    parser.add_argument('--patterns', required=True)
    parser.add_argument('--cells', nargs='+', required=True)
    parser.add_argument('--out', required=True)
    args = parser.parse_args()

    sessions = d.read_patterns(args.patterns)
    circuit, classes, _ = d.load_netlist(args.netlist, args.liberty)
    session = d.CombinationalSession('shifter', circuit, d.shift_stimulus, [('result', 32), ('saturated', 1)],
                                     sessions[d.SESSION_SHIFT])
    if session.base == session.count:
        sys.exit('topoff_fault: the shifter session has no top-off patterns')
    # the output net of each single-output cell, by instance name
    text = open(args.netlist).read()
    outputs = {m[1]: m[2] for m in re.finditer(r'^\s*\w+_ASAP7\w*\s+(\S+)\s*\(\s*\.Y\((\w+)\)', text, re.M)}
    nets = []
    for line in circuit.lines:
        driver = line.driver
        if line.circuit is None or driver is None or driver.kind in ('__fork__', 'input') or '~' in driver.name:
            continue
        net = outputs.get(driver.name)
        if net is not None and re.fullmatch(r'_\d+_', net):
            nets.append((net, line.index))
    chosen = None
    for name, index in sorted(nets):
        for value in (0, 1):
            verdict = session.verdict((index, value))
            if verdict.operator and not verdict.operator_base and verdict.localized():
                chosen = (name, value)
                break
        if chosen:
            break
    if chosen is None:
        sys.exit('topoff_fault: no named net whose fault only the top-off patterns find')
    net, value = chosen

    text = re.sub(r'\bmodule\s+pg_shifter\b', 'module pg_shifter_faulty', text, count=1)
    held = f'{net}held'
    driver = re.compile(r'(\.(?:Y|CON|SN)\()' + re.escape(net) + r'(\))')
    if len(driver.findall(text)) != 1:
        sys.exit(f'topoff_fault: no single driver of {net} in {args.netlist}')
    text = driver.sub(lambda m: m[1] + held + m[2], text)
    text = text.replace(f'  wire {net};', f'  wire {net};\n  wire {held};\n  assign {net} = 1\'b{value};', 1)
    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, 'pg_shifter_faulty.v'), 'w') as f:
        f.write(f'// {args.netlist} with net {net} held at {value}: a stuck-at fault that only the top-off\n'
                f'// patterns of the self-test find (dv/diagnosis/topoff_fault.py)\n' + text)
    with open(os.path.join(args.out, 'files.f'), 'w') as f:
        f.write(''.join(f'-v {cell}\n' for cell in args.cells))
        f.write(os.path.join(args.out, 'pg_shifter_faulty.v') + '\n')
    print(f'topoff_fault: shifter net {net} stuck at {value}, found by the top-off patterns only; '
          f'{os.path.join(args.out, "pg_shifter_faulty.v")}')


if __name__ == '__main__':
    main()
