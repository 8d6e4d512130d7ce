#!/usr/bin/env python3
"""Stuck-at localization of the boot self-test on the synthesized unit operators, with kyupy.

The ALU, shifter and multiply-accumulate netlists are loaded with a cell library built from the
Liberty functions, their stuck-at faults are collapsed by gate equivalence, and every collapsed
fault is simulated under the self-test's own pattern sequence (the generator's pattern listing).
A fault counts as localized when the signature of its operator's session differs from the
fault-free one, which sets exactly its operator's fault-map bit.
"""

import argparse
import gzip
import multiprocessing
import re
import sys
import time

import numba
import numpy as np
from kyupy import verilog
from kyupy.logic_sim import LogicSim, _prop_cpu
from kyupy.techlib import TechLib

MISR_TAPS = 0x40_0028_0001
MASK40 = (1 << 40) - 1
MASK32 = (1 << 32) - 1

SESSION_ALU, SESSION_SHIFT, SESSION_MAC = 0, 1, 2
MAC_MUL, MAC_MAC, MAC_MSU, MAC_MACZ, MAC_ACCRD, MAC_ACCWR = 0, 1, 2, 3, 4, 5
ALU_RR, ALU_MOVHI, ALU_CMP = 0, 3, 4
SHIFT_RR, SHIFT_SAT = 0, 2


# cell library from Liberty functions

def read_liberty(paths, wanted):
    cells = {}
    for path in paths:
        opener = gzip.open if path.endswith('.gz') else open
        with opener(path, 'rt') as f:
            cell = pin = None
            for line in f:
                if m := re.match(r'\s*cell\s*\(\s*"?([\w]+)"?\s*\)', line):
                    cell = m[1] if m[1] in wanted else None
                    if cell:
                        cells[cell] = {'inputs': [], 'outputs': {}}
                    pin = None
                elif cell and (m := re.match(r'\s*pin\s*\(\s*"?([\w]+)"?\s*\)', line)):
                    pin = m[1]
                elif cell and pin and (m := re.match(r'\s*direction\s*:\s*(\w+)', line)):
                    if m[1] == 'input':
                        cells[cell]['inputs'].append(pin)
                    elif m[1] == 'output':
                        cells[cell]['outputs'].setdefault(pin, None)
                elif cell and pin and (m := re.match(r'\s*function\s*:\s*"([^"]*)"', line)):
                    cells[cell]['outputs'][pin] = m[1]
    missing = sorted(set(wanted) - set(cells))
    if missing:
        sys.exit(f'diagnosis: no Liberty function for cells {missing}')
    return cells


def parse_function(text):
    tokens = re.findall(r'[A-Za-z_]\w*|[!()*&+|^\']|[01]', text)
    position = 0

    def peek():
        return tokens[position] if position < len(tokens) else None

    def take():
        nonlocal position
        position += 1
        return tokens[position - 1]

    def factor():
        token = take()
        if token == '!':
            node = ('not', factor())
        elif token == '(':
            node = expression()
            assert take() == ')'
        else:
            node = ('var', token)
        while peek() == "'":
            take()
            node = ('not', node)
        return node

    def xor_term():
        node = factor()
        while peek() == '^':
            take()
            node = ('xor', [node, factor()])
        return node

    def and_term():
        items = [xor_term()]
        while peek() in ('*', '&') or (peek() not in (None, ')', '+', '|')):
            if peek() in ('*', '&'):
                take()
            items.append(xor_term())
        return items[0] if len(items) == 1 else ('and', items)

    def expression():
        items = [and_term()]
        while peek() in ('+', '|'):
            take()
            items.append(and_term())
        return items[0] if len(items) == 1 else ('or', items)

    tree = expression()
    if position != len(tokens):
        raise ValueError(f'cannot parse function "{text}"')
    return tree


def flatten(kind, items):
    flat = []
    for item in items:
        if item[0] == kind:
            flat += flatten(kind, item[1])
        else:
            flat.append(item)
    return flat


