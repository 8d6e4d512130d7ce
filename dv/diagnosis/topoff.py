#!/usr/bin/env python3
"""Top-off pattern generator of the boot self-test, by fault simulation of the synthesized operators.

For each of the ALU, shifter and multiply-accumulate netlists it simulates every collapsed stuck-at
fault under the session's corner, walk and random patterns (the signature generator's listing), and
for the faults that these miss it draws a fixed pool of legal candidate patterns from a seeded
generator: operand values at sign and carry boundaries, shift amounts at and past the word width,
fields at their saturation edges in both directions, accumulator values at the 32- and 40-bit
boundaries, and random values. Every candidate is fault simulated, and a greedy cover picks the
fewest patterns that find all the faults that any candidate finds. The patterns are written to the
self-test's constant table, rtl/core/pg_selftest_topoff.v, which the self-test applies and the
signature generator reads.

Every pattern is a legal encoding, as the self-test's other patterns: ALU functions 0 to 10,
conditions 0 to 5 on compares only, shift ops 0 to 2 with functions 0 to 4, MAC ops 0 to 5. A MAC
top-off pattern loads the test accumulator first, so each one stands alone.
"""

import argparse
import random
import sys
import time

import numpy as np

import diagnosis as d
import topoff_sat
import topoff_table

MASK32 = d.MASK32
MASK40 = d.MASK40


# candidate operand values

def boundary_values(rng):
    """A 32-bit value near a sign, carry or bit boundary, or a random one."""
    k = rng.randrange(32)
    choice = rng.randrange(12)
    if choice == 0:
        return rng.choice((0, 1, MASK32, 0x7FFF_FFFF, 0x8000_0000, 0x5555_5555, 0xAAAA_AAAA, 0xFFFF_0000,
                           0x0000_FFFF, 0x0000_8000, 0xFFFF_7FFF, 0x8000_0001, 0x7FFF_FFFE))
    if choice == 1:
        return 1 << k
    if choice == 2:
        return ~(1 << k) & MASK32
    if choice == 3:
        return (1 << k) - 1
    if choice == 4:
        return (-(1 << k)) & MASK32
    if choice == 5:
        return ((1 << k) - 1) ^ rng.getrandbits(32) & ~((1 << k) - 1) & MASK32
    return rng.getrandbits(32)


def related(a, rng):
    """A second operand related to the first: equal, one apart, one bit apart, complement, negation."""
    choice = rng.randrange(10)
    if choice == 0:
        return a
    if choice == 1:
        return (a + 1) & MASK32
    if choice == 2:
        return (a - 1) & MASK32
    if choice == 3:
        return a ^ (1 << rng.randrange(32))
    if choice == 4:
        return ~a & MASK32
    if choice == 5:
        return -a & MASK32
    if choice == 6:
        return a ^ 0x8000_0000
    return boundary_values(rng)


def alu_candidate(rng):
    op = rng.randrange(8)
    fn = rng.randrange(11)
    compare = op in (d.ALU_CMP, 5)
    cond = rng.randrange(6) if compare else 0
    a = boundary_values(rng)
    second = related(a, rng)
    other = rng.choice((~second & MASK32, boundary_values(rng), second))
    register_form = op in (d.ALU_RR, d.ALU_CMP)
    b, imm = (second, other) if register_form else (other, second)
    return {'op': op, 'fn': fn, 'select': cond, 'a': a, 'b': b, 'imm': imm, 'load': 0, 't': 0}


def shift_candidate(rng):
    op = rng.choice((0, 1, 2))
    fn = rng.randrange(5)
    amount = rng.choice((0, 1, 15, 16, 30, 31, rng.randrange(32), rng.randrange(32)))
    field = 31 - amount if op != 2 else amount
    choice = rng.randrange(8)
    if choice == 0:
        # at the edge of the field that SSHL or SAT checks, in both directions
        edge = 1 << field if field < 31 else 0
        a = rng.choice((edge - 1, edge, -edge - 1, -edge, edge - 2, -edge + 1)) & MASK32
    elif choice == 1:
        a = rng.choice((0x7FFF_FFFF, 0x8000_0000, MASK32, 0, 1, 0x4000_0000, 0xC000_0000, 0xBFFF_FFFF))
    else:
        a = boundary_values(rng)
    # register amounts at and past the word width: the unit passes the low five bits
    high = rng.choice((0, 0, 1 << 5, rng.getrandbits(27) << 5, 0xFFFF_FFE0))
    register = op == 0
    b = (amount | high) if register else rng.getrandbits(32)
    select = rng.randrange(32) if register else amount
    return {'op': op, 'fn': fn, 'select': select, 'a': a, 'b': b, 'imm': 0, 'load': 0, 't': 0}


