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
    offset 1 conflicts with own columns at the same bank.
    """
    size = template.block_size
    words = math.ceil(size / NUM_BANKS)
    neighbours = [set() for _ in range(size)]
    for row in template.rows:
        columns = [c for _, c in row]
        for a in columns:
            for b in columns:
                if a != b:
                    neighbours[a].add(b)
    degree = [len(n) for n in neighbours]
    order = sorted(range(size), key=lambda c: (-degree[c], c))
    load = [0] * NUM_BANKS
    bank_of = [None] * size
    for column in order:
        taken = [0] * NUM_BANKS
        for other in neighbours[column]:
            if bank_of[other] is not None:
                taken[bank_of[other]] += 1
        best = min((b for b in range(NUM_BANKS) if load[b] < words),
                   key=lambda b: (taken[b], load[b], b))
        bank_of[column] = best
        load[best] += 1

    identity = Placement(range(size))
    greedy = Placement(stack_words(bank_of))
    return greedy if conflicts(template, greedy, greedy) < conflicts(template, identity, identity) else identity


def stack_words(bank_of):
    fill = [0] * NUM_BANKS
    slots = []
    for bank in bank_of:
        slots.append(fill[bank] * NUM_BANKS + bank)
        fill[bank] += 1
    return slots


def place_odd(template, even, start):
    """Odd-round placement: data columns stay, measurement columns avoid every bank they meet."""
    size = template.block_size
    slots = list(even.slots)
    used = set(slots[:start])
    words = math.ceil(size / NUM_BANKS)
    for column in range(start, size):
        avoid = set()
        for row in template.rows:
            edges = set(row)
            if (0, column) in edges or (1, column) in edges:
                for offset, other in row:
                    if other < start:
                        avoid.add(even.bank(other))
                    elif (offset, other) != (0, column):
                        avoid.add(even.bank(other))
        free = [w * NUM_BANKS + b for w in range(words) for b in range(NUM_BANKS)
                if w * NUM_BANKS + b not in used]
        slot = min(free, key=lambda s: (s % NUM_BANKS in avoid, s))
        slots[column] = slot
        used.add(slot)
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


# TEMPLATE SETS AND POSITION MAPS

class TemplateSet:
    """Compiled templates of one context, deduplicated, with the position map."""

    def __init__(self, compiled, position_map, parity_split):
        self.compiled = compiled
        self.position_map = position_map  # position (+ 9 for odd rounds) -> template id
        self.parity_split = parity_split

    def template_of(self, index, pos):
        if self.parity_split and index % 2:
            return self.position_map[pos + dem.NUM_POSITIONS]
        return self.position_map[pos]


def signature(template, placement_own, placement_prev):
    rows = tuple(tuple(edges) for edges in template.rows)
    columns = (tuple(map(tuple, template.observables)), tuple(map(tuple, template.boundary)),
               tuple(map(tuple, template.mechanisms)))
    return (rows, columns, template.block_size, tuple(placement_own.slots), tuple(placement_prev.slots))


def compile_set(model, rounds, phases, latency, parity_split=True, positions=None):
    """Compile every position the context can meet (all nine unless positions is given)."""
    full = model.template(dem.position(dem.START_INTERIOR, dem.END_NOT_LAST))
    measurement_start = getattr(model, "n", full.block_size)
    even = place(full)
    odd = place_odd(full, even, measurement_start) if parity_split else even
    interleave = max(1, math.ceil(rounds / phases))

    if positions is None:
        positions = range(dem.NUM_POSITIONS)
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
                compiled.append(compile_template(template, own, prev, interleave, latency))
            position_map[pos + parity * dem.NUM_POSITIONS] = index_of[key]
    for pos in range(dem.NUM_POSITIONS * (2 if parity_split else 1)):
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
