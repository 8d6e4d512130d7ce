"""Reference model of the program rebinding engine, written from the Repair chapter."""

NOP, ALU, SHIFT, MAC, MEM, CTRL = range(6)
OPERATOR = {ALU: 0, SHIFT: 1, MAC: 2}


def field(word, high, low):
    return (word >> low) & ((1 << (high - low + 1)) - 1)


class Operation:
    """Decoded slot: class, register reads and writes, legality."""

    def __init__(self, word, slot, num_units, num_regs, unit_ops):
        self.word = word
        self.cls = field(word, 31, 29)
        op = field(word, 28, 26)
        fn = field(word, 3, 0)
        rd = field(word, 21, 16)
        ra = field(word, 15, 10)
        rb = field(word, 9, 4)
        cond = field(word, 21, 19)
        self.predicated = field(word, 24, 22) != 0 or field(word, 25, 25) == 1
        self.pred = field(word, 24, 22)
        self.dest = None
        self.load = False
        self.multiply = False
        self.store = False
        self.reads = [None, None]
        self.pred_write = None
        self.acc_write = None
        self.jump_read = None
        self.loop = False
        bad = False
        writes_rd = False
        c = self.cls
        if c == NOP:
            pass
        elif c == ALU:
            if op == 0:
                writes_rd = True
                if fn == 11:
                    pass
                else:
                    self.reads[0] = ra
                    if fn != 10:
                        self.reads[1] = rb
                bad = fn > 11
            elif op == 2:
                writes_rd = True
            elif op == 3:
                writes_rd = True
                self.reads[0] = rd
            elif op == 4:
                self.pred_write = field(word, 18, 16)
                self.reads = [ra, rb]
                bad = cond > 5
            elif op == 5:
                self.pred_write = field(word, 18, 16)
                self.reads[0] = ra
                bad = cond > 5
            else:
                writes_rd = True
                self.reads[0] = ra
            bad = bad or not (unit_ops[slot] & 1)
        elif c == SHIFT:
            writes_rd = True
            self.reads[0] = ra
            if op == 0:
                self.reads[1] = rb
                bad = fn > 4
            elif op == 1:
                bad = fn > 4
            elif op == 2:
                bad = False
            else:
                bad = True
            bad = bad or not (unit_ops[slot] & 2)
        elif c == MAC:
            if op == 0:
                writes_rd = True
                self.multiply = True
                self.reads = [ra, rb]
            elif op in (1, 2, 3):
                self.acc_write = field(word, 17, 16)
                self.reads = [ra, rb]
            elif op == 4:
                writes_rd = True
                self.multiply = True
            elif op == 5:
                self.acc_write = field(word, 17, 16)
                self.reads[0] = ra
            else:
                bad = True
            bad = bad or not (unit_ops[slot] & 4)
        elif c == MEM:
            self.reads[0] = ra
            if op <= 4:
                writes_rd = True
                self.load = True
            else:
                self.store = True
                self.reads[1] = rd
            bad = slot < num_units - 2
        elif c == CTRL:
            if op == 1:
                writes_rd = True
            elif op == 2:
                self.jump_read = ra
                bad = ra >= num_regs
            elif op in (3, 4):
                self.loop = True
                bad = field(word, 9, 0) < 3
                if op == 4:
                    self.jump_read = ra
                    bad = bad or ra >= num_regs
            elif op in (0, 5, 6):
                pass
            else:
                bad = True
            bad = bad or slot != 0
        else:
            bad = True
        if writes_rd:
            self.dest = rd
            bad = bad or rd >= num_regs
        for r in self.reads:
            if r is not None and r >= num_regs:
                bad = True
        self.bad = bad

    @property
    def writes_plain(self):
        return self.dest is not None and not self.load