def accumulator_value(rng):
    k = rng.randrange(40)
    choice = rng.randrange(9)
    if choice == 0:
        return rng.choice((0, MASK40, 0x7F_FFFF_FFFF, 0x80_0000_0000, 0x00_7FFF_FFFF, 0xFF_8000_0000,
                           0x00_8000_0000, 0xFF_7FFF_FFFF, 0x00_FFFF_FFFF, 0xFF_0000_0000))
    if choice == 1:
        return 1 << k
    if choice == 2:
        return ((1 << k) - 1) & MASK40
    if choice == 3:
        return (-(1 << k)) & MASK40
    if choice == 4:
        return ~(1 << k) & MASK40
    if choice == 5:
        # read-out: just inside and outside the signed 32-bit range after a shift
        shift = rng.randrange(9)
        edge = 1 << (31 + shift)
        return rng.choice((edge - 1, edge, -edge, -edge - 1, edge - (1 << shift))) & MASK40
    return rng.getrandbits(40)


def half_value(rng):
    return rng.choice((0, 1, 0x7FFF, 0x8000, 0xFFFF, 0x8001, 0x7FFE, 1 << rng.randrange(16), rng.getrandbits(16)))


def mac_candidate(rng):
    op = rng.randrange(6)
    fn = rng.randrange(8)
    shamt = rng.randrange(32) if op == d.MAC_ACCRD else 0
    if rng.randrange(2):
        a = (half_value(rng) << 16) | half_value(rng)
        b = (half_value(rng) << 16) | half_value(rng)
    else:
        a, b = boundary_values(rng), boundary_values(rng)
    return {'op': op, 'fn': fn, 'select': shamt, 'a': a, 'b': b, 'imm': 0, 'load': 1, 't': accumulator_value(rng)}


# fault simulation of candidates

class CombinationalCandidates:
    def __init__(self, circuit, stimulus_of, outputs, candidates):
        self.outputs = outputs
        self.count = len(candidates)
        self.operator = d.Operator(circuit, self.count)
        for port, (width, values) in stimulus_of(candidates).items():
            self.operator.assign(port, width, values)
        self.good = self.observe(None)

    def observe(self, fault):
        self.operator.run(fault)
        values = [np.array(self.operator.read(port, width, self.count), dtype=np.int64) for port, width in self.outputs]
        return values[0] if len(values) == 1 else values[0] | (values[1] << 39)

    def detects(self, fault):
        return self.observe(fault) != self.good


def mac_values(candidates, products, accumulates):
    """MISR input of each stand-alone MAC pattern from its product and accumulate outputs."""
    values = []
    for p, product, accumulate in zip(candidates, products, accumulates):
        code, fn, shamt = p['op'], p['fn'], p['select']
        writes = code in (d.MAC_MAC, d.MAC_MSU, d.MAC_MACZ, d.MAC_ACCWR)
        t_after = int(accumulate) if writes else p['t']
        flag = 0
        if code == d.MAC_ACCRD:
            result, flag = d.readout(int(accumulate), shamt, fn & 2)
        elif code == d.MAC_ACCWR:
            result = 0
        else:
            result = int(product)
        values.append(t_after ^ result ^ (flag << 39))
    return np.array(values, dtype=np.int64)


def mac_controls(p, product):
    code, fn, shamt = p['op'], p['fn'], p['select']
    if code == d.MAC_ACCWR:
        return p['a'], 1, 0, 1
    if code == d.MAC_ACCRD:
        return ((1 << (shamt - 1)) if (fn & 1) and shamt else 0), 0, 0, 0
    return int(product), int(code == d.MAC_MACZ), int(code == d.MAC_MSU), int(not fn & 4)


