import numpy as np

import codes
import compiler
import dem
import directed
import make_cases as cases
import noise
import tables
from directed import Bench, Context, Experiment, interleave, write_case

# REGISTERS
REG_OSD = 0x03C
OSD_ENABLE, OSD_GROW = 1, 2
OSD_COLUMNS, OSD_ROWS = 128, 256

# Alpha 0 makes every check message zero, so BP keeps the decisions of the
# priors (all 0) and every row with its syndrome bit set stays unsatisfied.
INERT_ALPHA_BETA = 0


# POST-PROCESSOR OUTCOME FROM THE SPECIFICATION
# Only the order-free parts: which slots are marked, the limits, and whether
# the system is consistent. Which columns a solve flips is left to the model.

def consistent(system, columns):
    index = {slot: i for i, slot in enumerate(sorted(columns))}
    pivots = {}
    for slots, residual in system:
        mask = 0
        for slot in slots:
            if slot in index:
                mask |= 1 << index[slot]
        value = (mask << 1) | residual
        while value >> 1:
            top = (value >> 1).bit_length() - 1
            if top not in pivots:
                pivots[top] = value
                break
            value ^= pivots[top]
        else:
            if value & 1:
                return False
    return True


def osd_outcome(rows, syndrome, grow):
    """Outcome on hard decisions that are all 0, so each row's residual is its syndrome bit."""
    unsat = [key for key in rows if syndrome.get(key, 0)]
    stats = {"unsat": len(unsat)}
    if not unsat:
        return "no_residual", stats
    gen0 = set()
    for key in unsat:
        gen0.update(rows[key])
    stats["gen0"] = len(gen0)
    if len(gen0) > OSD_COLUMNS:
        return "overflow_columns", stats
    system = [(rows[key], syndrome.get(key, 0)) for key in rows if gen0.intersection(rows[key])]
    stats["rows0"] = len(system)
    if len(system) > OSD_ROWS:
        return "overflow_rows", stats
    if consistent(system, gen0):
        return "solved", stats
    if not grow:
        return "failed", stats
    gen1 = set()
    for key in rows:
        if gen0.intersection(rows[key]):
            gen1.update(set(rows[key]) - gen0)
    stats["gen1"] = len(gen1)
    if len(gen0) + len(gen1) > OSD_COLUMNS:
        return "overflow_grow_columns", stats
    marked = gen0 | gen1
    system = [(rows[key], syndrome.get(key, 0)) for key in rows if marked.intersection(rows[key])]
    stats["rows1"] = len(system)
    if len(system) > OSD_ROWS:
        return "overflow_grow_rows", stats
    return ("solved_grow" if consistent(system, marked) else "failed"), stats


# DIRECTED SYNDROMES

class DirectedExperiment(Experiment):
    """One experiment of a single window whose detectors are given, round by round."""

    def __init__(self, bench, ctx, detectors, errors=()):
        rounds = len(detectors)
        checks = bench.checks
        measurements = np.zeros((rounds, checks), dtype=np.uint8)
        previous = np.zeros(checks, dtype=np.uint8)
        for r in range(rounds):
            measurements[r] = previous ^ detectors[r]
            previous = measurements[r]
        flips = [np.zeros(bench.physical.n + checks, dtype=np.uint8) for _ in range(rounds)]
        for r, column in errors:
            flips[r][column] ^= 1
        observables = np.zeros(bench.physical.obs.shape[0], dtype=np.uint8)
        self.shot = noise.Shot(flips, measurements, np.array(detectors, dtype=np.uint8), observables,
                               np.concatenate(flips))
        self.ctx, self.rounds, self.sched_ids = ctx, rounds, [0] * rounds
        self.end, self.sent = "final", rounds


