"""Command and result words of twig-seq (doc/spec.rst, "Command encoding" and "Result words")."""

from .trees import CHILD, LEAF, NONE

# Opcodes; 0xF is a page of sub-commands selected by [27:24].
NOP, CLEAR, SET_WEIGHT, SET_YALPHA, WR_NODE, WR_BRANCH, SET_BUDGET = range(7)
SET_LIN_ROW, SET_LIN, VALIDATE, SWAP, RUN, ABORT, STATUS, READ, EXT = range(7, 16)
SUB_CLEAR_FAIL, SUB_LIN_TEST, SUB_TRACE_MODE, SUB_IRQ_MASK, SUB_IRQ_CLEAR, SUB_SET_PERIOD, \
    SUB_READ_EXT = range(7)
SUBS_DEFINED = range(7)  # sub-opcodes 7..15 are unknown (UNKNOWN_OP)

# Trace modes (TRACE_MODE [1:0])
TR_OFF, TR_FIRST_FAIL, TR_LAST_FAIL, TR_ALL = range(4)
TRACE_MODE_NAMES = ("OFF", "FIRST_FAIL", "LAST_FAIL", "ALL")

# READ_EXT items ([23:20]) and their extended reports (type 01, [29:28] = 01, [27:24] item)
XI_TRACE_HDR, XI_TRACE_VERDICT, XI_TRACE_ENTRY, XI_IRQ, XI_PERIOD, XI_PER_DONE, XI_PER_FAILED, \
    XI_PER_OVERRUN, XI_STATE2 = range(9)
XITEM_NAMES = ("TRACE_HDR", "TRACE_VERDICT", "TRACE_ENTRY", "IRQ", "PERIOD", "PER_DONE",
               "PER_FAILED", "PER_OVERRUN", "STATE2")

# Interrupt sources (bit per source, doc/spec.rst "irq_ctl")
IRQ_VERDICT, IRQ_BANK_ERROR, IRQ_LIN_ALARM, IRQ_PERIOD_FAIL, IRQ_OVERRUN, IRQ_TRACE, IRQ_ERROR, \
    IRQ_VALIDATE_DONE, IRQ_RUN_DONE = range(9)
IRQ_N = 9
IRQ_NAMES = ("VERDICT", "BANK_ERROR", "LIN_ALARM", "PERIOD_FAIL", "OVERRUN", "TRACE", "ERROR",
             "VALIDATE_DONE", "RUN_DONE")

# Periodic check
PERIOD_MIN = 64
PERIOD_RESET = (1 << 24) - 1
COUNTER_MAX = (1 << 24) - 1

# READ items ([23:21])
RD_LIN_K, RD_NODE, RD_BRANCH, RD_WEIGHT, RD_YALPHA, RD_BUDGET, RD_ROW_STAGED, RD_ROW_ACTIVE = (
    range(8))
ITEM_NAMES = ("LIN_K", "NODE", "BRANCH", "WEIGHT", "YALPHA", "BUDGET", "ROW_STAGED",
              "ROW_ACTIVE")

# Report kinds (type 2, [29:27]) and the items of a SCALAR report
RK_VALIDATE, RK_NODE, RK_BRANCH, RK_WEIGHT, RK_YALPHA, RK_SCALAR, RK_ROW_STAGED, RK_ROW_ACTIVE = (
    range(8))
SC_BUDGET, SC_LIN_K = 0, 1

# Verdict status codes
OK, NO_MATCH, ILLEGAL_Y, TIMEOUT, BUDGET, LIN_MISMATCH, BANK_ERROR, SUMMARY = range(8)
STATUS_NAMES = ("OK", "NO_MATCH", "ILLEGAL_Y", "TIMEOUT", "BUDGET", "LIN_MISMATCH",
                "BANK_ERROR", "SUMMARY")

# Error reasons
UNKNOWN_OP, RANGE, ACTIVE_BANK, NOT_VALIDATED, BUSY, NO_TREE, NOT_ARMED, PERIODIC = range(1, 9)
ERROR_NAMES = ("?", "UNKNOWN_OP", "RANGE", "ACTIVE_BANK", "NOT_VALIDATED", "BUSY", "NO_TREE",
               "NOT_ARMED", "PERIODIC")

# VALIDATE fail reasons
BAD_SYMBOL, BAD_CHILD, NO_ROOT, OVER_BUDGET, PARITY, TABLE_PARITY = range(1, 7)
VALIDATE_NAMES = ("pass", "BAD_SYMBOL", "BAD_CHILD", "NO_ROOT", "OVER_BUDGET", "PARITY",
                  "TABLE_PARITY")