def structure(name, cell):
    """Gate structure of a cell from its name, or None where the Liberty function is used."""
    inputs, outputs = cell['inputs'], list(cell['outputs'])
    base = name.split('_')[0]
    if m := re.match(r'(AOI|OAI|AO|OA)(\d+)x', base):
        family, sizes = m[1], [int(size) for size in m[2]]
        groups = []
        for letter, size in zip('ABCDEFGH', sizes):
            # a lone pin is named A in most cells and C1 in OA331
            single = letter if letter in inputs else f'{letter}1'
            groups.append([single] if size == 1 else [f'{letter}{i}' for i in range(1, size + 1)])
        if sorted(pin for group in groups for pin in group) != sorted(inputs) or outputs != ['Y']:
            return None
        inner, outer = ('AND', 'OR') if family.startswith('AO') else ('OR', 'AND')
        if family.endswith('I'):
            outer = 'N' + outer
        statements, terms = [], []
        for k, group in enumerate(groups):
            if len(group) == 1:
                terms.append(group[0])
            else:
                statements.append(f'g{k}={inner}{len(group)}({",".join(group)})')
                terms.append(f'g{k}')
        statements.append(f'Y={outer}{len(terms)}({",".join(terms)})')
        return statements
    if m := re.match(r'(AND|OR|NAND|NOR|XOR|XNOR)(\d)x', base):
        if len(inputs) != int(m[2]) or outputs != ['Y'] or int(m[2]) > 4:
            return None
        return [f'Y={m[1]}{m[2]}({",".join(inputs)})']
    if re.match(r'(INV|BUF)', base) and len(inputs) == 1 and outputs == ['Y']:
        return [f'Y={base[:3]}1({inputs[0]})']
    if base.startswith('MAJ') and sorted(inputs) == ['A', 'B', 'C'] and outputs == ['Y']:
        return ['p=AND2(A,B)', 'q=AND2(A,C)', 'r=AND2(B,C)', 'Y=OR3(p,q,r)']
    if base.startswith('FA') and sorted(inputs) == ['A', 'B', 'CI'] and sorted(outputs) == ['CON', 'SN']:
        return ['p=AND2(A,B)', 'q=AND2(A,CI)', 'r=AND2(B,CI)', 'CON=NOR3(p,q,r)', 'SN=XNOR3(A,B,CI)']
    return None


def evaluate_tree(tree, values):
    kind = tree[0]
    if kind == 'var':
        return values[tree[1]]
    if kind == 'not':
        return 1 - evaluate_tree(tree[1], values)
    if kind == 'and':
        return int(all(evaluate_tree(item, values) for item in tree[1]))
    if kind == 'or':
        return int(any(evaluate_tree(item, values) for item in tree[1]))
    return evaluate_tree(tree[1][0], values) ^ evaluate_tree(tree[1][1], values)


def evaluate_statements(statements, values):
    values = dict(values)
    for statement in statements:
        target, kind, operands = re.match(r'(\w+)=([A-Z]+)\d\((.*)\)', statement).groups()
        bits = [values[operand] for operand in operands.split(',')]
        result = {'AND': all(bits), 'NAND': not all(bits), 'OR': any(bits), 'NOR': not any(bits),
                  'XOR': sum(bits) % 2 == 1, 'XNOR': sum(bits) % 2 == 0, 'INV': not bits[0], 'BUF': bits[0]}[kind]
        values[target] = int(result)
    return values


def cell_bench(name, cell):
    statements = structure(name, cell)
    if statements is None:
        statements = function_statements(name, cell)
    # the gate structure must give the Liberty function on every input combination
    trees = {pin: parse_function(function) for pin, function in cell['outputs'].items()}
    inputs = cell['inputs']
    for combination in range(1 << len(inputs)):
        values = {pin: (combination >> i) & 1 for i, pin in enumerate(inputs)}
        result = evaluate_statements(statements, values)
        for pin, tree in trees.items():
            if result[pin] != evaluate_tree(tree, values):
                sys.exit(f'diagnosis: gate structure of {name} differs from its function at output {pin}')
    return f'{name} input({",".join(inputs)}) output({",".join(cell["outputs"])}) ' + ' '.join(statements) + ' ;\n'