class Window:
    """Rows of a window that is a whole experiment, in slot space, and the column of each slot."""

    def __init__(self, bench, rounds, exp_last=True):
        self.bench = bench
        self.rounds = rounds
        positions = dem.window_positions(rounds, True, exp_last)
        self.rows, bases = tables.window_graph(bench.images, bench.position_map(), positions,
                                               bench.tset.parity_split)
        self.column = {}
        for j, pos in enumerate(positions):
            compiled = bench.tset.compiled[bench.tset.template_of(j, pos)]
            for column, slot in enumerate(compiled.placement.slots):
                self.column[bases[j] * compiler.NUM_BANKS + slot] = (j, column)
        self.slot_rows = {}
        for key, slots in self.rows.items():
            for slot in slots:
                self.slot_rows.setdefault(slot, []).append(key)

    def syndrome_of(self, slots):
        syndrome = {}
        for slot in slots:
            for key in self.slot_rows[slot]:
                syndrome[key] = syndrome.get(key, 0) ^ 1
        return {key: bit for key, bit in syndrome.items() if bit}

    def detectors(self, syndrome, rounds):
        values = np.zeros((rounds, self.bench.checks), dtype=np.uint8)
        for (j, det), bit in syndrome.items():
            values[j][det] = bit
        return values

    def experiment(self, ctx, syndrome, slots=(), rounds=None, later=()):
        """The window's detectors, then rounds after it with the detectors in later set."""
        values = self.detectors(syndrome, rounds or self.rounds)
        for j, det in later:
            values[j][det] ^= 1
        return DirectedExperiment(self.bench, ctx, values, [self.column[s] for s in slots])

    def neighbours(self, slot):
        return sorted({s for key in self.slot_rows[slot] for s in self.rows[key]})


def search_errors(window, rng, wanted, sizes, tries, grow=True, spread=False):
    """Error slots drawn around a random slot (or anywhere) until the outcome is the one wanted."""
    slots = sorted(window.slot_rows)
    for _ in range(tries):
        count = int(rng.integers(sizes[0], sizes[1] + 1))
        if spread:
            chosen = set(int(s) for s in rng.choice(slots, size=count, replace=False))
        else:
            chosen = {int(rng.choice(slots))}
            while len(chosen) < count:
                pool = sorted({n for s in chosen for n in window.neighbours(s)} - chosen)
                chosen.add(int(rng.choice(pool)))
        syndrome = window.syndrome_of(chosen)
        outcome, stats = osd_outcome(window.rows, syndrome, grow)
        if outcome == wanted:
            return sorted(chosen), syndrome, stats
    raise RuntimeError(f"no error pattern gives {wanted}")


def describe(stats):
    parts = [f"{stats['unsat']} unsatisfied row{'s' if stats['unsat'] != 1 else ''}"]
    if "gen0" in stats:
        parts.append(f"{stats['gen0']} generation-0 columns")
    if "rows0" in stats:
        parts.append(f"{stats['rows0']} rows in the first system")
    if "gen1" in stats:
        parts.append(f"{stats['gen1']} generation-1 columns")
    if "rows1" in stats:
        parts.append(f"{stats['rows1']} rows after growth")
    return ", ".join(parts)


def write_graph(root, name, bench, contexts):
    """graph.txt: rows and boundary entries of every window shape the case forms, for the testbench's
    H e = s check on converged windows."""
    shapes = set()
    for context in contexts:
        for experiment in context.experiments:
            for start, count, _, last, _ in experiment.windows(bench.width, context.commit):
                shapes.add((count, start == 0, last))
    lines = [directed.MARK]
    for count, first, last in sorted(shapes):
        positions = dem.window_positions(count, first, last)
        rows, bases = tables.window_graph(bench.images, bench.position_map(), positions, bench.tset.parity_split)
        lines.append(f"S {count} {int(first)} {int(last)}")
        for (j, det), slots in sorted(rows.items()):
            lines.append(f"R {j} {det} " + " ".join(map(str, slots)))
        for j, pos in enumerate(positions):
            template = bench.tset.template_of(j, pos)
            compiled = bench.tset.compiled[template]
            for slot in sorted(compiled.placement.slots):
                _, boundary = tables.column_lists(bench.images, template, slot)
                for delta, det in boundary:
                    lines.append(f"B {bases[j] * compiler.NUM_BANKS + slot} {j + delta} {det}")
    cases.write_plain(root / name / "graph.txt", lines)


def osd_writes(value):
    return [(REG_OSD, value)]


# SOLVES, GROWTH AND COLUMN LIMIT ON THE BIVARIATE-BICYCLE CODE

DIRECTED_SEED = 3101
DIRECTED_WIDTH = 4


