#!/usr/bin/env python3
"""Stuck-at localization of the boot self-test on the synthesized unit operators, with kyupy.

The ALU, shifter and multiply-accumulate netlists are loaded with a cell library built from the
Liberty functions (the majority and full-adder cells by their mirror structure), their stuck-at
faults are collapsed by gate equivalence, and every collapsed fault is simulated under the
self-test's own pattern sequence: the signature generator's listing of the corner, walk, random and
top-off patterns with every input as applied, and for the ALU also the MOVs with which a unit
produces the values of its forwarding sessions. A fault counts as localized when the fault map that
diagnosis writes holds exactly its operator's bit of its own unit: its operator session's signature
differs, and no forwarding session fails through it (a session passes its values through a producer
operator only while that operator's bit is clear). A fault that cannot be simulated counts as missed.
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
from kyupy import sim as ops_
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
    # the majority and full-adder cells are mirror circuits (their transistor netlists in the kit): the
    # inverted carry is one AND-OR stage, and the adder's sum stage reads the inverted carry, so a
    # full adder whose carry output nothing reads still uses its carry stage for the sum
    if base.startswith('MAJ') and sorted(inputs) == ['A', 'B', 'C'] and outputs == ['Y']:
        return ['p=AND2(B,C)', 'q=OR2(B,C)', 'r=AND2(A,q)', 'm=NOR2(p,r)', 'Y=INV1(m)']
    if base.startswith('FA') and sorted(inputs) == ['A', 'B', 'CI'] and sorted(outputs) == ['CON', 'SN']:
        return ['p=AND2(A,B)', 'q=OR2(A,B)', 'r=AND2(CI,q)', 'CON=NOR2(p,r)',
                'u=AND3(A,B,CI)', 'v=OR3(A,B,CI)', 'w=AND2(CON,v)', 'SN=NOR2(u,w)']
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
    # a cell output that nothing outside reads still drives the gates inside the cell that read it
    # (the full adder's carry), so its dangling branch is that same node: its faults join the stem's
    for node in circuit.nodes:
        if node.kind == '__fork__' and not any(out is not None for out in node.outs) and node.ins:
            line = node.ins[0]
            driver = line.driver if line is not None else None
            if driver is not None and driver.kind == '__fork__' and driver.ins and driver.ins[0] is not None:
                for value in (0, 1):
                    union((id(line), value), (id(driver.ins[0]), value))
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
        self.output_nodes = {id(n): re.sub(r'\[\d+\]$', '', n.name) for n in circuit.s_nodes if len(n.ins) > 0}
        self.cones = {}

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
        """Names of the output buses that a line reaches."""
        if line_index in self.cones:
            return self.cones[line_index]
        seen = set()
        outputs = set()
        stack = [self.circuit.lines[line_index]]
        while stack:
            line = stack.pop()
            if line.index in seen:
                continue
            seen.add(line.index)
            reader = line.reader
            name = self.output_nodes.get(id(reader))
            if name is not None:
                outputs.add(name)
            for out in reader.outs:
                if out is not None:
                    stack.append(out)
        self.cones[line_index] = outputs
        return outputs


@numba.njit(cache=True)
def misr_array(values):
    """MISR signature of a sequence of 40-bit inputs."""
    state = np.int64(0)
    for value in values:
        top = (state >> 39) & 1
        state = ((state << 1) & MASK40) ^ (MISR_TAPS if top else 0) ^ value
    return state


def misr(inputs):
    return int(misr_array(np.asarray(inputs, dtype=np.int64)))


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


# the pattern listing of the signature generator

def read_patterns(path):
    """Pattern listing: session, index, op, fn, select, a, b, immediate, T load, T before, MISR input and
    the pattern kind (c corner, w walk, r random, t top-off, v value of a mux or path session)."""
    sessions = {}
    with open(path) as f:
        for line in f:
            fields = line.split()
            if len(fields) != 12 or fields[11] not in 'cwrtv':
                sys.exit(f'diagnosis: unparsed pattern line "{line.strip()}"')
            session, j, op, fn, select = (int(x) for x in fields[:5])
            a, b, imm = (int(x, 16) for x in fields[5:8])
            load = int(fields[8])
            t, value = (int(x, 16) for x in fields[9:11])
            sessions.setdefault(session, []).append({'j': j, 'op': op, 'fn': fn, 'select': select, 'a': a, 'b': b,
                                                     'imm': imm, 'load': load, 't': t, 'in': value,
                                                     'kind': fields[11]})
    for session, patterns in sessions.items():
        if [p['j'] for p in patterns] != list(range(len(patterns))):
            sys.exit(f'diagnosis: session {session} patterns are out of order')
    for session in (SESSION_ALU, SESSION_SHIFT, SESSION_MAC):
        if not sessions.get(session):
            sys.exit(f'diagnosis: no patterns of session {session}')
    return sessions


def base_count(patterns):
    """Number of corner, walk and random patterns, which come before the top-off patterns."""
    count = sum(1 for p in patterns if p['kind'] != 't')
    if any(p['kind'] == 't' for p in patterns[:count]):
        sys.exit('diagnosis: top-off patterns before the end of the random patterns')
    return count


# session stimuli

def alu_stimulus(patterns):
    return {'op': (3, [p['op'] for p in patterns]), 'fn': (4, [p['fn'] for p in patterns]),
            'cond': (3, [p['select'] for p in patterns]), 'operand_a': (32, [p['a'] for p in patterns]),
            'operand_b': (32, [p['b'] for p in patterns]), 'immediate': (32, [p['imm'] for p in patterns])}


def shift_stimulus(patterns):
    return {'op': (3, [p['op'] for p in patterns]), 'fn': (4, [p['fn'] for p in patterns]),
            'shamt': (5, [p['select'] for p in patterns]), 'operand_a': (32, [p['a'] for p in patterns]),
            'register_amount': (5, [p['b'] & 31 for p in patterns])}


# a forwarding session's producer passes each value with an ALU MOV: op RR, function MOV, operand A the
# value, operand B and the immediate zero, condition field zero (pg_selftest, producer phase)
PRODUCER_MOV = {'op': ALU_RR, 'fn': 10, 'select': 0, 'b': 0, 'imm': 0}
SESSION_PATH = 5
PATH_SESSIONS_PER_PRODUCER = 4
MAX_UNITS = 8


def path_patterns(sessions):
    """The producer's MOV inputs of every forwarding session, by producer unit."""
    by_producer = {}
    for producer in range(MAX_UNITS):
        for k in range(PATH_SESSIONS_PER_PRODUCER):
            session = SESSION_PATH + PATH_SESSIONS_PER_PRODUCER * producer + k
            values = sessions.get(session)
            if values is None:
                sys.exit(f'diagnosis: no values of forwarding session {session}')
            by_producer.setdefault(producer, []).append(
                (session, [dict(PRODUCER_MOV, a=p['a'], j=p['j'], **{'in': p['in'], 'kind': 'v'}) for p in values]))
    return by_producer


