#!/usr/bin/env python3
import argparse
import shutil
import sys
from pathlib import Path

import numpy as np

import codes
import compiler
import dem
import noise
import tables

SCRIPT = "dv/gen/make_cases.py"
OUT = Path(__file__).resolve().parents[1] / "tests" / "cases"

# REGISTER DEFAULTS
ALPHA = 12  # 0.75 with 4 fraction bits
BETA = 0
ITER_LIMIT = 16
RELAY_LEGS = 4
RELAY_SOLUTIONS = 1
RELAY_ITER_LIMIT = 12
GAMMA_RANGE = (-8, 16)  # memory weights of relay legs, 5 fraction bits
NUM_SCHEDULES = 6
BUDGET = 20000

# TEST BUILD CAPACITIES
TEST_BUILD = {"contexts": 4, "slot_words": 24, "cs_words": 64, "records": 128, "templates": 16,
              "mech_entries": 4096, "obs_entries": 1024, "bnd_entries": 1024, "rows": 512}
FULL_BUILD = {"contexts": 8, "slot_words": 160, "cs_words": 512, "records": 768, "templates": 16,
              "mech_entries": 32768, "obs_entries": 4096, "bnd_entries": 4096, "rows": 4096}

CASES = [
    {"name": "hp_small", "code": "hp_hamming7", "W": 4, "C": 2, "P": 2, "experiments": [9, 5, 1, 2],
     "priors": "static", "seed": 101,
     "about": "Hypergraph product of two [7,4] Hamming codes with static priors, C = W - 2, "
              "and experiments of one and two rounds."},
    {"name": "bb72_c_eq_w", "code": "bb72", "W": 3, "C": 3, "P": 2, "experiments": [8, 3],
     "priors": "static", "seed": 202,
     "about": "[[72,12,6]] bivariate-bicycle code with C = W, so every carry targets the next window's first round."},
    {"name": "bb72_c_w_minus_1", "code": "bb72", "W": 4, "C": 3, "P": 2, "experiments": [11],
     "priors": "static", "seed": 303, "corr": True,
     "about": "[[72,12,6]] bivariate-bicycle code with C = W - 1 and schedule IDs changing inside windows "
              "(static priors, so the IDs do not change the priors)."},
    {"name": "bb144", "code": "bb144", "W": 6, "C": 3, "P": 3, "experiments": [10],
     "priors": "static", "seed": 404,
     "about": "[[144,12,12]] bivariate-bicycle code, 216 columns per round (two words, not a multiple of 128)."},
    {"name": "zero_syndrome", "code": "bb72", "W": 4, "C": 2, "P": 2, "experiments": [7],
     "priors": "static", "seed": 505, "zero": True,
     "about": "[[72,12,6]] code with no errors sampled: every detector is zero."},
    {"name": "shared_layers", "code": "all_ones", "W": 3, "C": 2, "P": 2, "experiments": [6],
     "priors": "static", "seed": 606, "meas_errors": False,
     "about": "Eight identical 16-edge rows per round, so consecutive groups share every column."},
    {"name": "row_shapes", "code": "mixed_rows", "W": 3, "C": 2, "P": 2, "experiments": [6],
     "priors": "static", "seed": 707, "meas_errors": False, "corr": True,
     "about": "Rows of 4 to 32 edges: paired short rows, 16-edge rows and two-record rows."},
    {"name": "bb72_logical", "code": "bb72", "W": 6, "C": 3, "P": 2, "experiments": [33] * 4000,
     "priors": "schedule", "seed": 909, "large": True, "relay": True,
     "about": "Logical-failure statistics: 4,000 experiments of 33 rounds, 40,000 windows. The first "
              "1,000 experiments are those of the earlier 1,000-experiment case. Not committed; written with --large."},
    {"name": "bb72_commit_all", "code": "bb72", "W": 6, "C": 6, "P": 2, "experiments": [33] * 4000,
     "priors": "schedule", "seed": 910, "large": True, "relay": True,
     "about": "Logical-failure statistics with C = W, so every round a window decodes is committed and "
              "every flip of the post-processor can change the frame: 4,000 experiments of 33 rounds, "
              "24,000 windows. Not committed; written with --large."},
    {"name": "long_rounds", "code": "hp_680", "W": 4, "C": 2, "P": 2, "experiments": [9, 4],
     "priors": "static", "seed": 1001, "fold_slots": True,
     "about": "Hypergraph product of sparse 4 x 28 and 10 x 20 check matrices: 80 detectors and 680 columns a round "
              "(six words, not a multiple of 128), so a window of four rounds fills all 24 slot words of "
              "the test build."},
    {"name": "long_window_full", "code": "hp_1008", "W": 20, "C": 10, "P": 2, "experiments": [30, 30],
     "priors": "static", "seed": 1002, "full": True, "fold_slots": True, "relay": True, "iter_limit": 2,
     "about": "Hypergraph product of sparse 6 x 24 and 8 x 32 check matrices: 192 detectors and 1,008 columns a "
              "round (eight words), so a window of 20 rounds uses all 160 slot words of the full-size "
              "build. Leg 0 stops after two iterations, and at this noise the model converges in no leg, "
              "so every window runs all five legs. Not committed; written with --full."},
    {"name": "bb72_four_contexts", "code": "bb72", "W": 4, "C": 2, "P": 2, "experiments": [17],
     "priors": "static", "seed": 808, "contexts": 4,
     "about": "Four contexts on one table set, 8 windows each (32 in all), rounds interleaved."},
]