def function_statements(name, cell):
    statements = []
    count = [0]

    def fresh():
        count[0] += 1
        return f'n{count[0]}'

    def gate(kind, operands, target=None):
        grouping = {'NAND': 'AND', 'NOR': 'OR', 'XNOR': 'XOR'}.get(kind, kind)
        while len(operands) > 4:
            operands = [gate(grouping, operands[:4])] + operands[4:]
        target = target or fresh()
        statements.append(f'{target}={kind}{len(operands)}({",".join(operands)})')
        return target

    def emit(node, target=None):
        kind = node[0]
        if kind == 'var':
            if target is None:
                return node[1]
            statements.append(f'{target}=BUF1({node[1]})')
            return target
        if kind == 'not':
            inner = node[1]
            if inner[0] in ('and', 'or'):
                operands = [emit(item) for item in flatten(inner[0], inner[1])]
                return gate('NAND' if inner[0] == 'and' else 'NOR', operands, target)
            if inner[0] == 'xor':
                return gate('XNOR', [emit(item) for item in flatten('xor', inner[1])], target)
            source = emit(inner)
            target = target or fresh()
            statements.append(f'{target}=INV1({source})')
            return target
        operands = [emit(item) for item in flatten(kind, node[1])]
        return gate(kind.upper(), operands, target)

    for pin, function in cell['outputs'].items():
        if function is None:
            sys.exit(f'diagnosis: output {pin} of {name} has no function')
        emit(parse_function(function), pin)
    return statements


def load_netlist(path, liberty):
    text = open(path).read()
    wanted = set(re.findall(r'^\s*(\w+_ASAP7\w*)\s+\S+\s*\(', text, re.M))
    cells = read_liberty(liberty, wanted)
    library = TechLib(''.join(cell_bench(name, cell) for name, cell in sorted(cells.items())))
    circuit = verilog.parse(text, tlib=library)
    circuit.resolve_tlib_cells(library)
    circuit.eliminate_1to1_forks()
    classes = collapse(circuit)
    removed = prune(circuit)
    return circuit, classes, removed


# fault list and equivalence collapsing

CONTROLLING = {'AND': (0, 0), 'NAND': (0, 1), 'OR': (1, 1), 'NOR': (1, 0)}


def collapse(circuit):
    """Equivalence classes of the stuck-at faults, as lists of (line, value)."""
    parent = {}
    lines = {id(line): line for line in circuit.lines}

    def find(fault):
        while parent.setdefault(fault, fault) != fault:
            parent[fault] = parent[parent[fault]]
            fault = parent[fault]
        return fault

    def union(a, b):
        parent[find(a)] = find(b)

    for line in circuit.lines:
        for value in (0, 1):
            find((id(line), value))
    for node in circuit.nodes:
        kind = node.kind.upper()
        ins = [line for line in node.ins if line is not None]
        outs = [line for line in node.outs if line is not None]
        if len(outs) != 1 or not ins or kind == '__FORK__':
            continue
        out = id(outs[0])
        if kind.startswith('BUF'):
            for value in (0, 1):
                union((id(ins[0]), value), (out, value))
        elif kind.startswith('INV'):
            for value in (0, 1):
                union((id(ins[0]), value), (out, 1 - value))
        else:
            base = re.match(r'[A-Z]+', kind)[0]
            if base in CONTROLLING:
                control, result = CONTROLLING[base]
                for line in ins:
                    union((id(line), control), (out, result))
    classes = {}
    for fault in parent:
        classes.setdefault(find(fault), []).append((lines[fault[0]], fault[1]))
    return list(classes.values())


def prune(circuit):
    """Removes the gates that reach no output, such as an unused adder carry, and returns their count.

    Their faults cannot be observed, and the simulator needs every scheduled line to reach an output.
    """
    outputs = [node for node in circuit.io_nodes if len(node.ins) > 0]
    seen = set()
    stack = list(outputs)
    while stack:
        node = stack.pop()
        if id(node) in seen:
            continue
        seen.add(id(node))
        for line in node.ins:
            if line is not None:
                stack.append(line.driver)
    io = {id(node) for node in circuit.io_nodes}
    dangling = [node for node in circuit.nodes if id(node) not in seen and id(node) not in io]
    for node in dangling:
        for line in list(node.ins) + list(node.outs):
            if line is not None and line.circuit is not None:
                line.remove()
        node.remove()
    return len(dangling)


# bit-parallel simulation