def readout(accumulate, shamt, saturate):
    shifted = signed(accumulate, 40) >> shamt
    fits = -(1 << 31) <= shifted < (1 << 31)
    if saturate and not fits:
        return (0x8000_0000 if shifted < 0 else 0x7FFF_FFFF), 1
    return shifted & MASK32, 0


# multiply-accumulate: the product cone runs on all patterns at once, the accumulate cone pattern by
# pattern with T carried from one pattern to the next, as pg_unit does in test mode

@numba.njit(cache=True)
def _mac_result(code, fn, shamt, accumulate, product):
    """The operator's 32-bit result and saturation flag: read-out, accumulator write or product."""
    if code == MAC_ACCRD:
        wide = accumulate - (np.int64(1) << 40) if (accumulate >> 39) & 1 else accumulate
        shifted = wide >> shamt
        if (fn & 2) and (shifted < -(np.int64(1) << 31) or shifted >= (np.int64(1) << 31)):
            return (np.int64(0x8000_0000) if shifted < 0 else np.int64(0x7FFF_FFFF)), 1
        return shifted & MASK32, 0
    if code == MAC_ACCWR:
        return np.int64(0), 0
    return product, 0


@numba.njit(cache=True)
def _mac_inputs(code, fn, shamt, a, product):
    """The term, clear, subtract and signed-term inputs of the accumulate cone for one pattern."""
    if code == MAC_ACCWR:
        return a, 1, 0, 1
    if code == MAC_ACCRD:
        return ((np.int64(1) << (shamt - 1)) if (fn & 1) and shamt != 0 else np.int64(0)), 0, 0, 0
    return product, (1 if code == MAC_MACZ else 0), (1 if code == MAC_MSU else 0), (0 if fn & 4 else 1)


