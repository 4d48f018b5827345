import benes
import compiler
import dem

# TABLE IDS AND ENTRY SIZES
GRAPH, TMPL_DIR, MECH, COL_CMT, OBS, BND, LEG, SCHED, SCHED_DIR, PWL, HEAT = range(11)
WORDS_PER_ENTRY = {GRAPH: 81, TMPL_DIR: 2, MECH: 2, COL_CMT: 1, OBS: 1, BND: 1, LEG: 33,
                   SCHED: 1, SCHED_DIR: 1, PWL: 1, HEAT: 1}
NAMES = {GRAPH: "graph", TMPL_DIR: "template_dir", MECH: "mechanism", COL_CMT: "column_commit",
         OBS: "observable", BND: "boundary", LEG: "leg", SCHED: "schedule", SCHED_DIR: "schedule_dir",
         PWL: "pwl", HEAT: "heating"}

# GRAPH RECORD LAYOUT
BANK_BITS = 11
BENES_BASE = 1408
CNP_BASE = 2240
CNP_BITS = 43
HALF_BITS = 21
GROUP_LAST_BIT = 2584


def set_field(value, lsb, width, field):
    mask = (1 << width) - 1
    if field & ~mask and field >= 0:
        raise ValueError(f"field value {field} does not fit {width} bits")
    return value | ((field & mask) << lsb)


def get_field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def to_words(value, count):
    return [(value >> (32 * i)) & 0xFFFFFFFF for i in range(count)]


def from_words(words):
    value = 0
    for i, word in enumerate(words):
        value |= word << (32 * i)
    return value


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


# GRAPH RECORDS

def pack_record(record):
    value = 0
    for bank, (offset, word, _) in record.banks.items():
        base = BANK_BITS * bank
        value = set_field(value, base, 8, word)
        value = set_field(value, base + 8, 2, offset)
        value |= 1 << (base + 10)
    value |= benes.pack(record.control) << BENES_BASE
    for k, cnp in enumerate(record.cnp):
        for h, half in enumerate(cnp["half"]):
            if half is None:
                continue
            base = CNP_BASE + CNP_BITS * k + HALF_BITS * h
            value = set_field(value, base, 9, half["det"])
            value = set_field(value, base + 9, 9, half["cs"])
            value |= int(half["last"]) << (base + 18)
            value |= int(half["first"]) << (base + 19)
            value |= 1 << (base + 20)
        if cnp["pair"]:
            value |= 1 << (CNP_BASE + CNP_BITS * k + 42)
    if record.group_last:
        value |= 1 << GROUP_LAST_BIT
    return to_words(value, WORDS_PER_ENTRY[GRAPH])


def unpack_record(words):
    value = from_words(words)
    banks = {}
    for bank in range(compiler.NUM_BANKS):
        base = BANK_BITS * bank
        if get_field(value, base + 10, 1):
            banks[bank] = (get_field(value, base + 8, 2), get_field(value, base, 8))
    control = [[get_field(value, BENES_BASE + 64 * s + i, 1) for i in range(64)] for s in range(13)]
    cnps = []
    for k in range(compiler.NUM_CNP):
        halves = []
        for h in range(2):
            base = CNP_BASE + CNP_BITS * k + HALF_BITS * h
            halves.append({"valid": get_field(value, base + 20, 1), "first": get_field(value, base + 19, 1),
                           "last": get_field(value, base + 18, 1), "cs": get_field(value, base + 9, 9),
                           "det": get_field(value, base, 9)})
        cnps.append({"pair": get_field(value, CNP_BASE + CNP_BITS * k + 42, 1), "half": halves})
    return {"banks": banks, "control": control, "cnp": cnps, "group_last": get_field(value, GROUP_LAST_BIT, 1)}


# TEMPLATE TABLES

class Images:
    """Entry lists of every table, each entry a list of 32-bit words."""

    def __init__(self):
        self.entries = {table: [] for table in WORDS_PER_ENTRY}

    def put(self, table, index, words):
        entries = self.entries[table]
        while len(entries) <= index:
            entries.append([0] * WORDS_PER_ENTRY[table])
        entries[index] = list(words)