# Walker state in STATUS
WS_IDLE, WS_RUNNING, WS_VERDICT, WS_SUMMARY = range(4)

BANK_A, BANK_B = 0, 1

# Saturation limits of result fields
SAMPLE_MAX = (1 << 18) - 1
LINCNT_MAX = 63
STRAY_MAX = 127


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


def validate(active=False):
    """VALIDATE of the shadow bank, or with active a re-check of the active bank."""
    return _word(VALIDATE, 0, int(active))


def swap():
    return _word(SWAP)


def run(count, quiet=False, periodic=False, stop=False):
    """RUN n; with periodic the periodic in-field check (quiet implied), stop ends it after its
    first failing period."""
    return _word(RUN, 0, (int(stop) << 14) | (int(periodic) << 13) | (int(quiet) << 12) | count)


def abort():
    return _word(ABORT)


def status():
    return _word(STATUS)


def read(item, bank=0, node=0, response=0, symbol=0, row=0):
    """READ: [27] bank, [26:24] row, [23:21] item, [20:16] node, [15:12] y, [11:8] x."""
    return _word(READ, bank, (row << 24) | (item << 21) | (node << 16) | (response << 12)
                 | (symbol << 8))


def clear_fail():
    return _word(EXT, 0, SUB_CLEAR_FAIL << 24)


def lin_test(bits):
    return _word(EXT, 0, (SUB_LIN_TEST << 24) | bits)


def trace_mode(mode):
    return _word(EXT, 0, (SUB_TRACE_MODE << 24) | mode)


def irq_mask(mask):
    return _word(EXT, 0, (SUB_IRQ_MASK << 24) | mask)


def irq_clear(bits):
    return _word(EXT, 0, (SUB_IRQ_CLEAR << 24) | bits)


def set_period(period):
    return _word(EXT, 0, (SUB_SET_PERIOD << 24) | period)


def read_ext(item, index=0):
    """READ_EXT: [23:20] item, [4:0] index (TRACE_ENTRY)."""
    return _word(EXT, 0, (SUB_READ_EXT << 24) | (item << 20) | index)


def ext_sub(opcode_sub):
    """An opcode-0xF word with the given sub-opcode and no fields (UNKNOWN_OP for 7..15)."""
    return _word(EXT, 0, opcode_sub << 24)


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
    assert status_code not in (LIN_MISMATCH, SUMMARY)
    assert 0 <= leaf < 256 and 0 <= weight_sum < (1 << 13) and 0 <= steps < 64
    return (status_code << 27) | (leaf << 19) | (weight_sum << 6) | steps


def summary(completed, non_ok, first_status=0, first_leaf=0):
    """SUMMARY of a quiet RUN: [26:19] completed, [18:11] non_ok, [10:8] fstat, [7:0] fleaf."""
    assert 0 <= completed < 256 and 0 <= non_ok <= completed
    if non_ok == 0:
        first_status, first_leaf = 0, 0
    return (SUMMARY << 27) | (completed << 19) | (non_ok << 11) | (first_status << 8) | first_leaf


def lin_verdict(sample, bits, injected=False):
    """lin_chk LIN_MISMATCH verdict: [26] IJ, [25:8] sample (saturating), [7:0] bits."""
    return ((LIN_MISMATCH << 27) | (int(injected) << 26) | (min(sample, SAMPLE_MAX) << 8)
            | bits)


def error(reason, opcode, sub=0):
    """Error word: type 01, [27:24] reason, [23:20] opcode, [19:16] sub-opcode (0xF only)."""
    return (1 << 30) | (reason << 24) | (opcode << 20) | ((sub if opcode == EXT else 0) << 16)


def ext_report(item, payload):
    """Extended report (READ_EXT): type 01, [29:28] = 01, [27:24] item, [23:0] payload."""
    assert 0 <= payload < (1 << 24)
    return (1 << 30) | (1 << 28) | (item << 24) | payload


def ext_trace_hdr(mode, kept=False, frozen=False, seq=0, status_code=0, index=0, length=0):
    """TRACE_HDR: 23:22 mode, 21 kept, 20 frozen, 19:18 seq, 17:15 status, 14:7 index,
    5:0 length. With nothing kept every other field is 0, the mode too (STATE2 shows the
    mode always)."""
    if not kept:
        mode, frozen, seq, status_code, index, length = 0, False, 0, 0, 0, 0
    return ext_report(XI_TRACE_HDR, (mode << 22) | (int(kept) << 21) | (int(frozen) << 20)
                      | (seq << 18) | (status_code << 15) | (index << 7) | length)