class MacCandidates:
    def __init__(self, circuit, candidates):
        self.candidates = candidates
        self.count = len(candidates)
        self.product_sim = d.Operator(circuit, self.count)
        self.product_sim.assign('fn', 3, [p['fn'] for p in candidates])
        self.product_sim.assign('operand_a', 32, [p['a'] for p in candidates])
        self.product_sim.assign('operand_b', 32, [p['b'] for p in candidates])
        self.accumulate_sim = d.Operator(circuit, self.count)
        self.accumulate_sim.assign('accumulator', 40, [p['t'] for p in candidates])
        self.good_products = self.products(None)
        self.good = self.observe(None)

    def products(self, fault):
        self.product_sim.run(fault)
        return self.product_sim.read('product', 32, self.count)

    def observe(self, fault):
        products = self.products(fault) if fault is not None else self.good_products
        controls = [mac_controls(p, product) for p, product in zip(self.candidates, products)]
        for index, (name, width) in enumerate((('term', 32), ('clear', 1), ('subtract', 1), ('term_signed', 1))):
            self.accumulate_sim.assign(name, width, [c[index] for c in controls])
        self.accumulate_sim.run(fault)
        accumulates = self.accumulate_sim.read('accumulate', 40, self.count)
        return mac_values(self.candidates, products, accumulates)

    def detects(self, fault):
        return self.observe(fault) != self.good


def reference_values(name, candidates):
    """MISR inputs of candidates by the reference functions, to check the netlist against."""
    values = []
    for p in candidates:
        if name == 'ALU':
            values.append(alu_reference(p))
        elif name == 'shifter':
            values.append(shift_reference(p))
    return np.array(values, dtype=np.int64)


def alu_reference(p):
    op, fn, a = p['op'], p['fn'], p['a']
    second = p['b'] if op in (d.ALU_RR, d.ALU_CMP) else p['imm']
    s_a, s_b = d.signed(a, 32), d.signed(second, 32)

    def rr(function):
        return {0: (a + second) & MASK32, 1: (a - second) & MASK32, 2: a & second, 3: a | second, 4: a ^ second,
                5: a & ~second & MASK32, 6: a if s_a < s_b else second, 7: a if s_a > s_b else second,
                8: a if a < second else second, 9: a if a > second else second, 10: a}.get(function, 0)

    if op == d.ALU_RR:
        return rr(fn)
    if op == 1:
        return rr(0)
    if op == 2:
        return second
    if op == d.ALU_MOVHI:
        return ((second & 0xFFFF) << 16) | (a & 0xFFFF)
    if op in (d.ALU_CMP, 5):
        cond = p['select']
        return int({0: a == second, 1: a != second, 2: s_a < s_b, 3: s_a >= s_b, 4: a < second,
                    5: a >= second}.get(cond, False))
    if op == 6:
        return a & second
    return a | second


def shift_reference(p):
    op, fn, a = p['op'], p['fn'], p['a']
    s_a = d.signed(a, 32)
    if op == 2:
        width = p['select']
        if width >= 31:
            return a
        high, low = (1 << width) - 1, -(1 << width)
        clamped = min(max(s_a, low), high)
        return (clamped & MASK32) | (int(clamped != s_a) << 39)
    n = (p['b'] & 31) if op == 0 else p['select']
    if fn == 0:
        return (a << n) & MASK32
    if fn == 1:
        return a >> n
    if fn == 2:
        return (s_a >> n) & MASK32
    if fn == 3:
        return ((a >> n) | (a << (32 - n))) & MASK32 if n else a
    wide = s_a << n
    if wide > 0x7FFF_FFFF:
        return 0x7FFF_FFFF | (1 << 39)
    if wide < -0x8000_0000:
        return 0x8000_0000 | (1 << 39)
    return wide & MASK32


# selection

