"""SAT test generation for the faults that no candidate of the top-off pool finds.

A fault's miter is the good circuit beside a copy of the fault's output cone with the faulty line
held, under the legal encodings of the operator's inputs, and asks for any output to differ. A
solution is a legal pattern that finds the fault; no solution proves that no legal pattern on the
operator's ports finds it. For the multiply-accumulate operator's accumulate cone the term is left
free, which every product of MAC, MSU and MACZ can only narrow: an answer with clear set and
subtract clear is an ACCWR of the term, other answers are only kept when the generator's simulation
of the candidate with a product equal to the term confirms them.
"""

import pycosat


class Miter:
    def __init__(self, circuit):
        self.circuit = circuit
        self.count = 0
        self.pi = {node.name: node.outs[0].index for node in circuit.io_nodes if len(node.ins) == 0 and node.outs}
        self.po = {node.name: node.ins[0].index for node in circuit.io_nodes if len(node.ins) > 0}

    def var(self):
        self.count += 1
        return self.count

    def gate_clauses(self, kind, out, ins):
        """Clauses of out = kind(ins) over literal numbers."""
        base = kind.rstrip('0123456789').upper()
        if base in ('BUF', '__FORK__'):
            return [[-out, ins[0]], [out, -ins[0]]]
        if base == 'INV':
            return [[-out, -ins[0]], [out, ins[0]]]
        if base in ('AND', 'NAND', 'OR', 'NOR'):
            sign = -1 if base in ('NAND', 'NOR') else 1
            o = sign * out
            if base in ('AND', 'NAND'):
                return [[-o, i] for i in ins] + [[o] + [-i for i in ins]]
            return [[o, -i] for i in ins] + [[-o] + ins]
        if base in ('XOR', 'XNOR'):
            clauses = []
            acc = ins[0]
            for i in ins[1:]:
                t = self.var()
                clauses += [[-t, acc, i], [-t, -acc, -i], [t, -acc, i], [t, acc, -i]]
                acc = t
            o = out if base == 'XOR' else -out
            return clauses + [[-o, acc], [o, -acc]]
        raise ValueError(f'no clauses for gate {kind}')

    def build(self, fault):
        """Clauses of the miter of one fault (line index, stuck value), and the good line variables."""
        self.count = 0
        lines = self.circuit.lines
        good = {line.index: self.var() for line in lines if line is not None and line.circuit is not None}
        cone = set()
        stack = [fault[0]]
        while stack:
            index = stack.pop()
            if index in cone:
                continue
            cone.add(index)
            for out in lines[index].reader.outs:
                if out is not None and out.circuit is not None:
                    stack.append(out.index)
        faulty = {index: self.var() for index in cone}
        clauses = []
        for node in self.circuit.nodes:
            if node.kind in ('input', 'output') or not node.outs:
                continue
            ins = [line.index for line in node.ins if line is not None]
            outs = [line for line in node.outs if line is not None and line.circuit is not None]
            if not outs:
                continue
            for out in outs:
                clauses += self.gate_clauses(node.kind, good[out.index], [good[i] for i in ins])
                if out.index in faulty and out.index != fault[0]:
                    clauses += self.gate_clauses(node.kind, faulty[out.index],
                                                 [faulty.get(i, good[i]) for i in ins])
        clauses.append([faulty[fault[0]] if fault[1] else -faulty[fault[0]]])
        differences = []
        for name, index in self.po.items():
            if index in faulty:
                d = self.var()
                g, f = good[index], faulty[index]
                clauses += [[-d, g, f], [-d, -g, -f], [d, -g, f], [d, g, -f]]
                differences.append(d)
        clauses.append(differences)
        return clauses, good

    def port(self, good, name, width):
        return [good[self.pi[f'{name}[{bit}]'] if f'{name}[{bit}]' in self.pi else self.pi[name]]
                for bit in range(width)]


def not_equal(bits, value):
    """One clause: the bits do not hold value."""
    return [-b if (value >> k) & 1 else b for k, b in enumerate(bits)]


def legal_clauses(operator, miter, good):
    clauses = []
    if operator == 'ALU':
        op, fn, cond = miter.port(good, 'op', 3), miter.port(good, 'fn', 4), miter.port(good, 'cond', 3)
        clauses += [not_equal(fn, value) for value in range(11, 16)]
        for code in range(8):
            if code in (4, 5):
                clauses += [not_equal(op, code) + not_equal(cond, value) for value in (6, 7)]
            else:
                clauses += [not_equal(op, code) + [-bit] for bit in cond]
    elif operator == 'shifter':
        op, fn = miter.port(good, 'op', 3), miter.port(good, 'fn', 4)
        clauses += [not_equal(op, value) for value in range(3, 8)]
        clauses += [not_equal(fn, value) for value in range(5, 16)]
    return clauses


# the accumulate cone's inputs as legal operations set them, from the widest that a pattern can
# realize to the proof with a free term: (name, clauses on the good port variables)
def accumulate_settings(miter, good):
    clear, subtract = miter.port(good, 'clear', 1)[0], miter.port(good, 'subtract', 1)[0]
    signed = miter.port(good, 'term_signed', 1)[0]
    term = miter.port(good, 'term', 32)
    not_both = [[-clear, -subtract]]
    return [
        ('accwr', [[clear], [-subtract], [signed]]),
        ('signed product', not_both + [[signed]] + [[-term[15], bit] for bit in term[16:]] +
         [[term[15], -bit] for bit in term[16:]]),
        ('unsigned product', not_both + [[-signed]] + [[-bit] for bit in term[16:]]),
        ('free term', not_both),
    ]


def solve(operator, miter, fault, accumulate=False):
    """Port values of a legal pattern that finds the fault and the setting that gave it, or
    (None, 'proved') when no legal pattern exists, or (None, 'open') when only a free term would do."""
    clauses, good = miter.build(fault)
    clauses += legal_clauses(operator, miter, good)
    settings = accumulate_settings(miter, good) if accumulate else [('any', [])]
    for setting, extra in settings:
        answer = pycosat.solve(clauses + extra)
        if answer == 'UNSAT':
            continue
        if setting == 'free term':
            return None, 'open'
        model = set(v for v in answer if v > 0)
        values = {}
        for name in sorted({n.split('[')[0] for n in miter.pi}):
            width = sum(1 for n in miter.pi if n.split('[')[0] == name)
            values[name] = sum(1 << k for k, v in enumerate(miter.port(good, name, width)) if v in model)
        return values, setting
    return None, 'proved'