def ext_trace_verdict(kept=False, leaf=0, seq=0, weight_sum=0):
    """TRACE_VERDICT: 23:16 leaf, 15:14 seq, 12:0 weight_sum."""
    if not kept:
        leaf, seq, weight_sum = 0, 0, 0
    return ext_report(XI_TRACE_VERDICT, (leaf << 16) | (seq << 14) | weight_sum)


def ext_trace_entry(index, kept=False, seq=0, entry=None):
    """TRACE_ENTRY: 23:22 seq, 21 valid, 20:16 node, 14:10 index, 8 has_y, 7:4 y, 3:0 x. entry
    is (node, x, y, has_y), or None for an index at or above the kept trace's length."""
    if not kept:
        seq = 0
    valid = kept and entry is not None
    node, symbol, response, has_y = entry if valid else (0, 0, 0, False)
    if not has_y:
        response = 0
    return ext_report(XI_TRACE_ENTRY, (seq << 22) | (int(valid) << 21) | (node << 16)
                      | (index << 10) | (int(has_y) << 8) | (response << 4) | symbol)


def ext_irq(status_bits, mask, irq=None):
    """IRQ: 23 irq, 20:12 mask, 8:0 status."""
    if irq is None:
        irq = bool(status_bits & mask)
    return ext_report(XI_IRQ, (int(irq) << 23) | (mask << 12) | status_bits)


def ext_value(item, value):
    """PERIOD, PER_DONE, PER_FAILED, PER_OVERRUN: 23:0 value."""
    assert item in (XI_PERIOD, XI_PER_DONE, XI_PER_FAILED, XI_PER_OVERRUN)
    return ext_report(item, min(value, COUNTER_MAX))


def ext_state2(active=False, pending=False, stop=False, mode=0, kept=False, frozen=False,
               recording=False, count=0):
    """STATE2: 23 active, 22 pending, 21 stop, 20:19 trace mode, 18 kept, 17 frozen,
    16 recording, 7:0 count."""
    return ext_report(XI_STATE2, (int(active) << 23) | (int(pending) << 22) | (int(stop) << 21)
                      | (mode << 19) | (int(kept) << 18) | (int(frozen) << 17)
                      | (int(recording) << 16) | count)


def decode_ext(word):
    """(item, payload) of an extended report, None for any other word."""
    if word >> 30 != 1 or (word >> 28) & 3 != 1:
        return None
    return (word >> 24) & 0xF, word & 0xFFFFFF


def validate_report(passed, bank, recheck=False, reason=0, node=0, weight=0):
    """VALIDATE report: type 10, kind 0, [26] P, [25] BK, [24] RC, [23:20] reason,
    [17:13] node, [12:0] weight."""
    return ((2 << 30) | (RK_VALIDATE << 27) | (int(passed) << 26) | (bank << 25)
            | (int(recheck) << 24) | (reason << 20) | (node << 13) | weight)


def _report(kind, fields):
    return (2 << 30) | (kind << 27) | fields


def read_node(bank, perr, node, used, sync, symbol):
    return _report(RK_NODE, (bank << 26) | (int(perr) << 25) | (node << 16) | (int(used) << 8)
                   | (int(sync) << 4) | symbol)


def read_branch(bank, perr, node, response, kind, value):
    return _report(RK_BRANCH, (bank << 26) | (int(perr) << 25) | (node << 16) | (response << 12)
                   | (kind << 8) | value)


def read_weight(bank, perr, symbol, weight):
    return _report(RK_WEIGHT, (bank << 26) | (int(perr) << 25) | (symbol << 8) | weight)


def read_yalpha(bank, perr, legal):
    return _report(RK_YALPHA, (bank << 26) | (int(perr) << 25) | legal)


def read_budget(budget):
    return _report(RK_SCALAR, (SC_BUDGET << 24) | budget)


def read_lin_k(order, armed=False, bits=0):
    """LIN_K: [23:16] self-test bits, [8] self-test armed, [3:0] committed k."""
    return _report(RK_SCALAR, (SC_LIN_K << 24) | ((bits if armed else 0) << 16)
                   | (int(armed) << 8) | order)


def read_row(active, row, mask):
    return _report(RK_ROW_ACTIVE if active else RK_ROW_STAGED, (row << 24) | mask)


