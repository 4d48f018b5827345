#!/usr/bin/env python3
import sys

import numpy as np

import benes
import make_cases
import codes
import compiler
import dem
import noise
import perf_cases
import tables

BENES_SEED = 11
BENES_TRIALS = 1000
SAMPLE_SEED = 12

results = []


def check(name, ok, detail=""):
    results.append(ok)
    print(f"{'PASS' if ok else 'FAIL'} {name}{': ' + detail if detail and not ok else ''}")


def run(name, function):
    try:
        function()
    except Exception as error:  # a check that cannot run counts as failed
        check(name, False, f"{type(error).__name__}: {error}")


# CODES

def test_codes():
    for name in codes.NAMES:
        code = codes.build(name)
        failures = code.check()
        check(f"code {name} n={code.n} k={code.k}", not failures, "; ".join(failures))


# BENES

def test_benes():
    rng = np.random.default_rng(BENES_SEED)
    failures = 0
    for _ in range(BENES_TRIALS):
        dest = [int(v) for v in rng.permutation(128)]
        if not benes.check(benes.route(dest), dest):
            failures += 1
    check(f"Benes routes {BENES_TRIALS} random permutations of 128", failures == 0, f"{failures} failed")

    caught = 0
    for _ in range(100):
        dest = [int(v) for v in rng.permutation(128)]
        control = benes.route(dest)
        stage, switch = int(rng.integers(13)), int(rng.integers(64))
        control[stage][switch] ^= 1
        caught += not benes.check(control, dest)
    check("Benes checker catches every single flipped switch", caught == 100, f"{caught} of 100")

    partial = [None] * 128
    for bank, lane in zip(rng.choice(128, 40, replace=False), rng.choice(128, 40, replace=False)):
        partial[int(bank)] = int(lane)
    full = benes.complete(partial, 128)
    lanes = benes.simulate(benes.route(full), [b if partial[b] is not None else None for b in range(128)])
    ok = all(lanes[partial[b]] == b for b in range(128) if partial[b] is not None)
    check("Benes partial permutation leaves unused lanes empty", ok and sum(v is not None for v in lanes) == 40)


# DETECTOR ERROR MODEL AND SAMPLER

def test_sampler():
    rng = np.random.default_rng(SAMPLE_SEED)
    for name in ("hp_hamming7", "bb72"):
        code = codes.build(name)
        model = dem.PhenomenologicalDem(code, meas_llr=int(noise.quantize(noise.llr(noise.READOUT_P))))
        idle, transport = noise.synthetic_schedules(3, 5, model.n + model.checks)
        rounds = 6
        probs = noise.experiment_probs(model, rounds, noise.round_schedule_ids(rounds, 3, 6), idle, transport)
        matrix, observables, _, _, _ = model.stitch(dem.window_positions(rounds, True, True))
        bad = 0
        for _ in range(200):
            shot = noise.sample(model, probs, rng)
            bad += not np.array_equal(matrix.astype(int) @ shot.errors % 2, shot.detectors.reshape(-1))
            bad += not np.array_equal(observables.astype(int) @ shot.errors % 2, shot.observables)
        check(f"sampler agrees with the stitched model ({name})", bad == 0, f"{bad} mismatches")

        # boundary lists reproduce the detectors a committed prefix touches beyond it
        positions = dem.window_positions(rounds, True, True)
        shot = noise.sample(model, probs, rng)
        prefix = 3
        bases = np.cumsum([0] + [model.block_size(p % 3) for p in positions])
        carry = model.boundary_effect(positions[:prefix], shot.errors[:bases[prefix]], rounds - prefix)
        direct = (matrix[prefix * model.checks:, :bases[prefix]].astype(int) @ shot.errors[:bases[prefix]] % 2)
        check(f"boundary lists match the stitched model ({name})",
              np.array_equal(carry.reshape(-1), direct))


def test_priors():
    cases_by_hand = [((40, 50), 38), ((-10, 20), -8), ((0, 5), 0), ((3, 3), 1), ((-127, -127), 122),
                     ((127, -3), -3)]
    bad = [(args, noise.boxplus(*args), want) for args, want in cases_by_hand if noise.boxplus(*args) != want]
    check("box-plus matches worked examples", not bad, str(bad))
    values, slopes = noise.pwl_table()
    errors = [abs(noise.idle_llr(t, values, slopes) - int(noise.quantize(noise.llr(noise.p_idle(t)))))
              for t in range(64, 4096, 7)]
    check("PWL idle LLR within 2 LSB of the model above 64 ticks", max(errors) <= 2, f"max {max(errors)}")


