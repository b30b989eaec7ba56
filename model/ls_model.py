"""lin_solve reference model: initial and final state of a GF(2) linear block from a window of
its tap, after D. V. Speransky, "Lectures on the Theory of Experiments with Finite Automata",
lectures "Homing and diagnostic experiments with stationary and non-stationary linear automata"
and "Experiments in the space of generalized states". The answers come from galois row reduction
of the whole stacked system, not from an online pivot order."""

from dataclasses import dataclass

import galois
import numpy as np

GF2 = galois.GF(2)


def gf(values):
    return GF2(np.asarray(values, dtype=np.int64) % 2)


def bits_to_int(vector):
    """Bit j of the integer is coordinate j of the vector (state bit s_(j+1) of the lectures)."""
    return int(sum(int(bit) << index for index, bit in enumerate(np.asarray(vector))))


def int_to_bits(value, width):
    return [(value >> index) & 1 for index in range(width)]


class LinearBlock:
    """s(t+1) = A s(t) + B u(t), y(t) = C s(t) + D u(t) over GF(2): n states, l inputs, m outputs."""

    def __init__(self, a, b, c, d):
        self.a, self.b, self.c, self.d = (gf(x) for x in (a, b, c, d))
        self.n = self.a.shape[0]
        self.l = self.b.shape[1]
        self.m = self.c.shape[0]
        assert self.a.shape == (self.n, self.n)
        assert self.b.shape == (self.n, self.l)
        assert self.c.shape == (self.m, self.n)
        assert self.d.shape == (self.m, self.l)

    def power(self, count):
        result = GF2.Identity(self.n)
        for _ in range(count):
            result = result @ self.a
        return result

    def simulate(self, start, inputs, faults=None):
        """Outputs y(0) .. y(T-1) and the states s(0) .. s(T) for inputs u(0) .. u(T-1) from s(0) =
        start. faults maps a sample index to an output mask XORed into that sample's y (an
        output-bit fault of the block under test); the states are the good block's."""
        state = gf(start)
        states = [state]
        outputs = []
        for index, u in enumerate(inputs):
            u = gf(u)
            y = self.c @ state + self.d @ u
            if faults and index in faults:
                y = y + gf(int_to_bits(faults[index], self.m))
            outputs.append(y)
            state = self.a @ state + self.b @ u
            states.append(state)
        return outputs, states


def input_response(block, inputs):
    """q(0) .. q(T): q(0) = 0, q(t+1) = A q(t) + B u(t), the inputs' share of the state."""
    q = GF2.Zeros(block.n)
    result = [q]
    for u in inputs:
        q = block.a @ q + block.b @ gf(u)
        result.append(q)
    return result


@dataclass
class Equation:
    sample: int  # t
    output: int  # j: the row of C
    coeff: np.ndarray  # row j of C A^t, over s(0)
    rhs: int  # y_j(t) + (C q(t))_j + (D u(t))_j


def equations(block, inputs, outputs):
    """The stacked system (C A^t) s(0) = y(t) + C q(t) + D u(t), in sample order, then output
    order."""
    qs = input_response(block, inputs)
    power = GF2.Identity(block.n)
    result = []
    for t, (u, y) in enumerate(zip(inputs, outputs)):
        rows = block.c @ power
        rhs = gf(y) + block.c @ qs[t] + block.d @ gf(u)
        for j in range(block.m):
            result.append(Equation(t, j, np.asarray(rows[j], dtype=np.int64), int(rhs[j])))
        power = power @ block.a
    return result


def rank(rows, width):
    if len(rows) == 0:
        return 0
    return int(np.linalg.matrix_rank(gf(np.asarray(rows).reshape(len(rows), width))))


def consistent(rows, rhs, width):
    """G x = r has a solution: the augmented matrix has the rank of G."""
    if len(rows) == 0:
        return True
    augmented = np.concatenate([np.asarray(rows).reshape(len(rows), width),
                                np.asarray(rhs).reshape(len(rows), 1)], axis=1)
    return rank(augmented, width + 1) == rank(rows, width)


def first_inconsistent(rows, rhs, width):
    """Index of the equation whose addition first makes the prefix system unsolvable, or None.
    Inconsistency of a prefix only grows with the prefix, so a binary search on it suffices."""
    if consistent(rows, rhs, width):
        return None
    low, high = 0, len(rows)  # prefix of low rows is consistent, of high rows is not
    while high - low > 1:
        middle = (low + high) // 2
        if consistent(rows[:middle], rhs[:middle], width):
            low = middle
        else:
            high = middle
    return high - 1


