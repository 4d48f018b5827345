#!/usr/bin/env python3
import argparse
import itertools
import shutil
import sys
from pathlib import Path

import numpy as np

import compiler
import dem
import make_cases
import noise
import tables

SCRIPT = "dv/gen/perf_cases.py"

# BUILD CAPACITIES
FULL_BUILD = {"contexts": 8, "slot_words": 160, "cs_words": 512, "records": 768, "templates": 16,
              "mech_entries": 32768, "obs_entries": 4096, "bnd_entries": 4096, "rows": 4096}

CASES = [
    {"name": "full_size", "l": 16, "m": 32, "terms_seed": 5, "W": 8, "C": 4, "P": 2, "contexts": 2,
     "experiments": [24, 23], "parity_split": True, "packing": "translates", "idle_scale": 2.5, "seed": 1101,
     "build": FULL_BUILD, "observables": 8,
     "about": "Full-size graph: windows of 8 rounds of 512 detectors and 2,048 columns (16,384 columns, "
              "4,096 detectors), rows of 24 and 32 edges, columns of degree 8. Every group is full (eight "
              "rows in two records) and odd rounds have their own templates: five templates of 128 records, "
              "640 of the pool's 768."},
    {"name": "full_size_tiles", "l": 16, "m": 32, "terms_seed": 5, "W": 8, "C": 4, "P": 2, "contexts": 1,
     "experiments": [24, 23], "parity_split": True, "packing": "translates", "idle_scale": 2.5, "seed": 1103,
     "build": FULL_BUILD, "observables": 8,
     "about": "The full-size graph packed as full_size, from one context."},
    {"name": "cols2048", "l": 8, "m": 16, "terms_seed": 7, "W": 4, "C": 2, "P": 2, "contexts": 4,
     "experiments": [18], "parity_split": False, "idle_scale": 0.25, "seed": 1202,
     "build": make_cases.TEST_BUILD, "observables": 6,
     "about": "2,048-column windows (4 rounds of 128 detectors and 512 columns) from four contexts, "
              "8 windows each, with schedule priors and noise light enough that most windows converge "
              "in one or two iterations."},
    {"name": "cols2048_one", "l": 8, "m": 16, "terms_seed": 7, "W": 4, "C": 2, "P": 2, "contexts": 1,
     "experiments": [34], "parity_split": False, "idle_scale": 1.0, "seed": 1203,
     "build": make_cases.TEST_BUILD, "observables": 6,
     "about": "The 2,048-column graph of cols2048 on one context, 16 windows back to back, with noise "
              "heavy enough that windows take several iterations, so that each window's priors and "
              "detectors must be ready when the decode before it ends."},
]


# GF(2)

def row_reduce(matrix):
    """Reduced row echelon form over GF(2) and its pivot columns."""
    rows = matrix.astype(bool).copy()
    pivots = []
    r = 0
    for c in range(rows.shape[1]):
        hits = np.flatnonzero(rows[r:, c])
        if len(hits) == 0:
            continue
        p = r + hits[0]
        rows[[r, p]] = rows[[p, r]]
        others = np.flatnonzero(rows[:, c])
        others = others[others != r]
        rows[others] ^= rows[r]
        pivots.append(c)
        r += 1
        if r == rows.shape[0]:
            break
    return rows[:r], pivots


def null_space(matrix):
    reduced, pivots = row_reduce(matrix)
    free = [c for c in range(matrix.shape[1]) if c not in set(pivots)]
    basis = np.zeros((len(free), matrix.shape[1]), dtype=bool)
    for i, f in enumerate(free):
        basis[i, f] = True
        for r, p in enumerate(pivots):
            if reduced[r, f]:
                basis[i, p] = True
    return basis


def rank(matrix):
    return len(row_reduce(matrix)[1])


# CODE