def greedy_cover(matrix):
    """Indices of candidates that together detect every fault any of them detects, picked greedily."""
    uncovered = matrix.any(axis=1)
    chosen = []
    while uncovered.any():
        gains = matrix[uncovered].sum(axis=0)
        best = int(np.argmax(gains))
        chosen.append(best)
        uncovered &= ~matrix[:, best]
    return chosen


_worker = {}


def _worker_detects(index):
    return _worker['detects'](_worker['faults'][index])


def detection_matrix(candidates_sim, faults, jobs):
    import multiprocessing
    _worker['detects'] = candidates_sim.detects
    _worker['faults'] = faults
    if jobs > 1 and len(faults) > 16:
        with multiprocessing.get_context('fork').Pool(jobs) as pool:
            rows = pool.map(_worker_detects, range(len(faults)), chunksize=4)
    else:
        rows = [_worker_detects(index) for index in range(len(faults))]
    return np.array(rows, dtype=np.bool_).reshape(len(faults), candidates_sim.count)


OPERATORS = (
    ('ALU', d.SESSION_ALU, alu_candidate),
    ('shifter', d.SESSION_SHIFT, shift_candidate),
    ('MAC', d.SESSION_MAC, mac_candidate),
)


def generate(name, session, draw, netlist, liberty, sessions, pool, seed, jobs, log):
    start = time.time()
    circuit, classes, removed = d.load_netlist(netlist, liberty)
    base = [p for p in sessions[session] if p['kind'] != 't']
    if name == 'ALU':
        verdicts_of = d.CombinationalSession(name, circuit, d.alu_stimulus, [('result', 32)], base)
    elif name == 'shifter':
        verdicts_of = d.CombinationalSession(name, circuit, d.shift_stimulus, [('result', 32), ('saturated', 1)], base)
    else:
        verdicts_of = d.MacVerdicts(circuit, base)
    faults = [fault for fault in (d.present_fault(c) for c in classes) if fault is not None]
    found = d.verdicts(verdicts_of, faults, jobs)
    missed = [fault for fault, verdict in zip(faults, found) if verdict is None or not verdict.operator]

    rng = random.Random(f'{seed}-{name}')
    candidates = [draw(rng) for _ in range(pool)]
    if name == 'MAC':
        sim = MacCandidates(circuit, candidates)
    else:
        stimulus, outputs = ((d.alu_stimulus, [('result', 32)]) if name == 'ALU' else
                             (d.shift_stimulus, [('result', 32), ('saturated', 1)]))
        sim = CombinationalCandidates(circuit, stimulus, outputs, candidates)
        expected = reference_values(name, candidates)
        if not np.array_equal(sim.good, expected):
            first = int(np.nonzero(sim.good != expected)[0][0])
            sys.exit(f'topoff: {name} netlist disagrees with the reference on candidate {candidates[first]}: '
                     f'{int(sim.good[first]):010x} against {int(expected[first]):010x}')
    matrix = detection_matrix(sim, missed, jobs)
    chosen = greedy_cover(matrix)
    found_by_pool = int(matrix.any(axis=1).sum())
    patterns = [candidates[index] for index in chosen]
    notes = [f'finds {int(matrix[:, index].sum())} faults that the other patterns miss' for index in chosen]

    # SAT for the faults that no candidate finds: a legal pattern, or a proof that none exists
    leftovers = [fault for fault, row in zip(missed, matrix) if not row.any()]
    miter = topoff_sat.Miter(circuit)
    targeted, proved, undecided = [], [], []
    for fault in leftovers:
        accumulate = name == 'MAC' and 'accumulate' in verdicts_of.operator.cone_outputs(fault[0])
        values, how = topoff_sat.solve(name, miter, fault, accumulate)
        if values is None:
            (proved if how == 'proved' else undecided).append(fault)
        else:
            targeted.append(sat_pattern(name, values, how))
    found_by_sat = 0
    if targeted:
        sat_sim = MacCandidates(circuit, targeted) if name == 'MAC' else CombinationalCandidates(
            circuit, *((d.alu_stimulus, [('result', 32)]) if name == 'ALU' else
                       (d.shift_stimulus, [('result', 32), ('saturated', 1)])), targeted)
        sat_matrix = detection_matrix(sat_sim, leftovers, 1)
        sat_chosen = greedy_cover(sat_matrix)
        found_by_sat = int(sat_matrix.any(axis=1).sum())
        undecided += [fault for fault, row, in zip(leftovers, sat_matrix)
                      if not row.any() and fault not in proved and fault not in undecided]
        patterns += [targeted[index] for index in sat_chosen]
        notes += [f'by SAT, finds {int(sat_matrix[:, index].sum())} faults that no candidate finds'
                  for index in sat_chosen]
    log.append(f'{name}: {len(faults)} simulated fault classes ({len(classes)} in all), {len(missed)} missed by the '
               f'corner, walk and random patterns; {pool} candidates find {found_by_pool} of them and SAT patterns '
               f'{found_by_sat} more, with {len(patterns)} top-off patterns; no legal pattern finds {len(proved)} '
               f'(proved by SAT), {len(undecided)} undecided ({time.time() - start:.0f} s)')
    print(log[-1], flush=True)
    for fault in proved + undecided:
        line = circuit.lines[fault[0]]
        cone = ','.join(sorted(verdicts_of.operator.cone_outputs(fault[0])))
        log.append(f'    {d.fault_site(line, fault[1])} [{cone}] ' + ('no legal pattern' if fault in proved else 'undecided'))
    return patterns, notes