class RowSpace:
    """The row space of a set of coefficient rows with one particular solution of the system."""

    def __init__(self, rows, rhs, width):
        self.width = width
        if len(rows) == 0:
            self.basis = GF2.Zeros((0, width))
            self.solution = GF2.Zeros(width)
            self.rank = 0
            return
        matrix = gf(np.asarray(rows).reshape(len(rows), width))
        augmented = np.concatenate([matrix, gf(np.asarray(rhs).reshape(len(rows), 1))], axis=1)
        reduced = augmented.row_reduce()
        self.rank = rank(matrix, width)
        assert rank(augmented, width + 1) == self.rank, "system is inconsistent"
        self.basis = reduced[:self.rank, :width]
        # Free unknowns 0: every pivot unknown equals its row's right-hand side.
        self.solution = GF2.Zeros(width)
        for row in reduced[:self.rank]:
            pivot = int(np.flatnonzero(np.asarray(row[:width]))[0])
            self.solution[pivot] = row[width]

    def contains(self, row):
        if self.rank == 0:
            return not np.any(np.asarray(row) % 2)
        stacked = np.concatenate([self.basis, gf(np.asarray(row).reshape(1, self.width))], axis=0)
        return rank(stacked, self.width) == self.rank

    def query(self, row, rhs=0):
        """A query row [row | rhs]: (determined, value). Determined when row lies in the row space;
        its value is then row . s + rhs, the same for every solution s."""
        if not self.contains(row):
            return False, 0
        return True, int(gf(row) @ self.solution + GF2(rhs % 2))


@dataclass
class Solution:
    """What a window determines. For an inconsistent window the rank, masks and values are
    those of the equations before the first inconsistent one (prefix_*), and of all equations
    for a consistent window."""

    n: int
    equations: list
    consistent: bool
    first_bad: int  # index into equations, or None
    bad_sample: int
    bad_output: int
    rank: int
    s0_mask: int
    s0_value: int
    st_mask: int
    st_value: int
    final_state_true: int  # s(T) of the good block from the start state (not part of a result)

    @property
    def unique(self):
        return self.consistent and self.s0_mask == (1 << self.n) - 1


def determined(space, block, window, q_final):
    """Masks and values of s(0) (unit rows e_j) and of s(T) (rows of A^T with q(T))."""
    s0_mask = s0_value = st_mask = st_value = 0
    a_window = block.power(window)
    for j in range(block.n):
        unit = [int(i == j) for i in range(block.n)]
        known, value = space.query(unit)
        if known:
            s0_mask |= 1 << j
            s0_value |= value << j
        known, value = space.query(np.asarray(a_window[j], dtype=np.int64), int(q_final[j]))
        if known:
            st_mask |= 1 << j
            st_value |= value << j
    return s0_mask, s0_value, st_mask, st_value


def solve(block, inputs, outputs, final_state=None):
    """Solves a captured window: inputs u(0..T-1) and outputs y(0..T-1) as bit vectors."""
    window = len(inputs)
    eqs = equations(block, inputs, outputs)
    rows = [e.coeff for e in eqs]
    rhs = [e.rhs for e in eqs]
    bad = first_inconsistent(rows, rhs, block.n)
    used = len(eqs) if bad is None else bad
    space = RowSpace(rows[:used], rhs[:used], block.n)
    q_final = input_response(block, inputs)[-1]
    masks = determined(space, block, window, q_final)
    return Solution(
        n=block.n,
        equations=eqs,
        consistent=bad is None,
        first_bad=bad,
        bad_sample=None if bad is None else eqs[bad].sample,
        bad_output=None if bad is None else eqs[bad].output,
        rank=space.rank,
        s0_mask=masks[0],
        s0_value=masks[1],
        st_mask=masks[2],
        st_value=masks[3],
        final_state_true=None if final_state is None else bits_to_int(final_state),
    )


def run_window(block, start, inputs, faults=None):
    """Simulates the block from start and solves the window it produces."""
    outputs, states = block.simulate(start, inputs, faults)
    return outputs, solve(block, inputs, outputs, states[-1])


def stream_events(rows, width):
    """Per-row outcome of feeding [coeff | rhs] rows to an eliminator one by one, from ranks
    alone: 'insert' when the coefficient rank grows, 'inconsistent' when only the augmented
    rank grows, 'dependent' otherwise; with the coefficient rank after the row."""
    events = []
    coeffs = []
    augmented = []
    for coeff, rhs in rows:
        coeffs.append(list(coeff))
        augmented.append(list(coeff) + [rhs])
        coeff_rank = rank(coeffs, width)
        aug_rank = rank(augmented, width + 1)
        before = events[-1][1] if events else 0
        if coeff_rank > before:
            kind = "insert"
        elif aug_rank > coeff_rank:
            kind = "inconsistent"
            coeffs.pop()
            augmented.pop()
        else:
            kind = "dependent"
        events.append((kind, coeff_rank if kind != "inconsistent" else before))
    return events


# The lecture's example of "Linear automata essentially without information loss", n = m = 4,
# l = 2: twig-seq's model types in its B, C and D; A = I4 as in lin_solve's target.
def lecture_block():
    from . import linear

    return LinearBlock(np.eye(4, dtype=np.int64), linear.EXAMPLE_B, linear.EXAMPLE_C,
                       linear.EXAMPLE_D)


def random_block(rng, n, m, l):
    return LinearBlock(rng.integers(0, 2, (n, n)), rng.integers(0, 2, (n, l)),
                       rng.integers(0, 2, (m, n)), rng.integers(0, 2, (m, l)))
