"""The release additions of the model against doc/spec.rst: parity on every stored item and
the walker's and validator's outcomes of an upset, READ, the quiet RUN and its SUMMARY, the
fail output and CLEAR_FAIL, LIN_TEST's checks, and a target transition that never answers."""

import pytest

from model import encode as enc
from model import mealy
from model.sequencer import Bank, Params, Sequencer, Target, parity
from model.trees import CHILD, LEAF, NONE, Node, StoredTree

# Node 0 x=0 (w 1): y0 -> node 1, y1 -> node 2; node 1 x=1 (w 2): y0 -> node 3; node 3 sync x=2
# (w 3): LEAF 5; node 2 x=3 (w 4): LEAF 6. The target always answers 0: path 0, 1, 3.
TREE = StoredTree(
    [Node(0, False, [(CHILD, 1), (CHILD, 2), (NONE, 0), (NONE, 0)]),
     Node(1, False, [(CHILD, 3), (NONE, 0), (NONE, 0), (NONE, 0)]),
     Node(3, False, [(LEAF, 6), (NONE, 0), (NONE, 0), (NONE, 0)]),
     Node(2, True, [(LEAF, 5), (NONE, 0), (NONE, 0), (NONE, 0)])],
    [1, 2, 3, 4], {0, 1})
OK_WORD = enc.verdict(enc.OK, 5, 6, 3)


def always_zero():
    return Target(mealy.Mealy([[0] * 4], [[0] * 4], 1))


def loaded(target=None, tree=TREE):
    seq = Sequencer(target=target or always_zero())
    for word in enc.tree_words(tree, enc.BANK_B):
        assert seq.command(word) == []
    assert seq.command(enc.validate())[0] >> 26 & 1
    assert seq.command(enc.swap()) == []
    return seq


def run(seq, count=1, quiet=False):
    before = len(seq.verdicts)
    assert seq.command(enc.run(count, quiet)) == []
    seq.drain()
    return [word for _, word in seq.verdicts[before:]]


# ---------------------------------------------------------------- parity of stored items
def test_writes_store_even_parity_and_reset_state_is_good():
    bank = Bank(Params())
    assert all(bank.hdr_ok(n) for n in range(32)) and bank.yalpha_ok()
    assert all(bank.weight_ok(x) for x in range(4))
    bank.write_node(5, 3, True)
    assert bank.hdr_par[5] == parity(1, 1, 3) == 0 and bank.hdr_ok(5)  # 1, 1, 0b11
    bank.write_branch(5, 2, LEAF, 17)
    assert bank.br_par[5][2] == parity(LEAF, 17) and bank.branch_ok(5, 2)
    bank.write_branch(5, 1, NONE, 99)
    assert bank.value[5][1] == 0 and bank.br_par[5][1] == 0  # NONE stores value 0
    bank.write_weight(2, 7)
    bank.write_yalpha(0b1011)
    assert bank.w_par[2] == 1 and bank.ya_par == 1
    for array, indices, bit in (("node_sym", [5], 1), ("branch_value", [5, 2], 4),
                                ("sym_weight", [2], 3), ("yalpha_par", [], 0)):
        bank.upset(array, indices, bit)
    assert not bank.hdr_ok(5) and not bank.branch_ok(5, 2)
    assert not bank.weight_ok(2) and not bank.yalpha_ok()


