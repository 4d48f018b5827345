import numpy as np

# ROUND POSITIONS (start kind x 3 + end kind)
START_INTERIOR, START_WINDOW, START_EXP = 0, 1, 2
END_NOT_LAST, END_WINDOW, END_EXP = 0, 1, 2
START_NAMES = ["interior", "window_start", "exp_start"]
END_NAMES = ["not_last", "window_end", "exp_end"]
NUM_POSITIONS = 9

# MECHANISM KINDS
MECH_NONE, MECH_STATIC, MECH_IDLE, MECH_TRANSPORT = 0, 1, 2, 3


def position(start, end):
    return start * 3 + end


def window_positions(rounds, exp_first, exp_last):
    positions = []
    for index in range(rounds):
        start = START_INTERIOR if index else (START_EXP if exp_first else START_WINDOW)
        end = END_NOT_LAST if index != rounds - 1 else (END_EXP if exp_last else END_WINDOW)
        positions.append(position(start, end))
    return positions


class Template:
    """Rows of one round, with columns as (round offset, column index inside that block)."""

    def __init__(self, pos, rows, block_size, observables, boundary, mechanisms, kinds):
        self.pos = pos
        self.rows = rows
        self.block_size = block_size
        self.observables = observables  # per own column, list of observable indices
        self.boundary = boundary  # per own column, list of (round delta, detector)
        self.mechanisms = mechanisms  # per own column, list of (kind, argument)
        self.kinds = kinds  # per own column, "data" or "meas"


class PhenomenologicalDem:
    """Z errors decoded with X checks: data flips each round and measurement flips."""

    def __init__(self, code, meas_llr=None, heating=True, meas_errors=True, static=None):
        self.code = code
        self.meas_errors = meas_errors
        self.static = static  # one fixed LLR per column of the full block, replacing the mechanisms
        self.mechanism_edit = None  # (pos, column, mechanisms) to the column's own list
        self.h = code.hx
        self.obs = code.lx
        self.checks, self.n = self.h.shape
        self.heating = heating
        self.meas_llr = meas_llr
        self.data_slot = list(range(self.n))
        self.ancilla_slot = [self.n + i for i in range(self.checks)]
        self.supports = [list(np.flatnonzero(self.h[i])) for i in range(self.checks)]
        self.obs_of = [list(np.flatnonzero(self.obs[:, j])) for j in range(self.n)]

    def block_size(self, end):
        return self.n + (self.checks if self.meas_errors and end != END_EXP else 0)

    def template(self, pos):
        start, end = divmod(pos, 3)
        has_meas = self.meas_errors and end != END_EXP
        rows = []
        for i in range(self.checks):
            row = [(0, j) for j in self.supports[i]]
            if has_meas:
                row.append((0, self.n + i))
            if start == START_INTERIOR and self.meas_errors:
                row.append((1, self.n + i))
            rows.append(row)

        size = self.block_size(end)
        observables, boundary, mechanisms, kinds = [], [], [], []
        for column in range(size):
            if column < self.n:
                slot = self.data_slot[column]
                mech = [(MECH_IDLE, slot)]
                if self.heating:
                    mech.append((MECH_TRANSPORT, slot))
                observables.append(list(self.obs_of[column]))
                boundary.append([])
                kinds.append("data")
            else:
                check = column - self.n
                mech = [(MECH_IDLE, self.ancilla_slot[check])]
                if self.meas_llr is not None:
                    mech.insert(0, (MECH_STATIC, self.meas_llr))
                observables.append([])
                boundary.append([(1, check)])
                kinds.append("meas")
            if self.mechanism_edit is not None:
                mech = self.mechanism_edit(pos, column, mech)
            if self.static is not None:
                mech = [(MECH_STATIC, int(self.static[column]))]
            mechanisms.append(mech)
        return Template(pos, rows, size, observables, boundary, mechanisms, kinds)

    def templates(self):
        return {pos: self.template(pos) for pos in range(NUM_POSITIONS)}

    def stitch(self, positions):
        """Window (or whole experiment) check matrix with its column map."""
        temps = [self.template(pos) for pos in positions]
        bases = np.cumsum([0] + [t.block_size for t in temps])
        matrix = np.zeros((len(positions) * self.checks, bases[-1]), dtype=np.uint8)
        for r, temp in enumerate(temps):
            for i, row in enumerate(temp.rows):
                for offset, column in row:
                    matrix[r * self.checks + i, bases[r - offset] + column] ^= 1
        column_round = np.concatenate([np.full(t.block_size, r) for r, t in enumerate(temps)])
        column_index = np.concatenate([np.arange(t.block_size) for t in temps])
        observables = np.zeros((self.obs.shape[0], bases[-1]), dtype=np.uint8)
        for r, temp in enumerate(temps):
            for column, obs_list in enumerate(temp.observables):
                for o in obs_list:
                    observables[o, bases[r] + column] = 1
        return matrix, observables, column_round, column_index, bases

    def boundary_effect(self, positions, errors, next_rounds):
        """Detectors of rounds after the window toggled by set columns, from boundary lists."""
        temps = [self.template(pos) for pos in positions]
        bases = np.cumsum([0] + [t.block_size for t in temps])
        carry = np.zeros((next_rounds, self.checks), dtype=np.uint8)
        for r, temp in enumerate(temps):
            for column in np.flatnonzero(errors[bases[r]:bases[r + 1]]):
                for delta, det in temp.boundary[column]:
                    target = r + delta - len(positions)
                    if 0 <= target < next_rounds:
                        carry[target, det] ^= 1
        return carry
