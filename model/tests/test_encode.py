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
    assert answers == [0xA0000003]
    assert seq.command(0xA0000000) == [] and seq.active == enc.BANK_B


def test_result_words():
    assert enc.verdict(enc.OK, 5, 2, 1) == 0x00280081
    assert enc.verdict(enc.TIMEOUT, 31, 480, 32) == (3 << 27) | (31 << 19) | (480 << 6) | 32
    assert enc.lin_verdict(7, 2) == 0x28000702
    assert enc.lin_verdict(1 << 20, 1) == 0x2FFFFF01
    assert enc.error(enc.UNKNOWN_OP, 0xE) == 0x41E00000
    assert enc.error(enc.NO_TREE, enc.RUN) == 0x46B00000
    assert enc.validate_report(False, enc.OVER_BUDGET, 0, 15) == 0x8400000F
    assert enc.validate_report(False, enc.BAD_CHILD, 7) == 0x82070000
    assert enc.status_report(1, True, False, enc.WS_RUNNING, 3, True, True, 200, 300) == (
        0xF0000000 | 1 << 25 | 3 << 17 | 1 << 16 | 1 << 15 | 127 << 8 | 255)
    assert enc.decode_verdict(enc.verdict(enc.BUDGET, 9, 100, 17)) == (enc.BUDGET, 9, 100, 17)