@pytest.mark.parametrize("array, indices, bit, expected", [
    ("node_hdr_par", (0,), 0, enc.verdict(enc.BANK_ERROR, 0, 1, 1)),
    ("node_sync", (1,), 0, enc.verdict(enc.BANK_ERROR, 1, 3, 2)),
    # symbol 2 -> 3 at node 3: entered with the weight of x=3 (4), x applied
    ("node_sym", (3,), 0, enc.verdict(enc.BANK_ERROR, 3, 7, 3)),
    # node 3 unused: decided on, not entered; its CHECK cycle finds the header
    ("node_used", (3,), 0, enc.verdict(enc.BANK_ERROR, 3, 3, 2)),
    ("branch_kind", (1, 0), 0, enc.verdict(enc.BANK_ERROR, 1, 3, 2)),
    ("branch_value", (0, 1), 2, enc.verdict(enc.BANK_ERROR, 0, 1, 1)),  # a slot not taken
    ("branch_par", (3, 3), 0, enc.verdict(enc.BANK_ERROR, 3, 6, 3)),
    # the checked copy of the weights fails at start: BANK_ERROR at the root in its first cycle
    # (since 2.0; 1.0 entered node 1 and counted the stored weight 3)
    ("sym_weight", (1,), 0, enc.verdict(enc.BANK_ERROR, 0, 1, 1)),
    ("sym_weight_par", (0,), 0, enc.verdict(enc.BANK_ERROR, 0, 1, 1)),
    ("yalpha", (), 3, enc.verdict(enc.BANK_ERROR, 0, 1, 1)),
    ("yalpha_par", (), 0, enc.verdict(enc.BANK_ERROR, 0, 1, 1)),
])
def test_walker_bank_error(array, indices, bit, expected):
    seq = loaded()
    seq.upset(array, seq.active, indices, bit)
    assert run(seq, 3) == [expected]  # the repeats are cancelled
    assert not seq.banks[seq.active].validated and seq.fail and seq.bank_error
    assert seq.command(enc.run(1)) == [enc.error(enc.NO_TREE, enc.RUN)]
    status = seq.command(enc.status())[0]
    assert status >> 14 & 1 and status >> 13 & 1  # FL and BE
    assert seq.command(enc.clear_fail()) == []
    assert seq.command(enc.status())[0] >> 13 & 3 == 0


def test_bank_error_with_x_not_taken_and_over_budget_weight():
    seq = loaded()
    seq.upset("node_hdr_par", seq.active, (0,), 0)
    seq.target.xstall = 100
    assert run(seq) == [enc.verdict(enc.BANK_ERROR, 0, 0, 0)]  # x withdrawn
    seq = loaded()
    seq.command(enc.set_budget(10))
    seq.upset("sym_weight", seq.active, (2,), 3)  # 3 -> 11: the copy fails at the root (2.0)
    assert run(seq) == [enc.verdict(enc.BANK_ERROR, 0, 1, 1)]
    seq = loaded()
    seq.target.xstall = 30
    seq.upset("yalpha", seq.active, (), 0)
    with pytest.raises(ValueError):
        run(seq)


def test_upsets_nobody_uses_give_no_bank_error():
    seq = loaded()
    seq.upset("node_sym", seq.active, (2,), 1)
    seq.upset("node_used", 1 - seq.active, (4,), 0)
    assert run(seq, 4) == [OK_WORD] * 4 and not seq.fail and not seq.bank_error


def test_weight_of_a_symbol_nobody_uses_is_a_bank_error():
    # 2.0: every weight of the checked copy counts, the table is corrupt (1.0: no error).
    seq = loaded()
    seq.upset("sym_weight", seq.active, (3,), 0)
    assert run(seq, 4) == [enc.verdict(enc.BANK_ERROR, 0, 1, 1)] and seq.bank_error


def test_upset_during_a_run_redone():
    seq = loaded()
    seq.command(enc.run(5))
    seq.advance()
    seq.upset("node_sync", seq.active, (3,), 0)
    seq.redo_current()
    seq.drain()
    assert [w for _, w in seq.verdicts] == [OK_WORD, enc.verdict(enc.BANK_ERROR, 3, 6, 3)]


# ---------------------------------------------------------------- validator parity
def validate_after(*upsets, active=False):
    seq = loaded()
    if not active:
        for word in enc.tree_words(TREE, 1 - seq.active):
            seq.command(word)
    bank = seq.active if active else 1 - seq.active
    for array, indices, bit in upsets:
        seq.upset(array, bank, indices, bit)
    return seq, seq.command(enc.validate(active))[0]