# SYNTHETIC GRAPHS

class Graph:
    def __init__(self, name, hx, lx):
        self.name = name
        self.hx = hx.astype(np.uint8)
        self.lx = lx.astype(np.uint8)
        self.n = hx.shape[1]


def all_ones_graph():
    hx = np.ones((8, 16), dtype=np.uint8)
    lx = np.zeros((2, 16), dtype=np.uint8)
    lx[0, 0] = lx[1, 5] = 1
    return Graph("all_ones", hx, lx)


def mixed_rows_graph(seed):
    rng = np.random.default_rng(seed)
    weights = [4] * 8 + [7, 8, 8, 8] + [12, 12, 16, 16] + [24, 32]
    columns = 128
    hx = np.zeros((len(weights), columns), dtype=np.uint8)
    degree = np.zeros(columns, dtype=int)
    for i, weight in enumerate(weights):
        order = np.argsort(degree + rng.random(columns))
        chosen = order[:weight]
        hx[i, chosen] = 1
        degree[chosen] += 1
    if degree.max() > 8:
        raise RuntimeError("column degree above 8")
    lx = np.zeros((4, columns), dtype=np.uint8)
    for o in range(4):
        lx[o, rng.choice(columns, size=6, replace=False)] = 1
    return Graph("mixed_rows", hx, lx)


def sparse_rows(rows, columns, column_weight, rng):
    """Columns of a fixed weight on rows whose weights differ by one at most."""
    h = np.zeros((rows, columns), dtype=np.uint8)
    load = np.zeros(rows, dtype=int)
    for column in rng.permutation(columns):
        chosen = np.argsort(load + rng.random(rows))[:column_weight]
        h[chosen, column] = 1
        load[chosen] += 1
    return h


def product_graph(name, shape1, shape2, observables, seed):
    """Hypergraph product of two sparse classical codes, with the first X logicals as observables."""
    rng = np.random.default_rng(seed)
    h1 = sparse_rows(shape1[0], shape1[1], 1, rng)
    h2 = sparse_rows(shape2[0], shape2[1], 2, rng)
    hx, hz = codes.hypergraph_product(h1, h2)
    lx, _ = codes.logicals(hx, hz)
    return Graph(name, hx, lx[:observables])


def build_code(name, seed):
    if name == "all_ones":
        return all_ones_graph()
    if name == "mixed_rows":
        return mixed_rows_graph(seed)
    if name == "hp_680":
        return product_graph(name, (4, 28), (10, 20), 8, seed)
    if name == "hp_1008":
        return product_graph(name, (6, 24), (8, 32), 8, seed)
    return codes.build(name)


# WINDOWS FROM THE SPECIFICATION'S RULE

def windows_of(rounds, width, commit):
    result = []
    start = 0
    while True:
        if start + width - 1 >= rounds - 1:
            result.append((start, rounds - start, rounds - start, True))
            return result
        result.append((start, width, commit, False))
        start += commit


# STREAM

def round_packet(ctx, round_number, sched, first, final, bits):
    header = ctx | (int(first) << 3) | (int(final) << 4) | (sched << 8) | (round_number << 16)
    beats = [(header, 0)]
    payload = (len(bits) + 63) // 64
    for k in range(payload):
        word = 0
        for i, bit in enumerate(bits[64 * k:64 * k + 64]):
            word |= int(bit) << i
        beats.append((word, int(k == payload - 1)))
    return beats