# COMPILER

def test_compiler():
    latency = compiler.pipeline_latency()
    check("pipeline latency read from the package", latency == 19, f"{latency}")

    for name, rounds, phases in (("hp_hamming7", 4, 2), ("bb72", 5, 3), ("bb144", 3, 2)):
        model = dem.PhenomenologicalDem(codes.build(name))
        for split in (False, True):
            tset = compiler.compile_set(model, rounds, phases, latency, parity_split=split)
            images = tables.template_images(tset, tables.Images())
            bad = 0
            for first in (False, True):
                for last in (False, True):
                    for count in (1, 2, rounds):
                        positions = dem.window_positions(count, first, last)
                        got, _ = tables.window_graph(images, tset.position_map, positions, split)
                        want, _ = tables.expected_window_graph(model, tset, positions)
                        bad += got != want
            check(f"table images rebuild every window graph ({name}, parity split {split})", bad == 0,
                  f"{bad} windows differ")

    # eight identical rows: each group waits for the one before it
    graph = make_cases.all_ones_graph()
    model = dem.PhenomenologicalDem(graph, meas_errors=False)
    tset = compiler.compile_set(model, 1, 2, latency)
    positions = dem.window_positions(1, False, False)
    stats = compiler.hazard_report(tset, positions, 2, latency)[-1]
    want = {"cycles": 8 * latency, "inside": 7 * (latency - 1), "seam": latency - 1}
    got = {key: stats[key] for key in want}
    check("hazard report on identical rows", got == want, f"{got} != {want}")
    violations = compiler.reuse_violations(tset, positions, 2, latency)
    check("reuse report on identical rows", len(violations) == 7 * 16 and all(d == 1 for _, d in violations),
          f"{len(violations)} violations")

    # disjoint rows spread over many rounds: no reuse at all, no stalls
    hx = np.zeros((8, 64), dtype=np.uint8)
    for i in range(8):
        hx[i, 8 * i:8 * i + 8] = 1
    model = dem.PhenomenologicalDem(make_cases.Graph("disjoint", hx, np.zeros((1, 64), dtype=np.uint8)),
                                    meas_errors=False)
    tset = compiler.compile_set(model, 4, 2, latency)
    positions = dem.window_positions(4, False, False)
    stats = compiler.hazard_report(tset, positions, 2, latency)[-1]
    violations = compiler.reuse_violations(tset, positions, 2, latency)
    check("no stalls and no reuse violations on disjoint rows",
          stats["inside"] == 0 and not violations and stats["records"] == 4, f"{stats}")

    # report agrees with itself: a window with no violations inside phases has no stalls inside phases
    model = dem.PhenomenologicalDem(codes.build("bb144"))
    tset = compiler.compile_set(model, 32, 2, latency, parity_split=True)
    positions = dem.window_positions(12, False, False)
    report = compiler.summary(tset, positions, 2, latency)
    consistent = (report["reuse_violations"] == 0) == (report["stalls_inside_phases"] == 0)
    check("reuse report and stall count agree (bb144, 12 rounds)", consistent, f"{report}")