def mechanism_words(mechs):
    if len(mechs) > 4:
        raise ValueError("more than four mechanisms on a column")
    value = 0
    for i, (kind, argument) in enumerate(mechs):
        value = set_field(value, 10 * i, 8, argument & 0xFF)
        value = set_field(value, 10 * i + 8, 2, kind)
    return to_words(value, 2)


def template_images(tset, images):
    """Graph records, directory, mechanism, commit, observable and boundary lists of a template set."""
    record_base = 0
    column_base = 0
    column_ranges = {}
    observable_lists = {}
    boundary_lists = {}
    for t, compiled in enumerate(tset.compiled):
        for i, record in enumerate(compiled.records):
            images.put(GRAPH, record_base + i, pack_record(record))

        template = compiled.template
        slots = compiled.placement.slots
        key = (tuple(slots[:template.block_size]), tuple(map(tuple, template.mechanisms)),
               tuple(map(tuple, template.observables)), tuple(map(tuple, template.boundary)))
        if key not in column_ranges:
            column_ranges[key] = column_base
            for column in range(template.block_size):
                entry = column_base + slots[column]
                images.put(MECH, entry, mechanism_words(template.mechanisms[column]))
                obs = tuple(template.observables[column])
                bnd = tuple(template.boundary[column])
                obs_start = list_start(observable_lists, obs, images, OBS, lambda o: [o])
                bnd_start = list_start(boundary_lists, bnd, images, BND, lambda e: [e[1] | (e[0] << 9)])
                if len(obs) > 15 or len(bnd) > 15:
                    raise ValueError("a column list is longer than 15 entries")
                value = obs_start | (len(obs) << 12) | (bnd_start << 16) | (len(bnd) << 28)
                images.put(COL_CMT, entry, [value])
            for pad in range(compiled.words * compiler.NUM_BANKS):
                if pad not in slots[:template.block_size]:
                    images.put(MECH, column_base + pad, [0, 0])
                    images.put(COL_CMT, column_base + pad, [0])
            column_base += compiled.words * compiler.NUM_BANKS
        value = 0
        value = set_field(value, 0, 10, record_base)
        value = set_field(value, 10, 10, len(compiled.records))
        value = set_field(value, 20, 8, compiled.words)
        value = set_field(value, 28, 12, compiled.rows)
        value = set_field(value, 40, 9, compiled.cs_words)
        value = set_field(value, 49, 15, column_ranges[key])
        images.put(TMPL_DIR, t, to_words(value, 2))
        record_base += len(compiled.records)
    return images


def list_start(lists, items, images, table, encode):
    """Start of a stored list equal to items, stored once; empty lists start at 0."""
    if not items:
        return 0
    if items not in lists:
        start = len(images.entries[table])
        for i, item in enumerate(items):
            images.put(table, start + i, encode(item))
        lists[items] = start
    return lists[items]


# SCHEDULE AND LEG TABLES

def schedule_images(idle, transport, slots, images):
    for s in range(idle.shape[0]):
        first = s * slots
        images.put(SCHED_DIR, s, [first | (slots << 16)])
        for i in range(slots):
            images.put(SCHED, first + i, [int(idle[s, i]) | (int(transport[s, i]) << 16)])
    return images


def pwl_images(llr, slope, images):
    for k in range(64):
        images.put(PWL, k, [(int(llr[k]) & 0xFF) | ((int(slope[k]) & 0xFF) << 8)])
    return images


def heat_images(heat, images):
    for k in range(256):
        images.put(HEAT, k, [int(heat[k]) & 0xFF])
    return images


def leg_images(gammas, limits, images):
    for leg, (gamma, limit) in enumerate(zip(gammas, limits)):
        words = []
        for k in range(32):
            value = 0
            for i in range(4):
                value |= (int(gamma[4 * k + i]) & 0x3F) << (8 * i)
            words.append(value)
        words.append(limit & 0xFF)
        images.put(LEG, leg, words)
    return images


# READ BACK