def slot_bits(flips, placement, words):
    value = 0
    for column in np.flatnonzero(flips):
        value |= 1 << placement.slots[column]
    return f"{value:0{words * 32}x}"


# ONE CASE

def generate(case, root):
    seed = case["seed"]
    rng = np.random.default_rng(seed)
    code = build_code(case["code"], seed)
    meas_errors = case.get("meas_errors", True)
    contexts = case.get("contexts", 1)
    width, commit, phases = case["W"], case["C"], case["P"]
    latency = compiler.pipeline_latency()

    physical = dem.PhenomenologicalDem(code, meas_llr=int(noise.quantize(noise.llr(noise.READOUT_P))),
                                       meas_errors=meas_errors)
    ion_slots = physical.n + (physical.checks if meas_errors else 0)
    if ion_slots > noise.NUM_SLOTS and not case.get("fold_slots"):
        raise RuntimeError(f"{case['name']}: {ion_slots} ion slots")
    if ion_slots > noise.NUM_SLOTS:
        # large codes put several qubits on one ion slot of the schedule
        physical.data_slot = [j % noise.NUM_SLOTS for j in physical.data_slot]
        physical.ancilla_slot = [j % noise.NUM_SLOTS for j in physical.ancilla_slot]
        ion_slots = noise.NUM_SLOTS
    idle, transport = noise.synthetic_schedules(NUM_SCHEDULES, seed + 1, ion_slots)
    if case["priors"] == "static":
        static = noise.static_priors(physical, idle, transport)
        decoder = dem.PhenomenologicalDem(code, meas_errors=meas_errors, static=static)
    else:
        decoder = physical

    tset = compiler.compile_set(decoder, width, phases, latency)
    images = tables.template_images(tset, tables.Images())
    tables.schedule_images(idle, transport, ion_slots, images)
    values, slopes = noise.pwl_table()
    tables.pwl_images(values, slopes, images)
    heat = noise.heat_table()
    tables.heat_images(heat, images)
    gammas = [np.zeros(compiler.NUM_BANKS, dtype=int)]
    gammas += [rng.integers(GAMMA_RANGE[0], GAMMA_RANGE[1] + 1, size=compiler.NUM_BANKS)
               for _ in range(RELAY_LEGS)]
    tables.leg_images(gammas, [ITER_LIMIT] + [RELAY_ITER_LIMIT] * RELAY_LEGS, images)

    # images must rebuild every window graph the case can form
    shapes = set()
    for rounds in case["experiments"]:
        for start, count, _, last in windows_of(rounds, width, commit):
            shapes.add((count, start == 0, last))
    for count, first, last in sorted(shapes):
        positions = dem.window_positions(count, first, last)
        got, _ = tables.window_graph(images, tset.position_map, positions, tset.parity_split)
        expected, _ = tables.expected_window_graph(decoder, tset, positions)
        if got != expected:
            raise RuntimeError(f"{case['name']}: table images do not rebuild the window graph")
        check_limits(case["name"], tset, positions, images, contexts,
                     FULL_BUILD if case.get("full") else TEST_BUILD)

    # experiments, one stream per context
    streams = [[] for _ in range(contexts)]
    window_lines, truth_lines, error_lines, prior_lines, detector_lines = [], [], [], [], []
    for ctx in range(contexts):
        sequence = 0
        for number, rounds in enumerate(case["experiments"]):
            schedule_ids = noise.round_schedule_ids(rounds, NUM_SCHEDULES, seed + 10 * ctx + number)
            probs = noise.experiment_probs(physical, rounds, schedule_ids, idle, transport)
            shot = noise.sample(physical, probs, rng, zero=case.get("zero", False))
            for r in range(rounds):
                streams[ctx].append(round_packet(ctx, r, schedule_ids[r], r == 0, r == rounds - 1,
                                                 shot.measurements[r]))

            positions = dem.window_positions(rounds, True, True)
            for r, pos in enumerate(positions):
                compiled = tset.compiled[tset.template_of(r, pos)]
                template = decoder.template(pos)
                error_lines.append(f"{ctx} {number} {r} {slot_bits(shot.flips[r], compiled.placement, compiled.words)}")
                sched = schedule_ids[r]
                priors = [noise.LLR_MAX] * (compiled.words * compiler.NUM_BANKS)
                for column, mechs in enumerate(template.mechanisms):
                    priors[compiled.placement.slots[column]] = noise.fixed_prior(
                        mechs, idle[sched], transport[sched], values, slopes, heat)
                prior_lines.append(f"{ctx} {number} {r} " + "".join(f"{v & 0xFF:02x}" for v in priors))
                detector_lines.append(f"{ctx} {number} {r} {as_hex(shot.detectors[r], physical.checks)}")

            replay_windows(case["name"], images, tset, shot, rounds, width, commit, physical.checks)

            total = np.zeros(physical.obs.shape[0], dtype=np.uint8)
            for start, count, committed, last in windows_of(rounds, width, commit):
                window_lines.append(f"{ctx} {sequence} {number} {start} {count} {committed} {int(last)}")
                sequence += 1
                flips = np.zeros(physical.obs.shape[0], dtype=np.uint8)
                for r in range(start, start + committed):
                    flips ^= (physical.obs.astype(int) @ shot.flips[r][:physical.n] % 2).astype(np.uint8)
                total ^= flips
                truth_lines.append(f"{ctx} {start} {as_hex(flips, 64)}")
            if not np.array_equal(total, shot.observables):
                raise RuntimeError(f"{case['name']}: committed flips do not add up to the final observables")

    folder = root / case["name"]
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)

    # contexts take turns round by round, as a shared stream would carry them
    stream = []
    while any(streams):
        for queue in streams:
            if queue:
                stream.extend(f"B {last} {data:016x}" for data, last in queue.pop(0))
    stream.append("Q")
    mark = f"# generated by {SCRIPT} (make cases); do not edit"
    write_plain(folder / "stream.txt", [mark] + stream)
    write_plain(folder / "config.txt", [mark] + register_writes(case, tset, physical.checks, contexts))
    write_plain(folder / "tables.txt", [mark] + [f"{table:x} {entry:x} {word:x} {data:08x}"
                                                 for table, entries in images.entries.items()
                                                 for entry, words in enumerate(entries)
                                                 for word, data in enumerate(words)])
    write_plain(folder / "truth.txt", [mark] + truth_lines)

    write_plain(folder / "windows.txt", [mark, "# ctx win_seq experiment first_round rounds commit exp_last"]
                + window_lines)
    write_plain(folder / "errors.txt", [mark, "# ctx experiment round slot_bits_hex (slot 0 in bit 0)"]
                + error_lines)
    write_plain(folder / "priors.txt", [mark, "# ctx experiment round prior_bytes_hex (slot 0 first)"]
                + prior_lines)
    write_plain(folder / "detectors.txt", [mark, "# ctx experiment round detector_bits_hex (detector 0 in bit 0)"]
                + detector_lines)

    summary = compiler.summary(tset, dem.window_positions(width, False, False), phases, latency)
    lines = [mark, "", case["about"], "",
             f"code {code.name}, n = {physical.n}, M = {physical.checks}, W = {width}, C = {commit}, P = {phases}",
             f"contexts {contexts}, experiments of {', '.join(map(str, case['experiments']))} rounds, "
             f"seed {seed}, priors {case['priors']}, correction vector {'on' if case.get('corr') else 'off'}",
             "",
             "Files besides config.txt, tables.txt, stream.txt and truth.txt:",
             "windows.txt lists the windows each context must form,",
             "errors.txt the sampled errors of each round in column-slot order,",
             "priors.txt each round's priors from the fixed-point prior rules,",
             "detectors.txt each round's detector vector.",
             "",
             "Compiler report for an interior window of W rounds, per iteration:"]
    lines += [f"  {key} {value:.3f}" if isinstance(value, float) else f"  {key} {value}"
              for key, value in summary.items()]
    write_plain(folder / "case.txt", lines)
    if case.get("full"):
        import perf_cases
        report = compiler.hazard_report(tset, dem.window_positions(width, False, False), phases, latency)
        write_plain(folder / "README.rst", perf_cases.readme(case, tset, summary, report, SCRIPT))
    return summary