def _mac_chain(ops, c_locs, c, fault_line, fault_mask, fault_model, netlist, ppi, ppo, code, fn, shamt, a, load,
               t_load, product, base, values):
    """Steps the MAC session; returns the MISR after the base patterns and after all patterns, and writes
    each MISR input to values."""
    t = np.int64(0)
    state = np.int64(0)
    state_base = np.int64(0)
    for j in range(len(code)):
        t_in = t_load[j] if load[j] else t
        term, clear, subtract, term_signed = _mac_inputs(code[j], fn[j], shamt[j], a[j], product[j])
        if netlist:
            for bit in range(40):
                c[c_locs[ppi[bit]], 0, 0] = 255 if (t_in >> bit) & 1 else 0
            c[c_locs[ppi[40]], 0, 0] = 255 if clear else 0
            c[c_locs[ppi[41]], 0, 0] = 255 if subtract else 0
            for bit in range(32):
                c[c_locs[ppi[42 + bit]], 0, 0] = 255 if (term >> bit) & 1 else 0
            c[c_locs[ppi[74]], 0, 0] = 255 if term_signed else 0
            _prop_cpu(ops, c_locs, c, fault_line, fault_mask, fault_model)
            accumulate = np.int64(0)
            for bit in range(40):
                if c[c_locs[ppo[bit]], 0, 0] & 1:
                    accumulate |= np.int64(1) << bit
        else:
            extended = term | (np.int64(0xFF_0000_0000) if term_signed and (term >> 31) & 1 else np.int64(0))
            addend = np.int64(0) if clear else t_in
            accumulate = ((addend - extended) if subtract else (addend + extended)) & MASK40
        writes = code[j] == MAC_MAC or code[j] == MAC_MSU or code[j] == MAC_MACZ or code[j] == MAC_ACCWR
        t_after = accumulate if writes else t_in
        result, flag = _mac_result(code[j], fn[j], shamt[j], accumulate, product[j])
        value = t_after ^ result ^ (np.int64(flag) << 39)
        values[j] = value
        top = (state >> 39) & 1
        state = ((state << 1) & MASK40) ^ (MISR_TAPS if top else 0) ^ value
        if j == base - 1:
            state_base = state
        t = t_after
    return state_base, state


LANES = 64