class LiftedBicycle:
    """Bivariate-bicycle code on Z_l x Z_m with weight-8 polynomials A and B.

    A's terms map to distinct y residues mod 8 with x a multiple of 8, and B's to
    distinct x residues mod 8 with y a multiple of 8. With bank (x mod 8, y mod 8)
    every check then meets 16 distinct banks, eight on the left half and eight on
    the right, and the checks fall into groups of eight that cover all 128 banks.
    """

    def __init__(self, l, m, seed, observables):
        self.l, self.m = l, m
        self.cells = l * m
        self.n = 2 * self.cells
        rng = np.random.default_rng(seed)
        order_a, order_b = rng.permutation(8), rng.permutation(8)
        self.a_terms = [(8 * int(rng.integers(0, l // 8)), int(order_a[k]) + 8 * int(rng.integers(0, m // 8)))
                        for k in range(8)]
        self.b_terms = [(int(order_b[k]) + 8 * int(rng.integers(0, l // 8)), 8 * int(rng.integers(0, m // 8)))
                        for k in range(8)]
        self.name = f"bivariate bicycle l={l} m={m}"

        # support of check c: left qubits c + a_k, right qubits c + b_k, k in schedule order
        self.support = []
        for c in range(self.cells):
            x, y = divmod(c, m)
            left = [((x + p) % l) * m + (y + q) % m for p, q in self.a_terms]
            right = [self.cells + ((x + p) % l) * m + (y + q) % m for p, q in self.b_terms]
            self.support.append([qubit for pair in zip(left, right) for qubit in pair])
        self.hx = np.zeros((self.cells, self.n), dtype=np.uint8)
        for c, qubits in enumerate(self.support):
            self.hx[c, qubits] = 1
        half_a, half_b = self.hx[:, :self.cells], self.hx[:, self.cells:]
        self.hz = np.hstack([half_b.T, half_a.T])
        if np.any((self.hx.astype(int) @ self.hz.T.astype(int)) % 2):
            raise RuntimeError("Hx Hz^T is not zero")
        if set(self.hx.sum(axis=1)) != {16} or set(self.hx.sum(axis=0)) != {8}:
            raise RuntimeError("terms cancel: rows of 16 and columns of 8 expected")
        self.k = self.n - rank(self.hx) - rank(self.hz)

        # X logicals: kernel of Hz outside the row space of Hx
        span = [row for row in self.hx.astype(bool)]
        chosen = []
        base = rank(self.hx)
        for vector in null_space(self.hz):
            if len(chosen) == observables:
                break
            if rank(np.array(span + chosen + [vector])) == base + len(chosen) + 1:
                chosen.append(vector)
        self.lx = np.array(chosen, dtype=np.uint8)

    def bank(self, qubit):
        cell = qubit % self.cells
        x, y = divmod(cell, self.m)
        return 64 * (qubit >= self.cells) + 8 * (x % 8) + y % 8

    def kernel_word(self, qubit):
        x, y = divmod(qubit % self.cells, self.m)
        return (x // 8) * (self.m // 8) + y // 8

    def words(self):
        return self.cells // 64


# DETECTOR ERROR MODEL

class MidRoundDem(dem.PhenomenologicalDem):
    """Z errors before each round and in the middle of its check schedule, readout without error.

    A check meets its qubits one per time step (a_k at step 2k, b_k at 2k+1). An
    error before round j flips every check of its qubit in round j. An error in
    the middle of round j flips the checks that meet the qubit later in round j
    and those that met it earlier in round j+1. The final round has no middle
    errors. Every column has degree 8 inside a window, and a row has 32 edges, or
    24 in the first round of a window and in the final round of an experiment.
    """

    def __init__(self, code, slots=noise.NUM_SLOTS):
        self.code = code
        self.h = code.hx
        self.obs = code.lx
        self.checks, self.n = self.h.shape
        self.meas_errors = True
        self.heating = True
        self.slots = slots
        self.cache = {}
        self.obs_of = [list(np.flatnonzero(self.obs[:, q])) for q in range(self.n)]
        self.early_of = [[] for _ in range(self.n)]
        for check, qubits in enumerate(code.support):
            for step, qubit in enumerate(qubits):
                if step < 8:
                    self.early_of[qubit].append(check)

    def block_size(self, end):
        return self.n if end == dem.END_EXP else 2 * self.n

    def template(self, pos):
        if pos not in self.cache:
            self.cache[pos] = self.build_template(pos)
        return self.cache[pos]

    def build_template(self, pos):
        start, end = divmod(pos, 3)
        own_mid = end != dem.END_EXP
        prev_mid = start == dem.START_INTERIOR
        rows = []
        for qubits in self.code.support:
            row = [(0, q) for q in qubits]
            for step, q in enumerate(qubits):
                if step >= 8 and own_mid:
                    row.append((0, self.n + q))
                if step < 8 and prev_mid:
                    row.append((1, self.n + q))
            rows.append(row)
        size = self.block_size(end)
        observables, boundary, mechanisms, kinds = [], [], [], []
        for column in range(size):
            q = column % self.n
            observables.append(list(self.obs_of[q]))
            if column < self.n:
                boundary.append([])
                mechanisms.append([(dem.MECH_IDLE, q % self.slots)])
                kinds.append("data")
            else:
                boundary.append([(1, check) for check in self.early_of[q]])
                mechanisms.append([(dem.MECH_TRANSPORT, q % self.slots)])
                kinds.append("mid")
        return dem.Template(pos, rows, size, observables, boundary, mechanisms, kinds)


# PLACEMENT AND TEMPLATES

def placement(code, odd):
    """Both columns of a qubit on its bank; odd rounds rotate the words of each half by one."""
    words = code.words()
    slots = []
    for column in range(2 * code.n):
        q = column % code.n
        word = code.kernel_word(q)
        if odd:
            word = (word + 1) % words
        if column >= code.n:
            word += words
        slots.append(word * compiler.NUM_BANKS + code.bank(q))
    return compiler.Placement(slots)


def shift_sum(a, b, code):
    return ((a[0] + b[0]) % code.l, (a[1] + b[1]) % code.m)


def shift_times(shift, k, code):
    return ((shift[0] * k) % code.l, (shift[1] * k) % code.m)


def conflict_shifts(code):
    """Shifts d such that checks c and c + d share a qubit: differences of two terms of A or of B."""
    shifts = set()
    for terms in (code.a_terms, code.b_terms):
        for (x1, y1), (x2, y2) in itertools.permutations(terms, 2):
            shifts.add(((x1 - x2) % code.l, (y1 - y2) % code.m))
    shifts.discard((0, 0))
    return shifts


def seed_groups(code, conflict, shift, rng, wanted=2, limit=20000):
    """Groups of eight checks on disjoint banks that share no qubit with their translates.

    A group takes one check per residue x mod 8 with distinct y mod 8, so its rows
    cover the 128 banks. It must share no qubit with its own translates by one and
    two steps of the shift either way, and it takes one check per coset of the
    shift, so that its translates along the shift never meet.
    """
    steps = [shift_times(shift, k, code) for k in (1, 2, -1, -2)]
    inverse = pow(shift[1], -1, code.m)

    def coset(check):
        return (check[0] - shift[0] * (check[1] * inverse % code.m)) % code.l

    def fits(check, group):
        for other in group + [check]:
            for step in steps:
                moved = shift_sum(other, step, code)
                if ((moved[0] - check[0]) % code.l, (moved[1] - check[1]) % code.m) in conflict:
                    return False
        return True

    found, calls = [], [0]

    def extend(group, residues, cosets):
        calls[0] += 1
        if calls[0] > limit or len(found) >= wanted:
            return
        u = len(group)
        if u == 8:
            found.append(list(group))
            return
        options = [(u + 8 * hx, v + 8 * hy) for v in range(8) if v not in residues
                   for hx in range(code.l // 8) for hy in range(code.m // 8)]
        for i in rng.permutation(len(options)):
            check = options[i]
            if coset(check) in cosets or not fits(check, group):
                continue
            group.append(check)
            extend(group, residues | {check[1] % 8}, cosets | {coset(check)})
            group.pop()

    extend([], set(), set())
    return found, coset


def junction_cost(last, first, conflict, code, gap, latency):
    """Stall cycles where one run of groups meets the next, a round's groups issuing gap cycles apart."""
    def meet(a, b):
        return any(((y[0] - x[0]) % code.l, (y[1] - x[1]) % code.m) in conflict for x in a for y in b)

    near, far = max(0, latency + 1 - gap), max(0, latency + 1 - 2 * gap)
    cost = near if meet(last[-1], first[0]) else 0
    return cost + far * (meet(last[-2], first[0]) + meet(last[-1], first[1]))


def translate_runs(code, conflict, group, shift, coset, gap, latency):
    """Runs of translates group + s + k * shift, each on cosets of its own, joined where they meet least."""
    order = [k for k in range(1, code.m + 1) if shift_times(shift, k, code) == (0, 0)][0]
    runs = [[[shift_sum(check, shift_times(shift, k, code), code) for check in group] for k in range(order)]]
    covered = {coset(check) for check in group}
    while len(covered) < code.l:
        best = None
        for offset in range(code.l):
            moved = [shift_sum(check, (offset, 0), code) for check in group]
            cosets = {coset(check) for check in moved}
            if cosets & covered or len(cosets) < len(group):
                continue
            for start in range(order):
                for direction in (1, -1):
                    run = [[shift_sum(check, shift_times(shift, start + direction * k, code), code)
                            for check in moved] for k in range(order)]
                    cost = junction_cost(runs[-1], run, conflict, code, gap, latency)
                    if best is None or cost < best[0]:
                        best = (cost, run, cosets)
        if best is None:
            raise RuntimeError("the translates of the group do not cover the checks")
        runs.append(best[1])
        covered |= best[2]
    return [[x * code.m + y for x, y in members] for run in runs for members in run]


def translate_groups(model, code, width, phases, positions, rng, shifts=4):
    """Full groups as runs of translates, the run set that the hazard model issues fastest."""
    conflict = conflict_shifts(code)
    latency = compiler.pipeline_latency()
    gap = 2 * max(1, -(-width // phases))
    interior = dem.window_positions(width, False, False)
    candidates = []
    for x in range(code.l):
        for y in range(1, code.m, 2):
            shift = (x, y)
            if shift in conflict or shift_times(shift, 2, code) in conflict:
                continue
            groups, coset = seed_groups(code, conflict, shift, rng)
            candidates += [translate_runs(code, conflict, group, shift, coset, gap, latency) for group in groups]
            if len(candidates) >= 2 * shifts:
                break
        if len(candidates) >= 2 * shifts:
            break
    if not candidates:
        raise RuntimeError("no group shares no qubit with its translates")

    def cycles(order):
        tset = compile_templates(model, code, width, phases, True, positions, "translates", order, route=False)
        return compiler.hazard_report(tset, interior, phases, latency)[-1]["cycles"]

    return min(candidates, key=cycles)


def compile_templates(model, code, width, phases, parity_split, positions, packing="compiler", groups=None,
                      route=True):
    latency = compiler.pipeline_latency()
    interleave = max(1, -(-width // phases))
    even = placement(code, False)
    odd = placement(code, True) if parity_split else even
    compiled, index_of, position_map = [], {}, {}
    for parity in (0, 1) if parity_split else (0,):
        own, prev = (even, odd) if parity == 0 else (odd, even)
        for pos in positions:
            if parity and pos // 3 != dem.START_INTERIOR:
                continue
            template = model.template(pos)
            key = compiler.signature(template, own, prev)
            if key not in index_of:
                index_of[key] = len(compiled)
                if packing == "translates":
                    compiled.append(compiler.compile_groups(template, own, prev, groups, route))
                else:
                    compiled.append(compiler.compile_template(template, own, prev, interleave, latency))
            position_map[pos + parity * dem.NUM_POSITIONS] = index_of[key]
    for pos in range(dem.NUM_POSITIONS):
        if parity_split and pos // 3 != dem.START_INTERIOR and pos in position_map:
            position_map[pos + dem.NUM_POSITIONS] = position_map[pos]
    # positions that the case never forms keep template 0
    for pos in range(2 * dem.NUM_POSITIONS):
        position_map.setdefault(pos, 0)
    return compiler.TemplateSet(compiled, position_map, parity_split)


# SAMPLING

class Shot:
    def __init__(self, flips, measurements, detectors, observables):
        self.flips = flips
        self.measurements = measurements
        self.detectors = detectors
        self.observables = observables


def round_probs(model, pos, idle, transport):
    template = model.template(pos)
    return noise.column_probs(template, idle, transport)


def sample(model, positions, probs, rng):
    flips = [(rng.random(len(p)) < p).astype(np.uint8) for p in probs]
    detectors = []
    for j, pos in enumerate(positions):
        template = model.template(pos)
        bits = np.zeros(model.checks, dtype=np.uint8)
        for check, row in enumerate(template.rows):
            parity = 0
            for offset, column in row:
                parity ^= int(flips[j - offset][column])
            bits[check] = parity
        detectors.append(bits)
    measurements = np.bitwise_xor.accumulate(np.array(detectors), axis=0)
    observables = np.zeros(model.obs.shape[0], dtype=np.uint8)
    for block in flips:
        for column in np.flatnonzero(block):
            for o in model.obs_of[column % model.n]:
                observables[o] ^= 1
    return Shot(flips, measurements, np.array(detectors), observables)


# CASE

def generate(case, root):
    seed = case["seed"]
    rng = np.random.default_rng(seed)
    code = LiftedBicycle(case["l"], case["m"], case["terms_seed"], case["observables"])
    model = MidRoundDem(code)
    width, commit, phases, contexts = case["W"], case["C"], case["P"], case["contexts"]
    latency = compiler.pipeline_latency()

    ion_slots = min(code.n, noise.NUM_SLOTS)
    idle, transport = noise.synthetic_schedules(make_cases.NUM_SCHEDULES, seed + 1, ion_slots)
    idle = np.clip(np.rint(idle * case["idle_scale"]), 0, noise.MAX_IDLE).astype(np.int64)

    shapes = set()
    for rounds in case["experiments"]:
        for start, count, _, last in make_cases.windows_of(rounds, width, commit):
            shapes.add((count, start == 0, last))
    positions = sorted({pos for count, first, last in shapes
                        for pos in dem.window_positions(count, first, last)})
    packing = case.get("packing", "compiler")
    groups = None
    if packing == "translates":
        groups = translate_groups(model, code, width, phases, positions, np.random.default_rng(seed + 2))
    tset = compile_templates(model, code, width, phases, case["parity_split"], positions, packing, groups)

    images = tables.template_images(tset, tables.Images())
    tables.schedule_images(idle, transport, ion_slots, images)
    values, slopes = noise.pwl_table()
    tables.pwl_images(values, slopes, images)
    heat = noise.heat_table()
    tables.heat_images(heat, images)
    gammas = [np.zeros(compiler.NUM_BANKS, dtype=int)]
    gammas += [rng.integers(make_cases.GAMMA_RANGE[0], make_cases.GAMMA_RANGE[1] + 1, size=compiler.NUM_BANKS)
               for _ in range(make_cases.RELAY_LEGS)]
    tables.leg_images(gammas, [make_cases.ITER_LIMIT] + [make_cases.RELAY_ITER_LIMIT] * make_cases.RELAY_LEGS,
                      images)

    for count, first, last in sorted(shapes):
        window = dem.window_positions(count, first, last)
        got, _ = tables.window_graph(images, tset.position_map, window, tset.parity_split)
        expected, _ = tables.expected_window_graph(model, tset, window)
        if got != expected:
            raise RuntimeError(f"{case['name']}: table images do not rebuild the window graph")
        check_limits(case, tset, window, images)

    streams = [[] for _ in range(contexts)]
    truth_lines, window_lines = [], []
    for ctx in range(contexts):
        sequence = 0
        for number, rounds in enumerate(case["experiments"]):
            schedule_ids = noise.round_schedule_ids(rounds, make_cases.NUM_SCHEDULES, seed + 10 * ctx + number)
            experiment = dem.window_positions(rounds, True, True)
            probs = [round_probs(model, pos, idle[schedule_ids[r]], transport[schedule_ids[r]])
                     for r, pos in enumerate(experiment)]
            shot = sample(model, experiment, probs, rng)
            for r in range(rounds):
                streams[ctx].append(make_cases.round_packet(ctx, r, schedule_ids[r], r == 0, r == rounds - 1,
                                                            shot.measurements[r]))
            make_cases.replay_windows(case["name"], images, tset, shot, rounds, width, commit, model.checks)
            for start, count, committed, last in make_cases.windows_of(rounds, width, commit):
                window_lines.append(f"{ctx} {sequence} {number} {start} {count} {committed} {int(last)}")
                sequence += 1
                flips = np.zeros(model.obs.shape[0], dtype=np.uint8)
                for r in range(start, start + committed):
                    for column in np.flatnonzero(shot.flips[r]):
                        for o in model.obs_of[column % model.n]:
                            flips[o] ^= 1
                truth_lines.append(f"{ctx} {start} {make_cases.as_hex(flips, 64)}")

    folder = root / case["name"]
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)

    stream = []
    while any(streams):
        for queue in streams:
            if queue:
                stream.extend(f"B {last} {data:016x}" for data, last in queue.pop(0))
    stream.append("Q")
    settings = dict(case, priors="schedule")
    make_cases.write_plain(folder / "stream.txt", stream)
    make_cases.write_plain(folder / "config.txt",
                           make_cases.register_writes(settings, tset, model.checks, contexts))
    make_cases.write_plain(folder / "tables.txt", [f"{table:x} {entry:x} {word:x} {data:08x}"
                                                   for table, entries in images.entries.items()
                                                   for entry, words in enumerate(entries)
                                                   for word, data in enumerate(words)])
    make_cases.write_plain(folder / "truth.txt", truth_lines)

    mark = f"# generated by {SCRIPT}; do not edit"
    make_cases.write_plain(folder / "windows.txt",
                           [mark, "# ctx win_seq experiment first_round rounds commit exp_last"] + window_lines)

    interior = dem.window_positions(width, False, False)
    summary = compiler.summary(tset, interior, phases, latency)
    report = compiler.hazard_report(tset, interior, phases, latency)
    lines = [mark, "", case["about"], "",
             f"code {code.name}, n = {code.n}, k = {code.k}, checks {code.hx.shape[0]} of weight 16, "
             f"qubit degree 8",
             f"A = {terms_text(code.a_terms)}, B = {terms_text(code.b_terms)}",
             f"{code.lx.shape[0]} of the X logicals as observables",
             f"detector error model: errors before each round and in the middle of its schedule, "
             f"M = {model.checks}, W = {width}, C = {commit}, P = {phases}",
             f"contexts {contexts}, experiments of {', '.join(map(str, case['experiments']))} rounds, "
             f"seed {seed}, schedule priors with idle ticks scaled by {case['idle_scale']}",
             f"templates {len(tset.compiled)} of {', '.join(str(len(t.records)) for t in tset.compiled)} records",
             "",
             "Compiler report for an interior window of W rounds, per iteration:"]
    lines += [f"  {key} {value:.3f}" if isinstance(value, float) else f"  {key} {value}"
              for key, value in summary.items()]
    lines += ["", "Hazard report by iteration (cycles, records, edges, stalls inside phases, stalls at seams):"]
    lines += [f"  {i} {s['cycles']} {s['records']} {s['edges']} {s['inside']} {s['seam']}"
              for i, s in enumerate(report)]
    make_cases.write_plain(folder / "case.txt", lines)
    return summary


def terms_text(terms):
    return " + ".join(f"x^{p} y^{q}" for p, q in terms)


def check_limits(case, tset, positions, images):
    build = case["build"]
    temps = compiler.window_templates(tset, positions)
    used = {
        "slot words": (sum(t.words for t in temps), build["slot_words"]),
        "check-state words": (sum(t.cs_words for t in temps), build["cs_words"]),
        "rows": (sum(t.rows for t in temps), build["rows"]),
        "records": (len(images.entries[tables.GRAPH]), build["records"]),
        "templates": (len(images.entries[tables.TMPL_DIR]), build["templates"]),
        "mechanism entries": (len(images.entries[tables.MECH]), build["mech_entries"]),
        "observable entries": (len(images.entries[tables.OBS]), build["obs_entries"]),
        "boundary entries": (len(images.entries[tables.BND]), build["bnd_entries"]),
        "contexts": (case["contexts"], build["contexts"]),
    }
    for what, (value, limit) in used.items():
        if value > limit:
            raise RuntimeError(f"{case['name']}: {value} {what} exceed the build's {limit}")


def main():
    parser = argparse.ArgumentParser(description="Write the throughput cases from fixed seeds.")
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--only", nargs="*", help="case names")
    args = parser.parse_args()
    for case in CASES:
        if args.only and case["name"] not in args.only:
            continue
        summary = generate(case, args.out)
        print(f"{case['name']}: {summary['records_per_iteration']} records, "
              f"{summary['cycles_per_iteration']} cycles per iteration, "
              f"{summary['stalls_inside_phases']} + {summary['stalls_at_seams']} stall cycles, "
              f"lane fill {summary['lane_fill']:.3f}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
