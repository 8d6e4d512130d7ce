#!/usr/bin/env python3
"""Checks a synthesized netlist for cells that carry area for nothing.

It counts the library cells with two input pins on one net (a function mapped onto a larger cell
with tied inputs, or one net on two terms of an AND-OR cell) and the cells none of whose outputs
is read, and fails when there are any. Full adders whose carry output nothing reads are only
counted: their sum stage reads the inverted carry inside the cell (a mirror adder), so the carry
stage is not idle. Pin directions come from the Liberty files.

usage: netlist_check.py --liberty LIB.. --netlist NET.v [--report FILE]
"""

import argparse
import gzip
import re
import sys

INSTANCE = re.compile(r'^\s*(\w+)\s+(\\\S+|[\w$]+)\s*\((.*?)\);', re.M | re.S)
PIN = re.compile(r'\.(\w+)\s*\(\s*(.*?)\s*\)\s*(?:,|$)', re.S)


def output_pins(paths):
    """Output pin names of every cell in the Liberty files."""
    outputs = {}
    for path in paths:
        opener = gzip.open if path.endswith('.gz') else open
        with opener(path, 'rt') as f:
            cell = pin = None
            for line in f:
                if m := re.match(r'\s*cell\s*\(\s*"?([\w]+)"?\s*\)', line):
                    cell = m[1]
                    outputs.setdefault(cell, set())
                    pin = None
                elif cell and (m := re.match(r'\s*pin\s*\(\s*"?([\w]+)"?\s*\)', line)):
                    pin = m[1]
                elif cell and pin and (m := re.match(r'\s*direction\s*:\s*(\w+)', line)):
                    if m[1] == 'output':
                        outputs[cell].add(pin)
    return outputs


def check(netlist, outputs):
    text = open(netlist).read()
    ports = set()
    for m in re.finditer(r'^\s*output\s+(?:wire\s+)?(?:\[[^\]]*\]\s*)?([^;]+);', text, re.M):
        ports.update(name.strip() for name in m[1].split(','))
    reads = {}
    cells = []
    for m in INSTANCE.finditer(text):
        kind, name, body = m.groups()
        if kind not in outputs:
            continue
        pins = [(pin, net.strip()) for pin, net in PIN.findall(body)]
        cells.append((kind, name, pins))
        for pin, net in pins:
            if pin not in outputs[kind] and net:
                # a bus pin of a macro may take a concatenation of nets
                for item in net.strip('{} ').split(','):
                    reads[item.strip()] = reads.get(item.strip(), 0) + 1
    for m in re.finditer(r'^\s*assign\s+[^=]+=\s*([^;]+);', text, re.M):
        for net in re.findall(r'[\w\\][\w\[\]\.\\$]*', m[1]):
            reads[net] = reads.get(net, 0) + 1

    def read(net):
        base = re.sub(r'\[\d+\]$', '', net)
        return net in reads or net in ports or base in ports

    tied, dead, idle_carry = [], [], []
    for kind, name, pins in cells:
        nets = [net for pin, net in pins if pin not in outputs[kind] and net and not re.match(r"1'b[01]$", net)]
        if len(nets) != len(set(nets)):
            tied.append((kind, name))
        driven = [(pin, net) for pin, net in pins if pin in outputs[kind]]
        unread = [pin for pin, net in driven if not net or not read(net)]
        if driven and len(unread) == len(driven):
            dead.append((kind, name))
        elif unread and kind.startswith('FA') and unread == ['CON']:
            idle_carry.append((kind, name))
    return len(cells), tied, dead, idle_carry


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument('--liberty', nargs='+', required=True)
    parser.add_argument('--netlist', required=True)
    parser.add_argument('--report')
    args = parser.parse_args()
    count, tied, dead, idle_carry = check(args.netlist, output_pins(args.liberty))
    lines = [f'{args.netlist}: {count} cells, {len(tied)} with two inputs on one net, {len(dead)} whose outputs '
             f'nothing reads, {len(idle_carry)} full adders whose carry output nothing reads (their sum reads the '
             f'carry stage inside the cell)']
    lines += [f'  two inputs on one net: {kind} {name}' for kind, name in tied[:50]]
    lines += [f'  outputs unread: {kind} {name}' for kind, name in dead[:50]]
    print(lines[0])
    if args.report:
        with open(args.report, 'w') as f:
            f.write('\n'.join(lines) + '\n')
    if tied or dead:
        print('\n'.join(lines[1:]))
        sys.exit(1)


if __name__ == '__main__':
    main()