class Operator:
    def __init__(self, circuit, sims):
        self.circuit = circuit
        self.sim = LogicSim(circuit, sims=sims, m=2)
        self.sims = sims
        self.index = {node.name: i for i, node in enumerate(circuit.s_nodes)}
        # lines that drive each output bus, for the cone of a fault
        self.output_nodes = [n for n in circuit.s_nodes if len(n.ins) > 0]

    def bus(self, name, width):
        if width == 1 and name in self.index:
            return [self.index[name]]
        return [self.index[f'{name}[{bit}]'] for bit in range(width)]

    def assign(self, name, width, values):
        values = np.asarray(values, dtype=object)
        for bit, location in enumerate(self.bus(name, width)):
            bits = np.array([(int(v) >> bit) & 1 for v in values], dtype=np.uint8)
            packed = np.packbits(bits, bitorder='little')
            self.sim.s[0, location, 0, :] = 0
            self.sim.s[0, location, 0, :len(packed)] = packed

    def run(self, fault=None):
        self.sim.s_to_c()
        if fault is None:
            self.sim.c_prop()
        else:
            mask = np.full(self.sim.c.shape[-1], 255, dtype=np.uint8)
            self.sim.c_prop(fault_line=fault[0], fault_mask=mask, fault_model=fault[1])
        self.sim.c_to_s()

    def read(self, name, width, count):
        result = np.zeros(count, dtype=np.uint64)
        for bit, location in enumerate(self.bus(name, width)):
            bits = np.unpackbits(self.sim.s[1, location, 0, :], bitorder='little')[:count]
            result |= bits.astype(np.uint64) << np.uint64(bit)
        return result.tolist()

    def cone_outputs(self, line_index):
        seen = set()
        outputs = set()
        stack = [self.circuit.lines[line_index]]
        while stack:
            line = stack.pop()
            if line.index in seen:
                continue
            seen.add(line.index)
            reader = line.reader
            if reader in self.output_nodes:
                outputs.add(re.sub(r'\[\d+\]$', '', reader.name))
            for out in reader.outs:
                if out is not None:
                    stack.append(out)
        return outputs


def misr(inputs):
    state = 0
    for value in inputs:
        state = ((state << 1) & MASK40) ^ (MISR_TAPS if state >> 39 else 0) ^ value
    return state


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


# session stimuli

def alu_stimulus(patterns):
    return {'op': (3, [p['op'] for p in patterns]), 'fn': (4, [p['fn'] for p in patterns]),
            'cond': (3, [p['select'] for p in patterns]), 'operand_a': (32, [p['a'] for p in patterns]),
            'operand_b': (32, [p['b'] for p in patterns]), 'immediate': (32, [p['imm'] for p in patterns])}


def shift_stimulus(patterns):
    return {'op': (3, [p['op'] for p in patterns]), 'fn': (4, [p['fn'] for p in patterns]),
            'shamt': (5, [p['select'] for p in patterns]), 'operand_a': (32, [p['a'] for p in patterns]),
            'register_amount': (5, [p['b'] & 31 for p in patterns])}


def readout(accumulate, shamt, saturate):
    shifted = signed(accumulate, 40) >> shamt
    fits = -(1 << 31) <= shifted < (1 << 31)
    if saturate and not fits:
        return (0x8000_0000 if shifted < 0 else 0x7FFF_FFFF), 1
    return shifted & MASK32, 0


def mac_controls(p, product):
    code, fn, shamt = p['op'], p['fn'], p['select']
    if code == MAC_ACCWR:
        term = p['a']
    elif code == MAC_ACCRD:
        term = (1 << (shamt - 1)) if (fn & 1) and shamt else 0
    else:
        term = product
    clear = int(code in (MAC_MACZ, MAC_ACCWR))
    subtract = int(code == MAC_MSU)
    term_signed = int(code == MAC_ACCWR or (code != MAC_ACCRD and not fn & 4))
    return term, clear, subtract, term_signed


def reference_accumulate(accumulator, clear, subtract, term, term_signed):
    extended = term | (0xFF_0000_0000 if term_signed and term >> 31 else 0)
    base = 0 if clear else accumulator
    return (base - extended if subtract else base + extended) & MASK40


def mac_step(p, t_in, product, accumulate):
    code, fn, shamt = p['op'], p['fn'], p['select']
    t_after = accumulate if code in (MAC_MAC, MAC_MSU, MAC_MACZ, MAC_ACCWR) else t_in
    flag = 0
    if code == MAC_ACCRD:
        result, flag = readout(accumulate, shamt, fn & 2)
    elif code == MAC_ACCWR:
        result = 0
    else:
        result = product
    return t_after, t_after ^ result ^ (flag << 39)


