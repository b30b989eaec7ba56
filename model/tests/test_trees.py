"""Successor trees against the worked examples of the lecture "Experiments with automata having
a weighted input alphabet" (and the dynamic-programming lecture that follows it) of
D. V. Speransky, "Lectures on the Theory of Experiments with Finite Automata"."""

import itertools

import numpy as np
import pytest

from model import mealy, trees
from model.mealy import ALPHA, BETA, GAMMA
from model.trees import CHILD, LEAF, NONE

M = mealy.table_1_1()
ALL = [0, 1, 2, 3, 4]


def doc(states):
    """0-based states to the document's numbering."""
    return [s + 1 for s in states]


def group_after(word, initial=ALL, split=True):
    group = (tuple(initial),)
    for symbol in word:
        group = trees.successor(M, group, symbol, split)
    return sorted(tuple(doc(sigma)) for sigma in group)


# ---------------------------------------------------------------- the table against the text
def test_table_1_1_against_text():
    # A-groups quoted in the lectures (document numbering, sigma-sets sorted).
    assert group_after((GAMMA, ALPHA)) == [(3,), (3,), (5,), (5, 5)]  # {5,5; 3; 5; 3}
    assert group_after((ALPHA, ALPHA, BETA)) == [(1,), (2,), (2,), (4,), (4,)]  # {1,2,4,2,4}
    assert group_after((ALPHA, ALPHA)) == [(1,), (2,), (2, 3), (3,)]  # {1,2,3,2,3}
    assert group_after((ALPHA, BETA)) == [(1, 4), (2, 2), (4,)]  # {1,4,2,2,4}
    assert group_after((ALPHA, GAMMA)) == [(4,), (4, 4), (4, 5)]  # {4,5,4,4,4}
    assert group_after((BETA, ALPHA)) == [(1, 1), (3, 3), (5,)]  # {1,1,5,3,3}
    # The synchronizing tree: alpha maps {1,2,3} onto itself, gamma alpha gamma reaches {4}.
    assert group_after((ALPHA,), [0, 1, 2], split=False) == [(1, 2, 3)]
    assert group_after((GAMMA, ALPHA, GAMMA), [0, 1, 2], split=False) == [(4,)]


# ---------------------------------------------------------------- synchronizing tree
def test_sync_lecture_sequence():
    """gamma beta alpha beta beta, weight 27 at w = 1, 2, 20, synchronizes S0 = {1,2,3} to 1."""
    word = (GAMMA, BETA, ALPHA, BETA, BETA)
    assert {M.run(s, word)[0] for s in (0, 1, 2)} == {0}
    assert sum((1, 2, 20)[x] for x in word) == 27


def test_sync_tree_gamma_branch_as_in_lecture():
    """The gamma branch of the synchronizing tree holds what the lecture describes: four
    one-state vertices, {4} on level 3 with flag 41 (gamma alpha gamma, the shortest sequence),
    {1} on level 5 with flag 27 the lightest, two {4,5} vertices on level 4 with flag 43 cut by
    the lighter one-state vertex."""
    vertices = trees.successor_tree(M, [0, 1, 2], (1, 2, 20), "sync")
    gamma = [v for v in vertices if v.word[:1] == (GAMMA,)]
    singles = [v for v in gamma if v.goal]
    assert len(singles) == 4
    assert any(v.level == 3 and v.flag == 41 and v.group == ((3,),) for v in singles)
    best = min(singles, key=lambda v: v.flag)
    assert (best.word, best.flag, best.level, best.group) == ((GAMMA, BETA, ALPHA, BETA, BETA),
                                                              27, 5, ((0,),))
    cut = [v for v in gamma if v.level == 4 and v.flag == 43]
    assert len(cut) == 2 and all(v.leaf and v.group == ((3, 4),) for v in cut)
    first = [v for v in vertices if v.level == 1 and v.word == (ALPHA,)][0]
    assert first.leaf and first.group == ((0, 1, 2),)


def _brute_force_sync(machine, initial, weights, max_len):
    best = None
    for length in range(1, max_len + 1):
        for word in itertools.product(range(machine.n_inputs), repeat=length):
            if len({machine.run(s, word)[0] for s in initial}) == 1:
                weight = sum(weights[x] for x in word)
                if best is None or weight < best:
                    best = weight
    return best


def test_sync_minimum_on_printed_table():
    """With the table as printed, beta beta alpha beta beta (weight 9) also synchronizes
    {1,2,3} and is lighter than the lecture's figure; the tree finds it and exhaustive search
    agrees. The lecture's figure does not develop the beta branch far enough."""
    word, weight = trees.minimum_weight_sequence(M, [0, 1, 2], (1, 2, 20), "sync")
    assert (word, weight) == ((BETA, BETA, ALPHA, BETA, BETA), 9)
    assert _brute_force_sync(M, [0, 1, 2], (1, 2, 20), 6) == 9


def test_sync_dynamic_programming_lecture():
    """S0 = {1..5}, w = 1, 2, 3: gamma alpha gamma to state 4 (weight 7)."""
    word, weight = trees.minimum_weight_sequence(M, ALL, (1, 2, 3), "sync")
    assert (word, weight) == ((GAMMA, ALPHA, GAMMA), 7)
    assert {M.run(s, word)[0] for s in ALL} == {3}


# ---------------------------------------------------------------- homing and diagnostic trees
def test_homing_lecture():
    vertices = trees.successor_tree(M, ALL, (10, 20, 5), "homing")
    assert sum(v.goal for v in vertices) == 16  # the vertices marked "+" in the lecture
    assert trees.minimum_weight_sequence(M, ALL, (10, 20, 5), "homing") == ((GAMMA, ALPHA), 15)


