"""Mealy machine given by a transition-output table (D. V. Speransky, "Lectures on the Theory of
Experiments with Finite Automata", lecture "Experiments with automata having a weighted input
alphabet": A = (S, X, Y, delta, lambda))."""

import numpy as np

NO_RESPONSE = -1


class Mealy:
    """A Mealy machine with states 0..n-1, inputs 0..p-1 and outputs 0..q-1.

    next_state[s, x] is delta(s, x) and output[s, x] is lambda(s, x), both NumPy arrays. An
    output of NO_RESPONSE stands for a target that takes the symbol and never answers (the bench
    table writes it as "m"), so a state can make an experiment time out.
    """

    def __init__(self, next_state, output, n_outputs=None):
        self.next_state = np.asarray(next_state, dtype=np.int64)
        self.output = np.asarray(output, dtype=np.int64)
        assert self.next_state.shape == self.output.shape
        self.n_states, self.n_inputs = self.next_state.shape
        self.n_outputs = int(self.output.max()) + 1 if n_outputs is None else n_outputs

    @classmethod
    def from_entries(cls, entries, n_outputs=None):
        """Builds the machine from rows of (next/output) pairs, one row per state."""
        next_state = [[nxt for nxt, _ in row] for row in entries]
        output = [[out for _, out in row] for row in entries]
        return cls(next_state, output, n_outputs)

    def step(self, state, symbol):
        """delta(s, x), lambda(s, x)."""
        return int(self.next_state[state, symbol]), int(self.output[state, symbol])

    def run(self, state, word):
        """delta(s, p) and the response lambda(s, p) for an input word p."""
        response = []
        for symbol in word:
            state, out = self.step(state, symbol)
            response.append(out)
        return state, response

    def output_alphabet(self):
        """The set of outputs the table can give."""
        return sorted(set(int(v) for v in np.unique(self.output) if v != NO_RESPONSE))

    def table_lines(self):
        """The case-file table directive for this machine (tb/README.rst)."""
        lines = [f"table {self.n_states} {self.n_inputs} {self.n_outputs}"]
        for state in range(self.n_states):
            for symbol in range(self.n_inputs):
                nxt, out = self.step(state, symbol)
                lines.append(f"t {state} {symbol} {nxt} {'m' if out == NO_RESPONSE else out}")
        return lines


def random_mealy(rng, n_states, n_inputs, n_outputs):
    """A random machine; every output value occurs at least once when the table is big enough."""
    while True:
        next_state = rng.integers(0, n_states, size=(n_states, n_inputs))
        output = rng.integers(0, n_outputs, size=(n_states, n_inputs))
        if len(np.unique(output)) == min(n_outputs, n_states * n_inputs):
            return Mealy(next_state, output, n_outputs)


# Table 1.1 of the lecture "Experiments with automata having a weighted input alphabet":
# states 1..5, inputs alpha, beta, gamma, outputs 0/1, entries next/output. Stored 0-based.
TABLE_1_1 = [
    # alpha    beta     gamma
    [(1, 0), (1, 1), (5, 0)],  # state 1
    [(3, 1), (2, 0), (4, 0)],  # state 2
    [(2, 1), (4, 1), (4, 0)],  # state 3
    [(5, 1), (1, 1), (5, 1)],  # state 4
    [(3, 0), (2, 0), (4, 1)],  # state 5
]
ALPHA, BETA, GAMMA = 0, 1, 2
SYMBOL_NAMES = ("alpha", "beta", "gamma")


def table_1_1():
    """The lecture's Table 1.1 machine, states renumbered 0..4 (document state s is s-1 here)."""
    return Mealy.from_entries([[(nxt - 1, out) for nxt, out in row] for row in TABLE_1_1], 2)