WINDOW_GRAPHS = {}


def replay_windows(name, images, tset, shot, rounds, width, commit, checks):
    """Decode every window with the true errors and check syndromes, carries and flips from the images.

    Each window's syndrome (detectors plus the carries of earlier windows) must equal
    H e over the window's columns, and the observable lists must add up to the
    logical flips that the sampler recorded.
    """
    carry = np.zeros((rounds, checks), dtype=np.uint8)
    frame = 0
    for start, count, committed, last in windows_of(rounds, width, commit):
        positions = dem.window_positions(count, start == 0, last)
        ids = [tset.template_of(j, pos) for j, pos in enumerate(positions)]
        key = (id(images), count, start == 0, last)
        if key not in WINDOW_GRAPHS:
            WINDOW_GRAPHS[key] = tables.window_graph(images, tset.position_map, positions, tset.parity_split)
        rows, bases = WINDOW_GRAPHS[key]
        set_slots = set()
        for j in range(count):
            compiled = tset.compiled[ids[j]]
            for column in np.flatnonzero(shot.flips[start + j]):
                set_slots.add(bases[j] * compiler.NUM_BANKS + compiled.placement.slots[column])
        for (j, det), slots in rows.items():
            parity = sum(s in set_slots for s in slots) % 2
            if parity != (shot.detectors[start + j][det] ^ carry[start + j][det]):
                raise RuntimeError(f"{name}: window at round {start} fails H e = s at round {j}, detector {det}")
        for slot in sorted(set_slots):
            j = next(j for j in range(count) if bases[j] * compiler.NUM_BANKS <= slot < bases[j + 1] * compiler.NUM_BANKS)
            if j >= committed:
                continue
            observables, boundary = tables.column_lists(images, ids[j], slot - bases[j] * compiler.NUM_BANKS)
            for o in observables:
                frame ^= 1 << o
            for delta, det in boundary:
                if j + delta >= committed and start + j + delta < rounds:
                    carry[start + j + delta][det] ^= 1
    if frame != sum(int(b) << o for o, b in enumerate(shot.observables)):
        raise RuntimeError(f"{name}: committed observable lists do not give the logical flips")


