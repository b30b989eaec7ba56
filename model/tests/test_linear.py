"""Linear automata: G(k), order and reconstruction rows against the worked example of the
lecture "Linear automata essentially without information loss" (D. V. Speransky, "Lectures on
the Theory of Experiments with Finite Automata"), and on random blocks."""

import numpy as np
import pytest

from model import linear

# G(0) and G(1) of the lecture's example, columns u1(0), u2(0), [u1(1), u2(1),] s1..s4.
G0 = [[1, 0, 0, 1, 0, 0], [0, 0, 0, 0, 0, 1], [0, 0, 0, 0, 0, 0], [0, 0, 0, 1, 0, 0]]
G1 = [[1, 0, 0, 0, 0, 1, 0, 0], [0, 0, 0, 0, 0, 0, 0, 1], [0, 0, 0, 0, 0, 0, 0, 0],
      [0, 0, 0, 0, 0, 1, 0, 0], [0, 0, 1, 0, 0, 1, 0, 0], [0, 1, 0, 0, 0, 0, 0, 1],
      [0, 0, 0, 0, 0, 0, 0, 0], [0, 0, 0, 0, 0, 1, 0, 0]]


def test_lecture_g_matrices():
    example = linear.lecture_example()
    assert np.array_equal(np.asarray(example.g_matrix(1)), G0)
    assert np.array_equal(np.asarray(example.g_matrix(2)), G1)


def test_lecture_order_and_rows():
    """Order 2; u1(0) = y1(0) + y4(1), u2(0) = y2(0) + y2(1): masks 0x81 and 0x22."""
    example = linear.lecture_example()
    assert example.reconstruction(1) is None
    assert example.order() == 2
    masks = linear.rows_to_masks(example.reconstruction(2), 4)
    assert masks == [0x81, 0x22]


def test_lecture_responses():
    """y(0) = (1,0,0,0), y(1) = (0,0,0,0) reconstruct u(0) = (1,0)."""
    example = linear.lecture_example()
    outputs, _ = example.run([0, 0, 0, 0], [[1, 0], [0, 0]])
    assert [list(y) for y in outputs] == [[1, 0, 0, 0], [0, 0, 0, 0]]
    assert linear.reconstruct([0x81, 0x22], outputs, 4) == [1, 0]


def check_stream(automaton, masks, window, rng, samples=600):
    state = rng.integers(0, 2, automaton.n)
    inputs = rng.integers(0, 2, (samples, automaton.l))
    outputs, _ = automaton.run(state, inputs)
    for t in range(samples - window + 1):
        assert linear.reconstruct(masks, outputs[t:t + window], automaton.m) == list(inputs[t])


def test_lecture_rows_on_random_streams():
    rng = np.random.default_rng(1)
    for _ in range(5):
        check_stream(linear.lecture_example(), [0x81, 0x22], 2, rng)


@pytest.mark.parametrize("order", [1, 2, 3, 4])
def test_random_blocks_reconstruct(order):
    rng = np.random.default_rng(100 + order)
    for n in (3, 4, 5, 6):
        automaton = linear.random_automaton(rng, n, 4, 2, 4, order)
        assert automaton.order(4) == order
        for window in range(order, 5):
            masks = linear.rows_to_masks(automaton.reconstruction(window), 4)
            assert all(mask < 1 << (4 * window) for mask in masks)
            check_stream(automaton, masks, window, rng)


def test_short_window_fails_on_some_stream():
    """Below the order no row set exists; the rows of the order are not enough one sample
    shorter (checked by the elimination, which finds no unit row)."""
    rng = np.random.default_rng(3)
    automaton = linear.random_automaton(rng, 5, 4, 2, 4, 3)
    assert automaton.reconstruction(2) is None and automaton.reconstruction(1) is None