def test_homing_dynamic_programming_lecture():
    assert trees.minimum_weight_sequence(M, ALL, (1, 2, 3), "homing") == ((BETA, ALPHA), 3)


def test_diagnostic_lecture():
    vertices = trees.successor_tree(M, ALL, (10, 20, 5), "diag")
    simple = [v for v in vertices if v.goal]
    assert len(simple) == 1 and simple[0].flag == 40 and simple[0].level == 3
    assert trees.minimum_weight_sequence(M, ALL, (10, 20, 5), "diag") == ((ALPHA, ALPHA, BETA), 40)


def test_scaled_weights_keep_the_sequences():
    assert trees.minimum_weight_sequence(M, ALL, (2, 4, 1), "homing") == ((GAMMA, ALPHA), 3)
    assert trees.minimum_weight_sequence(M, ALL, (2, 4, 1), "diag") == ((ALPHA, ALPHA, BETA), 8)


# ---------------------------------------------------------------- stored trees
def walk(tree, machine, state):
    """Follows a stored tree against a machine: (label or None, weight, steps, final state)."""
    node, weight, steps = 0, 0, 0
    while True:
        entry = tree.nodes[node]
        state, response = machine.step(state, entry.x)
        weight, steps = weight + tree.weights[entry.x], steps + 1
        kind, value = entry.branches[0 if entry.sync else response]
        if kind == LEAF:
            return value, weight, steps, state
        if kind == NONE:
            return None, weight, steps, state
        node = value


def check_numbering(tree, max_nodes=32):
    assert len(tree.nodes) <= max_nodes
    for index, node in enumerate(tree.nodes):
        for kind, value in node.branches:
            if kind == CHILD:
                assert value > index


@pytest.mark.parametrize("kind,word", [("homing", (GAMMA, ALPHA)), ("diag", (ALPHA, ALPHA, BETA))])
def test_conditional_tree_table_1_1(kind, word):
    tree = trees.conditional_tree(M, word, ALL, (2, 4, 1), kind)
    check_numbering(tree)
    assert tree.heaviest_path() == sum((2, 4, 1)[x] for x in word)
    for state in ALL:
        label, weight, steps, final = walk(tree, M, state)
        assert label == (final if kind == "homing" else state) + 1
        assert steps == len(word)


def test_sync_tree_is_a_path():
    word = (GAMMA, BETA, ALPHA, BETA, BETA)
    tree = trees.sync_tree(word, 0, (1, 2, 15), {0, 1})
    check_numbering(tree)
    assert [n.x for n in tree.nodes] == list(word) and all(n.sync for n in tree.nodes)
    for state in ALL:
        assert walk(tree, M, state)[:3] == (1, 22, 5)


def _random_machines(count, seed):
    rng = np.random.default_rng(seed)
    for _ in range(count):
        yield mealy.random_mealy(rng, int(rng.integers(2, 6)), int(rng.integers(2, 4)),
                                 int(rng.integers(2, 4))), rng


def _brute_force(machine, weights, kind, max_len=5):
    states = range(machine.n_states)
    best = None
    for length in range(1, max_len + 1):
        for word in itertools.product(range(machine.n_inputs), repeat=length):
            runs = [machine.run(s, word) for s in states]
            if kind == "homing":
                ok = all(a[0] == b[0] for a, b in itertools.combinations(runs, 2) if a[1] == b[1])
            else:
                ok = len({tuple(r[1]) for r in runs}) == machine.n_states
            if ok:
                weight = sum(weights[x] for x in word)
                best = weight if best is None else min(best, weight)
    return best


@pytest.mark.parametrize("kind", ["homing", "diag"])
def test_minimum_weight_against_exhaustive_search(kind):
    """On random machines the tree's minimum equals the definitions' minimum found by trying
    every word (when that minimum is short enough to enumerate)."""
    checked = 0
    for machine, rng in _random_machines(40, 7 if kind == "homing" else 8):
        weights = [int(w) for w in rng.integers(1, 10, machine.n_inputs)]
        found = trees.minimum_weight_sequence(machine, list(range(machine.n_states)), weights, kind)
        exhaustive = _brute_force(machine, weights, kind)
        if found is not None and len(found[0]) <= 5:
            assert found[1] == exhaustive
            checked += 1
        elif exhaustive is not None:
            assert found is not None and found[1] <= exhaustive
    assert checked >= 10


@pytest.mark.parametrize("kind", ["homing", "diag"])
def test_adaptive_tree_is_correct_and_no_heavier(kind):
    checked = 0
    for machine, rng in _random_machines(40, 11):
        weights = [int(w) for w in rng.integers(1, 10, machine.n_inputs)]
        states = list(range(machine.n_states))
        tree = trees.adaptive_tree(machine, states, weights, kind)
        if tree is None:
            continue
        check_numbering(tree)
        for state in states:
            label, _, _, final = walk(tree, machine, state)
            assert label == (final if kind == "homing" else state) + 1
        preset = trees.minimum_weight_sequence(machine, states, weights, kind)
        if preset is not None and len(preset[0]) <= machine.n_states * 2:
            assert tree.heaviest_path() <= preset[1]
        checked += 1
    assert checked >= 10


def test_random_tree_validates():
    from model.sequencer import Sequencer
    from model import encode as enc
    rng = np.random.default_rng(5)
    for _ in range(50):
        tree = trees.random_tree(rng, [3, 0, 5, 1], {0, 1, 2})
        check_numbering(tree)
        seq = Sequencer()
        for word in enc.tree_words(tree, enc.BANK_B):
            assert seq.command(word) == []
        assert seq.command(enc.validate()) == [enc.validate_report(True, enc.BANK_B, weight=tree.heaviest_path())]