def decode_bundle(words, num_units, num_regs, unit_ops):
    ops = [Operation(w, s, num_units, num_regs, unit_ops) for s, w in enumerate(words)]
    illegal = any(o.bad for o in ops)
    for i in range(num_units):
        for j in range(i + 1, num_units):
            a, b = ops[i], ops[j]
            if a.dest is not None and a.dest == b.dest:
                illegal = True
            if a.pred_write is not None and a.pred_write == b.pred_write:
                illegal = True
            if a.acc_write is not None and a.acc_write == b.acc_write:
                illegal = True
    return ops, illegal


class FaultMap:
    def __init__(self, num_units, fmap_op=0, fmap_mux=0, path_words=None):
        self.num_units = num_units
        self.op = fmap_op
        self.mux = fmap_mux
        self.path = list(path_words or [0] * 8)

    def operator_faulty(self, unit, operator):
        return (self.op >> (3 * unit + operator)) & 1

    def mux_faulty(self, unit, operand):
        return (self.mux >> (2 * unit + operand)) & 1

    def path_faulty(self, consumer, operand, producer, path):
        return (self.path[consumer] >> (16 * operand + 2 * producer + path)) & 1


class HistoryEntry:
    """A bundle as rewritten: the operation on each unit and its issue gap."""

    def __init__(self, units, gap, loop):
        self.units = units
        self.gap = gap
        self.loop = loop


def interlock_wait(ops, history, num_units):
    """Cycles a fault-free core waits in decode before the bundle, against the rewritten history."""
    base = []
    distance = 1
    for j, entry in enumerate(history):
        base.append(distance)
        distance = min(distance + entry.gap, 7)
    for wait in range(5):
        dist = [b + wait for b in base]
        stall = False
        for j, entry in enumerate(history):
            d = dist[j]
            for producer in entry.units:
                if producer is None:
                    continue
                slot0 = ops[0]
                if slot0.cls == CTRL and j < 2 and slot0.pred != 0 and \
                        producer.pred_write == slot0.pred and d <= 2:
                    stall = True
                if slot0.jump_read is not None and producer.dest == slot0.jump_read:
                    if (producer.load and d <= 4) or (not producer.load and d <= 3):
                        stall = True
        for o in ops:
            for r in o.reads:
                if r is None:
                    continue
                sure_first = False
                if history and dist[0] == 1:
                    sure_first = any(p is not None and p.dest == r and not p.predicated
                                     for p in history[0].units)
                for j, entry in enumerate(history[:3]):
                    d = dist[j]
                    for p in entry.units:
                        if p is None or p.dest != r:
                            continue
                        if d == 1 and (p.load or p.multiply):
                            stall = True
                        if d == 2 and p.load and not sure_first:
                            stall = True
        if wait == 0 and history:
            for u in range(num_units - 2, num_units):
                prev = history[0].units[u]
                if prev is not None and prev.load and ops[u].writes_plain:
                    stall = True
        if not stall:
            return wait, dist
    return 4, [b + 4 for b in base]


def needed_paths(register, history, dist):
    """Set of (producer unit, path) that must be healthy for one operand."""
    needs = set()
    if register is None:
        return needs
    sure = {}
    for j, entry in enumerate(history[:3]):
        sure[dist[j]] = any(p is not None and p.dest == register and not p.predicated
                            for p in entry.units)
    reach_writeback = not sure.get(1, False)
    reach_load = reach_writeback and not sure.get(2, False)
    for j, entry in enumerate(history[:3]):
        d = dist[j]
        for unit, p in enumerate(entry.units):
            if p is None or p.dest != register:
                continue
            if d == 1 and not p.load and not p.multiply:
                needs.add((unit, 0))
            if d == 2 and reach_writeback and not p.load:
                needs.add((unit, 1))
            if d == 3 and reach_load and p.load:
                needs.add((unit, 1))
    return needs