def status_report(active_bank, valid_a, valid_b, walker_state=WS_IDLE, repeats=0,
                  lin_armed=False, lin_alarm=False, lin_count=0, stray=0, fail=False,
                  bank_error=False):
    """STATUS report: type 11, [29] AB, [28] VA, [27] VB, [26:25] ws, [24:17] repeats, [16] LA,
    [15] AL, [14] FL, [13] BE, [12:7] lincnt, [6:0] stray."""
    return ((3 << 30) | (active_bank << 29) | (int(valid_a) << 28) | (int(valid_b) << 27)
            | (walker_state << 25) | (repeats << 17) | (int(lin_armed) << 16)
            | (int(lin_alarm) << 15) | (int(fail) << 14) | (int(bank_error) << 13)
            | (min(lin_count, LINCNT_MAX) << 7) | min(stray, STRAY_MAX))


def decode_verdict(word):
    """(status, leaf, weight_sum, steps) of a verdict word."""
    return (word >> 27) & 7, (word >> 19) & 0xFF, (word >> 6) & 0x1FFF, word & 0x3F


def decode_summary(word):
    """(completed, non_ok, first status, first leaf) of a SUMMARY word."""
    return (word >> 19) & 0xFF, (word >> 11) & 0xFF, (word >> 8) & 7, word & 0xFF


def describe(word):
    """A short human-readable form of a result word, for case-file comments."""
    kind = word >> 30
    if kind == 0:
        code, leaf, weight_sum, steps = decode_verdict(word)
        if code == LIN_MISMATCH:
            return (f"LIN_MISMATCH{' injected' if word >> 26 & 1 else ''} "
                    f"sample={(word >> 8) & SAMPLE_MAX} bits={word & 0xFF:x}")
        if code == SUMMARY:
            completed, non_ok, fstat, fleaf = decode_summary(word)
            return (f"SUMMARY completed={completed} non_ok={non_ok} "
                    f"first={STATUS_NAMES[fstat] if non_ok else '-'} leaf={fleaf}")
        field = "leaf" if code == OK else "node"
        return f"{STATUS_NAMES[code]} {field}={leaf} sum={weight_sum} steps={steps}"
    if kind == 1 and (word >> 28) & 3 == 1:
        item, payload = decode_ext(word)
        return f"EXT {XITEM_NAMES[item] if item < len(XITEM_NAMES) else item} {payload:06x}"
    if kind == 1:
        reason = (word >> 24) & 0xF
        opcode, sub = (word >> 20) & 0xF, (word >> 16) & 0xF
        name = ERROR_NAMES[reason] if reason < len(ERROR_NAMES) else str(reason)
        return f"error {name} op={opcode:X}" + (f".{sub:X}" if opcode == EXT else "")
    if kind == 2:
        report = (word >> 27) & 7
        bank, perr = "AB"[word >> 26 & 1], " perr" if word >> 25 & 1 else ""
        if report == RK_VALIDATE:
            reason = (word >> 20) & 0xF
            verdict_text = "pass" if word >> 26 & 1 else f"fail {VALIDATE_NAMES[reason]}"
            return (f"VALIDATE {verdict_text} bank={'AB'[word >> 25 & 1]}"
                    f"{' recheck' if word >> 24 & 1 else ''} node={(word >> 13) & 0x1F} "
                    f"weight={word & 0x1FFF}")
        if report == RK_NODE:
            return (f"READ NODE {bank}{(word >> 16) & 0x1F}{perr} used={word >> 8 & 1} "
                    f"sync={word >> 4 & 1} x={word & 0xF}")
        if report == RK_BRANCH:
            return (f"READ BRANCH {bank}{(word >> 16) & 0x1F}.{(word >> 12) & 0xF}{perr} "
                    f"kind={word >> 8 & 3} value={word & 0xFF}")
        if report == RK_WEIGHT:
            return f"READ WEIGHT {bank} x={(word >> 8) & 0xF}{perr} w={word & 0xFF}"
        if report == RK_YALPHA:
            return f"READ YALPHA {bank}{perr} set={word & 0xFFFF:x}"
        if report == RK_SCALAR:
            if (word >> 24) & 7 == SC_BUDGET:
                return f"READ BUDGET {word & 0xFFFF}"
            return (f"READ LIN_K k={word & 0xF} armed={word >> 8 & 1} "
                    f"bits={(word >> 16) & 0xFF:x}")
        return (f"READ ROW_{'ACTIVE' if report == RK_ROW_ACTIVE else 'STAGED'} "
                f"{(word >> 24) & 7} mask={word & 0xFFFFFF:x}")
    return (f"STATUS AB={word >> 29 & 1} VA={word >> 28 & 1} VB={word >> 27 & 1} "
            f"ws={word >> 25 & 3} rep={word >> 17 & 0xFF} LA={word >> 16 & 1} "
            f"AL={word >> 15 & 1} FL={word >> 14 & 1} BE={word >> 13 & 1} "
            f"lincnt={word >> 7 & 0x3F} stray={word & 0x7F}")