def as_hex(bits, width):
    value = 0
    for i, bit in enumerate(bits):
        value |= int(bit) << i
    return f"{value:0{(width + 3) // 4}x}"


def register_writes(case, tset, detectors, contexts):
    writes = [(0x008, 1 if case.get("corr") else 0),
              (0x00C, ALPHA | (BETA << 8)),
              (0x018, RELAY_LEGS | (RELAY_SOLUTIONS << 4) | ((1 << 8) if case.get("relay") else 0)),
              (0x01C, noise.PWL_SHIFT)]
    position_map = [tset.position_map[p] for p in range(2 * dem.NUM_POSITIONS)]
    cfg0 = (case["W"] << 8) | (case["C"] << 16) | (case["P"] << 24)
    for ctx in range(contexts):
        base = 0x100 + 0x40 * ctx
        writes += [(base + 0x00, cfg0),
                   (base + 0x04, detectors | (case.get("iter_limit", ITER_LIMIT) << 16)),
                   (base + 0x08, BUDGET),
                   (base + 0x0C, sum(position_map[i] << (4 * i) for i in range(8))),
                   (base + 0x10, sum(position_map[8 + i] << (4 * i) for i in range(8))),
                   (base + 0x14, sum(position_map[16 + i] << (4 * i) for i in range(2)))]
    writes += [(0x100 + 0x40 * ctx, cfg0 | 1) for ctx in range(contexts)]
    return [f"{address:03x} {data:08x}" for address, data in writes]


def check_limits(name, tset, positions, images, contexts, build=TEST_BUILD):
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
        "contexts": (contexts, build["contexts"]),
    }
    for what, (value, limit) in used.items():
        if value > limit:
            raise RuntimeError(f"{name}: {value} {what} exceed the build's {limit}")


def write_plain(path, lines):
    with open(path, "w") as handle:
        for line in lines:
            handle.write(line + "\n")


def main():
    parser = argparse.ArgumentParser(description="Regenerate the test cases from fixed seeds.")
    parser.add_argument("--out", type=Path, default=OUT)
    parser.add_argument("--only", nargs="*", help="case names")
    parser.add_argument("--large", action="store_true",
                        help="write the large statistics cases instead (to a folder outside the repository)")
    parser.add_argument("--full", action="store_true",
                        help="write the full-size cases instead (to a folder outside the repository)")
    args = parser.parse_args()
    if (args.large or args.full) and args.out == OUT:
        parser.error("large and full-size cases are not committed: give --out")
    for case in CASES:
        if args.only and case["name"] not in args.only:
            continue
        if case.get("large", False) != args.large or case.get("full", False) != args.full:
            continue
        summary = generate(case, args.out)
        print(f"{case['name']}: {summary['records_per_iteration']} records, "
              f"{summary['cycles_per_iteration']} cycles per iteration, "
              f"{summary['stalls_inside_phases']} + {summary['stalls_at_seams']} stall cycles")
    if not (args.large or args.full):
        import directed
        directed.generate(args.out, args.only)
    return 0


if __name__ == "__main__":
    sys.exit(main())
