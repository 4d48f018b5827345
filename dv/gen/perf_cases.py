#!/usr/bin/env python3
import argparse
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
FULL_BUILD = make_cases.FULL_BUILD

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
    {"name": "full_size_osd", "l": 16, "m": 32, "terms_seed": 5, "W": 8, "C": 4, "P": 2, "contexts": 1,
     "experiments": [24, 23, 24, 23], "parity_split": True, "packing": "translates", "idle_scale": 4.0,
     "seed": 1105, "build": FULL_BUILD, "observables": 8, "iter_limit": 6,
     "about": "The full-size graph packed as full_size, from one context, 20 windows with idle ticks scaled by "
              "4.0 and leg 0 stopped after six iterations, so that BP leaves about a third of the windows "
              "unconverged for the post-processor."},
    {"name": "relay_full", "l": 16, "m": 32, "terms_seed": 5, "W": 8, "C": 4, "P": 2, "contexts": 1,
     "experiments": [16], "parity_split": True, "packing": "translates", "idle_scale": 2.5, "seed": 1104,
     "build": FULL_BUILD, "observables": 8, "relay": True, "iter_limit": 3,
     "about": "The full-size graph packed as full_size, from one context, with the relay controller on. "
              "Leg 0 stops after three iterations, so part of the windows run relay legs."},
    {"name": "cols2048", "l": 8, "m": 16, "terms_seed": 7, "W": 4, "C": 2, "P": 2, "contexts": 4,
     "experiments": [18], "parity_split": False, "packing": "lift", "idle_scale": 0.25, "seed": 1202,
     "build": make_cases.TEST_BUILD, "observables": 6,
     "about": "2,048-column windows (4 rounds of 128 detectors and 512 columns) from four contexts, "
              "8 windows each, with schedule priors and noise light enough that most windows converge "
              "in one or two iterations."},
    {"name": "cols2048_one", "l": 8, "m": 16, "terms_seed": 7, "W": 4, "C": 2, "P": 2, "contexts": 1,
     "experiments": [34], "parity_split": False, "packing": "lift", "idle_scale": 1.0, "seed": 1203,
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
    packing = case.get("packing")
    tset = compiler.compile_set(model, width, phases, latency, case["parity_split"], positions,
                                "find" if packing else None, seed + 2, translates=packing == "translates")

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
    mark = f"# generated by {SCRIPT}; do not edit"
    make_cases.write_plain(folder / "stream.txt", [mark] + stream)
    make_cases.write_plain(folder / "config.txt",
                           [mark] + make_cases.register_writes(settings, tset, model.checks, contexts))
    make_cases.write_plain(folder / "tables.txt", [mark] + [f"{table:x} {entry:x} {word:x} {data:08x}"
                                                            for table, entries in images.entries.items()
                                                            for entry, words in enumerate(entries)
                                                            for word, data in enumerate(words)])
    make_cases.write_plain(folder / "truth.txt", [mark] + truth_lines)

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
    make_cases.write_plain(folder / "README.rst", readme(case, tset, summary, report))
    return summary


def readme(case, tset, summary, report, script=SCRIPT):
    """The case's description with the compiler's packing and stall report, in reStructuredText."""
    title = case["name"]
    if tset.lift is not None:
        packing = (f"The compiler found the rows to be translates on Z_{tset.lift.l} x Z_{tset.lift.m}, "
                   f"placed columns by tiles of {tset.lift.tile[0]} x {tset.lift.tile[1]} cells on "
                   f"{tset.lift.bank_blocks} bank blocks, and packed full groups of translates.")
    elif tset.placed_by is not None:
        packing = (f"The compiler found the rows to be translates on Z_{tset.placed_by.l} x Z_{tset.placed_by.m}, "
                   f"placed columns by tiles of {tset.placed_by.tile[0]} x {tset.placed_by.tile[1]} cells on "
                   f"{tset.placed_by.bank_blocks} bank blocks, and packed the rows with its general packing.")
    else:
        packing = "The compiler placed and packed the rows with its general placement and packing."
    lines = [f".. generated by {script}; do not edit", "", title, "=" * len(title), "", case["about"], "",
             packing, "",
             ".. list-table:: Templates", "   :header-rows: 1", "",
             "   * - Template", "     - Records", "     - Groups", "     - Rows"]
    for number, compiled in enumerate(tset.compiled):
        lines += [f"   * - {number}", f"     - {len(compiled.records)}", f"     - {len(compiled.group_sizes)}",
                  f"     - {compiled.rows}"]
    lines += ["", f"The templates hold {sum(len(t.records) for t in tset.compiled)} records in all.", "",
              ".. list-table:: Compiler report for an interior window, per iteration", "   :header-rows: 1", "",
              "   * - Figure", "     - Value"]
    for key, value in summary.items():
        lines += [f"   * - {key}", f"     - {value:.3f}" if isinstance(value, float) else f"     - {value}"]
    lines += ["", ".. list-table:: Stall report by iteration", "   :header-rows: 1", "",
              "   * - Iteration", "     - Cycles", "     - Records", "     - Edges", "     - Stalls inside phases",
              "     - Stalls at seams"]
    for number, stats in enumerate(report):
        lines += [f"   * - {number}", f"     - {stats['cycles']}", f"     - {stats['records']}",
                  f"     - {stats['edges']}", f"     - {stats['inside']}", f"     - {stats['seam']}"]
    return lines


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