def can_run(o, unit, needs, fmap, unit_ops, num_units):
    if o.cls == NOP:
        return True
    if o.cls == CTRL:
        return unit == 0
    if o.cls == MEM:
        if unit < num_units - 2:
            return False
    else:
        operator = OPERATOR[o.cls]
        if not (unit_ops[unit] >> operator) & 1 or fmap.operator_faulty(unit, operator):
            return False
    for k in range(2):
        if o.reads[k] is None:
            continue
        if fmap.mux_faulty(unit, k):
            return False
        for producer, path in needs[k]:
            if fmap.path_faulty(unit, k, producer, path):
                return False
    return True


def rebind_bundle(words, history, num_units, num_regs, unit_ops, fmap):
    """Returns the output words, the mark and the history entry of one bundle."""
    ops, illegal = decode_bundle(words, num_units, num_regs, unit_ops)
    wait, dist = interlock_wait(ops, history[:4], num_units)
    entry_loop = len(history) >= 3 and history[2].loop
    third_loop = len(history) >= 5 and history[4].loop
    if illegal:
        return list(words), 0, HistoryEntry([None] * num_units, wait + 1, False)
    needs = [[needed_paths(o.reads[k], history, dist) for k in range(2)] for o in ops]
    # the loop end, which the third bundle of a loop body may follow at distance three,
    # is not in the history, so a load there is assumed on both load-store units
    if third_loop:
        for slot, o in enumerate(ops):
            for k in range(2):
                if o.reads[k] is not None:
                    needs[slot][k] |= {(u, 1) for u in range(num_units - 2, num_units)}
    blocked = set()
    for u in range(num_units - 2, num_units):
        if entry_loop:
            blocked.add(u)
        elif wait == 0 and history:
            prev = history[0].units[u]
            if prev is not None and prev.load:
                blocked.add(u)

    def stay(slot, unit):
        return can_run(ops[slot], unit, needs[slot], fmap, unit_ops, num_units)

    def move(slot, unit):
        return stay(slot, unit) and not (unit in blocked and ops[slot].writes_plain)

    node = [not (u == 0 and ops[0].cls == CTRL) for u in range(num_units)]
    at = list(range(num_units))
    failed = False
    while True:
        faulted = [u for u in range(num_units) if node[u] and not stay(at[u], u)]
        if not faulted:
            break
        s = faulted[0]

        def edge(u, v):
            o = ops[at[u]]
            return (u != v and node[u] and node[v] and o.cls != NOP and move(at[u], v)
                    and not (o.store and ops[at[v]].store))

        def sink(v):
            return v == s or (node[v] and ops[at[v]].cls == NOP)

        parent = {}
        visited = {s}
        frontier = [s]
        found = None
        while frontier and found is None:
            reached = []
            for u in frontier:
                for v in range(num_units):
                    if not edge(u, v):
                        continue
                    if sink(v):
                        found = (u, v)
                        break
                    if v not in visited:
                        visited.add(v)
                        parent[v] = u
                        reached.append(v)
                if found:
                    break
            frontier = sorted(reached)
        if found is None:
            failed = True
            break
        u_last, v_sink = found
        path = [u_last]
        while path[-1] != s:
            path.append(parent[path[-1]])
        path.reverse()
        new = list(at)
        chain = path + [v_sink]
        for a, b in zip(chain, chain[1:]):
            new[b] = at[a]
        if v_sink != s:
            new[s] = at[v_sink]
        at = new
    if failed:
        at = list(range(num_units))
    out = [words[at[u]] for u in range(num_units)]
    units = [ops[at[u]] for u in range(num_units)]
    units = [o if (o.dest is not None or o.pred_write is not None) else None for o in units]
    return out, int(failed), HistoryEntry(units, wait + 1, ops[0].loop)


def rebind_image(image, num_units, num_regs, unit_ops, fmap):
    history = []
    result = []
    for words in image:
        out, mark, entry = rebind_bundle(words, history, num_units, num_regs, unit_ops, fmap)
        result.append((out, mark))
        history = [entry] + history[:4]
    return result