@numba.njit
def accumulate_chain(ops, c_locs, c, fault_line, fault_mask, fault_model, ppi, ppo, corner, corner_t, clear,
                     subtract, term, term_signed, writes, result):
    """Runs the accumulate netlist pattern by pattern, with T carried from one pattern to the next."""
    t = np.int64(0)
    for j in range(len(corner)):
        t_in = corner_t[j] if corner[j] else t
        for bit in range(40):
            c[c_locs[ppi[bit]], 0, 0] = 255 if (t_in >> bit) & 1 else 0
        c[c_locs[ppi[40]], 0, 0] = 255 if clear[j] else 0
        c[c_locs[ppi[41]], 0, 0] = 255 if subtract[j] else 0
        for bit in range(32):
            c[c_locs[ppi[42 + bit]], 0, 0] = 255 if (term[j] >> bit) & 1 else 0
        c[c_locs[ppi[74]], 0, 0] = 255 if term_signed[j] else 0
        _prop_cpu(ops, c_locs, c, fault_line, fault_mask, fault_model)
        value = np.int64(0)
        for bit in range(40):
            if c[c_locs[ppo[bit]], 0, 0] & 1:
                value |= np.int64(1) << bit
        result[j] = value
        t = value if writes[j] else t_in


class MacSession:
    def __init__(self, circuit, patterns):
        self.patterns = patterns
        self.count = len(patterns)
        self.batch = Operator(circuit, self.count)
        self.batch.assign('fn', 3, [p['fn'] for p in patterns])
        self.batch.assign('operand_a', 32, [p['a'] for p in patterns])
        self.batch.assign('operand_b', 32, [p['b'] for p in patterns])
        self.corner = np.array([p['load'] for p in patterns], dtype=np.bool_)
        self.corner_t = np.array([p['t'] if p['load'] else 0 for p in patterns], dtype=np.int64)
        self.writes = np.array([p['op'] in (MAC_MAC, MAC_MSU, MAC_MACZ, MAC_ACCWR) for p in patterns],
                               dtype=np.bool_)

        # the accumulate cone alone, stepped one pattern at a time
        self.step = Operator(circuit, 8)
        sim = self.step.sim
        names = [('accumulator', 40), ('clear', 1), ('subtract', 1), ('term', 32), ('term_signed', 1)]
        self.ppi = np.array([sim.ppi_offset + i for name, width in names for i in self.step.bus(name, width)],
                            dtype=np.int32)
        self.ppo = np.array([sim.ppo_offset + i for i in self.step.bus('accumulate', 40)], dtype=np.int32)
        cone = set()
        stack = [circuit.s_nodes[i] for i in self.step.bus('accumulate', 40)]
        while stack:
            node = stack.pop()
            for line in node.ins:
                if line is not None and line.index not in cone:
                    cone.add(line.index)
                    stack.append(line.driver)
        self.cone_ops = np.ascontiguousarray(sim.ops[[int(op[1]) in cone for op in sim.ops]])
        self.mask = np.full(sim.c.shape[-1], 255, dtype=np.uint8)
        self.good_products = self.products(None)
        self.good_controls = self.controls(self.good_products)

    def products(self, fault):
        self.batch.run(fault)
        return self.batch.read('product', 32, self.count)

    def controls(self, products):
        rows = [mac_controls(p, products[j]) for j, p in enumerate(self.patterns)]
        return [np.array(column, dtype=np.int64) for column in zip(*rows)]

    def accumulate_run(self, fault, products):
        controls = self.good_controls if products is self.good_products else self.controls(products)
        term, clear, subtract, term_signed = controls
        result = np.zeros(self.count, dtype=np.int64)
        line, model = (-1, 2) if fault is None else fault
        sim = self.step.sim
        accumulate_chain(self.cone_ops, sim.c_locs, sim.c, int(line), self.mask, int(model), self.ppi, self.ppo,
                         self.corner, self.corner_t, clear, subtract, term, term_signed, self.writes, result)
        return result.tolist()

    def signature(self, fault, accumulate_faulty, product_faulty=True):
        products = self.products(fault) if product_faulty else self.good_products
        accumulates = self.accumulate_run(fault, products) if accumulate_faulty else None
        inputs = []
        t = 0
        for j, p in enumerate(self.patterns):
            t_in = p['t'] if self.corner[j] else t
            if accumulates is not None:
                accumulate = accumulates[j]
            else:
                term, clear, subtract, term_signed = mac_controls(p, products[j])
                accumulate = reference_accumulate(t_in, clear, subtract, term, term_signed)
            t, value = mac_step(p, t_in, products[j], accumulate)
            inputs.append(value)
        return inputs


