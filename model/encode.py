"""Command and result words of twig-seq (doc/spec.rst, "Command encoding" and "Result words")."""

from .trees import CHILD, LEAF, NONE

# Opcodes
NOP, CLEAR, SET_WEIGHT, SET_YALPHA, WR_NODE, WR_BRANCH, SET_BUDGET = range(7)
SET_LIN_ROW, SET_LIN, VALIDATE, SWAP, RUN, ABORT, STATUS = range(7, 14)

# Verdict status codes
OK, NO_MATCH, ILLEGAL_Y, TIMEOUT, BUDGET, LIN_MISMATCH = range(6)
STATUS_NAMES = ("OK", "NO_MATCH", "ILLEGAL_Y", "TIMEOUT", "BUDGET", "LIN_MISMATCH")

# Error reasons
UNKNOWN_OP, RANGE, ACTIVE_BANK, NOT_VALIDATED, BUSY, NO_TREE = range(1, 7)

# VALIDATE fail reasons
BAD_SYMBOL, BAD_CHILD, NO_ROOT, OVER_BUDGET = range(1, 5)

# Walker state in STATUS
WS_IDLE, WS_RUNNING, WS_VERDICT = range(3)

BANK_A, BANK_B = 0, 1


# ------------------------------------------------------------------ commands
def _word(opcode, bank=0, fields=0):
    return (opcode << 28) | (bank << 27) | fields


def nop():
    return _word(NOP)


def clear(bank):
    return _word(CLEAR, bank)


def set_weight(bank, symbol, weight):
    return _word(SET_WEIGHT, bank, (symbol << 8) | weight)


def set_yalpha(bank, legal):
    """legal: iterable of legal response values, or an int bit set."""
    mask = legal if isinstance(legal, int) else sum(1 << y for y in legal)
    return _word(SET_YALPHA, bank, mask)


def wr_node(bank, node, symbol, sync=False):
    return _word(WR_NODE, bank, (node << 16) | (int(sync) << 12) | (symbol << 8))


def wr_branch(bank, node, response, kind, value=0):
    return _word(WR_BRANCH, bank, (node << 16) | (response << 12) | (kind << 8) | value)


def set_budget(budget):
    return _word(SET_BUDGET, 0, budget)


def set_lin_row(row, mask):
    return _word(SET_LIN_ROW, 0, (row << 24) | mask)


def set_lin(order):
    return _word(SET_LIN, 0, order)


def validate():
    return _word(VALIDATE)


def swap():
    return _word(SWAP)


def run(count):
    return _word(RUN, 0, count)


def abort():
    return _word(ABORT)


def status():
    return _word(STATUS)


def tree_words(tree, bank, clear_first=True):
    """The words that write a StoredTree into a bank: CLEAR, weights, output alphabet, then per
    node WR_NODE and one WR_BRANCH per branch that is not NONE (WR_NODE leaves all NONE)."""
    words = [clear(bank)] if clear_first else []
    for symbol, weight in enumerate(tree.weights):
        if weight:
            words.append(set_weight(bank, symbol, weight))
    words.append(set_yalpha(bank, tree.yalpha))
    for index, node in enumerate(tree.nodes):
        if node is None:
            continue
        words.append(wr_node(bank, index, node.x, node.sync))
        branches = node.branches[:1] if node.sync else node.branches
        for response, (kind, value) in enumerate(branches):
            if kind != NONE:
                words.append(wr_branch(bank, index, response, kind, value))
    return words


# ------------------------------------------------------------------ results
def verdict(status_code, leaf, weight_sum, steps):
    """Walker verdict: [29:27] status, [26:19] leaf, [18:6] weight_sum, [5:0] steps."""
    assert 0 <= leaf < 256 and 0 <= weight_sum < (1 << 13) and 0 <= steps < 64
    return (status_code << 27) | (leaf << 19) | (weight_sum << 6) | steps


def lin_verdict(sample, bits):
    """lin_chk LIN_MISMATCH verdict: [26:8] sample (saturating), [7:0] bits."""
    return (LIN_MISMATCH << 27) | (min(sample, (1 << 19) - 1) << 8) | bits


def error(reason, opcode):
    """Error word: type 01, [27:24] reason, [23:20] opcode."""
    return (1 << 30) | (reason << 24) | (opcode << 20)


def validate_report(passed, reason=0, node=0, weight=0):
    """VALIDATE report: type 10, [29] pass, [27:24] reason, [23:16] node, [12:0] weight."""
    return (2 << 30) | (int(passed) << 29) | (reason << 24) | (node << 16) | weight


def status_report(active_bank, valid_a, valid_b, walker_state=WS_IDLE, repeats=0,
                  lin_armed=False, lin_alarm=False, lin_count=0, stray=0):
    """STATUS report: type 11, AB, VA, VB, ws, repeats, LA, AL, lincnt, stray."""
    return ((3 << 30) | (active_bank << 29) | (int(valid_a) << 28) | (int(valid_b) << 27)
            | (walker_state << 25) | (repeats << 17) | (int(lin_armed) << 16)
            | (int(lin_alarm) << 15) | (min(lin_count, 127) << 8) | min(stray, 255))


def decode_verdict(word):
    """(status, leaf, weight_sum, steps) of a verdict word."""
    return (word >> 27) & 7, (word >> 19) & 0xFF, (word >> 6) & 0x1FFF, word & 0x3F


def describe(word):
    """A short human-readable form of a result word, for case-file comments."""
    kind = word >> 30
    if kind == 0:
        code, leaf, weight_sum, steps = decode_verdict(word)
        if code == LIN_MISMATCH:
            return f"LIN_MISMATCH sample={(word >> 8) & 0x7FFFF} bits={word & 0xFF:x}"
        field = "leaf" if code == OK else "node"
        return f"{STATUS_NAMES[code]} {field}={leaf} sum={weight_sum} steps={steps}"
    if kind == 1:
        names = ("?", "UNKNOWN_OP", "RANGE", "ACTIVE_BANK", "NOT_VALIDATED", "BUSY", "NO_TREE")
        reason = (word >> 24) & 0xF
        return f"error {names[reason] if reason < 7 else reason} op={(word >> 20) & 0xF:X}"
    if kind == 2:
        if word >> 29 & 1:
            return f"VALIDATE pass weight={word & 0x1FFF}"
        names = ("?", "BAD_SYMBOL", "BAD_CHILD", "NO_ROOT", "OVER_BUDGET")
        reason = (word >> 24) & 0xF
        return (f"VALIDATE fail {names[reason] if reason < 5 else reason} "
                f"node={(word >> 16) & 0xFF} weight={word & 0x1FFF}")
    return (f"STATUS AB={word >> 29 & 1} VA={word >> 28 & 1} VB={word >> 27 & 1} "
            f"ws={word >> 25 & 3} rep={word >> 17 & 0xFF} LA={word >> 16 & 1} "
            f"AL={word >> 15 & 1} lincnt={word >> 8 & 0x7F} stray={word & 0xFF}")