def test_validate_parity_in_pass_order():
    bank_a = enc.BANK_A
    assert validate_after(("node_hdr_par", (2,), 0))[1] == enc.validate_report(
        False, bank_a, False, enc.PARITY, 2)
    # an unused node's header is checked as well, its slots are not
    assert validate_after(("node_sym", (20,), 1))[1] == enc.validate_report(
        False, bank_a, False, enc.PARITY, 20)
    assert validate_after(("branch_kind", (3, 3), 1))[1] == enc.validate_report(
        False, bank_a, False, enc.PARITY, 3)  # sync node: every slot checked
    assert validate_after(("branch_par", (1, 1), 0), ("node_sync", (3,), 0))[1] == (
        enc.validate_report(False, bank_a, False, enc.PARITY, 3))  # highest node first
    assert validate_after(("node_hdr_par", (31,), 0), ("sym_weight", (2,), 1))[1] == (
        enc.validate_report(False, bank_a, False, enc.TABLE_PARITY, 0))  # tables first
    seq, report = validate_after(("yalpha_par", (), 0))
    assert report == enc.validate_report(False, bank_a, False, enc.TABLE_PARITY, 0)
    assert seq.bank_error and not seq.banks[bank_a].validated
    assert seq.command(enc.swap()) == [enc.error(enc.NOT_VALIDATED, enc.SWAP)]


def test_recheck_of_the_active_bank():
    seq, report = validate_after(active=True)
    assert report == enc.validate_report(True, enc.BANK_B, True, 0, 0, 6)
    assert seq.banks[enc.BANK_B].validated
    seq, report = validate_after(("node_hdr_par", (2,), 0), active=True)
    assert report == enc.validate_report(False, enc.BANK_B, True, enc.PARITY, 2)
    assert not seq.banks[enc.BANK_B].validated and seq.bank_error
    # OVER_BUDGET: the flag falls, no bank error
    seq = loaded()
    seq.command(enc.set_budget(5))
    assert seq.command(enc.validate(True)) == [
        enc.validate_report(False, enc.BANK_B, True, enc.OVER_BUDGET, 0, 6)]
    assert not seq.banks[enc.BANK_B].validated and not seq.bank_error
    # a pass on the active bank never sets a cleared flag
    seq.command(enc.set_budget(511))
    assert seq.command(enc.validate(True))[0] >> 26 & 1
    assert not seq.banks[enc.BANK_B].validated


def test_recheck_during_a_run_cancels_the_repeats():
    seq = loaded()
    seq.command(enc.run(20))
    seq.advance()
    seq.advance()
    seq.upset("node_hdr_par", seq.active, (2,), 0)
    seq.command(enc.validate(True))
    seq.drain()
    assert [w for _, w in seq.verdicts] == [OK_WORD] * 3


# ---------------------------------------------------------------- READ
def test_read_every_item():
    seq = loaded()
    a = enc.BANK_A
    seq.command(enc.set_weight(a, 2, 9))
    seq.command(enc.set_yalpha(a, 0b0110))
    seq.command(enc.wr_node(a, 7, 3, True))
    seq.command(enc.wr_branch(a, 7, 2, LEAF, 30))
    seq.command(enc.wr_branch(a, 9, 1, CHILD, 12))  # the node need not be used
    assert seq.command(enc.read(enc.RD_NODE, a, 7)) == [enc.read_node(a, False, 7, 1, 1, 3)]
    assert seq.command(enc.read(enc.RD_NODE, a, 9)) == [enc.read_node(a, False, 9, 0, 0, 0)]
    assert seq.command(enc.read(enc.RD_BRANCH, a, 7, 2)) == [
        enc.read_branch(a, False, 7, 2, LEAF, 30)]
    assert seq.command(enc.read(enc.RD_BRANCH, a, 7, 1)) == [
        enc.read_branch(a, False, 7, 1, NONE, 0)]
    assert seq.command(enc.read(enc.RD_BRANCH, a, 9, 1)) == [
        enc.read_branch(a, False, 9, 1, CHILD, 12)]
    with pytest.raises(ValueError):
        seq.command(enc.read(enc.RD_BRANCH, a, 9, 0))  # never written: no meaning
    assert seq.command(enc.read(enc.RD_WEIGHT, a, symbol=2)) == [enc.read_weight(a, False, 2, 9)]
    assert seq.command(enc.read(enc.RD_YALPHA, a)) == [enc.read_yalpha(a, False, 0b0110)]
    # the active bank reads too, with the parity-error bit of an upset item
    seq.upset("node_sync", enc.BANK_B, (1,), 0)
    assert seq.command(enc.read(enc.RD_NODE, enc.BANK_B, 1)) == [
        enc.read_node(enc.BANK_B, True, 1, 1, 1, 1)]
    assert seq.command(enc.read(enc.RD_BUDGET)) == [enc.read_budget(511)]
    # CLEAR empties the header, weights and alphabet; branch slots lose their meaning
    seq.command(enc.clear(a))
    assert seq.command(enc.read(enc.RD_NODE, a, 7)) == [enc.read_node(a, False, 7, 0, 0, 0)]
    with pytest.raises(ValueError):
        seq.command(enc.read(enc.RD_BRANCH, a, 7, 2))


