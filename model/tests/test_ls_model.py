"""lin_solve model against the worked example of the lecture "Linear automata essentially without
information loss" and, on random small blocks, against exhaustive search over every start
state: a bit is determined when all states that reproduce the window agree on it."""

import itertools

import numpy as np
import pytest

from model import linear, ls_model


def brute_force(block, inputs, outputs):
    """Every start state that reproduces the first k equations, for each prefix k; masks and
    values from the agreeing bits of the states that reproduce the whole (or consistent) window."""
    eqs = ls_model.equations(block, inputs, outputs)
    candidates = []
    for bits in itertools.product((0, 1), repeat=block.n):
        outs, states = block.simulate(list(bits), inputs)
        candidates.append((bits, outs, states[-1]))
    first_bad = None
    survivors = candidates
    for index, eq in enumerate(eqs):
        keep = [c for c in survivors if int(c[1][eq.sample][eq.output]) == int(outputs[eq.sample][eq.output])]
        if not keep:
            first_bad = index
            break
        survivors = keep
    s0_mask = st_mask = s0_value = st_value = 0
    for j in range(block.n):
        if len({c[0][j] for c in survivors}) == 1:
            s0_mask |= 1 << j
            s0_value |= survivors[0][0][j] << j
        if len({int(c[2][j]) for c in survivors}) == 1:
            st_mask |= 1 << j
            st_value |= int(survivors[0][2][j]) << j
    rank = block.n - int(np.log2(len(survivors)))
    return first_bad, rank, s0_mask, s0_value, st_mask, st_value


def check_against_brute_force(block, start, inputs, faults=None):
    outputs, solution = ls_model.run_window(block, start, inputs, faults)
    first_bad, rank, s0_mask, s0_value, st_mask, st_value = brute_force(block, inputs, outputs)
    assert solution.first_bad == first_bad
    assert solution.rank == rank
    assert (solution.s0_mask, solution.s0_value) == (s0_mask, s0_value)
    assert (solution.st_mask, solution.st_value) == (st_mask, st_value)
    return solution


def test_simulation_matches_twig_seq_model():
    rng = np.random.default_rng(7)
    block = ls_model.random_block(rng, 5, 3, 2)
    automaton = linear.LinearAutomaton(block.a, block.b, block.c, block.d)
    start = rng.integers(0, 2, 5)
    inputs = rng.integers(0, 2, (12, 2))
    outputs, states = block.simulate(start, inputs)
    ref_outputs, ref_final = automaton.run(start, inputs)
    assert [list(np.asarray(y)) for y in outputs] == [list(y) for y in ref_outputs]
    assert list(np.asarray(states[-1])) == list(ref_final)


def test_equations_hold_for_the_true_start():
    rng = np.random.default_rng(8)
    for _ in range(20):
        block = ls_model.random_block(rng, 6, 4, 3)
        start = rng.integers(0, 2, 6)
        inputs = rng.integers(0, 2, (9, 3))
        outputs, _ = block.simulate(start, inputs)
        for eq in ls_model.equations(block, inputs, outputs):
            assert int(eq.coeff @ start) % 2 == eq.rhs


def test_lecture_example():
    """C has rank 2 and A = I: s(0) is PARTIAL with s2 and s4 known, and so is s(T)."""
    block = ls_model.lecture_block()
    assert np.linalg.matrix_rank(block.c) == 2
    rng = np.random.default_rng(9)
    for window in (1, 2, 5, 16):
        for start in ([0, 0, 0, 0], [1, 1, 1, 1], [1, 0, 1, 1], [0, 1, 1, 0]):
            inputs = rng.integers(0, 2, (window, 2))
            outputs, solution = ls_model.run_window(block, start, inputs)
            assert solution.consistent and not solution.unique
            assert solution.rank == 2
            assert solution.s0_mask == 0b1010
            assert solution.s0_value == (start[1] << 1) | (start[3] << 3)
            assert solution.st_mask == 0b1010
            final = solution.final_state_true
            assert solution.st_value == final & 0b1010
            # s2 has no input; s4 collects u2 (B's last row is (0, 1)).
            assert (final >> 1) & 1 == start[1]
            assert (final >> 3) & 1 == (start[3] + int(np.sum(inputs[:, 1]))) % 2
            check_against_brute_force(block, start, inputs)


def test_lecture_example_responses():
    """The twig-seq example's responses y(0) = (1,0,0,0), y(1) = 0 from s(0) = 0, u = (1,0), (0,0)."""
    block = ls_model.lecture_block()
    outputs, solution = ls_model.run_window(block, [0, 0, 0, 0], [[1, 0], [0, 0]])
    assert [list(np.asarray(y)) for y in outputs] == [[1, 0, 0, 0], [0, 0, 0, 0]]
    assert (solution.s0_mask, solution.s0_value) == (0b1010, 0)