@numba.njit(cache=True)
def _prop_lanes(ops, c_locs, c, fault_start, fault_lane, fault_model):
    """kyupy's two-valued propagation, with stuck-at faults on several lanes: the faults of line x are
    fault_lane[fault_start[x]:fault_start[x + 1]], each forcing its lane's bit to its model's value."""
    for op, o0l, i0l, i1l, i2l, i3l in ops[:, :6]:
        o0, i0, i1, i2, i3 = c_locs[o0l], c_locs[i0l], c_locs[i1l], c_locs[i2l], c_locs[i3l]
        if op == ops_.BUF1: c[o0] = c[i0]
        elif op == ops_.INV1: c[o0] = ~c[i0]
        elif op == ops_.AND2: c[o0] = c[i0] & c[i1]
        elif op == ops_.AND3: c[o0] = c[i0] & c[i1] & c[i2]
        elif op == ops_.AND4: c[o0] = c[i0] & c[i1] & c[i2] & c[i3]
        elif op == ops_.NAND2: c[o0] = ~(c[i0] & c[i1])
        elif op == ops_.NAND3: c[o0] = ~(c[i0] & c[i1] & c[i2])
        elif op == ops_.NAND4: c[o0] = ~(c[i0] & c[i1] & c[i2] & c[i3])
        elif op == ops_.OR2: c[o0] = c[i0] | c[i1]
        elif op == ops_.OR3: c[o0] = c[i0] | c[i1] | c[i2]
        elif op == ops_.OR4: c[o0] = c[i0] | c[i1] | c[i2] | c[i3]
        elif op == ops_.NOR2: c[o0] = ~(c[i0] | c[i1])
        elif op == ops_.NOR3: c[o0] = ~(c[i0] | c[i1] | c[i2])
        elif op == ops_.NOR4: c[o0] = ~(c[i0] | c[i1] | c[i2] | c[i3])
        elif op == ops_.XOR2: c[o0] = c[i0] ^ c[i1]
        elif op == ops_.XOR3: c[o0] = c[i0] ^ c[i1] ^ c[i2]
        elif op == ops_.XOR4: c[o0] = c[i0] ^ c[i1] ^ c[i2] ^ c[i3]
        elif op == ops_.XNOR2: c[o0] = ~(c[i0] ^ c[i1])
        elif op == ops_.XNOR3: c[o0] = ~(c[i0] ^ c[i1] ^ c[i2])
        elif op == ops_.XNOR4: c[o0] = ~(c[i0] ^ c[i1] ^ c[i2] ^ c[i3])
        elif op == ops_.AO21: c[o0] = (c[i0] & c[i1]) | c[i2]
        elif op == ops_.OA21: c[o0] = (c[i0] | c[i1]) & c[i2]
        elif op == ops_.AO22: c[o0] = (c[i0] & c[i1]) | (c[i2] & c[i3])
        elif op == ops_.OA22: c[o0] = (c[i0] | c[i1]) & (c[i2] | c[i3])
        elif op == ops_.AOI21: c[o0] = ~((c[i0] & c[i1]) | c[i2])
        elif op == ops_.OAI21: c[o0] = ~((c[i0] | c[i1]) & c[i2])
        elif op == ops_.AOI22: c[o0] = ~((c[i0] & c[i1]) | (c[i2] & c[i3]))
        elif op == ops_.OAI22: c[o0] = ~((c[i0] | c[i1]) & (c[i2] | c[i3]))
        elif op == ops_.AO211: c[o0] = (c[i0] & c[i1]) | c[i2] | c[i3]
        elif op == ops_.OA211: c[o0] = (c[i0] | c[i1]) & c[i2] & c[i3]
        elif op == ops_.AOI211: c[o0] = ~((c[i0] & c[i1]) | c[i2] | c[i3])
        elif op == ops_.OAI211: c[o0] = ~((c[i0] | c[i1]) & c[i2] & c[i3])
        elif op == ops_.MUX21: c[o0] = (c[i0] & ~c[i2]) | (c[i1] & c[i2])
        for k in range(fault_start[o0l], fault_start[o0l + 1]):
            lane = fault_lane[k]
            bit = np.uint8(1 << (lane & 7))
            if fault_model[k] == 0:
                c[o0, 0, lane >> 3] &= ~bit
            else:
                c[o0, 0, lane >> 3] |= bit