def read_patterns(path):
    """Pattern listing: session, index, op, fn, select, a, b, immediate, T load, T before, MISR input."""
    sessions = {SESSION_ALU: [], SESSION_SHIFT: [], SESSION_MAC: []}
    with open(path) as f:
        for line in f:
            fields = line.split()
            if len(fields) != 11 or int(fields[0]) not in sessions:
                sys.exit(f'diagnosis: unparsed pattern line "{line.strip()}"')
            session, j, op, fn, select = (int(x) for x in fields[:5])
            a, b, imm = (int(x, 16) for x in fields[5:8])
            load = int(fields[8])
            t, value = (int(x, 16) for x in fields[9:])
            sessions[session].append({'j': j, 'op': op, 'fn': fn, 'select': select, 'a': a, 'b': b, 'imm': imm,
                                      'load': load, 't': t, 'in': value})
    for session, patterns in sessions.items():
        if not patterns or [p['j'] for p in patterns] != list(range(len(patterns))):
            sys.exit(f'diagnosis: session {session} patterns are missing or out of order')
    return sessions


def combinational_session(name, netlist, stimulus, outputs, patterns, report, jobs):
    circuit, classes, removed = netlist
    count = len(patterns)
    operator = Operator(circuit, count)
    for port, (width, values) in stimulus.items():
        operator.assign(port, width, values)

    def observe(fault):
        operator.run(fault)
        values = [operator.read(port, width, count) for port, width in outputs]
        if len(values) == 1:
            return values[0]
        return [v | (flag << 39) for v, flag in zip(values[0], values[1])]

    good = observe(None)
    expected = [p['in'] for p in patterns]
    if good != expected:
        first = next(i for i in range(count) if good[i] != expected[i])
        sys.exit(f'diagnosis: {name} netlist disagrees with the generator at pattern {first}: '
                 f'{good[first]:010x} against {expected[first]:010x}')
    reference = misr(good)
    return evaluate(name, circuit, classes, removed, operator, lambda fault: misr(observe(fault)) != reference,
                    report, jobs)


NON_CONTROLLING = {'AND': 1, 'NAND': 1, 'OR': 0, 'NOR': 0}


def stem_node(line):
    node = line.driver
    while node.kind == '__fork__' and node.ins and node.ins[0] is not None:
        node = node.ins[0].driver
    return node


def tied_pin(faults):
    """True when the fault holds a gate input at its non-controlling value while the same net drives
    another input of that gate, so the fault cannot change any output."""
    for line, value in faults:
        if line.circuit is None:
            continue
        reader = line.reader
        base = re.match(r'[A-Z]+', reader.kind.upper())
        if not base or NON_CONTROLLING.get(base[0]) != value:
            continue
        stem = stem_node(line)
        if any(other is not None and other is not line and stem_node(other) is stem for other in reader.ins):
            return True
    return False


def fault_site(line, value):
    reader = line.reader.name if line.reader is not None else 'output'
    return f'{line.driver.name} -> {reader} s-a-{value}'


# forked workers inherit the session and the fault list, and return one verdict per fault
_worker = {}


def _worker_localized(index):
    return _worker['localized'](_worker['faults'][index])