def osd_directed(root):
    bench = Bench("bb72", DIRECTED_WIDTH, 2, DIRECTED_SEED)
    window = Window(bench, DIRECTED_WIDTH)
    rng = np.random.default_rng(DIRECTED_SEED)

    plans = []
    data = [s for s in sorted(window.slot_rows) if window.column[s][0] == 1
            and window.column[s][1] < bench.physical.n]
    single = int(rng.choice(data))
    syndrome = window.syndrome_of([single])
    plans.append((window, [single], syndrome, "one data error in round 1, solved by the first system", "solved", {}))

    # A measurement error chain over rounds 2 and 3 flips detector d of rounds 2 and 4. The first
    # window ends at round 3, so only the chain's first column is marked, and growth adds the
    # second, whose boundary entry carries into round 4.
    open_window = Window(bench, DIRECTED_WIDTH, exp_last=False)
    det = int(rng.integers(bench.checks))
    plans.append((open_window, [], {(2, det): 1},
                  f"detector {det} set in rounds 2 and 4 (measurement errors in rounds 2 and 3), so the "
                  "first window (rounds 0 to 3) is solved only after growth (failed with OSD.grow clear), "
                  "and the one-round window after it takes the carry",
                  "solved_grow", {"rounds": DIRECTED_WIDTH + 1, "later": [(DIRECTED_WIDTH, det)]}))
    chosen, syndrome, _ = search_errors(window, rng, "overflow_grow_columns", (4, 9), 20000)
    plans.append((window, chosen, syndrome, f"{len(chosen)} errors whose first system is inconsistent and "
                  "whose growth passes 128 columns (failed with OSD.grow clear)", "overflow_grow_columns", {}))
    chosen, syndrome, _ = search_errors(window, rng, "overflow_columns", (18, 24), 2000, spread=True)
    plans.append((window, chosen, syndrome, f"{len(chosen)} errors spread over the window, so walk 0 passes "
                  "128 columns", "overflow_columns", {}))
    det = int(rng.integers(bench.checks))
    plans.append((window, [], {(1, det): 1}, f"detector {det} alone in round 1, which no column within "
                  "two generations explains, so the window fails after growth", "failed", {}))

    contexts = [Context(bench, ctx, DIRECTED_WIDTH, limit=1) for ctx in range(2)]
    about = [
        "The post-processor on directed syndromes. ALPHA_BETA is 0, so every check message is zero and BP",
        "keeps the priors' hard decisions (all 0): no window with a nonzero syndrome converges, and the",
        "post-processor starts from residuals equal to the syndrome. The relay controller is off, the",
        "iteration limit is 1 and OSD has enable and grow set. W = C = 4, so an experiment of four rounds is",
        "one window. Both contexts send the same experiments, taking turns,",
        "so post-processed windows follow each other in one context and across contexts.",
        "",
        "The generator works out each outcome from the specification's marks, limits and consistency:",
    ]
    for number, (source, chosen, syndrome, what, wanted, options) in enumerate(plans):
        outcome, stats = osd_outcome(source.rows, syndrome, True)
        if outcome != wanted:
            raise RuntimeError(f"osd_directed: experiment {number} gives {outcome}, not {wanted}")
        about.append(f"experiment {number}: {what} ({describe(stats)}).")
        for context in contexts:
            context.experiments.append(source.experiment(context.ctx, syndrome, chosen, **options))
    stream = interleave(*[c.packets() for c in contexts]) + ["Q"]
    write_case(root, "osd_directed", about, bench, contexts, stream, relay=(4, 1, 0), corr=True,
               alpha_beta=INERT_ALPHA_BETA, extra=osd_writes(OSD_ENABLE | OSD_GROW), settings_line="OSD 3")
    write_graph(root, "osd_directed", bench, contexts)


# ROW LIMIT ON A HYPERGRAPH PRODUCT WITH HEAVY COLUMNS

ROWS_SEED = 3201
ROWS_WIDTH = 5


def dense_product(seed):
    """Hypergraph product of 6 x 6 and 4 x 16 matrices of column weight 3, so columns meet 3 or 12 rows."""
    rng = np.random.default_rng(seed)
    h1 = cases.sparse_rows(6, 6, 3, rng)
    h2 = cases.sparse_rows(4, 16, 3, rng)
    hx, hz = codes.hypergraph_product(h1, h2)
    lx, _ = codes.logicals(hx, hz)
    return cases.Graph("hp_dense", hx, lx[:4])


def isolated_rows(window, rng, per_round):
    """Unsatisfied rows, a few per round, while generation 0 stays within the column limit."""
    for _ in range(2000):
        chosen = []
        for j in range(window.rounds):
            dets = [key for key in window.rows if key[0] == j]
            count = per_round[j % len(per_round)]
            picks = rng.choice(len(dets), size=count, replace=False)
            chosen += [dets[int(i)] for i in picks]
        syndrome = {key: 1 for key in chosen}
        outcome, stats = osd_outcome(window.rows, syndrome, True)
        if outcome == "overflow_rows":
            return syndrome, stats
    raise RuntimeError("no set of rows passes the row limit")


