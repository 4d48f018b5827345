import math
import re
from pathlib import Path

import numpy as np

import benes
import dem

# ARRAY STRUCTURE
NUM_BANKS = 128
NUM_CNP = 8
CNP_LANES = 16
SEG_LANES = 8
MAX_ROW_DEGREE = 32

# ROW SHAPES
SHORT, FULL, DOUBLE = "short", "full", "double"

PACKAGE = Path(__file__).resolve().parents[2] / "rtl" / "lbv_pkg.sv"


def pipeline_latency(package=PACKAGE):
    """LatPipe from the shared package, summed from its terms."""
    text = package.read_text()
    values = {name: int(value) for name, value in
              re.findall(r"localparam int unsigned (Lat\w+) = (\d+);", text)}
    match = re.search(r"LatPipe = ([^;]+);", text)
    if match is None:
        raise RuntimeError("LatPipe not found in the package")
    return sum(values[term.strip()] for term in match.group(1).split("+"))


# COLUMN PLACEMENT

class Placement:
    """In-block slot (word * 128 + bank) of every column of a block."""

    def __init__(self, slots):
        self.slots = list(slots)

    def bank(self, column):
        return self.slots[column] % NUM_BANKS

    def word(self, column):
        return self.slots[column] // NUM_BANKS

    def words(self, size):
        return max((s // NUM_BANKS for s in self.slots[:size]), default=-1) + 1


def conflicts(template, placement_own, placement_prev):
    count = 0
    for row in template.rows:
        banks = [(placement_own if o == 0 else placement_prev).bank(c) for o, c in row]
        count += len(banks) - len(set(banks))
    return count


def place(template):
    """Greedy bank colouring: columns sharing a row go to different banks where possible.

    The same placement serves the own block and the previous block, so an edge at
    offset 1 conflicts with own columns at the same bank. Where the colouring by
    neighbours leaves a row on one bank three times, the columns are placed
    again with a bound of two per row and bank.
    """
    identity = Placement(range(template.block_size))
    greedy = Placement(stack_words(colour_banks(template, False)))
    chosen = greedy if conflicts(template, greedy, greedy) < conflicts(template, identity, identity) else identity
    if max_repeat(template, chosen) <= 2:
        return chosen
    return Placement(stack_words(colour_banks(template, True)))


def max_repeat(template, placement):
    worst = 0
    for row in template.rows:
        banks = [placement.bank(c) for _, c in row]
        worst = max([worst] + [banks.count(b) for b in set(banks)])
    return worst


def colour_banks(template, by_row):
    size = template.block_size
    words = math.ceil(size / NUM_BANKS)
    neighbours = [set() for _ in range(size)]
    rows_of = [[] for _ in range(size)]
    for r, row in enumerate(template.rows):
        columns = [c for _, c in row]
        for a in columns:
            rows_of[a].append(r)
            for b in columns:
                if a != b:
                    neighbours[a].add(b)
    degree = [len(n) for n in neighbours]
    order = sorted(range(size), key=lambda c: (-degree[c], c))
    in_row = [[0] * NUM_BANKS for _ in template.rows]
    load = [0] * NUM_BANKS
    bank_of = [None] * size
    for column in order:
        taken = [0] * NUM_BANKS
        worst = [0] * NUM_BANKS
        if by_row:
            for r in rows_of[column]:
                for b in range(NUM_BANKS):
                    worst[b] = max(worst[b], in_row[r][b])
                    taken[b] += in_row[r][b]
        else:
            for other in neighbours[column]:
                if bank_of[other] is not None:
                    taken[bank_of[other]] += 1
        best = min((b for b in range(NUM_BANKS) if load[b] < words),
                   key=lambda b: (worst[b], taken[b], load[b], b))
        bank_of[column] = best
        load[best] += 1
        for r in rows_of[column]:
            in_row[r][best] += 1
    return bank_of


def stack_words(bank_of):
    fill = [0] * NUM_BANKS
    slots = []
    for bank in bank_of:
        slots.append(fill[bank] * NUM_BANKS + bank)
        fill[bank] += 1
    return slots


def place_odd(template, even, start):
    """Odd-round placement: data columns stay, measurement columns avoid every bank they meet.

    A bank that a row already meets twice is never taken, so no row of either
    parity meets a bank three times.
    """
    size = template.block_size
    slots = list(even.slots)
    used = set(slots[:start])
    words = math.ceil(size / NUM_BANKS)
    placed = set(range(start))
    for column in range(start, size):
        avoid = set()
        full = set()
        for row in template.rows:
            edges = set(row)
            if (0, column) in edges or (1, column) in edges:
                counts = {}
                for offset, other in row:
                    if other < start:
                        avoid.add(even.bank(other))
                    elif (offset, other) != (0, column):
                        avoid.add(even.bank(other))
                    # own columns read the odd placement, columns of the previous block the even one
                    if (offset, other) == (0, column) or (offset == 0 and other >= start and other not in placed):
                        continue
                    bank = (slots[other] if offset == 0 else even.slots[other]) % NUM_BANKS
                    counts[bank] = counts.get(bank, 0) + 1
                full |= {b for b, n in counts.items() if n >= 2}
                if (1, column) in edges and (0, column) not in edges:
                    full.add(even.bank(column))
        free = [w * NUM_BANKS + b for w in range(words) for b in range(NUM_BANKS)
                if w * NUM_BANKS + b not in used]
        slot = min(free, key=lambda s: (s % NUM_BANKS in full, s % NUM_BANKS in avoid, s))
        slots[column] = slot
        used.add(slot)
        placed.add(column)
    return Placement(slots)


# ROWS AND RECORDS

class Row:
    def __init__(self, index, edges):
        self.index = index  # detector index inside the round
        self.edges = edges  # (offset, column, word, bank)
        self.columns = {(o, c) for o, c, _, _ in edges}
        banks = [e[3] for e in edges]
        repeat = max((banks.count(b) for b in set(banks)), default=0)
        if repeat > 2 or len(edges) > MAX_ROW_DEGREE:
            raise ValueError(f"row {index}: {len(edges)} edges, a bank used {repeat} times")
        if repeat == 2 or len(edges) > CNP_LANES:
            self.shape = DOUBLE
        elif len(edges) > SEG_LANES:
            self.shape = FULL
        else:
            self.shape = SHORT


class Record:
    def __init__(self):
        self.banks = {}  # bank -> (offset, word, lane)
        self.cnp = [{"pair": False, "half": [None, None]} for _ in range(NUM_CNP)]
        self.group_last = False

    def free(self, banks):
        return not any(b in self.banks for b in banks)


class Group:
    def __init__(self):
        self.records = [Record()]
        self.columns = set()
        self.rows = []
        self.state = [[None] * NUM_CNP]  # per record, per processor: None, SHORT, "pair", FULL, DOUBLE

    def try_add(self, row, cs_load):
        if row.columns & self.columns:
            return False
        banks = [e[3] for e in row.edges]
        if row.shape == DOUBLE:
            return self.add_double(row, cs_load)
        for r, record in enumerate(self.records):
            if not record.free(banks):
                continue
            options = []
            for k in range(NUM_CNP):
                state = self.state[r][k]
                if row.shape == SHORT and state == SHORT:
                    options.append((0, cs_load[k], k))
                elif state is None:
                    options.append((1, cs_load[k], k))
            if not options:
                continue
            _, _, k = min(options)
            if self.state[r][k] == SHORT:
                self.state[r][k] = "pair"
                self.place(r, k, 1, row, row.edges)
            else:
                self.state[r][k] = row.shape
                self.place(r, k, 0, row, row.edges)
            self.columns |= row.columns
            self.rows.append((row, k))
            return True
        return False

    def add_double(self, row, cs_load):
        if len(self.records) == 1:
            self.records.append(Record())
            self.state.append([None] * NUM_CNP)
            grown = True
        else:
            grown = False
        free_k = [k for k in range(NUM_CNP) if self.state[0][k] is None and self.state[1][k] is None]
        split = self.split(row)
        if not free_k or split is None:
            if grown:
                self.records.pop()
                self.state.pop()
            return False
        k = min(free_k, key=lambda x: (cs_load[x], x))
        self.state[0][k] = self.state[1][k] = DOUBLE
        self.place(0, k, 0, row, split[0], first=True, last=False)
        self.place(1, k, 0, row, split[1], first=False, last=True)
        self.columns |= row.columns
        self.rows.append((row, k))
        return True

    def split(self, row):
        """Edges of a two-record row: a repeated bank goes to both records, the rest balanced."""
        sides = ([], [])
        first, second = self.records
        by_bank = {}
        for edge in row.edges:
            by_bank.setdefault(edge[3], []).append(edge)
        flexible = []
        for bank, edges in by_bank.items():
            in_first = bank not in first.banks
            in_second = bank not in second.banks
            if len(edges) == 2:
                if not (in_first and in_second):
                    return None
                sides[0].append(edges[0])
                sides[1].append(edges[1])
            elif in_first and in_second:
                flexible.append(edges[0])
            elif in_first:
                sides[0].append(edges[0])
            elif in_second:
                sides[1].append(edges[0])
            else:
                return None
        for edge in flexible:
            sides[0 if len(sides[0]) <= len(sides[1]) else 1].append(edge)
        if len(sides[0]) > CNP_LANES or len(sides[1]) > CNP_LANES or not sides[0] or not sides[1]:
            return None
        return sides

    def place(self, r, k, half, row, edges, first=True, last=True):
        record = self.records[r]
        base = CNP_LANES * k + SEG_LANES * half
        for e, (offset, _, word, bank) in enumerate(sorted(edges, key=lambda x: (x[0], x[1]))):
            record.banks[bank] = (offset, word, base + e)
        record.cnp[k]["half"][half] = {"row": row, "det": row.index, "first": first, "last": last}
        if half == 1:
            record.cnp[k]["pair"] = True


# TEMPLATE COMPILATION

class Compiled:
    def __init__(self, template, placement, records, group_sizes, cs_words, words):
        self.template = template
        self.placement = placement
        self.records = records
        self.group_sizes = group_sizes
        self.cs_words = cs_words
        self.words = words

    @property
    def rows(self):
        return len(self.template.rows)

    def groups(self):
        start = 0
        for size in self.group_sizes:
            yield self.records[start:start + size]
            start += size


def compile_template(template, own, prev, interleave=1, latency=0, tries=16, seed=1):
    """Pack a round's rows into groups so that readers of one column sit about a latency apart.

    Two packings are tried, a reuse-aware greedy fill and a colouring of the row
    conflict graph, and the one that issues faster at this interleave is kept.
    """
    rows = []
    for i, edges in enumerate(template.rows):
        placed = []
        for offset, column in edges:
            placement = own if offset == 0 else prev
            placed.append((offset, column, placement.word(column), placement.bank(column)))
        rows.append(Row(i, placed))

    reuse_records = math.ceil(latency / interleave) if latency else 0
    candidates = [greedy_groups(rows, reuse_records, tries, seed)]
    if all(row.shape != DOUBLE for row in rows):
        coloured = coloured_groups(rows, reuse_records, seed)
        if coloured is not None:
            candidates.append(coloured)
    groups = min(candidates, key=lambda g: template_cost(g, interleave, latency))
    if all(row.shape == DOUBLE for row in rows):
        # the record pool is the scarcer resource, so fewer records win over fewer cycles
        paired = paired_groups(rows, reuse_records, seed)
        if sum(len(g.records) for g in paired) < sum(len(g.records) for g in groups):
            groups = paired

    cs_load = [0] * NUM_CNP
    for group in groups:
        assign_check_state(group, cs_load)
        group.records[-1].group_last = True
    records = [record for group in groups for record in group.records]
    for record in records:
        record.control = route_record(record)
    words = own.words(template.block_size)
    return Compiled(template, own, records, [len(g.records) for g in groups], max(cs_load), words)


def compile_groups(template, own, prev, members, route=True):
    """Pack rows given as groups of detector indices, in the given order.

    Every group must hold rows of disjoint banks. Without route the records
    carry no Benes control, which is enough for the hazard model.
    """
    rows = []
    for i, edges in enumerate(template.rows):
        placed = [(o, c, (own if o == 0 else prev).word(c), (own if o == 0 else prev).bank(c)) for o, c in edges]
        rows.append(Row(i, placed))
    groups = []
    cs_load = [0] * NUM_CNP
    for indices in members:
        group = Group()
        for index in indices:
            if not group.try_add(rows[index], cs_load):
                raise RuntimeError(f"row {index} does not fit its group")
        processor_load(group, cs_load)
        groups.append(group)
    cs_load = [0] * NUM_CNP
    for group in groups:
        assign_check_state(group, cs_load)
        group.records[-1].group_last = True
    records = [record for group in groups for record in group.records]
    for record in records:
        record.control = route_record(record) if route else None
    return Compiled(template, own, records, [len(g.records) for g in groups], max(cs_load),
                    own.words(template.block_size))


def greedy_groups(rows, reuse_records, tries, seed):
    rng = np.random.default_rng(seed)
    remaining = list(rows)
    last_use = {}
    position = 0
    groups = []
    cs_load = [0] * NUM_CNP
    while remaining:
        def distance(row):
            return min((position - last_use.get(c, -10 ** 6) for c in row.columns), default=10 ** 6)

        cold = [r for r in remaining if distance(r) >= reuse_records]
        best = None
        for trial in range(tries):
            if cold:
                candidates = [cold[i] for i in rng.permutation(len(cold))] if trial else cold
            else:
                jitter = rng.random(len(remaining)) if trial else np.zeros(len(remaining))
                candidates = sorted(remaining, key=lambda r: -distance(r) - jitter[remaining.index(r)])
            group = Group()
            for row in candidates:
                group.try_add(row, cs_load)
            score = (sum(len(r.edges) for r, _ in group.rows), -len(group.records))
            if group.rows and (best is None or score > best[0]):
                best = (score, group)
        if best is None:
            raise RuntimeError(f"row {remaining[0].index} fits no empty group")
        group = best[1]
        for row, _ in group.rows:
            remaining.remove(row)
            for column in row.columns:
                last_use[column] = position
        processor_load(group, cs_load)
        position += len(group.records)
        groups.append(group)
    return groups


def processor_load(group, cs_load):
    """Rough check-state balance used while filling: one word per occupied processor."""
    for k in range(NUM_CNP):
        if group.state[0][k] is not None:
            cs_load[k] += 1


def coloured_groups(rows, reuse_records, seed, rounds=60):
    """One-record groups from an iterated greedy colouring of the row conflict graph."""
    index = {}
    column_mask, bank_mask, halves = [], [], []
    for row in rows:
        mask = 0
        for column in row.columns:
            mask |= 1 << index.setdefault(column, len(index))
        column_mask.append(mask)
        bank_mask.append(sum(1 << e[3] for e in row.edges))
        halves.append(1 if row.shape == SHORT else 2)

    def colour(order):
        classes = []
        for r in order:
            for members in classes:
                if members["columns"] & column_mask[r] or members["banks"] & bank_mask[r]:
                    continue
                full = members["full"] + (halves[r] == 2)
                short = members["short"] + (halves[r] == 1)
                if full + (short + 1) // 2 > NUM_CNP:
                    continue
                members["rows"].append(r)
                members["columns"] |= column_mask[r]
                members["banks"] |= bank_mask[r]
                members["full"], members["short"] = full, short
                break
            else:
                classes.append({"rows": [r], "columns": column_mask[r], "banks": bank_mask[r],
                                "full": int(halves[r] == 2), "short": int(halves[r] == 1)})
        return classes

    rng = np.random.default_rng(seed)
    degree = [sum(1 for b in range(len(rows)) if b != a and (column_mask[a] & column_mask[b] or
                                                                bank_mask[a] & bank_mask[b]))
              for a in range(len(rows))]
    best = colour(sorted(range(len(rows)), key=lambda r: (-degree[r], r)))
    for _ in range(rounds):
        classes = list(best)
        rng.shuffle(classes)
        classes.sort(key=lambda c: -len(c["rows"]))
        trial = colour([r for c in classes for r in c["rows"]])
        if len(trial) <= len(best):
            best = trial

    # order records so that records sharing a column are far apart
    pending = list(range(len(best)))
    placed = []
    while pending:
        def nearest_conflict(c):
            for back, other in enumerate(reversed(placed)):
                if best[c]["columns"] & best[other]["columns"]:
                    return back
            return len(placed) + reuse_records

        pick = max(pending, key=lambda c: (min(nearest_conflict(c), reuse_records),
                                           sum(len(rows[r].edges) for r in best[c]["rows"]), -c))
        placed.append(pick)
        pending.remove(pick)

    groups = []
    cs_load = [0] * NUM_CNP
    for c in placed:
        group = Group()
        members = sorted(best[c]["rows"], key=lambda r: (halves[r] == 1, r))
        for r in members:
            if not group.try_add(rows[r], cs_load):
                return None
        processor_load(group, cs_load)
        groups.append(group)
    return groups


def paired_groups(rows, reuse_records, seed, rounds=200):
    """Two-record groups of up to eight rows, from an iterated greedy colouring.

    A class may use every bank twice, once in each record. Its rows are split
    between the records along an Euler orientation of the graph whose edges are
    the banks shared by two rows, so every row gets half its shared banks in
    each record and no record meets a bank twice.
    """
    column_mask, once, twice = [], [], []
    index = {}
    for row in rows:
        mask = 0
        for column in row.columns:
            mask |= 1 << index.setdefault(column, len(index))
        column_mask.append(mask)
        banks = [e[3] for e in row.edges]
        once.append(sum(1 << b for b in set(banks) if banks.count(b) == 1))
        twice.append(sum(1 << b for b in set(banks) if banks.count(b) == 2))

    def colour(order):
        classes = []
        for r in order:
            for members in classes:
                if len(members["rows"]) == NUM_CNP or members["columns"] & column_mask[r]:
                    continue
                if twice[r] & members["one"] or (once[r] | twice[r]) & members["two"]:
                    continue
                members["rows"].append(r)
                members["columns"] |= column_mask[r]
                members["two"] |= (members["one"] & once[r]) | twice[r]
                members["one"] |= once[r] | twice[r]
                break
            else:
                classes.append({"rows": [r], "columns": column_mask[r], "one": once[r] | twice[r],
                                "two": twice[r]})
        return classes

    rng = np.random.default_rng(seed)
    width = [len(row.edges) for row in rows]
    best = colour(sorted(range(len(rows)), key=lambda r: (-width[r], r)))
    for _ in range(rounds):
        classes = list(best)
        rng.shuffle(classes)
        classes.sort(key=lambda c: len(c["rows"]))
        trial = colour([r for c in classes for r in c["rows"]])
        if len(trial) <= len(best):
            best = trial

    # order groups so that groups sharing a column are far apart
    pending = list(range(len(best)))
    placed = []
    while pending:
        def nearest_conflict(c):
            for back, other in enumerate(reversed(placed)):
                if best[c]["columns"] & best[other]["columns"]:
                    return 2 * back
            return 2 * len(placed) + reuse_records

        pick = max(pending, key=lambda c: (min(nearest_conflict(c), reuse_records), len(best[c]["rows"]), -c))
        placed.append(pick)
        pending.remove(pick)

    groups = []
    for c in placed:
        members = [rows[r] for r in best[c]["rows"]]
        groups.append(pair_group(members, orient(members)))
    return groups


def orient(members):
    """Edges of each row for the first and the second record."""
    sides = [([], []) for _ in members]
    holders = {}
    for i, row in enumerate(members):
        by_bank = {}
        for edge in row.edges:
            by_bank.setdefault(edge[3], []).append(edge)
        for bank, edges in by_bank.items():
            if len(edges) == 2:
                sides[i][0].append(edges[0])
                sides[i][1].append(edges[1])
            else:
                holders.setdefault(bank, []).append((i, edges[0]))

    # graph on rows and a spare vertex, one edge per shared or lone bank
    spare = len(members)
    adjacency = [[] for _ in range(spare + 1)]
    links = []
    for bank, held in sorted(holders.items()):
        ends = held if len(held) == 2 else held + [(spare, None)]
        links.append(ends)
        adjacency[ends[0][0]].append(len(links) - 1)
        adjacency[ends[1][0]].append(len(links) - 1)
    odd = [v for v in range(spare + 1) if len(adjacency[v]) % 2]
    for a, b in zip(odd[0::2], odd[1::2]):
        links.append([(a, None), (b, None)])
        adjacency[a].append(len(links) - 1)
        adjacency[b].append(len(links) - 1)

    # walk every circuit and give each link's tail the first record
    used = [False] * len(links)
    cursor = [0] * (spare + 1)
    for start in range(spare + 1):
        stack = [start]
        while stack:
            v = stack[-1]
            while cursor[v] < len(adjacency[v]) and used[adjacency[v][cursor[v]]]:
                cursor[v] += 1
            if cursor[v] == len(adjacency[v]):
                stack.pop()
                continue
            link = adjacency[v][cursor[v]]
            used[link] = True
            ends = links[link]
            tail, head = (ends[0], ends[1]) if ends[0][0] == v else (ends[1], ends[0])
            if tail[1] is not None:
                sides[tail[0]][0].append(tail[1])
            if head[1] is not None:
                sides[head[0]][1].append(head[1])
            stack.append(head[0])
    for i, (first, second) in enumerate(sides):
        if not first or not second:
            # a row that met only the spare vertex takes one edge across
            first, second = (first, second) if first else (second, first)
            second.append(first.pop())
            sides[i] = (first, second)
    return sides


def pair_group(members, sides):
    group = Group()
    group.records.append(Record())
    group.state.append([None] * NUM_CNP)
    for k, (row, (first, second)) in enumerate(zip(members, sides)):
        if len(first) > CNP_LANES or len(second) > CNP_LANES:
            raise RuntimeError(f"row {row.index} splits {len(first)} + {len(second)}")
        group.state[0][k] = group.state[1][k] = DOUBLE
        group.place(0, k, 0, row, first, first=True, last=False)
        group.place(1, k, 0, row, second, first=False, last=True)
        group.columns |= row.columns
        group.rows.append((row, k))
    return group


def template_cost(groups, interleave, latency):
    """Issue cycles of one round's groups when interleave rounds share the phase."""
    write_at = {}
    cycle = 0
    for group in groups:
        columns = set().union(*(row.columns for row, _ in group.rows))
        cycle = max([cycle] + [write_at.get(c, 0) for c in columns])
        for column in columns:
            write_at[column] = cycle + latency
        cycle += interleave * len(group.records)
    return cycle


def assign_check_state(group, cs_load):
    """One word per processor per row or row pair, in the order the group was filled."""
    slots = {}
    for r, record in enumerate(group.records):
        for k in range(NUM_CNP):
            state = group.state[r][k]
            if state is None:
                continue
            if state == DOUBLE and r == 1:
                slot = slots[k]
            else:
                slot = cs_load[k]
                cs_load[k] += 1
                slots[k] = slot
            for half in record.cnp[k]["half"]:
                if half is not None:
                    half["cs"] = slot


def route_record(record):
    dest = [None] * NUM_BANKS
    for bank, (_, _, lane) in record.banks.items():
        dest[bank] = lane
    full = benes.complete(dest, NUM_BANKS)
    control = benes.route(full)
    if not benes.check(control, full):
        raise RuntimeError("Benes routing failed its own check")
    return control


# TRANSLATE STRUCTURE

class Lift:
    """Checks and columns as cells x * m + y of Z_l x Z_m, the columns in blocks of l * m cells.

    A code is a lift when translating every column of a row by d gives the row of
    the check translated by d. The tile, when given, fixes the bank of a cell as
    (block mod bank_blocks, x mod tile[0], y mod tile[1]).
    """

    def __init__(self, l, m, tile=None, bank_blocks=None):
        self.l, self.m = l, m
        self.cells = l * m
        self.tile = tile
        self.bank_blocks = bank_blocks

    def __repr__(self):
        return f"Lift(l={self.l}, m={self.m}, tile={self.tile}, bank_blocks={self.bank_blocks})"

    def cell(self, index):
        return divmod(index % self.cells, self.m)

    def index(self, cell, block=0):
        return block * self.cells + (cell[0] % self.l) * self.m + cell[1] % self.m

    def add(self, a, b):
        return ((a[0] + b[0]) % self.l, (a[1] + b[1]) % self.m)

    def times(self, shift, k):
        return ((shift[0] * k) % self.l, (shift[1] * k) % self.m)

    def move(self, index, shift):
        return self.index(self.add(self.cell(index), shift), index // self.cells)

    def order(self, shift):
        return math.lcm(self.l // math.gcd(shift[0], self.l), self.m // math.gcd(shift[1], self.m))


def is_lift(template, lift):
    if len(template.rows) != lift.cells or template.block_size % lift.cells:
        return False
    rows = {c: {tuple(e) for e in edges} for c, edges in enumerate(template.rows)}
    for step in ((1, 0), (0, 1)):
        for check, edges in rows.items():
            moved = {(o, lift.move(c, step)) for o, c in edges}
            if moved != rows[lift.move(check, step)]:
                return False
    return True


def find_lifts(template):
    """Every factorization l * m of the row count under which the rows are translates."""
    cells = len(template.rows)
    found = []
    for l in range(2, cells // 2 + 1):
        if cells % l == 0 and is_lift(template, Lift(l, cells // l)):
            found.append(Lift(l, cells // l))
    return found


def lift_tilings(template, lift):
    """Bank maps of the lift, the ones that let the most rows share a group first."""
    blocks = template.block_size // lift.cells
    options = []
    for bank_blocks in (b for b in (1, 2, 4, 8) if blocks % b == 0):
        area = NUM_BANKS // bank_blocks
        for tx in range(1, area + 1):
            if area % tx or lift.l % tx or lift.m % (area // tx):
                continue
            if lift.tile is not None and (tx, area // tx) != tuple(lift.tile):
                continue
            if lift.bank_blocks is not None and bank_blocks != lift.bank_blocks:
                continue
            tiled = Lift(lift.l, lift.m, (tx, area // tx), bank_blocks)
            placement = lift_placement(tiled, template.block_size, False)
            distinct, valid = 0, True
            for edges in template.rows:
                banks = [placement.bank(c) for _, c in edges]
                if max(banks.count(b) for b in set(banks)) > 2 or len(edges) > MAX_ROW_DEGREE:
                    valid = False
                    break
                distinct = max(distinct, len(set(banks)))
            if valid:
                per_group = min(NUM_CNP, NUM_BANKS // distinct)
                options.append(((-per_group, -bank_blocks, abs(tx - area // tx), tx), tiled))
    return [tiled for _, tiled in sorted(options, key=lambda o: o[0])]


def lift_placement(lift, size, odd):
    """Slots from the tile; odd rounds rotate the words of every layer by one."""
    tx, ty = lift.tile
    layer_words = lift.cells // (tx * ty)
    slots = []
    for column in range(size):
        block = column // lift.cells
        x, y = lift.cell(column)
        word = (x // tx) * (lift.m // ty) + y // ty
        if odd:
            word = (word + 1) % layer_words
        word += (block // lift.bank_blocks) * layer_words
        bank = (block % lift.bank_blocks) * (tx * ty) + (x % tx) * ty + y % ty
        slots.append(word * NUM_BANKS + bank)
    return Placement(slots)


def lift_conflicts(template, lift):
    """Shifts d such that the rows of c and c + d share a column in any round."""
    columns = [{c for _, c in edges} for edges in template.rows]
    shifts = {lift.cell(check) for check in range(lift.cells) if columns[0] & columns[check]}
    shifts.discard((0, 0))
    return shifts


def seed_groups(lift, banks, conflict, shift, size, rng, wanted=2, limit=20000):
    """Groups of rows on disjoint banks that share no column with their translates.

    A group must share no column with its own translates by one and two steps of
    the shift either way, and it takes one check per coset of the shift, so that
    its translates along the shift never meet.
    """
    coset_of = {}
    for check in range(lift.cells):
        if check not in coset_of:
            cell = lift.cell(check)
            orbit = [lift.index(lift.add(cell, lift.times(shift, k))) for k in range(lift.order(shift))]
            for member in orbit:
                coset_of[member] = min(orbit)

    # checks c and o may share a group unless c - o is a step less a conflict shift
    steps = [lift.times(shift, k) for k in (1, 2, -1, -2)]
    forbidden = {((s[0] - d[0]) % lift.l, (s[1] - d[1]) % lift.m) for s in steps for d in conflict}
    forbidden |= {((-x) % lift.l, (-y) % lift.m) for x, y in forbidden}
    clash = []
    for check in range(lift.cells):
        mask = 0
        for difference in forbidden:
            mask |= 1 << lift.move(check, difference)
        clash.append(mask)
    bank_mask = [sum(1 << b for b in row) for row in banks]

    covering = [[] for _ in range(NUM_BANKS)]
    for check in range(lift.cells):
        for bank in banks[check]:
            covering[bank].append(check)
    exact = size * len(banks[0]) == NUM_BANKS and all(len(b) == len(banks[0]) for b in banks)
    found, calls = [], [0]

    def extend(group, used, blocked, cosets):
        calls[0] += 1
        if calls[0] > limit or len(found) >= wanted:
            return
        if len(group) == size:
            found.append(list(group))
            return
        if exact:
            free = ~used & ((1 << NUM_BANKS) - 1)
            options = covering[(free & -free).bit_length() - 1]
        else:
            options = [c for c in range(lift.cells) if not group or c > group[-1]]
        for i in rng.permutation(len(options)):
            check = options[i]
            if bank_mask[check] & used or blocked >> check & 1 or coset_of[check] in cosets:
                continue
            group.append(check)
            extend(group, used | bank_mask[check], blocked | clash[check], cosets | {coset_of[check]})
            group.pop()

    extend([], 0, 0, set())
    return found, coset_of


def junction_cost(lift, last, first, conflict, gap, latency):
    """Stall cycles where one run of groups meets the next, a round's groups issuing gap cycles apart."""
    def meet(a, b):
        return any(((lift.cell(y)[0] - lift.cell(x)[0]) % lift.l,
                    (lift.cell(y)[1] - lift.cell(x)[1]) % lift.m) in conflict for x in a for y in b)

    near, far = max(0, latency + 1 - gap), max(0, latency + 1 - 2 * gap)
    cost = near if meet(last[-1], first[0]) else 0
    return cost + far * (meet(last[-2], first[0]) + meet(last[-1], first[1]))


def translate_runs(lift, conflict, group, shift, coset_of, gap, latency):
    """Runs of translates group + s + k * shift, each on cosets of its own, joined where they meet least."""
    order = lift.order(shift)

    def run_of(members, start, direction):
        return [[lift.move(check, lift.times(shift, start + direction * k)) for check in members]
                for k in range(order)]

    runs = [run_of(group, 0, 1)]
    covered = {coset_of[check] for check in group}
    offsets = [(x, 0) for x in range(lift.l)] + [(0, y) for y in range(1, lift.m)]
    while len(covered) < len(set(coset_of.values())):
        best = None
        for offset in offsets:
            moved = [lift.move(check, offset) for check in group]
            cosets = {coset_of[check] for check in moved}
            if cosets & covered or len(cosets) < len(group):
                continue
            for start in range(order):
                for direction in (1, -1):
                    run = run_of(moved, start, direction)
                    cost = junction_cost(lift, runs[-1], run, conflict, gap, latency)
                    if best is None or cost < best[0]:
                        best = (cost, run, cosets)
        if best is None:
            return None
        runs.append(best[1])
        covered |= best[2]
    return [members for run in runs for members in run]


def translate_groups(model, lift, rounds, phases, latency, parity_split, positions, seed, shifts=4):
    """Full groups as runs of translates, the run set that the hazard model issues fastest."""
    full = model.template(dem.position(dem.START_INTERIOR, dem.END_NOT_LAST))
    rng = np.random.default_rng(seed)
    even = lift_placement(lift, full.block_size, False)
    banks = [frozenset(even.bank(c) for _, c in edges) for edges in full.rows]
    size = min(NUM_CNP, NUM_BANKS // max(len(b) for b in banks))
    if lift.cells % size:
        return None
    conflict = lift_conflicts(full, lift)
    gap = 2 * max(1, math.ceil(rounds / phases))
    # long shifts first, so that a round issues few runs and few joins
    usable = [(x, y) for x in range(lift.l) for y in range(lift.m)
              if (x, y) != (0, 0) and (x, y) not in conflict and lift.times((x, y), 2) not in conflict
              and lift.order((x, y)) >= 3 and (lift.cells // lift.order((x, y))) % size == 0]
    usable.sort(key=lambda shift: -lift.order(shift))
    candidates = []
    for shift in usable:
        groups, coset_of = seed_groups(lift, banks, conflict, shift, size, rng)
        for group in groups:
            runs = translate_runs(lift, conflict, group, shift, coset_of, gap, latency)
            if runs is not None:
                candidates.append(runs)
        if len(candidates) >= 2 * shifts:
            break
    if not candidates:
        return None

    interior = dem.window_positions(rounds, False, False)

    def cycles(members):
        tset = grouped_set(model, lift, parity_split, positions, members, route=False)
        return hazard_report(tset, interior, phases, latency)[-1]["cycles"]

    return min(candidates, key=cycles)


def grouped_set(model, lift, parity_split, positions, members, route=True):
    full = model.template(dem.position(dem.START_INTERIOR, dem.END_NOT_LAST))
    even = lift_placement(lift, full.block_size, False)
    odd = lift_placement(lift, full.block_size, True) if parity_split else even
    return build_set(model, even, odd, parity_split, positions,
                     lambda template, own, prev: compile_groups(template, own, prev, members, route))


# TEMPLATE SETS AND POSITION MAPS

class TemplateSet:
    """Compiled templates of one context, deduplicated, with the position map."""

    def __init__(self, compiled, position_map, parity_split):
        self.compiled = compiled
        self.position_map = position_map  # position (+ 9 for odd rounds) -> template id
        self.parity_split = parity_split
        self.lift = None  # lift of the groups of translates
        self.placed_by = None  # lift whose tiles placed the columns, groups packed in general

    def template_of(self, index, pos):
        if self.parity_split and index % 2:
            return self.position_map[pos + dem.NUM_POSITIONS]
        return self.position_map[pos]


def signature(template, placement_own, placement_prev):
    rows = tuple(tuple(edges) for edges in template.rows)
    columns = (tuple(map(tuple, template.observables)), tuple(map(tuple, template.boundary)),
               tuple(map(tuple, template.mechanisms)))
    return (rows, columns, template.block_size, tuple(placement_own.slots), tuple(placement_prev.slots))


def compile_set(model, rounds, phases, latency, parity_split=True, positions=None, lift=None, seed=1,
                translates=True):
    """Compile every position the context can meet (all nine unless positions is given).

    With lift "find" or a Lift the compiler places columns by the lift's tiles
    and, with translates, packs full groups of translates. Where no lift holds,
    it falls back to the general placement, and where no full group of
    translates is found, to the general packing.
    """
    full = model.template(dem.position(dem.START_INTERIOR, dem.END_NOT_LAST))
    if positions is None:
        positions = range(dem.NUM_POSITIONS)
    interleave = max(1, math.ceil(rounds / phases))

    def general(template, own, prev):
        return compile_template(template, own, prev, interleave, latency)

    tilings = []
    if lift is not None:
        lifts = find_lifts(full) if lift == "find" else ([lift] if is_lift(full, lift) else [])
        tilings = [tiled for found in lifts for tiled in lift_tilings(full, found)[:2]]
    if translates:
        for tiled in tilings:
            members = translate_groups(model, tiled, rounds, phases, latency, parity_split, positions, seed)
            if members is not None:
                tset = grouped_set(model, tiled, parity_split, positions, members)
                tset.lift = tiled
                return tset
    if tilings:
        even = lift_placement(tilings[0], full.block_size, False)
        odd = lift_placement(tilings[0], full.block_size, True) if parity_split else even
        tset = build_set(model, even, odd, parity_split, positions, general)
        tset.placed_by = tilings[0]
        return tset

    measurement_start = getattr(model, "n", full.block_size)
    even = place(full)
    odd = place_odd(full, even, measurement_start) if parity_split else even
    return build_set(model, even, odd, parity_split, positions, general)


def build_set(model, even, odd, parity_split, positions, compile_one):
    compiled, index_of, position_map = [], {}, {}
    for parity in (0, 1) if parity_split else (0,):
        own, prev = (even, odd) if parity == 0 else (odd, even)
        for pos in positions:
            if parity and pos // 3 != dem.START_INTERIOR:
                position_map[pos + dem.NUM_POSITIONS] = position_map[pos]
                continue
            template = model.template(pos)
            key = signature(template, own, prev)
            if key not in index_of:
                index_of[key] = len(compiled)
                compiled.append(compile_one(template, own, prev))
            position_map[pos + parity * dem.NUM_POSITIONS] = index_of[key]
    # positions that the context never forms keep template 0
    for pos in range(2 * dem.NUM_POSITIONS):
        position_map.setdefault(pos, 0)
    return TemplateSet(compiled, position_map, parity_split)


# WINDOW ISSUE AND HAZARD REPORT

def window_templates(tset, positions):
    return [tset.compiled[tset.template_of(j, pos)] for j, pos in enumerate(positions)]


def block_bases(temps):
    bases = [0]
    for temp in temps:
        bases.append(bases[-1] + temp.words)
    return bases


def issue_order(group_counts, phases):
    order = []
    for p in range(phases):
        rounds = [j for j in range(len(group_counts)) if j % phases == p]
        g = 0
        while any(g < group_counts[j] for j in rounds):
            for j in rounds:
                if g < group_counts[j]:
                    order.append((p, j, g))
            g += 1
    return order


def record_slots(record, bases, j):
    return [(bases[j - offset] + word) * NUM_BANKS + bank for bank, (offset, word, _) in record.banks.items()]


def hazard_report(tset, positions, phases, latency, iterations=3):
    """Issue a window for a few iterations under the scoreboard rule and count stalls."""
    temps = window_templates(tset, positions)
    bases = block_bases(temps)
    groups = [list(t.groups()) for t in temps]
    order = issue_order([len(g) for g in groups], phases)

    write_at = {}
    reader = {}
    cycle = 0
    stats = []
    for iteration in range(iterations):
        start = cycle
        inside = seam = 0
        records = edges = 0
        for phase, j, g in order:
            group = groups[j][g]
            slots = [s for record in group for s in record_slots(record, bases, j)]
            ready = max([cycle] + [write_at.get(s, 0) for s in slots])
            if ready > cycle:
                blocking = max(slots, key=lambda s: write_at.get(s, 0))
                if reader[blocking] == (iteration, phase):
                    inside += ready - cycle
                else:
                    seam += ready - cycle
            cycle = ready
            for r, record in enumerate(group):
                for s in record_slots(record, bases, j):
                    write_at[s] = cycle + r + latency
                    reader[s] = (iteration, phase)
                records += 1
                edges += len(record.banks)
            cycle += len(group)
        stats.append({"cycles": cycle - start, "records": records, "edges": edges,
                      "inside": inside, "seam": seam})
    return stats


def reuse_violations(tset, positions, phases, latency):
    """Reads of one column closer than the latency in the stall-free issue order, inside phases."""
    temps = window_templates(tset, positions)
    bases = block_bases(temps)
    groups = [list(t.groups()) for t in temps]
    order = issue_order([len(g) for g in groups], phases)
    cycle = 0
    last = {}
    violations = []
    for phase, j, g in order:
        for r, record in enumerate(groups[j][g]):
            for s in record_slots(record, bases, j):
                if s in last and last[s][1] == phase and cycle + r - last[s][0] < latency:
                    violations.append((s, cycle + r - last[s][0]))
                last[s] = (cycle + r, phase)
        cycle += len(groups[j][g])
    return violations


def summary(tset, positions, phases, latency):
    stats = hazard_report(tset, positions, phases, latency)[-1]
    temps = window_templates(tset, positions)
    lanes = NUM_BANKS * stats["records"]
    return {
        "rounds": len(positions),
        "templates": len(tset.compiled),
        "records_total": sum(len(t.records) for t in tset.compiled),
        "records_per_iteration": stats["records"],
        "edges_per_iteration": stats["edges"],
        "lane_fill": stats["edges"] / lanes if lanes else 0.0,
        "cycles_per_iteration": stats["cycles"],
        "stalls_inside_phases": stats["inside"],
        "stalls_at_seams": stats["seam"],
        "reuse_violations": len(reuse_violations(tset, positions, phases, latency)),
        "window_words": sum(t.words for t in temps),
        "window_cs_words": sum(t.cs_words for t in temps),
        "window_rows": sum(t.rows for t in temps),
    }