def test_lecture_example_fault():
    """y1 = s2 + u1, y2 = s4, y3 = 0 and y4 = s2: a flipped y3 contradicts at once, a flipped
    y4(0) contradicts the s2 that y1(0) gave."""
    block = ls_model.lecture_block()
    inputs = [[0, 1], [1, 1], [0, 0]]
    _, solution = ls_model.run_window(block, [1, 0, 1, 0], inputs, {1: 0b0100})
    assert not solution.consistent
    assert (solution.bad_sample, solution.bad_output) == (1, 2)
    assert solution.rank == 2
    _, solution = ls_model.run_window(block, [1, 0, 1, 0], inputs, {0: 0b1000})
    assert (solution.bad_sample, solution.bad_output) == (0, 3)


@pytest.mark.parametrize("seed", range(6))
def test_random_against_brute_force(seed):
    rng = np.random.default_rng(100 + seed)
    for _ in range(25):
        n = int(rng.integers(1, 7))
        m = int(rng.integers(1, 5))
        l = int(rng.integers(1, 4))
        window = int(rng.integers(1, 9))
        block = ls_model.random_block(rng, n, m, l)
        start = rng.integers(0, 2, n)
        inputs = rng.integers(0, 2, (window, l))
        faults = None
        if rng.integers(0, 2):
            faults = {int(rng.integers(0, window)): int(rng.integers(1, 1 << m))}
        solution = check_against_brute_force(block, start, inputs, faults)
        if faults is None:
            assert solution.consistent
            true_start = ls_model.bits_to_int(start)
            assert solution.s0_value == true_start & solution.s0_mask
            assert solution.st_value == solution.final_state_true & solution.st_mask


def test_final_state_known_when_initial_is_not():
    """A nilpotent A forgets s(0): s(T) is UNIQUE-known for T >= n with C = 0."""
    n = 4
    shift = np.eye(n, k=-1, dtype=np.int64)  # A e_j = e_(j+1): A^4 = 0
    block = ls_model.LinearBlock(shift, np.ones((n, 1)), np.zeros((1, n)), np.zeros((1, 1)))
    inputs = [[1], [0], [1], [1], [0]]
    _, solution = ls_model.run_window(block, [1, 0, 1, 1], inputs)
    assert solution.rank == 0 and solution.s0_mask == 0
    assert solution.st_mask == 0b1111
    assert solution.st_value == solution.final_state_true


def test_full_rank_unique():
    rng = np.random.default_rng(11)
    found = 0
    for _ in range(50):
        block = ls_model.random_block(rng, 6, 3, 2)
        start = rng.integers(0, 2, 6)
        outputs, solution = ls_model.run_window(block, start, rng.integers(0, 2, (6, 2)))
        if solution.rank == 6:
            found += 1
            assert solution.unique
            assert solution.s0_value == ls_model.bits_to_int(start)
            assert solution.st_mask == 0b111111
    assert found > 5


def test_first_inconsistent_is_the_first():
    """The reported equation is the first whose prefix has no solution: the prefix before it
    has one (found by search) and the prefix through it has none."""
    rng = np.random.default_rng(12)
    for _ in range(40):
        n = int(rng.integers(2, 6))
        block = ls_model.random_block(rng, n, 3, 2)
        start = rng.integers(0, 2, n)
        inputs = rng.integers(0, 2, (6, 2))
        _, solution = ls_model.run_window(block, start, inputs, {int(rng.integers(0, 6)): 5})
        if solution.consistent:
            continue
        rows = [e.coeff for e in solution.equations]
        rhs = [e.rhs for e in solution.equations]
        bad = solution.first_bad
        assert ls_model.consistent(rows[:bad], rhs[:bad], n)
        assert not ls_model.consistent(rows[:bad + 1], rhs[:bad + 1], n)


def test_stream_events():
    rows = [([1, 0, 0], 1), ([1, 0, 0], 1), ([0, 1, 0], 0), ([1, 1, 0], 0), ([0, 0, 1], 1),
            ([1, 1, 1], 0)]
    events = ls_model.stream_events(rows, 3)
    assert events == [("insert", 1), ("dependent", 1), ("insert", 2), ("inconsistent", 2),
                      ("insert", 3), ("dependent", 3)]


def test_row_space_query():
    space = ls_model.RowSpace([[1, 1, 0], [0, 1, 1]], [1, 0], 3)
    assert space.rank == 2
    assert space.query([1, 0, 1]) == (True, 1)
    assert space.query([1, 0, 1], 1) == (True, 0)
    assert space.query([1, 0, 0]) == (False, 0)