def evaluate(name, circuit, classes, removed, operator, localized, report, jobs=1):
    start = time.time()
    missed = []
    unobservable = 0
    faults_present = []
    for faults in classes:
        present = [(line, value) for line, value in faults if line.circuit is not None]
        if not present:
            unobservable += 1
            missed.append(faults)
        else:
            faults_present.append((faults, (present[0][0].index, present[0][1])))
    if jobs > 1:
        _worker['localized'] = localized
        _worker['faults'] = [fault for _, fault in faults_present]
        with multiprocessing.get_context('fork').Pool(jobs) as pool:
            verdicts = pool.map(_worker_localized, range(len(faults_present)), chunksize=8)
    else:
        verdicts = [localized(fault) for _, fault in faults_present]
    missed += [faults for (faults, _), verdict in zip(faults_present, verdicts) if not verdict]
    found = len(classes) - len(missed)
    tied = [faults for faults in missed if tied_pin(faults)]
    report.append(f'{name}: {len(classes)} collapsed faults, {found} localized, {len(missed)} missed, '
                  f'{unobservable} of them on {removed} gates that reach no output and {len(tied)} on a pin tied '
                  f'to another input of its gate ({time.time() - start:.0f} s)')
    print(report[-1], flush=True)

    # summary by output cone and reading cell, then every missed fault by driver, reader and value
    groups = {}
    sites = []
    for faults in missed:
        present = [(line, value) for line, value in faults if line.circuit is not None]
        if not present:
            groups.setdefault(('no output', 'removed'), []).append(faults)
            sites.append(f'    {faults[0][0].driver.name if faults[0][0].driver else "removed"} s-a-{faults[0][1]}'
                         f' (gate reaches no output)')
            continue
        line, value = present[0]
        cone = ','.join(sorted(operator.cone_outputs(line.index))) or 'no output'
        kind = 'tied pin' if tied_pin(faults) else line.reader.kind
        groups.setdefault((cone, kind), []).append(faults)
        sites.append(f'    {fault_site(line, value)} [{cone}]' + (' tied pin' if kind == 'tied pin' else ''))
    for (cone, kind), items in sorted(groups.items(), key=lambda item: -len(item[1])):
        report.append(f'  missed, reaching {cone}, at {kind}: {len(items)}')
    report.append(f'  {name} missed faults (driver -> reader, value, output cone):')
    report.extend(sites)
    return len(classes), found


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument('--liberty', nargs='+', required=True)
    parser.add_argument('--alu', required=True)
    parser.add_argument('--shifter', required=True)
    parser.add_argument('--mac', required=True)
    parser.add_argument('--patterns', required=True)
    parser.add_argument('--report', required=True)
    parser.add_argument('--target', type=float, default=98.0)
    parser.add_argument('--jobs', type=int, default=1, help='parallel fault simulation processes')
    args = parser.parse_args()

    sessions = read_patterns(args.patterns)
    report = []
    total = found = 0

    n, f = combinational_session('ALU', load_netlist(args.alu, args.liberty), alu_stimulus(sessions[SESSION_ALU]), [('result', 32)],
                                 sessions[SESSION_ALU], report, args.jobs)
    total, found = total + n, found + f

    n, f = combinational_session('shifter', load_netlist(args.shifter, args.liberty), shift_stimulus(sessions[SESSION_SHIFT]),
                                 [('result', 32), ('saturated', 1)], sessions[SESSION_SHIFT], report, args.jobs)
    total, found = total + n, found + f

    circuit, classes, removed = load_netlist(args.mac, args.liberty)
    mac = MacSession(circuit, sessions[SESSION_MAC])
    good = mac.signature(None, False)
    if good != [p['in'] for p in sessions[SESSION_MAC]]:
        first = next(i for i, p in enumerate(sessions[SESSION_MAC]) if good[i] != p['in'])
        sys.exit(f'diagnosis: MAC netlist disagrees with the generator at pattern {first}')
    checked = mac.signature(None, True)
    if checked != good:
        sys.exit('diagnosis: stepped accumulate netlist disagrees with the reference accumulate')
    reference = misr(good)

    def mac_localized(fault):
        cone = mac.batch.cone_outputs(fault[0])
        if not cone:
            return False
        return misr(mac.signature(fault, 'accumulate' in cone, 'product' in cone)) != reference

    n, f = evaluate('MAC', circuit, classes, removed, mac.batch, mac_localized, report, args.jobs)
    total, found = total + n, found + f

    figure = 100.0 * found / total
    report.insert(0, f'localized {found} of {total} collapsed stuck-at faults in the unit operators: '
                     f'{figure:.2f}% (target {args.target:.0f}%)')
    with open(args.report, 'w') as f:
        f.write('\n'.join(report) + '\n')
    print('\n'.join(line for line in report if not line.startswith('    ')))
    if figure < args.target:
        print(f'diagnosis: {figure:.2f}% is below the target of {args.target:.0f}%')
        sys.exit(1)


if __name__ == '__main__':
    main()
