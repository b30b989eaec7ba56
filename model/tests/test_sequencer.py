"""The behavioural sequencer model on small hand-worked trees (doc/spec.rst, "walker",
"validator", "Error policy")."""

import pytest

from model import encode as enc
from model.mealy import Mealy
from model.sequencer import Sequencer, Target, run_tree
from model.trees import CHILD, LEAF, NONE, Node, StoredTree

# Two states. Input 0: 0 -> 1 answering 0, 1 -> 0 answering 1. Input 1: 0 -> 0 answering 1,
# 1 -> 1 answering `late_output` (0, or 2 to make the second step's response illegal).
def machine(late_output=0):
    return Mealy([[1, 0], [0, 1]], [[0, 1], [1, late_output]], 3)


# Node 0 applies x0 (weight 3): response 0 -> node 1, 1 -> leaf 2, 2 and 3 NONE.
# Node 1 is a sync node applying x1 (weight 5): leaf 4. Heaviest path 8.
TREE = StoredTree([Node(0, False, [(CHILD, 1), (LEAF, 2), (NONE, 0), (NONE, 0)]),
                   Node(1, True, [(LEAF, 4), (NONE, 0), (NONE, 0), (NONE, 0)])],
                  [3, 5, 0, 0], {0, 1, 2})


def loaded(tree=TREE, budget=None, target=None):
    seq = Sequencer(target=target or Target(machine()))
    if budget is not None:
        seq.command(enc.set_budget(budget))
    for word in enc.tree_words(tree, enc.BANK_B):
        assert seq.command(word) == []
    assert seq.command(enc.validate())[0] >> 26 & 1
    assert seq.command(enc.swap()) == []
    return seq


def run_one(seq, state=None):
    if state is not None:
        seq.target.state = state
    assert seq.command(enc.run(1)) == []
    seq.drain()
    return enc.decode_verdict(seq.verdicts[-1][1])


def test_paths():
    seq = loaded()
    assert run_one(seq, 0) == (enc.OK, 4, 8, 2)
    assert run_one(seq, 1) == (enc.OK, 2, 3, 1)


def test_budget_equal_runs_to_the_end():
    seq = loaded(budget=8)
    assert run_one(seq, 0) == (enc.OK, 4, 8, 2)
    assert run_tree(TREE, Target(machine()), budget=8) == [enc.verdict(enc.OK, 4, 8, 2)]
    # RUN 3 from state 0: 0 -> 1 (leaf 4), 1 -> 0 (leaf 2), 0 -> 1 (leaf 4).
    assert [enc.decode_verdict(w)[1] for w in run_tree(TREE, Target(machine()), count=3)] == [4, 2, 4]


def test_budget_exceeded_at_validate():
    seq = Sequencer(target=Target(machine()))
    seq.command(enc.set_budget(7))
    for word in enc.tree_words(TREE, enc.BANK_B):
        seq.command(word)
    assert seq.command(enc.validate()) == [0x82400008]
    assert seq.command(enc.swap()) == [enc.error(enc.NOT_VALIDATED, enc.SWAP)]


def test_budget_lowered_after_validation():
    seq = loaded()
    seq.command(enc.set_budget(7))
    assert run_one(seq, 0) == (enc.BUDGET, 1, 3, 1)  # 3 + 5 > 7: x1 not applied
    assert seq.target.state == 1
    seq.command(enc.set_budget(2))
    assert run_one(seq, 0) == (enc.BUDGET, 0, 0, 0)  # at the root
    assert seq.target.state == 0


def test_none_branch_and_illegal_response():
    seq = loaded()
    seq.target.illegal = (2, 1)
    assert run_one(seq, 0) == (enc.NO_MATCH, 0, 3, 1)  # 2 is legal, its branch NONE
    seq.target.illegal = (3, 1)
    assert run_one(seq, 0) == (enc.ILLEGAL_Y, 0, 3, 1)  # 3 is outside {0, 1, 2}


def test_illegal_response_at_sync_node():
    tree = StoredTree(TREE.nodes, TREE.weights, {0, 1})
    seq = loaded(tree, target=Target(machine(late_output=2)))
    assert run_one(seq, 0) == (enc.ILLEGAL_Y, 1, 8, 2)


def test_timeouts_and_stray():
    seq = loaded()
    seq.target.mute = 1
    assert run_one(seq, 0) == (enc.TIMEOUT, 0, 3, 1)  # x taken, no answer
    assert seq.target.state == 1 and seq.stray == 0
    seq.target.xstall = 100
    assert run_one(seq, 0) == (enc.TIMEOUT, 0, 0, 0)  # x never taken
    assert seq.target.state == 0
    seq.target.xstall = 0
    seq.target.latency = (255, 255)
    assert run_one(seq, 0) == (enc.OK, 4, 8, 2)  # response at t = 256
    seq.target.latency = (256, 256)
    assert run_one(seq, 0) == (enc.TIMEOUT, 0, 3, 1)  # response at t = 257
    assert seq.stray == 1
    assert seq.command(enc.status()) == [enc.status_report(1, False, True, stray=1, fail=True)]
    seq.target.latency = (250, 260)
    with pytest.raises(ValueError):
        run_one(seq, 0)