@numba.njit(cache=True)
def _mac_chain_lanes(ops, c_locs, c, fault_start, fault_lane, fault_model, lanes, ppi, ppo, code, fn, shamt, a,
                     load, t_load, products, base, states):
    """_mac_chain for up to 64 faults at once, one per lane of the bit-parallel simulation; products
    holds each lane's products. Writes the MISR after the base patterns and after all into states."""
    t = np.zeros(lanes, dtype=np.int64)
    state = np.zeros(lanes, dtype=np.int64)
    inputs = np.zeros((75, lanes), dtype=np.int64)
    for j in range(len(code)):
        for lane in range(lanes):
            t_in = t_load[j] if load[j] else t[lane]
            term, clear, subtract, term_signed = _mac_inputs(code[j], fn[j], shamt[j], a[j], products[lane, j])
            for bit in range(40):
                inputs[bit, lane] = (t_in >> bit) & 1
            inputs[40, lane] = clear
            inputs[41, lane] = subtract
            for bit in range(32):
                inputs[42 + bit, lane] = (term >> bit) & 1
            inputs[74, lane] = term_signed
            t[lane] = t_in
        for index in range(75):
            location = c_locs[ppi[index]]
            for byte in range(c.shape[2]):
                c[location, 0, byte] = 0
            for lane in range(lanes):
                if inputs[index, lane]:
                    c[location, 0, lane >> 3] |= np.uint8(1 << (lane & 7))
        _prop_lanes(ops, c_locs, c, fault_start, fault_lane, fault_model)
        writes = code[j] == MAC_MAC or code[j] == MAC_MSU or code[j] == MAC_MACZ or code[j] == MAC_ACCWR
        for lane in range(lanes):
            accumulate = np.int64(0)
            for bit in range(40):
                if (c[c_locs[ppo[bit]], 0, lane >> 3] >> (lane & 7)) & 1:
                    accumulate |= np.int64(1) << bit
            t_in = t[lane]
            t_after = accumulate if writes else t_in
            result, flag = _mac_result(code[j], fn[j], shamt[j], accumulate, products[lane, j])
            value = t_after ^ result ^ (np.int64(flag) << 39)
            top = (state[lane] >> 39) & 1
            state[lane] = ((state[lane] << 1) & MASK40) ^ (MISR_TAPS if top else 0) ^ value
            if j == base - 1:
                states[lane, 0] = state[lane]
            t[lane] = t_after
    for lane in range(lanes):
        states[lane, 1] = state[lane]


class MacSession:
    def __init__(self, circuit, patterns):
        self.patterns = patterns
        self.count = len(patterns)
        self.base = base_count(patterns)
        self.batch = Operator(circuit, self.count)
        self.batch.assign('fn', 3, [p['fn'] for p in patterns])
        self.batch.assign('operand_a', 32, [p['a'] for p in patterns])
        self.batch.assign('operand_b', 32, [p['b'] for p in patterns])
        column = lambda key: np.array([p[key] for p in patterns], dtype=np.int64)
        self.code, self.fn, self.shamt, self.a = column('op'), column('fn'), column('select'), column('a')
        self.load = np.array([p['load'] for p in patterns], dtype=np.bool_)
        self.t_load = np.array([p['t'] if p['load'] else 0 for p in patterns], dtype=np.int64)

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
        self.lane_sim = Operator(circuit, LANES).sim
        self.line_count = len(circuit.lines)
        self.good_products = self.products(None)

    def products(self, fault):
        self.batch.run(fault)
        return np.array(self.batch.read('product', 32, self.count), dtype=np.int64)

    def run(self, fault, netlist):
        """MISR after the base patterns, after all patterns, and the MISR inputs."""
        in_cone = self.batch.cone_outputs(fault[0]) if fault is not None else set()
        products = self.products(fault) if 'product' in in_cone else self.good_products
        line, model = (-1, 2) if fault is None else fault
        values = np.zeros(self.count, dtype=np.int64)
        sim = self.step.sim
        base, full = _mac_chain(self.cone_ops, sim.c_locs, sim.c, int(line), self.mask, int(model),
                                netlist or 'accumulate' in in_cone, self.ppi, self.ppo, self.code, self.fn,
                                self.shamt, self.a, self.load, self.t_load, products, self.base, values)
        return int(base), int(full), values


    def run_lanes(self, faults):
        """MISR after the base patterns and after all patterns for up to 64 faults of the accumulate cone."""
        lanes = len(faults)
        products = np.empty((lanes, self.count), dtype=np.int64)
        for lane, fault in enumerate(faults):
            in_cone = self.batch.cone_outputs(fault[0])
            products[lane] = self.products(fault) if 'product' in in_cone else self.good_products
        order = sorted(range(lanes), key=lambda lane: faults[lane][0])
        counts = np.zeros(self.line_count + 1, dtype=np.int64)
        for lane in order:
            counts[faults[lane][0] + 1] += 1
        fault_start = np.cumsum(counts)
        fault_lane = np.array(order, dtype=np.int64)
        fault_model = np.array([faults[lane][1] for lane in order], dtype=np.int64)
        states = np.zeros((lanes, 2), dtype=np.int64)
        sim = self.lane_sim
        _mac_chain_lanes(self.cone_ops, sim.c_locs, sim.c, fault_start, fault_lane, fault_model, lanes, self.ppi,
                         self.ppo, self.code, self.fn, self.shamt, self.a, self.load, self.t_load, products, self.base,
                         states)
        return [(int(base), int(full)) for base, full in states]


