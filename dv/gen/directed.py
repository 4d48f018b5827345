import shutil
import textwrap

import numpy as np

import compiler
import dem
import make_cases as cases
import noise
import tables

SCRIPT = "dv/gen/make_cases.py"

# REGISTERS
REG_CTRL = 0x008
REG_ALPHA_BETA = 0x00C
REG_RELAY = 0x018
REG_PWL_SHIFT = 0x01C
CTX_BASE = 0x100
CTX_STRIDE = 0x40
CTX_CFG0, CTX_CFG1, CTX_BUDGET, CTX_POSMAP, CTX_CMD = 0x00, 0x04, 0x08, 0x0C, 0x18

NUM_LEGS = 5
STALE_ENTRY = 4095 | (255 << 16)  # idle ticks and transports of a schedule entry beyond its count
POSITIONS = 2 * dem.NUM_POSITIONS


def position_index(start, end):
    """Position-map index of an even round."""
    return dem.position(start, end)


# TABLE SET OF ONE CASE

class Bench:
    """Code, compiled templates, table images and schedules shared by every context of a case."""

    def __init__(self, code, width, phases, seed, priors="static", meas_errors=True, idle=None,
                 transport=None, sched_slots=None, mechanisms=None):
        self.code = cases.build_code(code, seed) if isinstance(code, str) else code
        self.physical = dem.PhenomenologicalDem(
            self.code, meas_llr=int(noise.quantize(noise.llr(noise.READOUT_P))), meas_errors=meas_errors)
        self.physical.mechanism_edit = mechanisms
        self.ion_slots = self.physical.n + (self.physical.checks if meas_errors else 0)
        if idle is None:
            idle, transport = noise.synthetic_schedules(cases.NUM_SCHEDULES, seed + 1, self.ion_slots)
        self.idle, self.transport = idle, transport
        if priors == "static":
            static = noise.static_priors(self.physical, idle, transport)
            self.decoder = dem.PhenomenologicalDem(self.code, meas_errors=meas_errors, static=static)
        else:
            self.decoder = self.physical
        self.priors = priors
        self.width, self.phases = width, phases
        self.checks = self.physical.checks

        self.tset = compiler.compile_set(self.decoder, width, phases, compiler.pipeline_latency())
        self.images = tables.template_images(self.tset, tables.Images())
        tables.schedule_images(idle, transport, self.ion_slots, self.images)
        # Entries past a short directory count hold values that must never be read.
        for schedule, count in (sched_slots or {}).items():
            first = schedule * self.ion_slots
            self.images.put(tables.SCHED_DIR, schedule, [first | (count << 16)])
            for i in range(count, self.ion_slots):
                self.images.put(tables.SCHED, first + i, [STALE_ENTRY])
        self.pwl = noise.pwl_table()
        tables.pwl_images(*self.pwl, self.images)
        self.heat = noise.heat_table()
        tables.heat_images(self.heat, self.images)
        rng = np.random.default_rng(seed)
        gammas = [np.zeros(compiler.NUM_BANKS, dtype=int)]
        gammas += [rng.integers(cases.GAMMA_RANGE[0], cases.GAMMA_RANGE[1] + 1, size=compiler.NUM_BANKS)
                   for _ in range(NUM_LEGS - 1)]
        self.legs(gammas, [cases.ITER_LIMIT] + [cases.RELAY_ITER_LIMIT] * (NUM_LEGS - 1))

    def legs(self, gammas, limits):
        tables.leg_images(gammas, limits, self.images)

    def position_map(self):
        return [self.tset.position_map[p] for p in range(POSITIONS)]

    def copy_template(self, position, edit):
        """Append a copy of the template at a position, with its records changed by edit."""
        source = self.tset.position_map[position]
        directory = tables.from_words(self.images.entries[tables.TMPL_DIR][source])
        base = tables.get_field(directory, 0, 10)
        count = tables.get_field(directory, 10, 10)
        words = tables.get_field(directory, 20, 8)
        records = [tables.from_words(self.images.entries[tables.GRAPH][base + i]) for i in range(count)]
        note = edit(records, words)

        new_base = len(self.images.entries[tables.GRAPH])
        for i, value in enumerate(records):
            self.images.put(tables.GRAPH, new_base + i, tables.to_words(value, tables.WORDS_PER_ENTRY[tables.GRAPH]))
        directory &= ~((1 << 10) - 1)
        directory |= new_base
        template = len(self.images.entries[tables.TMPL_DIR])
        self.images.put(tables.TMPL_DIR, template, tables.to_words(directory, 2))
        return template, note

    def priors_of(self, pos, sched):
        template = self.decoder.template(pos)
        return [noise.fixed_prior(mechs, self.idle[sched], self.transport[sched], *self.pwl, self.heat)
                for mechs in template.mechanisms]


# RECORD EDITS

def record_banks(value):
    banks = {}
    for bank in range(compiler.NUM_BANKS):
        base = tables.BANK_BITS * bank
        if tables.get_field(value, base + 10, 1):
            banks[bank] = (tables.get_field(value, base + 8, 2), tables.get_field(value, base, 8))
    return banks


def group_last(value):
    return tables.get_field(value, tables.GROUP_LAST_BIT, 1)


