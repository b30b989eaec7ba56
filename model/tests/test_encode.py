"""Command and result encodings against doc/spec.rst ("Customer example, encoded", "Result
words")."""

from model import encode as enc
from model.sequencer import Sequencer
from model.trees import CHILD, LEAF

CUSTOMER = [
    (0x28000001, enc.set_weight(enc.BANK_B, 0, 1)),
    (0x28000102, enc.set_weight(enc.BANK_B, 1, 2)),
    (0x28000203, enc.set_weight(enc.BANK_B, 2, 3)),
    (0x3800000F, enc.set_yalpha(enc.BANK_B, {0, 1, 2, 3})),
    (0x48000100, enc.wr_node(enc.BANK_B, 0, 1, False)),
    (0x58000103, enc.wr_branch(enc.BANK_B, 0, 0, CHILD, 3)),
    (0x58001205, enc.wr_branch(enc.BANK_B, 0, 1, LEAF, 5)),
    (0x48031000, enc.wr_node(enc.BANK_B, 3, 0, True)),
    (0x58030201, enc.wr_branch(enc.BANK_B, 3, 0, LEAF, 1)),
    (0x60000028, enc.set_budget(40)),
    (0x70000081, enc.set_lin_row(0, 0x81)),
    (0x71000022, enc.set_lin_row(1, 0x22)),
    (0x80000002, enc.set_lin(2)),
    (0x90000000, enc.validate()),
    (0xA0000000, enc.swap()),
    (0xB0000010, enc.run(16)),
]


def test_customer_words():
    for expected, built in CUSTOMER:
        assert built == expected, f"{built:08X} != {expected:08X}"


def test_customer_validate_answer():
    seq = Sequencer()
    answers = []
    for word, _ in CUSTOMER[:14]:
        answers += seq.command(word)
    assert answers == [0x86000003]
    assert seq.command(0xA0000000) == [] and seq.active == enc.BANK_B


def test_result_words():
    assert enc.verdict(enc.OK, 5, 2, 1) == 0x00280081
    assert enc.verdict(enc.TIMEOUT, 31, 480, 32) == (3 << 27) | (31 << 19) | (480 << 6) | 32
    assert enc.verdict(enc.BANK_ERROR, 3, 4, 2) == 0x30180102
    assert enc.lin_verdict(7, 2) == 0x28000702
    assert enc.lin_verdict(7, 2, injected=True) == 0x2C000702
    assert enc.lin_verdict(1 << 20, 1) == 0x2BFFFF01  # sample saturates at 2^18-1
    assert enc.error(enc.UNKNOWN_OP, enc.EXT, 2) == 0x41F20000
    assert enc.error(enc.NOT_ARMED, enc.EXT, 1) == 0x47F10000
    assert enc.error(enc.NO_TREE, enc.RUN) == 0x46B00000
    assert enc.error(enc.RANGE, enc.READ, 5) == 0x42E00000  # sub only for opcode 0xF
    assert enc.validate_report(True, enc.BANK_B, False, 0, 0, 3) == 0x86000003
    assert enc.validate_report(False, enc.BANK_A, False, enc.OVER_BUDGET, 0, 15) == 0x8040000F
    assert enc.validate_report(False, enc.BANK_B, True, enc.PARITY, 7, 0) == (
        0x80000000 | 1 << 25 | 1 << 24 | 5 << 20 | 7 << 13)
    assert enc.validate_report(True, enc.BANK_A, True, 0, 0, 9) == 0x85000009
    assert enc.status_report(1, True, False, enc.WS_RUNNING, 3, True, True, 200, 300) == (
        0xF0000000 | 1 << 25 | 3 << 17 | 1 << 16 | 1 << 15 | 63 << 7 | 127)
    assert enc.status_report(0, False, False, fail=True, bank_error=True) == 0xC0006000
    assert enc.decode_verdict(enc.verdict(enc.BUDGET, 9, 100, 17)) == (enc.BUDGET, 9, 100, 17)


def test_summary_word():
    assert enc.summary(3, 1, enc.NO_MATCH, 4) == 0x38000000 | 3 << 19 | 1 << 11 | 1 << 8 | 4
    assert enc.summary(255, 0, enc.TIMEOUT, 9) == 0x3FF80000  # first fields 0 when all OK
    assert enc.decode_summary(enc.summary(200, 17, enc.BANK_ERROR, 31)) == (
        200, 17, enc.BANK_ERROR, 31)


def test_new_commands():
    assert enc.validate(active=True) == 0x90000001
    assert enc.run(255, quiet=True) == 0xB00010FF
    assert enc.clear_fail() == 0xF0000000
    assert enc.lin_test(3) == 0xF1000003
    assert enc.read(enc.RD_BRANCH, enc.BANK_B, node=7, response=2) == 0xE8472000
    assert enc.read(enc.RD_ROW_ACTIVE, row=1) == 0xE1E00000
    assert enc.read(enc.RD_WEIGHT, enc.BANK_A, symbol=3) == 0xE0600300


def test_read_reports():
    assert enc.read_node(1, False, 3, 1, 1, 2) == 0x8C030112
    assert enc.read_branch(0, True, 31, 3, enc.LEAF, 17) == 0x921F3211
    assert enc.read_weight(1, False, 2, 15) == 0x9C00020F
    assert enc.read_yalpha(0, True, 0xF) == 0xA200000F
    assert enc.read_budget(511) == 0xA80001FF
    assert enc.read_lin_k(2, True, 3) == 0xA9030102
    assert enc.read_lin_k(4) == 0xA9000004
    assert enc.read_row(False, 1, 0x81) == 0xB1000081
    assert enc.read_row(True, 0, 0xFFFF) == 0xB800FFFF