# verdicts: the fault-map bits that a fault sets

class Verdict:
    """What diagnosis writes for one fault: its operator bit after the base patterns and after all
    patterns, and the producers whose forwarding sessions would fail if they were run with this operator."""
    __slots__ = ('operator_base', 'operator', 'paths')

    def __init__(self, operator_base, operator, paths=()):
        self.operator_base, self.operator, self.paths = operator_base, operator, tuple(paths)

    def path_bits(self):
        # a forwarding session uses a producer's operator only while that operator's bit is clear
        # (pg_selftest), so only a fault that its own session misses can reach a path session
        return () if self.operator else self.paths

    def localized(self):
        return self.operator and not self.path_bits()


class CombinationalSession:
    """ALU or shifter: the operator session and, for the ALU, the producer MOVs of the forwarding
    sessions, simulated at once."""

    def __init__(self, name, circuit, stimulus_of, outputs, patterns, producers=None):
        self.name, self.outputs = name, outputs
        self.count = len(patterns)
        self.base = base_count(patterns)
        self.groups = []
        batch = list(patterns)
        for producer, sessions in (producers or {}).items():
            for session, values in sessions:
                self.groups.append((producer, session, len(batch), len(batch) + len(values)))
                batch += values
        self.total = len(batch)
        self.operator = Operator(circuit, self.total)
        for port, (width, values) in stimulus_of(batch).items():
            self.operator.assign(port, width, values)
        good = self.observe(None)
        expected = np.array([p['in'] for p in batch], dtype=np.int64)
        if not np.array_equal(good, expected):
            first = int(np.nonzero(good != expected)[0][0])
            sys.exit(f'diagnosis: {name} netlist disagrees with the generator at pattern {first} '
                     f'(session pattern {batch[first]["j"]}): {int(good[first]):010x} against {int(expected[first]):010x}')
        self.good = self.signatures(good)

    def observe(self, fault):
        self.operator.run(fault)
        values = [np.array(self.operator.read(port, width, self.total), dtype=np.int64) for port, width in self.outputs]
        if len(values) == 1:
            return values[0]
        return values[0] | (values[1] << 39)

    def signatures(self, values):
        return (int(misr_array(values[:self.base])), int(misr_array(values[:self.count])),
                [int(misr_array(values[first:last])) for _, _, first, last in self.groups])

    def verdict(self, fault):
        base, full, groups = self.signatures(self.observe(fault))
        paths = sorted({producer for (producer, _, _, _), good, got in zip(self.groups, self.good[2], groups)
                        if good != got})
        return Verdict(base != self.good[0], full != self.good[1], paths)


class MacVerdicts:
    def __init__(self, circuit, patterns):
        self.session = MacSession(circuit, patterns)
        base, full, values = self.session.run(None, True)
        expected = np.array([p['in'] for p in patterns], dtype=np.int64)
        if not np.array_equal(values, expected):
            first = int(np.nonzero(values != expected)[0][0])
            sys.exit(f'diagnosis: MAC netlist disagrees with the generator at pattern {first}')
        if self.session.run(None, False)[:2] != (base, full):
            sys.exit('diagnosis: stepped accumulate netlist disagrees with the reference accumulate')
        self.good = (base, full)
        self.operator = self.session.batch

    def verdict(self, fault):
        if not self.operator.cone_outputs(fault[0]):
            return Verdict(False, False)
        base, full, _ = self.session.run(fault, False)
        return Verdict(base != self.good[0], full != self.good[1])

    def verdict_many(self, faults):
        """Verdicts of a list of faults, those of the accumulate cone 64 at a time."""
        result = [None] * len(faults)
        accumulate = []
        for index, fault in enumerate(faults):
            cone = self.operator.cone_outputs(fault[0])
            if 'accumulate' in cone:
                accumulate.append(index)
            else:
                result[index] = self.verdict(fault)
        for first in range(0, len(accumulate), LANES):
            chunk = accumulate[first:first + LANES]
            for index, (base, full) in zip(chunk, self.session.run_lanes([faults[i] for i in chunk])):
                result[index] = Verdict(base != self.good[0], full != self.good[1])
        return result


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