def test_read_lin_rows_and_k():
    seq = Sequencer()
    seq.command(enc.set_lin_row(0, 0xF00F))
    seq.command(enc.set_lin_row(1, 0x1234))
    assert seq.command(enc.read(enc.RD_ROW_STAGED, row=1)) == [enc.read_row(False, 1, 0x1234)]
    assert seq.command(enc.read(enc.RD_ROW_ACTIVE, row=1)) == [enc.read_row(True, 1, 0)]
    seq.command(enc.set_lin(2))
    # positions d >= k read 0: k = 2 keeps the low 8 bits
    assert seq.command(enc.read(enc.RD_ROW_ACTIVE, row=0)) == [enc.read_row(True, 0, 0x0F)]
    assert seq.command(enc.read(enc.RD_ROW_ACTIVE, row=1)) == [enc.read_row(True, 1, 0x34)]
    assert seq.command(enc.read(enc.RD_LIN_K)) == [enc.read_lin_k(2)]
    assert seq.command(enc.lin_test(3)) == []
    assert seq.command(enc.read(enc.RD_LIN_K)) == [enc.read_lin_k(2, True, 3)]
    seq.command(enc.set_lin(0))  # a commit cancels the injection; k = 0 reads every row 0
    assert seq.command(enc.read(enc.RD_LIN_K)) == [enc.read_lin_k(0)]
    assert seq.command(enc.read(enc.RD_ROW_ACTIVE, row=0)) == [enc.read_row(True, 0, 0)]
    assert seq.command(enc.read(enc.RD_ROW_STAGED, row=0)) == [enc.read_row(False, 0, 0xF00F)]


def test_read_range_checks_only_the_fields_used():
    seq = Sequencer()
    for word in (enc.read(enc.RD_BRANCH, 0, 3, 4), enc.read(enc.RD_WEIGHT, 1, symbol=15),
                 enc.read(enc.RD_ROW_STAGED, row=2), enc.read(enc.RD_ROW_ACTIVE, row=7)):
        assert seq.command(word) == [enc.error(enc.RANGE, enc.READ)]
    assert seq.command(enc.read(enc.RD_NODE, 1, 3, 15, 15, 7)) == [
        enc.read_node(1, False, 3, 0, 0, 0)]
    assert seq.command(enc.read(enc.RD_BUDGET, 1, 31, 15, 15, 7)) == [enc.read_budget(511)]


# ---------------------------------------------------------------- quiet RUN, fail
def outcome_seq():
    """Five target states stepped round, answering 0, 1, 2, 3, nothing; the root sends them
    to OK, NO_MATCH, BUDGET at node 1, ILLEGAL_Y and TIMEOUT."""
    machine = mealy.Mealy([[(s + 1) % 5] * 4 for s in range(5)],
                          [[o] * 4 for o in (0, 1, 2, 3, mealy.NO_RESPONSE)], 4)
    tree = StoredTree([Node(0, False, [(LEAF, 3), (NONE, 0), (CHILD, 1), (NONE, 0)]),
                       Node(1, False, [(LEAF, 4)] * 3 + [(NONE, 0)])], [1, 9, 0, 0], {0, 1, 2})
    seq = loaded(Target(machine), tree)
    seq.command(enc.set_budget(5))
    return seq