def test_validator_faults():
    def result(nodes, weights=(1, 1, 0, 0), used_root=True):
        seq = Sequencer()
        tree = StoredTree(nodes, list(weights), {0})
        for word in enc.tree_words(tree, enc.BANK_B):
            seq.command(word)
        if not used_root:
            seq.command(enc.clear(enc.BANK_B))
            seq.command(enc.set_weight(enc.BANK_B, 0, 1))
            seq.command(enc.wr_node(enc.BANK_B, 3, 0))
        return seq.command(enc.validate())[0]

    leaf = [(LEAF, 1), (NONE, 0), (NONE, 0), (NONE, 0)]
    assert result([Node(2, False, leaf)]) == enc.validate_report(False, enc.BANK_B, False, enc.BAD_SYMBOL, 0)
    back = [Node(0, False, [(CHILD, 1)] + leaf[1:]), Node(0, False, [(CHILD, 1)] + leaf[1:])]
    assert result(back) == enc.validate_report(False, enc.BANK_B, False, enc.BAD_CHILD, 1)
    unused = [Node(0, False, [(CHILD, 5)] + leaf[1:])]
    assert result(unused) == enc.validate_report(False, enc.BANK_B, False, enc.BAD_CHILD, 0)
    # The pass runs from the top node down: node 1's fault is found before node 0's.
    both = [Node(0, False, [(CHILD, 7)] + leaf[1:]), Node(2, False, leaf)]
    assert result(both) == enc.validate_report(False, enc.BANK_B, False, enc.BAD_SYMBOL, 1)
    assert result([Node(0, False, leaf)], used_root=False) == enc.validate_report(False, enc.BANK_B, False, enc.NO_ROOT)
    # A sync node reads branch 0 only: a bad CHILD on branch 1 is not looked at.
    sync = [Node(0, True, leaf[:1] + [(CHILD, 0), (NONE, 0), (NONE, 0)])]
    assert result(sync) == enc.validate_report(True, enc.BANK_B, weight=1)


def test_error_precedence_and_no_effect():
    seq = Sequencer()
    assert seq.command(enc.run(1)) == [enc.error(enc.NO_TREE, enc.RUN)]
    assert seq.command(0xF7000000) == [enc.error(enc.UNKNOWN_OP, 0xF, 7)]
    assert seq.command(enc.set_weight(enc.BANK_A, 4, 1)) == [enc.error(enc.RANGE, enc.SET_WEIGHT)]
    assert seq.command(enc.set_weight(enc.BANK_A, 0, 1)) == [enc.error(enc.ACTIVE_BANK, enc.SET_WEIGHT)]
    assert seq.banks[0].weights == [0, 0, 0, 0]
    assert seq.command(enc.run(0)) == [enc.error(enc.RANGE, enc.RUN)]
    assert seq.command(enc.set_budget(512)) == [enc.error(enc.RANGE, enc.SET_BUDGET)]
    assert seq.budget == 511
    assert seq.command(enc.set_lin(5)) == [enc.error(enc.RANGE, enc.SET_LIN)]
    assert seq.command(enc.swap()) == [enc.error(enc.NOT_VALIDATED, enc.SWAP)]
    assert seq.command(enc.status()) == [0xC0000000]


def test_run_repeats_carry_state_abort_and_busy():
    seq = loaded()
    seq.target.state = 0
    assert seq.command(enc.run(4)) == []
    assert seq.command(enc.run(1)) == [enc.error(enc.BUSY, enc.RUN)]
    seq.advance()  # first verdict taken, second experiment running
    seq.command(enc.abort())
    seq.drain()
    words = [enc.decode_verdict(w) for _, w in seq.verdicts]
    # State 0: OK 4, ending in state 1; state 1: OK 2, ending in state 0.
    assert words == [(enc.OK, 4, 8, 2), (enc.OK, 2, 3, 1)]


def test_swap_at_the_boundary_and_rollback():
    seq = loaded()
    other = StoredTree([Node(1, False, [(LEAF, 9), (LEAF, 8), (NONE, 0), (NONE, 0)])],
                       [3, 5, 0, 0], {0, 1})
    seq.target.state = 1
    seq.command(enc.run(3))  # first experiment on TREE runs
    for word in enc.tree_words(other, enc.BANK_A):
        assert seq.command(word) == []
    assert seq.command(enc.validate()) == [enc.validate_report(True, enc.BANK_A, weight=5)]
    seq.command(enc.swap())  # taken when the running experiment ends
    seq.drain()
    labels = [enc.decode_verdict(w)[1] for _, w in seq.verdicts]
    assert labels == [2, 8, 8] and seq.active == enc.BANK_A
    seq.command(enc.swap())  # rollback: bank B is still validated
    assert seq.active == enc.BANK_B
    assert run_one(seq, 1)[1] == 2