def osd_rows(root):
    code = dense_product(ROWS_SEED)
    bench = Bench(code, ROWS_WIDTH, 2, ROWS_SEED)
    window = Window(bench, ROWS_WIDTH)
    rng = np.random.default_rng(ROWS_SEED)
    syndrome, stats = isolated_rows(window, rng, [3])
    context = Context(bench, 0, ROWS_WIDTH, limit=1)
    context.experiments.append(window.experiment(0, syndrome))
    chosen, small, small_stats = search_errors(window, rng, "solved", (1, 2), 200)
    context.experiments.append(window.experiment(0, small, chosen))
    stream = interleave(context.packets()) + ["Q"]
    about = [
        "The row limit of the post-processor. The code is the hypergraph product of 6 x 6 and 4 x 16",
        f"matrices of column weight 3 ({bench.physical.n} data columns, {bench.checks} checks a round), so a column",
        "meets 3 or 12 rows and few columns reach many rows. ALPHA_BETA is 0, so BP keeps the all-zero",
        "decisions and the residuals equal the syndrome. The relay controller is off, the iteration limit",
        f"is 1 and OSD has enable and grow set. Each experiment is one window of {ROWS_WIDTH} rounds.",
        "",
        "Experiment 0 sets three detectors in every round, drawn so that generation 0",
        f"stays within 128 columns and the first system passes 256 rows ({describe(stats)}), so",
        f"the window ends with osd_overflow. Experiment 1 is solved ({describe(small_stats)}).",
    ]
    write_case(root, "osd_rows", about, bench, [context], stream, relay=(4, 1, 0), corr=True,
               alpha_beta=INERT_ALPHA_BETA, extra=osd_writes(OSD_ENABLE | OSD_GROW), settings_line="OSD 3")
    write_graph(root, "osd_rows", bench, [context])


# ROW LIMIT AFTER GROWTH ON A CODE WITH MORE ROWS THAN COLUMNS

GROW_ROWS_SEED = 3601
GROW_ROWS_WIDTH = 3


def tall_code(seed):
    """160 rows of weight 2 on 40 columns of weight 8, so a few columns reach many rows."""
    rng = np.random.default_rng(seed)
    h = cases.sparse_rows(160, 40, 8, rng)
    lx = np.zeros((2, 40), dtype=np.uint8)
    lx[0, 0] = lx[1, 1] = 1
    return cases.Graph("tall", h, lx)


def one_row_per_round(window, rng, wanted, tries):
    """One unsatisfied row in every round, drawn until the outcome is the one wanted."""
    for _ in range(tries):
        syndrome = {}
        for j in range(window.rounds):
            dets = [key for key in window.rows if key[0] == j]
            syndrome[dets[int(rng.integers(len(dets)))]] = 1
        outcome, stats = osd_outcome(window.rows, syndrome, True)
        if outcome == wanted:
            return syndrome, stats
    raise RuntimeError(f"no set of rows gives {wanted}")


def osd_grow_rows(root):
    bench = Bench(tall_code(GROW_ROWS_SEED), GROW_ROWS_WIDTH, 2, GROW_ROWS_SEED, meas_errors=False)
    window = Window(bench, GROW_ROWS_WIDTH)
    rng = np.random.default_rng(GROW_ROWS_SEED)
    over, over_stats = one_row_per_round(window, rng, "overflow_grow_rows", 200)
    under, under_stats = one_row_per_round(window, rng, "failed", 200)
    context = Context(bench, 0, GROW_ROWS_WIDTH, limit=1)
    context.experiments.append(window.experiment(0, over))
    context.experiments.append(window.experiment(0, under))
    stream = interleave(context.packets()) + ["Q"]
    about = [
        "The row limit of the post-processor's second system. The code has 160 rows of weight 2 on 40",
        "columns of weight 8 and no measurement errors, so the columns of a few rows reach many rows and",
        "growth passes 256 rows well before 128 columns. ALPHA_BETA is 0, so BP keeps the all-zero",
        "decisions and the residuals equal the syndrome. The relay controller is off, the iteration limit",
        f"is 1 and OSD has enable and grow set. Each experiment is one window of {GROW_ROWS_WIDTH} rounds with",
        "one unsatisfied row in every round, whose first system is inconsistent.",
        "",
        f"Experiment 0 ends with osd_overflow after growth ({describe(over_stats)}). Experiment 1 stays",
        f"within both limits after growth and fails ({describe(under_stats)}).",
    ]
    write_case(root, "osd_grow_rows", about, bench, [context], stream, relay=(4, 1, 0), corr=True,
               alpha_beta=INERT_ALPHA_BETA, extra=osd_writes(OSD_ENABLE | OSD_GROW), settings_line="OSD 3")
    write_graph(root, "osd_grow_rows", bench, [context])