def present_fault(faults):
    """The simulated representative of a collapsed class: a line still in the circuit, as (index, value)."""
    present = [(line, value) for line, value in faults if line.circuit is not None]
    return (present[0][0].index, present[0][1]) if present else None


# forked workers inherit the session and the fault list, and return one verdict per fault, or None
# for a fault that could not be simulated
_worker = {}


def _worker_verdict(index):
    try:
        return _worker['verdict'](_worker['faults'][index])
    except Exception as error:  # a fault that the script cannot classify counts as missed
        print(f'diagnosis: fault {_worker["faults"][index]} not classified: {error}', flush=True)
        return None


def _worker_verdict_many(first):
    chunk = _worker['faults'][first:first + _worker['chunk']]
    try:
        return _worker['many'](chunk)
    except Exception as error:  # faults that the script cannot classify count as missed
        print(f'diagnosis: faults {chunk[0]} to {chunk[-1]} not classified: {error}', flush=True)
        return [None] * len(chunk)


def verdicts(session, faults, jobs):
    _worker['verdict'] = session.verdict
    _worker['faults'] = faults
    many = getattr(session, 'verdict_many', None)
    if many is not None:
        # faults of one cone go together, so that each chunk fills the lanes
        order = sorted(range(len(faults)), key=lambda i: ','.join(sorted(session.operator.cone_outputs(faults[i][0]))))
        _worker['faults'] = [faults[i] for i in order]
        _worker['many'] = many
        _worker['chunk'] = LANES
        starts = range(0, len(faults), LANES)
        if jobs > 1:
            with multiprocessing.get_context('fork').Pool(jobs) as pool:
                chunks = pool.map(_worker_verdict_many, starts, chunksize=1)
        else:
            chunks = [_worker_verdict_many(first) for first in starts]
        ordered = [verdict for chunk in chunks for verdict in chunk]
        result = [None] * len(faults)
        for position, index in enumerate(order):
            result[index] = ordered[position]
        return result
    if jobs > 1:
        with multiprocessing.get_context('fork').Pool(jobs) as pool:
            return pool.map(_worker_verdict, range(len(faults)), chunksize=8)
    return [_worker_verdict(index) for index in range(len(faults))]


def evaluate(name, circuit, classes, removed, session, report, jobs=1):
    """Classifies every collapsed fault; returns (faults, localized)."""
    start = time.time()
    simulated = [(faults, present_fault(faults)) for faults in classes]
    listed = [fault for _, fault in simulated if fault is not None]
    results = iter(verdicts(session, listed, jobs))
    outcome = [(faults, next(results) if fault is not None else None) for faults, fault in simulated]

    localized = [faults for faults, verdict in outcome if verdict is not None and verdict.localized()]
    by_base = sum(1 for _, verdict in outcome if verdict is not None and verdict.localized() and verdict.operator_base)
    missed = [(faults, verdict) for faults, verdict in outcome if verdict is None or not verdict.localized()]
    no_output = sum(1 for faults, _ in missed if present_fault(faults) is None)
    unclassified = sum(1 for faults, verdict in missed if present_fault(faults) is not None and verdict is None)
    tied = sum(1 for faults, _ in missed if present_fault(faults) is not None and tied_pin(faults))
    mislocalized = sum(1 for _, verdict in missed if verdict is not None and verdict.path_bits())
    path_risk = sum(1 for _, verdict in outcome if verdict is not None and verdict.operator and verdict.paths)
    total = len(classes)
    report.append(f'{name}: {len(localized)} of {total} collapsed faults localized ({100.0 * len(localized) / total:.2f}%), '
                  f'{by_base} by the corner, walk and random patterns and {len(localized) - by_base} more by the '
                  f'top-off patterns; {len(missed)} missed, {no_output} of them on gates that reach no output, '
                  f'{tied} on a pin tied to another input of its gate, {unclassified} not classified and '
                  f'{mislocalized} that set path bits but not the operator bit ({time.time() - start:.0f} s)')
    if path_risk:
        report.append(f'  {path_risk} localized faults also fail the forwarding sessions of their unit when these '
                      f'run with the faulty operator, which the self-test avoids once the operator bit is set')
    print(report[-1] if not path_risk else report[-2], flush=True)

    # summary by output cone and reading cell, then every missed fault by driver, reader and value
    groups = {}
    sites = []
    for faults, verdict in missed:
        fault = present_fault(faults)
        if fault is None:
            groups.setdefault(('no output', 'removed'), []).append(faults)
            sites.append(f'    {faults[0][0].driver.name if faults[0][0].driver else "removed"} s-a-{faults[0][1]}'
                         f' (gate reaches no output)')
            continue
        line, value = circuit.lines[fault[0]], fault[1]
        cone = ','.join(sorted(session.operator.cone_outputs(line.index))) or 'no output'
        kind = 'tied pin' if tied_pin(faults) else 'not classified' if verdict is None else line.reader.kind
        groups.setdefault((cone, kind), []).append(faults)
        sites.append(f'    {fault_site(line, value)} [{cone}]' + ('' if kind == line.reader.kind else f' {kind}'))
    for (cone, kind), items in sorted(groups.items(), key=lambda item: -len(item[1])):
        report.append(f'  missed, reaching {cone}, at {kind}: {len(items)}')
    report.append(f'  {name} missed faults (driver -> reader, value, output cone):')
    report.extend(sites)
    return total, len(localized)


