import math
import numpy as np

import dem

# PHYSICAL MODEL
# Idle dephasing flips Z with p = (1 - exp(-ticks / T2)) / 2, each transport adds an
# independent flip with probability HEAT_P, and readout flips the outcome with READOUT_P.
T2_TICKS = 40000.0
HEAT_P = 0.002
READOUT_P = 0.004
NUM_SLOTS = 256
MAX_IDLE = 4095
MAX_TRANSPORT = 15

# FIXED POINT
LLR_FRAC = 3
LLR_MAX = 127


def p_idle(ticks):
    return 0.5 * (1.0 - np.exp(-np.asarray(ticks, dtype=float) / T2_TICKS))


def p_transport(count):
    return 1.0 - (1.0 - HEAT_P) ** np.asarray(count, dtype=float)


def xor_prob(p, q):
    return p * (1.0 - q) + q * (1.0 - p)


def llr(p):
    p = np.clip(np.asarray(p, dtype=float), 1e-12, 0.5)
    return np.log((1.0 - p) / p)


def quantize(value):
    """LLR in natural units to signed 8-bit with 3 fraction bits, round half away, saturated."""
    scaled = np.asarray(value, dtype=float) * (1 << LLR_FRAC)
    rounded = np.sign(scaled) * np.floor(np.abs(scaled) + 0.5)
    return np.clip(rounded, -LLR_MAX, LLR_MAX).astype(np.int64)


# SYNTHETIC SCHEDULES

def synthetic_schedules(count, seed, active_slots):
    """Per schedule, per ion slot: idle ticks and transport count."""
    rng = np.random.default_rng(seed)
    idle = np.zeros((count, NUM_SLOTS), dtype=np.int64)
    transport = np.zeros((count, NUM_SLOTS), dtype=np.int64)
    for s in range(count):
        # ions parked in a storage zone idle longer and move less
        zones = rng.integers(0, 3, size=NUM_SLOTS)
        base = np.array([120, 400, 1200])[zones]
        idle[s] = np.clip(base + rng.integers(-60, 61, size=NUM_SLOTS) * (1 + zones), 0, MAX_IDLE)
        transport[s] = np.clip(rng.poisson(np.array([3.0, 1.5, 0.5])[zones]), 0, MAX_TRANSPORT)
    idle[:, active_slots:] = 0
    transport[:, active_slots:] = 0
    return idle, transport


def round_schedule_ids(rounds, count, seed, change_every=3):
    """Schedule ID per round, changing every few rounds so that windows see several."""
    rng = np.random.default_rng(seed)
    ids = []
    current = int(rng.integers(0, count))
    for r in range(rounds):
        if r and r % change_every == 0:
            current = int(rng.integers(0, count))
        ids.append(current)
    return ids


# COLUMN PROBABILITIES

def mechanism_prob(kind, argument, idle, transport):
    if kind == dem.MECH_IDLE:
        return float(p_idle(idle[argument]))
    if kind == dem.MECH_TRANSPORT:
        return float(p_transport(transport[argument]))
    if kind == dem.MECH_STATIC:
        return 1.0 / (1.0 + math.exp(argument / float(1 << LLR_FRAC)))
    return 0.0


def column_probs(template, idle, transport):
    probs = np.zeros(template.block_size)
    for column, mechs in enumerate(template.mechanisms):
        p = 0.0
        for kind, argument in mechs:
            p = xor_prob(p, mechanism_prob(kind, argument, idle, transport))
        probs[column] = p
    return probs


def experiment_probs(model, rounds, schedule_ids, idle, transport):
    positions = dem.window_positions(rounds, True, True)
    return [column_probs(model.template(pos), idle[schedule_ids[r]], transport[schedule_ids[r]])
            for r, pos in enumerate(positions)]


def static_priors(model, idle, transport):
    """One LLR per column of the full block, from the mean probability over schedules."""
    temp = model.template(dem.position(dem.START_INTERIOR, dem.END_NOT_LAST))
    probs = np.mean([column_probs(temp, idle[s], transport[s]) for s in range(idle.shape[0])], axis=0)
    return quantize(llr(probs))


# SAMPLING

class Shot:
    def __init__(self, flips, measurements, detectors, observables, errors):
        self.flips = flips  # per round, per column of that round's block
        self.measurements = measurements  # rounds x checks, as the ingest receives them
        self.detectors = detectors  # rounds x checks
        self.observables = observables  # final logical flips
        self.errors = errors  # concatenated column vector in experiment order


def sample(model, probs, rng, zero=False):
    """Run the physical process round by round; the last round is a perfect readout."""
    rounds = len(probs)
    checks, n = model.checks, model.n
    cumulative = np.zeros(n, dtype=np.uint8)
    previous = np.zeros(checks, dtype=np.uint8)
    flips, measurements, detectors = [], [], []
    for r in range(rounds):
        block = np.zeros(len(probs[r]), dtype=np.uint8)
        if not zero:
            block = (rng.random(len(probs[r])) < probs[r]).astype(np.uint8)
        cumulative ^= block[:n]
        outcome = (model.h.astype(np.int64) @ cumulative % 2).astype(np.uint8)
        if r != rounds - 1 and model.meas_errors:
            outcome ^= block[n:n + checks]
        flips.append(block)
        measurements.append(outcome)
        detectors.append(outcome ^ previous)
        previous = outcome
    observables = (model.obs.astype(np.int64) @ cumulative % 2).astype(np.uint8)
    return Shot(flips, np.array(measurements), np.array(detectors), observables, np.concatenate(flips))


# FIXED-POINT PRIOR PATH

CORRECTION = [5, 3, 2, 1, 1, 0, 0, 0]
PWL_SHIFT = 6


def sat8(value):
    return max(-LLR_MAX, min(LLR_MAX, int(value)))


def table_llr(value):
    return -LLR_MAX if value == -128 else int(value)


def correction(x):
    return CORRECTION[min(x // 4, 7)]


def boxplus(a, b):
    sign = (1 if a >= 0 else -1) * (1 if b >= 0 else -1)
    smaller = min(abs(a), abs(b))
    t = smaller + correction(abs(a) + abs(b)) - correction(abs(abs(a) - abs(b)))
    return sat8(sign * max(0, t))


def pwl_table(shift=PWL_SHIFT):
    """64 breakpoints of the idle LLR with slopes to the next breakpoint."""
    points = quantize(llr(p_idle(np.arange(65) << shift)))
    values = [int(v) for v in points[:64]]
    slopes = [max(-128, min(127, int(points[k + 1]) - int(points[k]))) for k in range(64)]
    return values, slopes


def heat_table():
    return [int(v) for v in quantize(llr(p_transport(np.arange(256))))]


def idle_llr(ticks, values, slopes, shift=PWL_SHIFT):
    k = ticks >> shift
    if k > 63:
        return sat8(table_llr(values[63]) + slopes[63])
    return sat8(table_llr(values[k]) + (slopes[k] * (ticks % (1 << shift))) // (1 << shift))


def fixed_prior(mechs, idle, transport, values, slopes, heat, heating=True, shift=PWL_SHIFT):
    result = None
    for kind, argument in mechs:
        if kind == dem.MECH_STATIC:
            value = table_llr(argument - 256 if argument > 127 else argument)
        elif kind == dem.MECH_IDLE:
            value = idle_llr(int(idle[argument]), values, slopes, shift)
        elif kind == dem.MECH_TRANSPORT and heating:
            value = table_llr(heat[min(int(transport[argument]), 255)])
        else:
            continue
        result = value if result is None else boxplus(result, value)
    return LLR_MAX if result is None else result