def test_lift():
    latency = compiler.pipeline_latency()
    interior = dem.position(dem.START_INTERIOR, dem.END_NOT_LAST)
    found = compiler.find_lifts(dem.PhenomenologicalDem(codes.build("bb72")).template(interior))
    check("lift found in the rows of bb72", [(f.l, f.m) for f in found] == [(6, 6)], f"{found}")
    found = compiler.find_lifts(dem.PhenomenologicalDem(codes.build("hp_hamming7")).template(interior))
    check("no lift in the rows of hp_hamming7", not found, f"{found}")

    # a bivariate-bicycle code on Z_16 x Z_16: full groups of translates, found and told
    code = perf_cases.LiftedBicycle(16, 16, 5, 6)
    model = perf_cases.MidRoundDem(code)
    rounds, phases = 4, 2
    positions = sorted(set(dem.window_positions(rounds, False, False) + dem.window_positions(rounds, True, True)))
    for lift in ("find", compiler.Lift(16, 16)):
        tset = compiler.compile_set(model, rounds, phases, latency, True, positions, lift, seed=3)
        groups = [len(t.group_sizes) for t in tset.compiled]
        check(f"eight rows in every group of translates (lift {lift})",
              tset.lift is not None and groups == [code.cells // 8] * len(groups), f"{tset.lift}, groups {groups}")
        images = tables.template_images(tset, tables.Images())
        bad = 0
        for first in (False, True):
            for last in (False, True):
                window = dem.window_positions(rounds, first, last)
                got, _ = tables.window_graph(images, tset.position_map, window, True)
                want, _ = tables.expected_window_graph(model, tset, window)
                bad += got != want
        check(f"table images of the translate groups rebuild the window graphs (lift {lift})", bad == 0,
              f"{bad} windows differ")
    report = compiler.summary(tset, dem.window_positions(rounds, False, False), phases, latency)
    check("translate groups fill the lanes", report["lane_fill"] > 0.93, f"{report}")

    # a told lift that the rows do not follow, or one without tiles, falls back to the general placement
    check("a wrong lift is refused", not compiler.is_lift(model.template(interior), compiler.Lift(8, 32)))
    bb72 = dem.PhenomenologicalDem(codes.build("bb72"))
    for lift in (compiler.Lift(4, 9), "find"):
        tset = compiler.compile_set(bb72, 3, 2, latency, True, None, lift)
        plain = compiler.compile_set(bb72, 3, 2, latency, True)
        same = ([[sorted(r.banks.items()) for r in t.records] for t in tset.compiled]
                == [[sorted(r.banks.items()) for r in t.records] for t in plain.compiled])
        check(f"bb72 with lift {lift} packed as without", tset.lift is None and tset.placed_by is None and same)


def test_pairs():
    # rows of 32 edges on 32 banks: every record meets a bank once and every row splits 16 + 16
    rng = np.random.default_rng(SAMPLE_SEED + 2)
    halves = [rng.permutation(128), rng.permutation(128)]
    banks = [halves[i % 2][32 * (i // 2):32 * (i // 2) + 32] for i in range(8)]
    members = [compiler.Row(i, [(0, 32 * i + e, 0, int(b)) for e, b in enumerate(row)]) for i, row in enumerate(banks)]
    sides = compiler.orient(members)
    bad = 0
    used = [set(), set()]
    for row, (first, second) in zip(members, sides):
        bad += len(first) != 16 or len(second) != 16 or sorted(first + second) != sorted(row.edges)
        for side, edges in enumerate((first, second)):
            bad += sum(edge[3] in used[side] for edge in edges)
            used[side] |= {edge[3] for edge in edges}
    group = compiler.pair_group(members, sides)
    bad += sum(len(record.banks) != 128 for record in group.records)
    check("two-record split along an Euler orientation", bad == 0, f"{bad} faults")


def test_windows():
    latency = compiler.pipeline_latency()
    rng = np.random.default_rng(SAMPLE_SEED + 1)
    model = dem.PhenomenologicalDem(codes.build("bb72"))
    rounds = 12
    for width, commit in ((4, 3), (3, 3), (5, 2)):
        tset = compiler.compile_set(model, width, 2, latency)
        images = tables.template_images(tset, tables.Images())
        probs = [np.full(model.block_size(pos % 3), 0.03) for pos in dem.window_positions(rounds, True, True)]
        shots = [noise.sample(model, probs, rng) for _ in range(20)]
        failures = 0
        for shot in shots:
            try:
                make_cases.replay_windows("bb72", images, tset, shot, rounds, width, commit, model.checks)
            except RuntimeError:
                failures += 1
        check(f"windows replay with true errors and carries (W = {width}, C = {commit})", failures == 0,
              f"{failures} of {len(shots)} shots")

        # without boundary lists the carries go missing and the replay must notice
        original = tables.column_lists
        tables.column_lists = lambda images, t, slot: (original(images, t, slot)[0], [])
        caught = 0
        try:
            for shot in shots:
                try:
                    make_cases.replay_windows("bb72", images, tset, shot, rounds, width, commit, model.checks)
                except RuntimeError:
                    caught += 1
        finally:
            tables.column_lists = original
        check(f"replay notices missing carries (W = {width}, C = {commit})", caught > 0, "never caught")


def main():
    for name, function in (("codes", test_codes), ("Benes", test_benes), ("sampler", test_sampler),
                           ("priors", test_priors), ("compiler", test_compiler),
                           ("lift", test_lift), ("pairs", test_pairs),
                           ("windows", test_windows)):
        run(name, function)
    passed = sum(results)
    failed = len(results) - passed
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