def operator_netlists(args):
    return {'ALU': args.alu, 'shifter': args.shifter, 'MAC': args.mac}


def operator_arguments(parser, patterns_help=None):
    """The Liberty files, the three operator netlists and the pattern listing."""
    parser.add_argument('--liberty', nargs='+', required=True)
    parser.add_argument('--alu', required=True)
    parser.add_argument('--shifter', required=True)
    parser.add_argument('--mac', required=True)
    parser.add_argument('--patterns', required=True, help=patterns_help)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    operator_arguments(parser)
    parser.add_argument('--report', required=True)
    parser.add_argument('--target', type=float, default=98.0)
    parser.add_argument('--jobs', type=int, default=1, help='parallel fault simulation processes')
    args = parser.parse_args()

    sessions = read_patterns(args.patterns)
    report = []
    figures = []

    circuit, classes, removed = load_netlist(args.alu, args.liberty)
    alu = CombinationalSession('ALU', circuit, alu_stimulus, [('result', 32)], sessions[SESSION_ALU],
                               path_patterns(sessions))
    figures.append(('ALU',) + evaluate('ALU', circuit, classes, removed, alu, report, args.jobs))

    circuit, classes, removed = load_netlist(args.shifter, args.liberty)
    shifter = CombinationalSession('shifter', circuit, shift_stimulus, [('result', 32), ('saturated', 1)],
                                   sessions[SESSION_SHIFT])
    figures.append(('shifter',) + evaluate('shifter', circuit, classes, removed, shifter, report, args.jobs))

    circuit, classes, removed = load_netlist(args.mac, args.liberty)
    mac = MacVerdicts(circuit, sessions[SESSION_MAC])
    figures.append(('MAC',) + evaluate('MAC', circuit, classes, removed, mac, report, args.jobs))

    total = sum(n for _, n, _ in figures)
    found = sum(f for _, _, f in figures)
    figure = 100.0 * found / total
    report.insert(0, f'localized {found} of {total} collapsed stuck-at faults in the unit operators: {figure:.2f}% '
                     f'(target {args.target:.0f}%): ' +
                  ', '.join(f'{name} {100.0 * f / n:.2f}% ({f} of {n})' for name, n, f in figures))
    with open(args.report, 'w') as f:
        f.write('\n'.join(report) + '\n')
    print('\n'.join(line for line in report if not line.startswith('    ')))
    if figure < args.target:
        print(f'diagnosis: {figure:.2f}% is below the target of {args.target:.0f}%')
        sys.exit(1)


if __name__ == '__main__':
    main()
