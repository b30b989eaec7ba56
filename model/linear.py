"""GF(2) linear automaton s(t+1) = A s(t) + B u(t), y(t) = C s(t) + D u(t), its order and the
input-reconstruction rows, after D. V. Speransky, "Lectures on the Theory of Experiments with
Finite Automata", lecture "Linear automata essentially without information loss": the matrix
G(k) maps (u(0) .. u(k), s(0)) to (y(0) .. y(k)); the first input u(0) is a fixed XOR of the
window outputs exactly when Gaussian elimination of G(k) brings the unit vector of every u(0)
coordinate into its row space. The lecture's order is the number of window samples, k+1 for
G(k); twig-seq's order k (SET_LIN k) is the same window length."""

import galois
import numpy as np

GF2 = galois.GF(2)


class LinearAutomaton:
    """A, B, C, D over GF(2): n states, l inputs, m outputs."""

    def __init__(self, a, b, c, d):
        self.a, self.b, self.c, self.d = (GF2(np.asarray(x, dtype=np.int64) % 2) for x in (a, b, c, d))
        self.n = self.a.shape[0]
        self.l = self.b.shape[1]
        self.m = self.c.shape[0]

    def run(self, state, inputs):
        """Outputs y(0..) and the final state for inputs u(0..) from state s(0)."""
        # Plain integer arithmetic mod 2 here: the same field, and fast for long streams.
        a, b, c, d = (np.asarray(x, dtype=np.int64) for x in (self.a, self.b, self.c, self.d))
        s = np.asarray(state, dtype=np.int64) % 2
        outputs = []
        for u in inputs:
            u = np.asarray(u, dtype=np.int64)
            outputs.append((c @ s + d @ u) % 2)
            s = (a @ s + b @ u) % 2
        return outputs, s

    def g_matrix(self, window):
        """G(window-1) of the lecture: block row t (outputs y(t)) is
        [C A^(t-1) B, ..., C B, D, 0, ..., 0 | C A^t], columns u(0) .. u(window-1), then s(0)."""
        n, l, m = self.n, self.l, self.m
        g = GF2.Zeros((m * window, l * window + n))
        power = GF2.Identity(n)  # A^t
        for t in range(window):
            g[m * t:m * (t + 1), l * window:] = self.c @ power
            g[m * t:m * (t + 1), l * t:l * (t + 1)] = self.d
            inner = GF2.Identity(n)  # A^(t-1-j) for input j < t
            for j in range(t - 1, -1, -1):
                g[m * t:m * (t + 1), l * j:l * (j + 1)] = self.c @ inner @ self.b
                inner = inner @ self.a
            power = power @ self.a
        return g

    def reconstruction(self, window):
        """Rows r_i with r_i . (y(0) .. y(window-1)) = u_i(0) for every initial state and input,
        found by Gaussian elimination of [G | I] (the identity records which outputs were
        summed, as the lecture labels its rows), or None when the window is too short. A pivot
        row is taken from the bottom of the candidates, as in the lecture's worked example."""
        g = self.g_matrix(window)
        rows, cols = g.shape
        work = np.concatenate([g, GF2.Identity(rows)], axis=1)
        pivot_row_of = {}
        free = list(range(rows))
        for col in range(cols):
            column = np.asarray(work[:, col])
            candidates = [r for r in free if column[r] == 1]
            if not candidates:
                continue
            pivot = candidates[-1]
            free.remove(pivot)
            others = np.flatnonzero(np.asarray(work[:, col]) == 1)
            others = others[others != pivot]
            work[others] += work[pivot]
            pivot_row_of[col] = pivot
        result = []
        for i in range(self.l):
            pivot = pivot_row_of.get(i)
            if pivot is None:
                return None
            target = GF2.Zeros(cols)
            target[i] = 1
            if not np.array_equal(work[pivot, :cols], target):
                return None
            result.append(np.asarray(work[pivot, cols:], dtype=np.int64))
        return result

    def order(self, k_max=8):
        """The least window length k <= k_max that reconstructs u(0), or None."""
        for window in range(1, k_max + 1):
            if self.reconstruction(window) is not None:
                return window
        return None


def rows_to_masks(rows, m):
    """SET_LIN_ROW masks: bit d*M + j is y_(j+1) at window position d (0 = the oldest). The
    row's coordinates are ordered y_1(0) .. y_m(0), y_1(1) .., which is the same bit order."""
    return [int(sum(int(bit) << index for index, bit in enumerate(row))) for row in rows]


def reconstruct(masks, window_outputs, m):
    """Applies masks to a window of outputs (oldest first): the reconstructed u(0) bits."""
    bits = 0
    for d, y in enumerate(window_outputs):
        for j in range(m):
            bits |= int(y[j]) << (d * m + j)
    return [bin(mask & bits).count("1") & 1 for mask in masks]


# The lecture's example, n = m = 4, l = 2.
EXAMPLE_A = np.eye(4, dtype=np.int64)
EXAMPLE_B = [[1, 0], [0, 0], [1, 1], [0, 1]]
EXAMPLE_C = [[0, 1, 0, 0], [0, 0, 0, 1], [0, 0, 0, 0], [0, 1, 0, 0]]
EXAMPLE_D = [[1, 0], [0, 0], [0, 0], [0, 0]]


def lecture_example():
    return LinearAutomaton(EXAMPLE_A, EXAMPLE_B, EXAMPLE_C, EXAMPLE_D)


def random_automaton(rng, n, m, l, order_max=4, want_order=None):
    """A random automaton whose order is at most order_max (or exactly want_order)."""
    while True:
        a, b = rng.integers(0, 2, (n, n)), rng.integers(0, 2, (n, l))
        c, d = rng.integers(0, 2, (m, n)), rng.integers(0, 2, (m, l))
        automaton = LinearAutomaton(a, b, c, d)
        k = automaton.order(order_max)
        if k is not None and (want_order is None or k == want_order):
            return automaton