# WINDOWS THAT BP FAILS

def leg_gammas(seed, leg0):
    rng = np.random.default_rng(seed)
    gammas = [rng.integers(leg0[0], leg0[1] + 1, size=compiler.NUM_BANKS)]
    gammas += [rng.integers(-8, 17, size=compiler.NUM_BANKS) for _ in range(directed.NUM_LEGS - 1)]
    return gammas


BP_PLANS = {
    # name: code, W, C, leg limits (leg 0 from CFG1 of context 0), seed, per context (limit, [(rounds, seed, scale)])
    "osd_bb72": ("bb72", 4, 2, [1, 1, 1, 2, 0], 3301,
                 [(1, [(9, 3302, 1.0), (9, 3303, 1.0)]), (2, [(9, 3304, 2.0), (7, 3305, 2.0)])]),
    "osd_hp": ("hp_hamming7", 4, 2, [1, 1, 1, 2, 0], 3401,
               [(1, [(9, 3402, 1.5), (9, 3403, 1.5)]), (2, [(9, 3404, 2.5), (7, 3405, 2.5)])]),
}

BP_ABOUT = {
    "osd_bb72": "[[72,12,6]] bivariate-bicycle code",
    "osd_hp": "hypergraph product of two [7,4] Hamming codes",
}


def bp_case(name):
    def generate(root):
        code, width, commit, limits, seed, plan = BP_PLANS[name]
        bench = Bench(code, width, 2, seed)
        bench.legs(leg_gammas(seed, (-12, 12)), limits)
        contexts = []
        settings = []
        for ctx, (limit, experiments) in enumerate(plan):
            context = Context(bench, ctx, commit, limit=limit)
            for rounds, experiment_seed, scale in experiments:
                context.add(rounds, experiment_seed, scale=scale)
            contexts.append(context)
            settings.append(f"context {ctx} has iteration limit {limit} and errors at "
                            f"{experiments[0][2]:g} times the schedule's probabilities")
        stream = interleave(*[c.packets() for c in contexts]) + ["Q"]
        about = [
            f"Windows that BP fails, for the post-processor, on the {BP_ABOUT[name]}. RELAY asks for",
            f"legs 1 to 3 after leg 0 and one solution, with iteration limits {', '.join(map(str, limits[1:4]))}",
            "for legs 1 to 3, and every leg, leg 0 included, has memory weights drawn from -12 to 12 or -8",
            "to 16. The tests also run the case with RELAY.enable clear, where leg 0 alone runs. OSD has enable",
            "and grow set. " + "; ".join(settings) + ". The two contexts take turns, so post-processed",
            "windows follow each other in one context and across contexts.",
        ]
        write_case(root, name, about, bench, contexts, stream, relay=(3, 1, 1), corr=True,
                   extra=osd_writes(OSD_ENABLE | OSD_GROW), settings_line="OSD 3")
        write_graph(root, name, bench, contexts)
    generate.__name__ = name
    return generate


# LONG POST-PROCESSING FOR STOPS

STOP_SEED = 3501
STOP_PLAN = [(9, 3502, 0.6), (9, 3503, 0.6), (9, 3504, 0.6)]


def osd_stop(root):
    bench = Bench("bb72", 4, 2, STOP_SEED)
    context = Context(bench, 0, 2, limit=1)
    for rounds, seed, scale in STOP_PLAN:
        context.add(rounds, seed, scale=scale)
    stream = interleave(context.packets()) + ["Q"]
    about = [
        "A target for aborts, resets and structural updates inside the post-processor. ALPHA_BETA is 0,",
        "so BP keeps the all-zero decisions of the priors and every window with a nonzero syndrome runs",
        "the post-processor on its whole syndrome. The relay controller is off, the iteration limit is 1",
        f"and OSD has enable and grow set. Errors are sampled at {STOP_PLAN[0][2]:g} times the schedule's",
        "probabilities, so most windows hold several unsatisfied rows and a system of tens of columns.",
    ]
    write_case(root, "osd_stop", about, bench, [context], stream, relay=(4, 1, 0), corr=True,
               alpha_beta=INERT_ALPHA_BETA, extra=osd_writes(OSD_ENABLE | OSD_GROW), settings_line="OSD 3")
    write_graph(root, "osd_stop", bench, [context])


CASES = [osd_directed, osd_rows, bp_case("osd_bb72"), bp_case("osd_hp"), osd_stop, osd_grow_rows]