def window_graph(images, position_map, positions, parity_split=True):
    """Rebuild a window's rows from the table images alone, routing every record through the network.

    Returns rows as (round, detector) -> sorted window slots, and the block base words.
    """
    directory = []
    for words in images.entries[TMPL_DIR]:
        value = from_words(words)
        directory.append({"rec_base": get_field(value, 0, 10), "rec_count": get_field(value, 10, 10),
                          "words": get_field(value, 20, 8), "rows": get_field(value, 28, 12),
                          "cs_words": get_field(value, 40, 9)})
    temps = []
    for j, pos in enumerate(positions):
        index = pos + (dem.NUM_POSITIONS if parity_split and j % 2 else 0)
        temps.append(directory[position_map[index]])
    bases = [0]
    cs_bases = [0]
    for temp in temps:
        bases.append(bases[-1] + temp["words"])
        cs_bases.append(cs_bases[-1] + temp["cs_words"])

    rows = {}
    check_state = {}
    for j, temp in enumerate(temps):
        open_rows = {}
        group_slots = set()
        for r in range(temp["rec_count"]):
            record = unpack_record(images.entries[GRAPH][temp["rec_base"] + r])
            inputs = [None] * compiler.NUM_BANKS
            for bank, (offset, word) in record["banks"].items():
                if j - offset < 0 or word >= temps[j - offset]["words"]:
                    raise ValueError(f"round {j}: bank {bank} names a block outside the window")
                inputs[bank] = (bases[j - offset] + word) * compiler.NUM_BANKS + bank
            lanes = benes.simulate(record["control"], inputs)
            slots_here = {s for s in inputs if s is not None}
            if slots_here & group_slots:
                raise ValueError(f"round {j}: a slot is named twice in one group")
            group_slots |= slots_here
            for k, cnp in enumerate(record["cnp"]):
                halves = [0, 1] if cnp["pair"] else [0]
                for h in halves:
                    half = cnp["half"][h]
                    if not half["valid"]:
                        continue
                    width = compiler.SEG_LANES if cnp["pair"] else compiler.CNP_LANES
                    lane0 = compiler.CNP_LANES * k + compiler.SEG_LANES * h
                    edges = [s for s in lanes[lane0:lane0 + width] if s is not None]
                    key = (j, half["det"])
                    if half["first"]:
                        open_rows[(k, h)] = key
                        rows[key] = []
                        check_state[key] = (k, cs_bases[j] + half["cs"])
                    if open_rows.get((k, h)) != key:
                        raise ValueError(f"round {j}: processor {k} continues a row it never opened")
                    rows[key].extend(edges)
                    if half["last"]:
                        del open_rows[(k, h)]
            if record["group_last"]:
                group_slots = set()
        if open_rows:
            raise ValueError(f"round {j}: a row is left open at the end of the template")
    used = {}
    for key, (k, word) in check_state.items():
        used.setdefault((k, word), []).append(key)
    for (k, word), keys in used.items():
        if len(keys) > 2:
            raise ValueError(f"check-state word {word} of processor {k} holds {len(keys)} rows")
    return {key: sorted(edges) for key, edges in rows.items()}, bases


def expected_window_graph(model, tset, positions):
    """The same rows from the detector error model and the compiler's placement."""
    temps = compiler.window_templates(tset, positions)
    bases = compiler.block_bases(temps)
    rows = {}
    for j, compiled in enumerate(temps):
        for i, edges in enumerate(compiled.template.rows):
            slots = []
            for offset, column in edges:
                placement = temps[j - offset].placement
                slots.append(bases[j - offset] * compiler.NUM_BANKS + placement.slots[column])
            rows[(j, i)] = sorted(slots)
    return rows, bases


def column_lists(images, template, slot):
    """Observables and boundary entries of column slot (w * 128 + b) of a template, from the images."""
    directory = from_words(images.entries[TMPL_DIR][template])
    entry = get_field(directory, 49, 15) + slot
    value = images.entries[COL_CMT][entry][0]
    obs_start, obs_count = get_field(value, 0, 12), get_field(value, 12, 4)
    bnd_start, bnd_count = get_field(value, 16, 12), get_field(value, 28, 4)
    observables = [images.entries[OBS][obs_start + i][0] & 0x3F for i in range(obs_count)]
    boundary = [(get_field(images.entries[BND][bnd_start + i][0], 9, 2),
                 get_field(images.entries[BND][bnd_start + i][0], 0, 9)) for i in range(bnd_count)]
    return observables, boundary