def middle(candidates):
    if not candidates:
        raise RuntimeError("no record fits the edit")
    return candidates[len(candidates) // 2]


def pair_sharing_slot(records, words):
    """Join two one-record groups that name a common slot into one group."""
    candidates = []
    for i in range(1, len(records) - 1):
        if not (group_last(records[i - 1]) and group_last(records[i]) and group_last(records[i + 1])):
            continue
        shared = set(record_banks(records[i]).items()) & set(record_banks(records[i + 1]).items())
        if shared:
            candidates.append((i, min(shared)))
    i, (bank, _) = middle(candidates)
    records[i] &= ~(1 << tables.GROUP_LAST_BIT)
    return f"records {i} and {i + 1} joined into one group, both name bank {bank}"


def own_entry(records):
    """A record in the middle of the template and its lowest bank at offset 0."""
    candidates = []
    for i in range(1, len(records)):
        own = [b for b, (offset, _) in record_banks(records[i]).items() if offset == 0]
        if own:
            candidates.append((i, min(own)))
    return middle(candidates)


def offset_before_window(offset):
    def edit(records, words):
        i, bank = own_entry(records)
        records[i] = set_bank_field(records[i], bank, 8, 2, offset)
        return f"record {i}, bank {bank}: round back-offset {offset}"
    return edit


def word_outside_block(records, words):
    i, bank = own_entry(records)
    records[i] = set_bank_field(records[i], bank, 0, 8, words)
    return f"record {i}, bank {bank}: word {words}, past the end of the block"


def open_last_group(records, words):
    last = len(records) - 1
    if not group_last(records[last - 1]):
        raise RuntimeError("the last record is the second of a group")
    records[last] &= ~(1 << tables.GROUP_LAST_BIT)
    return f"record {last} (the last) has group_last clear"


def set_bank_field(value, bank, lsb, width, field):
    base = tables.BANK_BITS * bank + lsb
    value &= ~(((1 << width) - 1) << base)
    return value | (field << base)


# EXPERIMENTS

class Experiment:
    """Sampled rounds of one experiment and how much of it the stream sends."""

    def __init__(self, bench, ctx, rounds, seed, sched_ids=None, scale=1.0, forced=(), end="final", sent=None):
        rng = np.random.default_rng(seed)
        if sched_ids is None:
            sched_ids = noise.round_schedule_ids(rounds, len(bench.idle), seed + 1)
        probs = noise.experiment_probs(bench.physical, rounds, sched_ids, bench.idle, bench.transport)
        probs = [np.clip(p * scale, 0.0, 0.5) for p in probs]
        for r, column in forced:
            probs[r][column] = 1.0
        self.shot = noise.sample(bench.physical, probs, rng)
        self.ctx, self.rounds, self.sched_ids = ctx, rounds, list(sched_ids)
        self.end = end  # final, truncated (a bad packet follows) or aborted (an abort follows)
        self.sent = rounds if sent is None else sent

    def packet(self, r):
        beats = cases.round_packet(self.ctx, r, self.sched_ids[r], r == 0,
                                   self.end == "final" and r == self.rounds - 1, self.shot.measurements[r])
        return [f"B {last} {data:016x}" for data, last in beats]

    def packets(self):
        return [self.packet(r) for r in range(self.sent)]

    def windows(self, width, commit):
        if self.end == "final":
            return [(start, count, committed, last, False)
                    for start, count, committed, last in cases.windows_of(self.rounds, width, commit)]
        result = []
        start = 0
        while start + width <= self.sent:
            result.append((start, width, commit, False, False))
            start += commit
        if self.end == "truncated" and start < self.sent:
            result.append((start, self.sent - start, self.sent - start, True, True))
        return result


def bad_round(ctx, round_number, checks):
    """A round packet whose number is out of sequence."""
    beats = cases.round_packet(ctx, round_number, 0, False, False, np.zeros(checks, dtype=np.uint8))
    return [f"B {last} {data:016x}" for data, last in beats]


def interleave(*queues):
    """Round packets of several contexts, taking turns as a shared stream carries them."""
    queues = [list(q) for q in queues]
    lines = []
    while any(queues):
        for queue in queues:
            if queue:
                lines.extend(queue.pop(0))
    return lines


# CASE FOLDER

class Context:
    def __init__(self, bench, ctx, commit, limit=cases.ITER_LIMIT, position_map=None, phases=None):
        self.bench, self.ctx, self.commit, self.limit = bench, ctx, commit, limit
        self.phases = phases or bench.phases
        self.position_map = position_map or bench.position_map()
        self.experiments = []

    def add(self, rounds, seed, **options):
        experiment = Experiment(self.bench, self.ctx, rounds, seed, **options)
        self.experiments.append(experiment)
        return experiment

    def packets(self):
        return [packet for experiment in self.experiments for packet in experiment.packets()]

    def register_writes(self):
        base = CTX_BASE + CTX_STRIDE * self.ctx
        posmap = self.position_map
        return [(base + CTX_CFG0, self.cfg0()),
                (base + CTX_CFG1, self.bench.checks | (self.limit << 16)),
                (base + CTX_BUDGET, cases.BUDGET),
                (base + CTX_POSMAP, sum(posmap[i] << (4 * i) for i in range(8))),
                (base + CTX_POSMAP + 4, sum(posmap[8 + i] << (4 * i) for i in range(8))),
                (base + CTX_POSMAP + 8, sum(posmap[16 + i] << (4 * i) for i in range(2)))]

    def cfg0(self):
        return (self.bench.width << 8) | (self.commit << 16) | (self.phases << 24)


def abort_line(ctx):
    return f"X {CTX_BASE + CTX_STRIDE * ctx + CTX_CMD:03x} 00000001"


def write_case(root, name, about, bench, contexts, stream, relay=(cases.RELAY_LEGS, cases.RELAY_SOLUTIONS, 0),
               corr=False, alpha_beta=cases.ALPHA | (cases.BETA << 8), extra=(), settings_line=""):
    writes = [(REG_CTRL, int(corr)),
              (REG_ALPHA_BETA, alpha_beta),
              (REG_RELAY, relay[0] | (relay[1] << 4) | (relay[2] << 8)),
              (REG_PWL_SHIFT, noise.PWL_SHIFT)]
    writes += list(extra)
    for context in contexts:
        writes += context.register_writes()
    writes += [(CTX_BASE + CTX_STRIDE * c.ctx, c.cfg0() | 1) for c in contexts]
    check_build(name, bench, contexts)

    window_lines, truth_lines, error_lines, prior_lines, detector_lines = [], [], [], [], []
    for context in contexts:
        sequence = 0
        for number, experiment in enumerate(context.experiments):
            shot = experiment.shot
            positions = dem.window_positions(experiment.rounds, True, True)
            for r in range(experiment.sent):
                pos = positions[r]
                compiled = bench.tset.compiled[bench.tset.template_of(r, pos)]
                error_lines.append(f"{context.ctx} {number} {r} "
                                   f"{cases.slot_bits(shot.flips[r], compiled.placement, compiled.words)}")
                priors = [noise.LLR_MAX] * (compiled.words * compiler.NUM_BANKS)
                for column, value in enumerate(bench.priors_of(pos, experiment.sched_ids[r])):
                    priors[compiled.placement.slots[column]] = value
                prior_lines.append(f"{context.ctx} {number} {r} " + "".join(f"{v & 0xFF:02x}" for v in priors))
                detector_lines.append(f"{context.ctx} {number} {r} {cases.as_hex(shot.detectors[r], bench.checks)}")
            for start, count, committed, last, truncated in experiment.windows(bench.width, context.commit):
                window_lines.append(f"{context.ctx} {sequence} {number} {start} {count} {committed} {int(last)} "
                                    f"{int(truncated)}")
                sequence += 1
                flips = np.zeros(bench.physical.obs.shape[0], dtype=np.uint8)
                for r in range(start, start + committed):
                    flips ^= (bench.physical.obs.astype(int) @ shot.flips[r][:bench.physical.n] % 2).astype(np.uint8)
                truth_lines.append(f"{context.ctx} {start} {cases.as_hex(flips, 64)}")

    folder = root / name
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    cases.write_plain(folder / "stream.txt", stream)
    cases.write_plain(folder / "config.txt", [f"{address:03x} {data:08x}" for address, data in writes])
    cases.write_plain(folder / "tables.txt", [f"{table:x} {entry:x} {word:x} {data:08x}"
                                              for table, entries in bench.images.entries.items()
                                              for entry, words in enumerate(entries)
                                              for word, data in enumerate(words)])
    cases.write_plain(folder / "truth.txt", truth_lines)
    mark = f"# generated by {SCRIPT} (make cases); do not edit"
    cases.write_plain(folder / "windows.txt",
                      [mark, "# ctx win_seq experiment first_round rounds commit exp_last truncated"] + window_lines)
    cases.write_plain(folder / "errors.txt", [mark, "# ctx experiment round slot_bits_hex (slot 0 in bit 0)"]
                      + error_lines)
    cases.write_plain(folder / "priors.txt", [mark, "# ctx experiment round prior_bytes_hex (slot 0 first)"]
                      + prior_lines)
    cases.write_plain(folder / "detectors.txt",
                      [mark, "# ctx experiment round detector_bits_hex (detector 0 in bit 0)"] + detector_lines)

    settings = []
    for context in contexts:
        lengths = ", ".join(f"{e.sent}" + ("" if e.end == "final" else f" ({e.end})") for e in context.experiments)
        settings.append(f"context {context.ctx}: C = {context.commit}, P = {context.phases}, "
                        f"iteration limit {context.limit}, "
                        f"experiments of {lengths} rounds")
    lines = [mark, ""] + paragraphs(about) + ["",
             f"code {bench.code.name}, n = {bench.physical.n}, M = {bench.checks}, W = {bench.width}, "
             f"priors {bench.priors}, correction vector {'on' if corr else 'off'}, "
             f"RELAY legs {relay[0]}, solutions {relay[1]}, enable {relay[2]}"
             + (f", {settings_line}" if settings_line else "")] + settings
    cases.write_plain(folder / "case.txt", lines)


def paragraphs(lines):
    """Join the lines of each paragraph and wrap them again."""
    text, current = [], []
    for line in lines + [""]:
        if line:
            current.append(line)
        elif current:
            text += textwrap.wrap(" ".join(current), 100) + [""]
            current = []
    return text[:-1]


def check_build(name, bench, contexts):
    images = bench.images
    used = {
        "records": (len(images.entries[tables.GRAPH]), cases.TEST_BUILD["records"]),
        "templates": (len(images.entries[tables.TMPL_DIR]), cases.TEST_BUILD["templates"]),
        "mechanism entries": (len(images.entries[tables.MECH]), cases.TEST_BUILD["mech_entries"]),
        "observable entries": (len(images.entries[tables.OBS]), cases.TEST_BUILD["obs_entries"]),
        "boundary entries": (len(images.entries[tables.BND]), cases.TEST_BUILD["bnd_entries"]),
        "contexts": (max(c.ctx for c in contexts) + 1, cases.TEST_BUILD["contexts"]),
        "window slot words": (bench.width * max(t.words for t in bench.tset.compiled), cases.TEST_BUILD["slot_words"]),
        "window check-state words": (bench.width * max(t.cs_words for t in bench.tset.compiled),
                                     cases.TEST_BUILD["cs_words"]),
    }
    for what, (value, limit) in used.items():
        if value > limit:
            raise RuntimeError(f"{name}: {value} {what} exceed the test build's {limit}")


# GRAPH ERRORS

GRAPH_SEED = 1101


def graph_error(root):
    bench = Bench("bb72", 4, 2, GRAPH_SEED)
    plans = [
        (None, None, "no edit"),
        (position_index(dem.START_EXP, dem.END_NOT_LAST), pair_sharing_slot,
         "the experiment-start template names one slot in both records of a group, so every first window "
         "of an experiment stops at that group"),
        (position_index(dem.START_INTERIOR, dem.END_EXP), offset_before_window(3),
         "the experiment-end template of even rounds reaches three rounds back, before the window, so the "
         "last window (three rounds) stops at that record"),
        (position_index(dem.START_WINDOW, dem.END_NOT_LAST), word_outside_block,
         "the window-start template names a word outside its block, so every window but the first stops "
         "at that record"),
    ]
    contexts, about = [], []
    for ctx, (position, edit, what) in enumerate(plans):
        position_map = bench.position_map()
        if edit is not None:
            template, note = bench.copy_template(position, edit)
            position_map[position] = template
            what += f" (template {template}, a copy of template {bench.tset.position_map[position]} "
            what += f"at position-map index {position}: {note})"
        context = Context(bench, ctx, 2, position_map=position_map)
        context.add(9, GRAPH_SEED)
        if ctx == 1:
            context.add(6, GRAPH_SEED + 1)
        contexts.append(context)
        about += ["", f"Context {ctx}: {what}."]
    stream = interleave(*[c.packets() for c in contexts]) + ["Q"]
    intro = ["Windows whose graph breaks a graph-error rule, beside a context with a normal graph. Every",
             "context runs the same sampled experiment, so context 0 shows each window decoded in full. A flagged",
             "window reports graph_error with converged clear, one leg and one iteration, and commits the hard",
             "decisions of the groups that issued before the offending one; its carry feeds the next window",
             "as usual."]
    write_case(root, "graph_error", intro + about, bench, contexts, stream, corr=True)


def graph_error_tail(root):
    bench = Bench("bb72", 4, 2, GRAPH_SEED + 1)
    position = position_index(dem.START_EXP, dem.END_NOT_LAST)
    template, note = bench.copy_template(position, open_last_group)
    position_map = bench.position_map()
    position_map[position] = template
    contexts = [Context(bench, 0, 2), Context(bench, 1, 2, position_map=position_map)]
    for context in contexts:
        context.add(9, GRAPH_SEED + 100)
        context.add(5, GRAPH_SEED + 200)
    stream = interleave(*[c.packets() for c in contexts]) + ["Q"]
    source = bench.tset.position_map[position]
    about = ["A group that would need a second record beyond the end of its template. Context 1 maps the",
             f"experiment-start position to template {template}, a copy of template {source} in which",
             f"{note}. The first window of each experiment must therefore stop before",
             "that last group with graph_error set. Context 0 runs the same sampled experiments on the normal",
             "graph."]
    write_case(root, "graph_error_tail", about, bench, contexts, stream, corr=True)


# WINDOW SHAPES AND CARRIES

ONE_ROUND_SEED = 1204
STALE_SEED = 1302
CARRY_CHECK = 5  # detector whose measurement error is forced in the round before a carry
ABORT_WAIT = 300


def measurement_column(bench, check):
    return bench.physical.n + check


def one_round_windows(root):
    bench = Bench("bb72", 4, 3, ONE_ROUND_SEED)
    column = measurement_column(bench, CARRY_CHECK)
    contexts = [Context(bench, 0, 4), Context(bench, 1, 4, phases=2)]
    for context in contexts:
        context.add(5, ONE_ROUND_SEED, forced=[(3, column)])
        context.add(9, ONE_ROUND_SEED + 1, forced=[(3, column), (7, column)])
        context.add(1, ONE_ROUND_SEED + 2)
    stream = interleave(*[c.packets() for c in contexts]) + ["Q"]
    about = ["One-round last windows with W = C = 4: experiments of 5 and 9 rounds end with a window that",
             "holds only the final round (window start and experiment end in one round), and an experiment",
             "of one round is a window with experiment start and end. A measurement error is forced on",
             f"detector {CARRY_CHECK} in every round before a one-round window, so each one-round window",
             "receives a carry from the window before it. Both contexts run the same sampled experiments,",
             "context 0 with three phases and context 1 with two, so a one-round window leaves every phase",
             "but phase 0 empty."]
    write_case(root, "one_round_windows", about, bench, contexts, stream, corr=True)


def stale_carry(root):
    bench = Bench("bb72", 4, 2, STALE_SEED)
    column = measurement_column(bench, CARRY_CHECK)
    aborted, truncated = Context(bench, 0, 4), Context(bench, 1, 4)
    first = aborted.add(9, STALE_SEED, forced=[(3, column)], end="aborted", sent=4)
    second = aborted.add(9, STALE_SEED + 1)
    third = truncated.add(9, STALE_SEED + 2, forced=[(3, column)], end="truncated", sent=4)
    fourth = truncated.add(9, STALE_SEED + 3)

    stream = interleave(first.packets())
    stream += [f"W {ABORT_WAIT}", abort_line(aborted.ctx)]
    cut = third.packets()
    cut[-1] = cut[-1] + bad_round(truncated.ctx, 6, bench.checks)
    stream += interleave(second.packets(), cut + fourth.packets())
    stream.append("Q")
    about = ["Carries of ended experiments with W = C = 4. Every window's carry targets the first round of",
             f"the next window, and a measurement error is forced on detector {CARRY_CHECK} in round 3 of each",
             "ended experiment, so its first window returns a carry for round 4.",
             f"Context 0 sends rounds 0 to 3, waits {ABORT_WAIT} cycles so that the window can reach the",
             "engine, and is aborted; its result is either normal or aborted, depending on when the abort",
             "met it. A new experiment follows at once, and its round 4 must not take the old carry.",
             "Context 1 sends rounds 0 to 3 and then round 6, which is out of sequence: the experiment is",
             "truncated with no rounds after the last window start, so no truncated window is formed and the",
             "carry of window 0 has no window to go to. A new experiment follows at once; its round 4",
             "arrives before that carry returns and must not take it."]
    write_case(root, "stale_carry", about, bench, [aborted, truncated], stream, corr=True)


# RELAY LEGS

RELAY_FAIL_SEED = 1401
RELAY_FAIL_LIMITS = [1, 1, 1, 0, 1]  # leg 0 from CFG1, legs 1 to 4 from the leg table
RELAY_FAIL_SCALE = 3.0


def relay_all_fail(root):
    bench = Bench("bb72", 4, 2, RELAY_FAIL_SEED)
    rng = np.random.default_rng(RELAY_FAIL_SEED)
    gammas = [rng.integers(-16, 16, size=compiler.NUM_BANKS) for _ in range(NUM_LEGS)]
    bench.legs(gammas, RELAY_FAIL_LIMITS)
    context = Context(bench, 0, 2, limit=RELAY_FAIL_LIMITS[0])
    context.add(9, RELAY_FAIL_SEED, scale=RELAY_FAIL_SCALE)
    context.add(6, RELAY_FAIL_SEED + 1, scale=RELAY_FAIL_SCALE)
    stream = interleave(context.packets()) + ["Q"]
    about = ["Every relay leg fails. RELAY asks for legs 1 to 4 after leg 0 and one solution, and the",
             f"iteration limits are {RELAY_FAIL_LIMITS[0]} for leg 0 (CFG1) and "
             f"{', '.join(map(str, RELAY_FAIL_LIMITS[1:]))} for legs 1 to 4, so leg 3 runs no iteration.",
             f"Errors are sampled at {RELAY_FAIL_SCALE:g} times the schedule's probabilities, so that no leg",
             f"converges in so few iterations. Every window reports 5 legs, {sum(RELAY_FAIL_LIMITS)} iterations and",
             "converged clear, and commits the decisions of leg 4."]
    write_case(root, "relay_all_fail", about, bench, [context], stream, relay=(4, 1, 1), corr=True)


def relay_bench(seed, gamma_range, limits, leg0_range=None):
    """bb72 tables with memory weights drawn per bank for legs 1 to 4, and for leg 0 when a range is given."""
    bench = Bench("bb72", 4, 2, seed)
    rng = np.random.default_rng(seed)
    if leg0_range is None:
        gammas = [np.zeros(compiler.NUM_BANKS, dtype=int)]
    else:
        gammas = [rng.integers(leg0_range[0], leg0_range[1] + 1, size=compiler.NUM_BANKS)]
    gammas += [rng.integers(gamma_range[0], gamma_range[1] + 1, size=compiler.NUM_BANKS)
               for _ in range(NUM_LEGS - 1)]
    bench.legs(gammas, limits)
    return bench


def relay_context(bench, limits, plan):
    context = Context(bench, 0, 2, limit=limits[0])
    for rounds, seed, scale in plan:
        context.add(rounds, seed, scale=scale)
    return context


def relay_word(legs, solutions, enable):
    return legs | (solutions << 4) | (enable << 8)


LATE_SEED = 2201
LATE_GAMMA = (-8, 16)
LATE_LIMITS = [2, 2, 2, 4, 8]
LATE_PLAN = [(9, 2705, 1.8), (9, 2706, 1.8)]  # rounds, experiment seed, noise scale

LATE_ABOUT = [
    "Leg 0 fails and a later leg converges. RELAY asks for legs 1 to 4 after leg 0 and one solution.",
    f"The iteration limits are {LATE_LIMITS[0]} for leg 0 (CFG1) and "
    f"{', '.join(map(str, LATE_LIMITS[1:]))} for legs 1 to 4, with memory weights",
    f"from {LATE_GAMMA[0]} to {LATE_GAMMA[1]} (5 fraction bits) on legs 1 to 4 and zero on leg 0. Errors are",
    f"sampled at {LATE_PLAN[0][2]:g} times the schedule's probabilities.",
    "",
    "The reference model's leg report (lbvm_run -l) gives, for windows 0 to 7, the converged leg",
    "1, 0, 3, 3, 4, 3, 0, 0. Each window stops at its first converged leg, so a window that converges in",
    "leg 1 reports 2 legs and never runs legs 2 to 4. The experiment seeds were picked from a search",
    "for windows that converge in each leg.",
]


def relay_late_leg(root):
    bench = relay_bench(LATE_SEED, LATE_GAMMA, LATE_LIMITS)
    context = relay_context(bench, LATE_LIMITS, LATE_PLAN)
    stream = interleave(context.packets()) + ["Q"]
    write_case(root, "relay_late_leg", LATE_ABOUT, bench, [context], stream, relay=(4, 1, 1), corr=True)


# RELAY REGISTER CHANGES BETWEEN WINDOWS

REGISTER_ABOUT = [
    "RELAY rewritten between experiments, on the tables and experiments of relay_late_leg. The first",
    "experiment runs with relay on (legs 4, solutions 1). After its results, RELAY.enable is cleared",
    "(legs and solutions unchanged), and the same sampled experiment runs again with one leg per",
    "window. After those results, RELAY is written with legs 7 and solutions 0, taken as 4 legs and",
    "one solution, and the experiment runs a third time.",
    "",
    "The reference model's leg report gives the converged legs 1, 0, 3, 3 in the first and third",
    "experiment, so in the third the window that converges in leg 1 stops there as with one solution.",
    "No window runs out of legs, so the limit of 4 legs is not shown. In the second experiment windows",
    "0, 2 and 3 end unconverged after their 2 iterations and window 1 converges in leg 0.",
]


def relay_register(root):
    bench = relay_bench(LATE_SEED, LATE_GAMMA, LATE_LIMITS)
    context = relay_context(bench, LATE_LIMITS, LATE_PLAN[:1])
    packets = interleave(context.packets())
    relay = f"X {REG_RELAY:03x} {{:08x}}"
    stream = packets + ["Q", relay.format(relay_word(4, 1, 0))] + packets + ["Q", relay.format(relay_word(7, 0, 1))]
    stream += packets + ["Q"]
    context.experiments *= 3
    write_case(root, "relay_register", REGISTER_ABOUT, bench, [context], stream, relay=(4, 1, 1), corr=True)


# LONG RELAY LEGS

LONG_SEED = 2301
LONG_GAMMA = (-8, 16)
LONG_LIMITS = [1, 60, 60, 60, 60]
LONG_PLAN = [(9, 2805, 3.0), (5, 2806, 3.0)]

LONG_ABOUT = [
    "Long relay legs, a target for a reset or an abort in the middle of a leg. RELAY asks for legs 1",
    f"to 4 after leg 0 and one solution. Leg 0 runs {LONG_LIMITS[0]} iteration (CFG1) and legs 1 to 4 up to",
    f"{LONG_LIMITS[1]} each. Errors are sampled at {LONG_PLAN[0][2]:g} times the schedule's probabilities.",
    "",
    "The reference model's leg report gives, in the first experiment, window 0 converged in leg 1",
    "after 7 iterations, windows 1 and 2 unconverged after all 241 iterations of five legs, and window 3",
    "converged in leg 1 after 8. An iteration issues at least the 12 records of a window of four rounds",
    "at one record per cycle, so window 1 takes at least 2,892 cycles from its decode start, of which",
    "leg 0 is one iteration.",
]


def relay_long_legs(root):
    bench = relay_bench(LONG_SEED, LONG_GAMMA, LONG_LIMITS)
    context = relay_context(bench, LONG_LIMITS, LONG_PLAN)
    stream = interleave(context.packets()) + ["Q"]
    write_case(root, "relay_long_legs", LONG_ABOUT, bench, [context], stream, relay=(4, 1, 1), corr=True)


TWO_SEED = 2108
TWO_GAMMA = (-16, 24)
TWO_LIMITS = [3, 6, 6, 6, 6]
TWO_PLAN = [(9, 3150, 2.5), (9, 3121, 2.5)]

TWO_ABOUT = [
    "Two converged solutions per window. RELAY asks for legs 1 to 4 after leg 0 and two solutions, so",
    "decoding goes on after the first converged leg. The iteration limits are "
    f"{TWO_LIMITS[0]} for leg 0 (CFG1) and",
    f"{TWO_LIMITS[1]} for legs 1 to 4, with memory weights from {TWO_GAMMA[0]} to {TWO_GAMMA[1]} on legs 1 to 4. "
    f"Errors are sampled at {TWO_PLAN[0][2]:g}",
    "times the schedule's probabilities.",
    "",
    "The reference model's leg report gives two kinds of window. In windows 0 and 6 the second",
    "converged leg (leg 4) finds a heavier solution that differs in the committed rounds, so the first",
    "one is committed. In windows 2, 3, 4, 5 and 7 the second converged leg finds the same solution",
    "again, a tie that commits the first. Window 1 converges once in leg 1 and then runs out of legs.",
    "The experiment seeds were picked from a search for windows whose second solution differs.",
]


def relay_two_solutions(root):
    bench = relay_bench(TWO_SEED, TWO_GAMMA, TWO_LIMITS)
    context = relay_context(bench, TWO_LIMITS, TWO_PLAN)
    stream = interleave(context.packets()) + ["Q"]
    write_case(root, "relay_two_solutions", TWO_ABOUT, bench, [context], stream, relay=(4, 2, 1), corr=True)


LIGHTER_SEED = 2108
LIGHTER_LEG0_GAMMA = (-24, -8)
LIGHTER_GAMMA = (0, 24)
LIGHTER_LIMITS = [6, 6, 6, 6, 6]
LIGHTER_PLAN = [(9, 3558, 2.0), (9, 3575, 2.0)]

LIGHTER_ABOUT = [
    "A second converged solution lighter than the first. RELAY asks for legs 1 to 4 after leg 0 and two",
    f"solutions. Every leg has an iteration limit of {LIGHTER_LIMITS[0]}. Leg 0 has negative memory weights, "
    f"from {LIGHTER_LEG0_GAMMA[0]} to",
    f"{LIGHTER_LEG0_GAMMA[1]}, and legs 1 to 4 weights from {LIGHTER_GAMMA[0]} to {LIGHTER_GAMMA[1]}. "
    f"Errors are sampled at {LIGHTER_PLAN[0][2]:g} times the schedule's",
    "probabilities.",
    "",
    "The reference model's leg report gives no window converged in leg 0. In windows 3 and 7 leg 1",
    "converges and leg 2 converges again with a lighter solution that differs in the committed rounds,",
    "so leg 2's solution is committed. The other windows find the same solution twice. The experiment",
    "seeds were picked from a search for such windows.",
]


def relay_lighter(root):
    bench = relay_bench(LIGHTER_SEED, LIGHTER_GAMMA, LIGHTER_LIMITS, leg0_range=LIGHTER_LEG0_GAMMA)
    context = relay_context(bench, LIGHTER_LIMITS, LIGHTER_PLAN)
    stream = interleave(context.packets()) + ["Q"]
    write_case(root, "relay_lighter", LIGHTER_ABOUT, bench, [context], stream, relay=(4, 2, 1), corr=True)


LONG_LEG0_LIMIT = 240

LONG_LEG0_ABOUT = [
    "One long leg 0 with the relay controller off, on the tables and experiments of relay_long_legs, so",
    "a reset or an abort can land inside a decode in any build. RELAY.enable is clear and the iteration",
    f"limit (CFG1) is {LONG_LEG0_LIMIT}.",
    "",
    "The reference model's leg report gives, in the first experiment, window 0 converged after 5",
    f"iterations and windows 1, 2 and 3 unconverged after {LONG_LEG0_LIMIT}. An iteration issues at least 12",
    f"records, so window 1 takes at least {12 * LONG_LEG0_LIMIT:,} cycles from its decode start.",
]


def long_leg0(root):
    bench = relay_bench(LONG_SEED, LONG_GAMMA, LONG_LIMITS)
    context = relay_context(bench, [LONG_LEG0_LIMIT], LONG_PLAN)
    stream = interleave(context.packets()) + ["Q"]
    write_case(root, "long_leg0", LONG_LEG0_ABOUT, bench, [context], stream, relay=(4, 1, 0), corr=True)


# MEMORY TERM SIGN (DR2)

MEMORY_SEED = 1506
MEMORY_LIMITS = [2, 8, 8, 0, 0]
MEMORY_GAMMA = (-12, 12)  # 5 fraction bits, zero left out
MEMORY_SCALE = 1.5


def memory_gammas(seed):
    rng = np.random.default_rng(seed)
    gammas = []
    for _ in range(NUM_LEGS):
        gamma = rng.integers(MEMORY_GAMMA[0], MEMORY_GAMMA[1], size=compiler.NUM_BANKS)
        gammas.append(np.where(gamma >= 0, gamma + 1, gamma))
    return gammas


MEMORY_ABOUT = [
    "The memory term changes the sign of a posterior at the first read of an iteration (design review",
    "DR2). RELAY enables legs 1 and 2 after leg 0 with one solution wanted. Leg 0 stops after",
    f"{MEMORY_LIMITS[0]} iterations (CFG1) and legs 1 and 2 after {MEMORY_LIMITS[1]}. Every leg, leg 0 included,",
    f"has a nonzero gamma on every bank, drawn from {MEMORY_GAMMA[0]} to {MEMORY_GAMMA[1]} (5 fraction bits),",
    f"negative on about half of them. Errors are sampled at {MEMORY_SCALE:g} times the schedule's probabilities.",
    "",
    "How the sign change is known: a copy of the reference model, instrumented outside the repository,",
    "counted 166 first reads in this case where sat10(P - M + g) and the stored P differ in sign, and",
    "107 rows whose new posteriors flip a column against the stored sign but not against P'. With the",
    "flip taken against P' instead, the same copy reports window 1 converged in leg 1 after 10",
    "iterations, where the specified rule gives no convergence after 18 iterations over three legs, and",
    "window 4 converged after 6 iterations instead of 5. The seed was picked from a search for such a",
    "difference.",
]


def memory_sign(root):
    bench = Bench("bb72", 4, 2, MEMORY_SEED)
    bench.legs(memory_gammas(MEMORY_SEED), MEMORY_LIMITS)
    context = Context(bench, 0, 2, limit=MEMORY_LIMITS[0])
    context.add(9, MEMORY_SEED, scale=MEMORY_SCALE)
    context.add(7, MEMORY_SEED + 1, scale=MEMORY_SCALE)
    stream = interleave(context.packets()) + ["Q"]
    write_case(root, "memory_sign", MEMORY_ABOUT, bench, [context], stream, relay=(2, 1, 1), corr=True)


# CONVERGENCE AT THE LAST ROW (DR1, R3)

FLIP_GRAPH_SEED = 1640
FLIP_COLUMNS = 128
FLIP_ROWS = [24] * 8 + [8] * 24  # two-record rows and short rows, column degree 3
FLIP_PLAN = [[(1642, 2.0)], [(7365, 1.5)]]  # per context: experiment seed and noise scale


def double_rows_graph(seed):
    """Rows of 24 and 8 edges on 128 columns of degree 3, so most groups hold two records."""
    rng = np.random.default_rng(seed)
    hx = np.zeros((len(FLIP_ROWS), FLIP_COLUMNS), dtype=np.uint8)
    degree = np.zeros(FLIP_COLUMNS, dtype=int)
    for row in rng.permutation(len(FLIP_ROWS)):
        chosen = np.argsort(degree + rng.random(FLIP_COLUMNS))[:FLIP_ROWS[row]]
        hx[row, chosen] = 1
        degree[chosen] += 1
    lx = np.zeros((4, FLIP_COLUMNS), dtype=np.uint8)
    for o in range(4):
        lx[o, rng.choice(FLIP_COLUMNS, size=8, replace=False)] = 1
    return cases.Graph("double_rows", hx, lx)


FLIP_ABOUT = [
    "Convergence decided by the row that would complete the count. Rows of 24 and 8 edges on 128",
    "columns of degree 3 (no measurement errors) put a two-record row with short rows in most groups.",
    "",
    "Context 0 (design review case R3): in window 0 the rows of the first record of a two-record group",
    "bring the count to the window's row count, and a row credited with the second record then flips a",
    "column, so the count returns to 0 and the window converges only after 12 iterations.",
    "",
    "Context 1 (design review DR1): in window 0 a satisfied row that would have completed the count",
    "flips a column instead, so the window converges only after 6 iterations.",
    "",
    "How this is known: a copy of the reference model, instrumented outside the repository, counted",
    "exactly these two events. With completion decided after the first record, the same copy reports",
    "context 0's window 0 converged after 9 iterations. With rows credited when satisfied whatever",
    "their flips, it reports context 1's window 0 converged after 5 iterations with a committed",
    "correction that does not match the syndrome (round 1, detector 7), and context 0's window 0 after",
    "9. The experiment seeds were picked from a search for these events. Windows that do not converge",
    "within 16 iterations are expected here: the noise is high on purpose.",
]


def last_row_flip(root):
    bench = Bench(double_rows_graph(FLIP_GRAPH_SEED), 3, 2, FLIP_GRAPH_SEED, meas_errors=False)
    contexts = [Context(bench, ctx, 2) for ctx in range(len(FLIP_PLAN))]
    for context, experiments in zip(contexts, FLIP_PLAN):
        for seed, scale in experiments:
            context.add(9, seed, scale=scale)
    stream = interleave(*[c.packets() for c in contexts]) + ["Q"]
    write_case(root, "last_row_flip", FLIP_ABOUT, bench, contexts, stream, relay=(0, 1, 0), corr=True)


# SCHEDULE CHANGES INSIDE A WINDOW

SCHED_SEED = 1701
SCHED_IDS = [1, 2, 1, 2, 0, 3, 3, 1, 2, 0, 2, 1, 3]
SCHED_SHORT = 3  # this schedule's directory covers only the first half of the ion slots
LONG_IDLE, SHORT_IDLE, TRANSPORTS = 3000, 150, 8


def sched_tables(ion_slots, seed):
    rng = np.random.default_rng(seed)
    idle = np.zeros((4, noise.NUM_SLOTS), dtype=np.int64)
    transport = np.zeros((4, noise.NUM_SLOTS), dtype=np.int64)
    slots = np.arange(ion_slots)
    idle[0, slots] = SHORT_IDLE
    transport[0, slots] = rng.integers(0, 2, size=ion_slots)
    for schedule, parity in ((1, 0), (2, 1)):
        parked = slots % 2 == parity
        idle[schedule, slots] = np.where(parked, LONG_IDLE, SHORT_IDLE)
        transport[schedule, slots] = np.where(parked, 0, TRANSPORTS)
    half = ion_slots // 2
    idle[SCHED_SHORT, :half] = rng.integers(100, LONG_IDLE, size=half)
    transport[SCHED_SHORT, :half] = rng.integers(0, 13, size=half)
    return idle, transport, {SCHED_SHORT: half}


SCHED_ABOUT = [
    "Schedule IDs that change inside a window, with idle and transport mechanisms. Four schedules are",
    f"loaded. Schedule 0 idles every ion slot for {SHORT_IDLE} ticks. Schedules 1 and 2 idle alternate slots",
    f"for {LONG_IDLE} ticks and move the others {TRANSPORTS} times, with opposite parities. The directory of",
    f"schedule {SCHED_SHORT} covers only the first half of the ion slots, and the table entries past its count",
    "hold 4,095 idle ticks and 255 transports, which must read as zero ticks and zero transports.",
    f"Every round names its own schedule: {', '.join(map(str, SCHED_IDS))}.",
    "Both contexts run the same sampled experiment, context 0 with C = 2 and context 1 with C = 3.",
    "",
    "How the schedule changes matter: with every round of a window given the schedule of the window's",
    "first round, the reference model's results change in 5 of the 10 windows (6 in a build without",
    "the heating term). With the entries past the short count read as stored, 3 windows change in a",
    "build with the heating term.",
]


def sched_change(root):
    code = cases.build_code("bb72", SCHED_SEED)
    ion_slots = code.n + code.hx.shape[0]
    idle, transport, short = sched_tables(ion_slots, SCHED_SEED)
    bench = Bench(code, 4, 2, SCHED_SEED, priors="schedule", idle=idle, transport=transport, sched_slots=short)
    contexts = [Context(bench, 0, 2), Context(bench, 1, 3)]
    for context in contexts:
        context.add(len(SCHED_IDS), SCHED_SEED, sched_ids=SCHED_IDS)
    stream = interleave(*[c.packets() for c in contexts]) + ["Q"]
    write_case(root, "sched_change", SCHED_ABOUT, bench, contexts, stream, relay=(0, 1, 0), corr=True)


# SLOT SPREAD

SPREAD_SEED = 1801
SPREAD_LAST_SLOT = noise.NUM_SLOTS - 1
SPREAD_EXPERIMENTS = ((0, 4, 3, (1, 1, 1, 5, 9)), (1, 3, 2, (7, 2, 1, 6)))  # ctx, C, P, experiment lengths
SPREAD_SHORT = {3: 160, 20: 200}  # schedules whose directory count stops short of the last slot
SPREAD_MAX_TICKS = 64 * 63  # below the saturated end of the PWL table
SPREAD_SCALE = 0.5


class SlotSpread:
    """Mechanism lists whose slots run through every ion slot in each template, in random order."""

    def __init__(self, seed):
        self.seed = seed
        self.lists = {}

    def __call__(self, pos, column, mechanisms):
        if pos not in self.lists:
            self.lists[pos] = {}
            self.rng = np.random.default_rng(self.seed + pos)
            self.draws = []
        if column not in self.lists[pos]:
            self.lists[pos][column] = self.spread(mechanisms)
        return self.lists[pos][column]

    def slot(self, taken):
        while True:
            if not self.draws:
                order = list(self.rng.permutation(noise.NUM_SLOTS))
                # Slots 0 and 255 come early, so even a short block reads both.
                for end in (0, SPREAD_LAST_SLOT):
                    order.remove(end)
                    order.insert(int(self.rng.integers(0, 48)), end)
                self.draws = order
            for i, slot in enumerate(self.draws):
                if slot not in taken:
                    return int(self.draws.pop(i))
            self.draws = []

    def spread(self, mechanisms):
        static = [m for m in mechanisms if m[0] == dem.MECH_STATIC]
        count = int(self.rng.integers(2, 5 - len(static)))
        kinds = [dem.MECH_IDLE] + [int(k) for k in self.rng.choice([dem.MECH_IDLE, dem.MECH_TRANSPORT],
                                                                   size=count - 1)]
        self.rng.shuffle(kinds)
        taken = set()
        result = list(static)
        for kind in kinds:
            slot = self.slot(taken)
            taken.add(slot)
            result.append((kind, slot))
        return result


def spread_schedules(count, seed):
    rng = np.random.default_rng(seed)
    idle = np.zeros((count, noise.NUM_SLOTS), dtype=np.int64)
    transport = np.zeros((count, noise.NUM_SLOTS), dtype=np.int64)
    for schedule in range(count):
        idle[schedule] = rng.choice(SPREAD_MAX_TICKS, size=noise.NUM_SLOTS, replace=False)
        transport[schedule] = rng.permutation(noise.NUM_SLOTS)
    return idle, transport


def spread_llr_tables(seed):
    rng = np.random.default_rng(seed)
    values = [int(v) for v in rng.choice(np.arange(-120, 121), size=64, replace=False)]
    slopes = [int(v) for v in rng.integers(-40, 41, size=64)]
    heat = [int(v) for v in rng.permutation(np.arange(-127, 128))] + [int(rng.integers(-127, 128))]
    return values, slopes, heat


SPREAD_ABOUT = [
    "Idle and transport mechanisms that read every ion slot, with each round on its own schedule. In",
    "every template the mechanisms of the column block run through all 256 ion slots in a random",
    "order, slots 0 and 255 included, with two to four mechanisms per column, idle and transport in",
    "random places of the list and never two on one slot. Every round of the stream names a schedule",
    "of its own. Each schedule gives its slots distinct idle ticks (below 4,032, so that none reads",
    "the saturated end of the PWL table) and a permutation of 0 to 255 as transport counts. The directory",
    " and that of ".join(f"{'of ' if i == 0 else ''}schedule {s} stops at {c} slots"
                         for i, (s, c) in enumerate(SPREAD_SHORT.items())) + ",",
    "and the entries past the count must read as zero ticks and zero transports.",
    "The PWL table holds distinct LLRs of both signs with random slopes, and the heating table",
    "distinct LLRs of both signs, so a value taken from another slot, round or mechanism changes the",
    "column's prior.",
    "",
    "Context 0 (C = W = 4) sends three one-round experiments back to back, then experiments of 5 and",
    "9 rounds whose last windows hold one round. Context 1 (C = 3) sends experiments of 7, 2, 1 and",
    "6 rounds, so its windows hold 4, 3, 2 or 1 rounds. The two streams interleave packet by packet.",
    "",
    "How the slots matter, from the reference model's results of the 14 windows: every window changes",
    "when each mechanism reads the slot one above or one below its own, or the slot of the mechanism",
    "read before it, and in every build option set. Reading slot 1 for slot 0 changes 11 windows (10",
    "without the heating term), and reading slot 254 for slot 255 changes 13 (9). Giving every round",
    "the schedule of the context's next round changes all 14, and that of its previous round 13 (all",
    "but the context's first window, which keeps its own). Reading the entries past the short counts",
    "as stored changes the 3 windows that hold those rounds, with or without the heating term.",
]


def prior_slot_spread(root):
    code = cases.build_code("bb72", SPREAD_SEED)
    rounds = sum(sum(lengths) for _, _, _, lengths in SPREAD_EXPERIMENTS)
    idle, transport = spread_schedules(rounds, SPREAD_SEED)
    bench = Bench(code, 4, 2, SPREAD_SEED, priors="schedule", idle=idle, transport=transport,
                  mechanisms=SlotSpread(SPREAD_SEED))

    images = bench.images
    tables.schedule_images(idle, transport, noise.NUM_SLOTS, images)
    rng = np.random.default_rng(SPREAD_SEED + 2)
    for schedule, count in SPREAD_SHORT.items():
        first = schedule * noise.NUM_SLOTS
        images.put(tables.SCHED_DIR, schedule, [first | (count << 16)])
        idle[schedule, count:] = 0
        transport[schedule, count:] = 0
        for i in range(count, noise.NUM_SLOTS):
            images.put(tables.SCHED, first + i, [int(rng.integers(1, 1 << 16)) | (int(rng.integers(1, 256)) << 16)])
    values, slopes, heat = spread_llr_tables(SPREAD_SEED + 3)
    bench.pwl, bench.heat = (values, slopes), heat
    tables.pwl_images(values, slopes, images)
    tables.heat_images(heat, images)
    for pos in range(dem.NUM_POSITIONS):
        used = {slot for mechs in bench.decoder.template(pos).mechanisms for kind, slot in mechs
                if kind != dem.MECH_STATIC}
        if not {0, SPREAD_LAST_SLOT} <= used:
            raise RuntimeError(f"prior_slot_spread: position {pos} does not read slots 0 and {SPREAD_LAST_SLOT}")

    contexts = []
    schedule = 0
    for ctx, commit, phases, lengths in SPREAD_EXPERIMENTS:
        context = Context(bench, ctx, commit, phases=phases)
        for number, length in enumerate(lengths):
            context.add(length, SPREAD_SEED + 10 * ctx + number, sched_ids=range(schedule, schedule + length),
                        scale=SPREAD_SCALE)
            schedule += length
        contexts.append(context)
    stream = interleave(*[c.packets() for c in contexts]) + ["Q"]
    write_case(root, "prior_slot_spread", SPREAD_ABOUT, bench, contexts, stream, relay=(0, 1, 0), corr=True)


# EQUAL WEIGHTS

EQUAL_SEED = 2401
EQUAL_IDLE = 400  # idle ticks of every ion slot, so every data column has the same prior
EQUAL_GAMMA = 8
EQUAL_LIMITS = [4, 8, 8, 8, 8]
EQUAL_PATHS = ((0, 16), (1, 28))  # two pairs of toric4 columns with the same syndrome

EQUAL_ABOUT = [
    "Two converged legs of equal weight with different decisions, built rather than searched for.",
    "The toric code on a 4 x 4 torus has two defects joined by two paths of two columns each,",
    f"{EQUAL_PATHS[0]} and {EQUAL_PATHS[1]}, and the mirror that swaps the paths keeps the graph. Every ion slot",
    f"idles for {EQUAL_IDLE} ticks and nothing moves, so every column has the same prior, and windows hold",
    "one round without measurement errors. The first experiment's round 0 has errors on the first",
    "path only, and its later rounds and the second experiment have none.",
    "",
    f"RELAY asks for legs 1 and 2 after leg 0 and two solutions. Leg 0 ({EQUAL_LIMITS[0]} iterations, gamma 0)",
    "keeps the symmetry and fails. Leg 1 has gamma "
    f"{EQUAL_GAMMA} on the banks of one path and -{EQUAL_GAMMA} on the other, leg 2",
    "the opposite, so each converges on its own path. The reference model's leg report gives, in",
    "window 0, leg 1 and leg 2 converged with weight 84 and different decisions, and leg 1's solution",
    "committed, the earliest on a tie.",
]


def relay_equal_weight(root):
    slots = noise.NUM_SLOTS
    idle = np.full((cases.NUM_SCHEDULES, slots), EQUAL_IDLE, dtype=np.int64)
    transport = np.zeros((cases.NUM_SCHEDULES, slots), dtype=np.int64)
    bench = Bench("toric4", 1, 2, EQUAL_SEED, meas_errors=False, idle=idle, transport=transport)
    position = dem.position(dem.START_EXP, dem.END_EXP)
    placement = bench.tset.compiled[bench.tset.template_of(0, position)].placement
    banks = [[placement.slots[column] % compiler.NUM_BANKS for column in path] for path in EQUAL_PATHS]
    if set(banks[0]) & set(banks[1]):
        raise RuntimeError("relay_equal_weight: the two paths share a bank")
    gammas = [np.zeros(compiler.NUM_BANKS, dtype=int) for _ in range(NUM_LEGS)]
    for bank in banks[0]:
        gammas[1][bank], gammas[2][bank] = EQUAL_GAMMA, -EQUAL_GAMMA
    for bank in banks[1]:
        gammas[1][bank], gammas[2][bank] = -EQUAL_GAMMA, EQUAL_GAMMA
    bench.legs(gammas, EQUAL_LIMITS)
    context = Context(bench, 0, 1, limit=EQUAL_LIMITS[0])
    context.add(3, EQUAL_SEED, scale=0.0, forced=[(0, column) for column in EQUAL_PATHS[0]])
    context.add(2, EQUAL_SEED + 1, scale=0.0)
    stream = interleave(context.packets()) + ["Q"]
    write_case(root, "relay_equal_weight", EQUAL_ABOUT, bench, [context], stream, relay=(2, 2, 1), corr=True)


CASES = [graph_error, graph_error_tail, memory_sign, last_row_flip, one_round_windows, stale_carry,
         relay_all_fail, sched_change, relay_late_leg, relay_register, relay_long_legs, long_leg0,
         relay_two_solutions, relay_lighter, relay_equal_weight, prior_slot_spread]


def generate(root, only=None):
    import osd_cases
    for case in CASES + osd_cases.CASES:
        if only and case.__name__ not in only:
            continue
        case(root)
        print(f"{case.__name__}: directed")