def sat_pattern(name, values, how):
    """The top-off pattern that realizes a SAT answer on the operator's ports."""
    if name == 'ALU':
        return {'op': values['op'], 'fn': values['fn'], 'select': values['cond'], 'a': values['operand_a'],
                'b': values['operand_b'], 'imm': values['immediate'], 'load': 0, 't': 0}
    if name == 'shifter':
        return {'op': values['op'], 'fn': values['fn'], 'select': values['shamt'], 'a': values['operand_a'],
                'b': values['register_amount'], 'imm': 0, 'load': 0, 't': 0}
    if how == 'any':
        return {'op': d.MAC_MUL, 'fn': values['fn'], 'select': 0, 'a': values['operand_a'], 'b': values['operand_b'],
                'imm': 0, 'load': 1, 't': values['accumulator']}
    if how == 'accwr':
        return {'op': d.MAC_ACCWR, 'fn': 0, 'select': 0, 'a': values['term'], 'b': 0, 'imm': 0, 'load': 1,
                't': values['accumulator']}
    code = {(0, 0): d.MAC_MAC, (0, 1): d.MAC_MSU, (1, 0): d.MAC_MACZ}[(values['clear'], values['subtract'])]
    return {'op': code, 'fn': 0 if how == 'signed product' else 4, 'select': 0, 'a': values['term'] & 0xFFFF,
            'b': 1, 'imm': 0, 'load': 1, 't': values['accumulator']}


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    d.operator_arguments(parser, "the signature generator's pattern listing")
    parser.add_argument('--table', required=True, help='the top-off table to write')
    parser.add_argument('--pool', type=int, default=32768, help='candidate patterns per operator')
    parser.add_argument('--seed', default='pergola-topoff-1')
    parser.add_argument('--jobs', type=int, default=1)
    parser.add_argument('--log')
    parser.add_argument('--only', nargs='*', help='operators to generate for (a trial; keeps the others empty)')
    args = parser.parse_args()

    sessions = d.read_patterns(args.patterns)
    netlists = d.operator_netlists(args)
    tables, comments, log = [], [], []
    for name, session, draw in OPERATORS:
        if args.only and name not in args.only:
            tables.append([])
            comments.append([])
            continue
        patterns, notes = generate(name, session, draw, netlists[name], args.liberty, sessions, args.pool, args.seed,
                                   args.jobs, log)
        tables.append(patterns)
        comments.append(notes)
    topoff_table.write(args.table, tables, comments)
    log.append(f'top-off table {args.table}: ' + ', '.join(f'{name} {len(t)}' for (name, _, _), t in
                                                          zip(OPERATORS, tables)) + ' patterns')
    print(log[-1])
    if args.log:
        with open(args.log, 'w') as f:
            f.write('\n'.join(log) + '\n')


if __name__ == '__main__':
    main()