def test_target_that_never_answers_times_out():
    seq = outcome_seq()
    seq.target.state = 4
    assert run(seq) == [enc.verdict(enc.TIMEOUT, 0, 1, 1)] and seq.stray == 0


def test_quiet_run_summary_with_every_outcome():
    seq = outcome_seq()
    shown = run(seq, 255, quiet=True)
    non_ok = [enc.verdict(enc.NO_MATCH, 0, 1, 1), enc.verdict(enc.BUDGET, 1, 1, 1),
              enc.verdict(enc.ILLEGAL_Y, 0, 1, 1), enc.verdict(enc.TIMEOUT, 0, 1, 1)]
    assert shown[:-1] == non_ok * 51
    assert shown[-1] == enc.summary(255, 204, enc.NO_MATCH, 0) and seq.fail
    seq.command(enc.clear_fail())
    assert not seq.fail
    seq.target.state = 2
    assert run(seq, 3, quiet=True)[-1] == enc.summary(3, 3, enc.BUDGET, 1)


def test_quiet_run_all_ok_and_abort():
    seq = outcome_seq()
    seq.command(enc.set_budget(511))
    seq.target.state = 0
    seq.command(enc.run(200, quiet=True))
    seq.advance()  # OK, not shown
    seq.advance()  # NO_MATCH, shown
    seq.command(enc.abort())
    seq.drain()
    # state 0 OK (not shown), state 1 NO_MATCH, then the running experiment from state 2 goes
    # to node 1 (within 511) and gets 3, outside the alphabet
    assert [w for _, w in seq.verdicts] == [
        enc.verdict(enc.NO_MATCH, 0, 1, 1), enc.verdict(enc.ILLEGAL_Y, 1, 10, 2),
        enc.summary(3, 2, enc.NO_MATCH, 0)]
    ok_seq = loaded()
    assert run(ok_seq, 5, quiet=True) == [enc.summary(5, 0)] and not ok_seq.fail


def test_quiet_run_stopped_by_a_bank_error():
    seq = loaded()
    seq.upset("node_hdr_par", seq.active, (0,), 0)
    assert run(seq, 10, quiet=True) == [enc.verdict(enc.BANK_ERROR, 0, 1, 1),
                                        enc.summary(1, 1, enc.BANK_ERROR, 0)]


def test_fail_and_status_bits():
    seq = loaded()
    assert run(seq) == [OK_WORD] and not seq.fail
    seq.command(enc.set_budget(2))
    assert run(seq) == [enc.verdict(enc.BUDGET, 1, 1, 1)] and seq.fail
    assert seq.command(enc.status()) == [enc.status_report(1, False, True, fail=True)]
    with pytest.raises(ValueError):
        seq.command(enc.run(3))
        seq.command(enc.clear_fail())  # during a RUN: timing dependent
    seq.drain()
    assert seq.command(enc.clear_fail()) == [] and not seq.fail


def test_ext_page_and_lin_test_errors():
    seq = Sequencer()
    assert seq.command(0xF7000000) == [enc.error(enc.UNKNOWN_OP, enc.EXT, 7)]
    assert seq.command(0xF2000000) == []  # TRACE_MODE OFF since 2.0 (UNKNOWN_OP in 1.0)
    assert seq.command(0xFF123456) == [enc.error(enc.UNKNOWN_OP, enc.EXT, 0xF)]
    assert seq.command(enc.lin_test(0)) == [enc.error(enc.RANGE, enc.EXT, 1)]
    assert seq.command(enc.lin_test(4)) == [enc.error(enc.RANGE, enc.EXT, 1)]
    assert seq.command(enc.lin_test(1)) == [enc.error(enc.NOT_ARMED, enc.EXT, 1)]
    seq.command(enc.set_lin(1))
    assert seq.command(enc.lin_test(1)) == [] and seq.inj_armed
    assert seq.command(enc.lin_test(2)) == [] and seq.inj_bits == 2  # replaces the armed one
    seq.lin_injection_used()
    assert seq.command(enc.read(enc.RD_LIN_K)) == [enc.read_lin_k(1)]
