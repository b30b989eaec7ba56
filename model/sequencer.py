"""Behavioural model of the twig-seq sequencer (doc/spec.rst, version 2.0): command decoding and
error policy, the two tree banks with their parity bits and the swap at the experiment boundary,
the validator (shadow pass and active re-check), the walker with its verdicts, parity checks
(the checked copies of the weights and the alphabet taken at experiment start), quiet RUN and
SUMMARY, the fail output, READ and STATUS; the failure trace, the interrupt status and the
periodic check with its counters, and READ_EXT. It is not cycle accurate: it gives the result
words a host sees, for scenarios whose outcome does not depend on exact cycle timing (a periodic
check advances one period's RUN at a time, when the caller says a period starts)."""

from dataclasses import dataclass

from . import encode as enc
from .trace import TraceBuf, experiment_trace
from .trees import CHILD, LEAF, NONE


@dataclass(frozen=True)
class Params:
    """The top-level parameters (doc/spec.rst, "Parameters"), defaults as there."""

    X_W: int = 2
    Y_W: int = 2
    NODES: int = 32
    W_W: int = 4
    M: int = 4
    L: int = 2
    K_MAX: int = 4
    TIMEOUT_CYC: int = 256
    LABEL_W: int = 5
    RUN_W: int = 8

    @property
    def SUM_W(self):
        return (self.NODES * (2**self.W_W - 1)).bit_length()

    @property
    def NODE_W(self):
        return max(1, (self.NODES - 1).bit_length())

    @property
    def VAL_W(self):
        return max(self.NODE_W, self.LABEL_W)

    @property
    def branches(self):
        return 2**self.Y_W


def parity(*fields):
    """Even parity of the bits of the given integers."""
    return sum(bin(value).count("1") for value in fields) & 1


# The storage arrays of tree_bank, as the bench names them for an upset: array -> (number of
# indices after the bank, bit width).
ARRAYS = {
    "node_used": (1, lambda p: 1), "node_sync": (1, lambda p: 1),
    "node_sym": (1, lambda p: p.X_W), "node_hdr_par": (1, lambda p: 1),
    "branch_kind": (2, lambda p: 2), "branch_value": (2, lambda p: p.VAL_W),
    "branch_par": (2, lambda p: 1), "sym_weight": (1, lambda p: p.W_W),
    "sym_weight_par": (1, lambda p: 1), "yalpha": (0, lambda p: p.branches),
    "yalpha_par": (0, lambda p: 1),
}


class Bank:
    """One tree bank as stored: node headers (used, sync, x, parity), branch slots (kind, value,
    parity), symbol weights with parity, the output alphabet with parity, and the validated flag.
    A branch slot not written since reset or CLEAR is marked undefined (its bits are not reset)."""

    def __init__(self, params):
        self.params = params
        p = params
        self.kind = [[NONE] * p.branches for _ in range(p.NODES)]
        self.value = [[0] * p.branches for _ in range(p.NODES)]
        self.br_par = [[0] * p.branches for _ in range(p.NODES)]
        self.clear()

    def clear(self):
        p = self.params
        self.used = [0] * p.NODES
        self.x = [0] * p.NODES
        self.sync = [0] * p.NODES
        self.hdr_par = [0] * p.NODES
        self.defined = [[False] * p.branches for _ in range(p.NODES)]
        self.weights = [0] * 2**p.X_W
        self.w_par = [0] * 2**p.X_W
        self.yalpha = 0
        self.ya_par = 0
        self.validated = False

    # ---------------------------------------------------------------- writes
    def write_node(self, node, symbol, sync):
        self.used[node], self.x[node], self.sync[node] = 1, symbol, int(sync)
        self.hdr_par[node] = parity(1, symbol, int(sync))
        for response in range(self.params.branches):
            self.write_branch(node, response, NONE, 0)

    def write_branch(self, node, response, kind, value):
        value = 0 if kind == NONE else value
        self.kind[node][response], self.value[node][response] = kind, value
        self.br_par[node][response] = parity(kind, value)
        self.defined[node][response] = True

    def write_weight(self, symbol, weight):
        self.weights[symbol], self.w_par[symbol] = weight, parity(weight)

    def write_yalpha(self, legal):
        self.yalpha, self.ya_par = legal, parity(legal)

    # ---------------------------------------------------------------- parity checks
    def hdr_ok(self, node):
        return parity(self.used[node], self.sync[node], self.x[node], self.hdr_par[node]) == 0

    def branch_ok(self, node, response):
        return parity(self.kind[node][response], self.value[node][response],
                      self.br_par[node][response]) == 0

    def weight_ok(self, symbol):
        return parity(self.weights[symbol], self.w_par[symbol]) == 0

    def yalpha_ok(self):
        return parity(self.yalpha, self.ya_par) == 0

    def entered_ok(self, node):
        """The walker's check in the first cycle a node is entered: header and every branch
        slot (the weights and the alphabet are checked from the walker's copies)."""
        return self.hdr_ok(node) and all(self.branch_ok(node, r)
                                         for r in range(self.params.branches))

    def copies_ok(self):
        """The checked copies taken at experiment start: every symbol weight (also of a symbol
        no node uses) and the output alphabet."""
        return (all(self.weight_ok(x) for x in range(2**self.params.X_W))
                and self.yalpha_ok())

    # ---------------------------------------------------------------- upsets
    def upset(self, array, indices, bit):
        """Flips one stored bit, as the bench's hierarchical deposit does."""
        count, width = ARRAYS[array]
        assert len(indices) == count and 0 <= bit < width(self.params), (array, indices, bit)
        flip = 1 << bit
        if array == "yalpha":
            self.yalpha ^= flip
        elif array == "yalpha_par":
            self.ya_par ^= flip
        elif array.startswith("branch_"):
            node, response = indices
            table = {"branch_kind": self.kind, "branch_value": self.value,
                     "branch_par": self.br_par}[array]
            table[node][response] ^= flip
        else:
            table = {"node_used": self.used, "node_sync": self.sync, "node_sym": self.x,
                     "node_hdr_par": self.hdr_par, "sym_weight": self.weights,
                     "sym_weight_par": self.w_par}[array]
            table[indices[0]] ^= flip


class Target:
    """The bench's target as the case file configures it: a Mealy table, its current state,
    response latency, x stall, and the mute and illegal injections."""

    def __init__(self, machine=None, state=0):
        self.machine = machine
        self.state = state
        self.latency = (1, 1)
        self.xstall = 0
        self.mute = 0
        self.illegal = (0, 0)  # (value, count)

    def takes_first_cycle(self):
        """Whether a symbol is taken in its first cycle of x_valid (needed where the walker
        withdraws x after that cycle, at a parity error)."""
        if self.xstall == 0:
            return True
        if self.xstall >= 100:
            return False
        raise ValueError("random x stalls at a parity error: the outcome is not defined")

    def apply(self, symbol, timeout_cyc):
        """Offers one symbol. Returns "x_timeout" (never taken), "mute" (taken, no response),
        ("late", y) (response after the timeout) or ("resp", y)."""
        if self.xstall >= 100:
            return "x_timeout"
        if self.machine is None:
            raise ValueError("the target has no table: the outcome is not defined")
        self.state, response = self.machine.step(self.state, symbol)
        if self.mute > 0:
            self.mute -= 1
            return "mute"
        if response < 0:  # this transition never answers
            return "mute"
        value, count = self.illegal
        if count > 0:
            response = value
            self.illegal = (value, count - 1)
        # t = 1 is the first cycle x_valid is high; with x_ready always high x is taken then and
        # the response comes `latency` cycles later. Random x stalls only add a few cycles.
        slack = 0 if self.xstall == 0 else 64
        first, last = 1 + self.latency[0], 1 + self.latency[1] + slack
        if last <= timeout_cyc:
            return ("resp", response)
        if first > timeout_cyc:
            return ("late", response)
        raise ValueError("latency range straddles the timeout: the outcome is not defined")


class Sequencer:
    """The sequencer as the host sees it. command(word) returns the cmd_rx words it answers
    (errors, VALIDATE, READ and STATUS reports); walker words (verdicts shown and SUMMARY words)
    go to self.verdicts as (run number, word) in the order they arrive. An experiment is
    computed when it starts; a RUN's further experiments start when advance() is called (one
    verdict made and, if shown, taken by the host) or when the sequencer is drained. A VALIDATE
    re-check during a RUN is taken to end while the running experiment still runs."""

    def __init__(self, params=Params(), target=None):
        self.params = params
        self.target = target or Target()
        self.verdicts = []
        self.run_number = 0
        self.reset()

    # ---------------------------------------------------------------- state
    def reset(self):
        """Reset: bank A active, both banks cleared, budget 2^SUM_W-1, lin_chk disarmed, walker
        idle, stray count, fail and BE cleared. The target keeps its state."""
        self.banks = [Bank(self.params), Bank(self.params)]
        self.active = enc.BANK_A
        self.budget = 2**self.params.SUM_W - 1
        self.lin_staged = [0] * self.params.L
        self.lin_rows = [0] * self.params.L
        self.lin_k = 0
        self.inj_armed, self.inj_bits = False, 0
        self.stray = 0
        self.fail = False
        self.bank_error = False
        self.repeats = 0
        self.current = None  # verdict of the running experiment
        self.current_steps = []
        self.quiet = False
        self.completed, self.non_ok, self.first_non_ok = 0, 0, (0, 0)
        self.index = 0  # of the running experiment in its RUN
        self.trace = TraceBuf()
        self.irq_status, self.irq_mask = 0, 0
        # Periodic check (period_tmr).
        self.period = enc.PERIOD_RESET
        self.per_active = False
        self.per_run = False  # the RUN in progress is a period's
        self.per_count, self.per_stop = 0, False
        self.per_done, self.per_failed, self.per_overruns = 0, 0, 0
        self.aborted = False  # ABORT during the running RUN

    @property
    def busy(self):
        return self.current is not None

    # ---------------------------------------------------------------- walker
    def _bank_error(self, bank, node, total, steps):
        bank.validated = False
        self.bank_error = True
        return enc.verdict(enc.BANK_ERROR, node, total, steps)

    def _decided(self, bank, node, verdict, total, steps, copies_ok):
        """A node decided on but not entered: one CHECK cycle on its header (from the start
        read or the candidate) and the copies turns the verdict into BANK_ERROR at that node on
        a fault."""
        fault = not bank.hdr_ok(node) or not copies_ok
        return self._bank_error(bank, node, total, steps) if fault else verdict

    def _experiment(self):
        """One experiment on the active bank with the budget in force, against the target.
        Returns its verdict word; its steps (node, x, y, has_y) go to self.current_steps."""
        p, bank, budget = self.params, self.banks[self.active], self.budget
        node, total, steps, parent = 0, 0, 0, 0
        trace = self.current_steps = []
        # The weights and the alphabet are latched at start and used only from these copies;
        # a fault in them ends the experiment in its first cycle, at the root.
        copies_ok = bank.copies_ok()
        weights, yalpha = list(bank.weights), bank.yalpha
        while True:
            # Deciding on `node` (the root, or a child named by the parent's branch).
            if not bank.used[node]:
                return self._decided(bank, node, enc.verdict(enc.NO_MATCH, parent, total, steps),
                                     total, steps, copies_ok)
            weight = weights[bank.x[node]]
            if total + weight > budget:
                return self._decided(bank, node, enc.verdict(enc.BUDGET, node, total, steps),
                                     total, steps, copies_ok)
            if not bank.entered_ok(node) or not copies_ok:
                # BANK_ERROR at the end of the node's first cycle; x counts if taken then, and
                # its response (if any) comes while no experiment waits: stray.
                if self.target.takes_first_cycle():
                    outcome = self.target.apply(bank.x[node], p.TIMEOUT_CYC)
                    total, steps = total + weight, steps + 1
                    trace.append((node, bank.x[node], 0, False))
                    if outcome != "mute":
                        self.stray += 1
                return self._bank_error(bank, node, total, steps)
            outcome = self.target.apply(bank.x[node], p.TIMEOUT_CYC)
            if outcome == "x_timeout":
                return enc.verdict(enc.TIMEOUT, node, total, steps)
            total, steps = total + weight, steps + 1
            if outcome == "mute":
                trace.append((node, bank.x[node], 0, False))
                return enc.verdict(enc.TIMEOUT, node, total, steps)
            kind_of_response, response = outcome
            if kind_of_response == "late":
                self.stray += 1
                trace.append((node, bank.x[node], 0, False))
                return enc.verdict(enc.TIMEOUT, node, total, steps)
            trace.append((node, bank.x[node], response, True))
            if not yalpha >> response & 1:
                return enc.verdict(enc.ILLEGAL_Y, node, total, steps)
            kind = bank.kind[node][0 if bank.sync[node] else response]
            value = bank.value[node][0 if bank.sync[node] else response]
            if kind == LEAF:
                return enc.verdict(enc.OK, value, total, steps)
            if kind != CHILD:
                return enc.verdict(enc.NO_MATCH, node, total, steps)
            if value >= p.NODES or value <= node:
                return enc.verdict(enc.NO_MATCH, node, total, steps)
            parent, node = node, value

    def _snapshot(self):
        t = self.target
        return (t.state, t.mute, t.illegal, self.stray, self.fail, self.bank_error,
                self.irq_status, [bank.validated for bank in self.banks])

    def redo_current(self):
        """Computes the running experiment again from its start, for an upset deposited after
        it started but before it reached the upset entry (a node's header before its parent's
        entry cycle, a branch slot before its node's; never a weight or the alphabet, which the
        walker copied at start)."""
        assert self.busy
        t = self.target
        (t.state, t.mute, t.illegal, self.stray, self.fail, self.bank_error, self.irq_status,
         flags) = self._saved
        for bank, flag in zip(self.banks, flags):
            bank.validated = flag
        self.index -= 1
        self._start()

    def irq_event(self, source):
        """An interrupt event (the bench's lin_alarm rise comes in from the caller)."""
        self.irq_status |= 1 << source

    def _start(self):
        self._saved = self._snapshot()
        self.index += 1
        self.current = self._experiment()
        if self.current >> 27 & 7 != enc.OK:
            self.fail = True
            self.irq_event(enc.IRQ_VERDICT)
            if self.current >> 27 & 7 == enc.BANK_ERROR:
                self.irq_event(enc.IRQ_BANK_ERROR)

    def _finish_run(self, cut):
        """The RUN's end: its SUMMARY (quiet), the periodic check's bookkeeping, RUN_DONE."""
        failed = self.non_ok > 0
        if self.per_run:
            last = cut or self.aborted or not self.per_active
            if failed or last:
                self.verdicts.append((self.run_number, enc.summary(
                    self.completed, self.non_ok, *self.first_non_ok)))
            self.per_done += 1
            if failed:
                self.per_failed += 1
                self.irq_event(enc.IRQ_PERIOD_FAIL)
            if cut or (failed and self.per_stop):
                self.per_active = False
            self.per_run = False
            if not self.per_active:
                self.irq_event(enc.IRQ_RUN_DONE)
        else:
            if self.quiet:
                self.verdicts.append((self.run_number, enc.summary(
                    self.completed, self.non_ok, *self.first_non_ok)))
            self.irq_event(enc.IRQ_RUN_DONE)
        self.aborted = False

    def advance(self):
        """The running experiment's verdict is made (and, if shown, taken); a pending repeat
        then starts if the active bank is still validated, else the repeats are cancelled."""
        assert self.busy
        word = self.current
        self.current = None
        self.completed += 1
        status_code = word >> 27 & 7
        if status_code != enc.OK:
            if self.non_ok == 0:
                self.first_non_ok = (status_code, word >> 19 & 0xFF)
            self.non_ok += 1
        if not self.quiet or status_code != enc.OK:
            self.verdicts.append((self.run_number, word))
        if self.trace.experiment_end(experiment_trace(self.current_steps, word, self.index)):
            self.irq_event(enc.IRQ_TRACE)
        if self.repeats > 0 and self.banks[self.active].validated:
            self.repeats -= 1
            self._start()
        else:
            cut = self.repeats > 0
            self.repeats = 0
            self._finish_run(cut)

    def drain(self):
        """Runs the current RUN to its end."""
        while self.busy:
            self.advance()

    # ---------------------------------------------------------------- validator
    def _validate(self, bank):
        """The validator's pass over a bank: (pass, reason, node, weight)."""
        p = self.params
        if not (all(bank.weight_ok(x) for x in range(2**p.X_W)) and bank.yalpha_ok()):
            return False, enc.TABLE_PARITY, 0, 0
        height = [0] * p.NODES
        for node in range(p.NODES - 1, -1, -1):
            if not bank.hdr_ok(node):
                return False, enc.PARITY, node, 0
            if not bank.used[node]:
                continue
            if not all(bank.branch_ok(node, r) for r in range(p.branches)):
                return False, enc.PARITY, node, 0
            weight = bank.weights[bank.x[node]]
            if weight == 0:
                return False, enc.BAD_SYMBOL, node, 0
            responses = [0] if bank.sync[node] else range(p.branches)
            below = 0
            for response in responses:
                kind, value = bank.kind[node][response], bank.value[node][response]
                if kind == CHILD:
                    if value <= node or value >= p.NODES or not bank.used[value]:
                        return False, enc.BAD_CHILD, node, 0
                    below = max(below, height[value])
            height[node] = weight + below
        if not bank.used[0]:
            return False, enc.NO_ROOT, 0, 0
        if height[0] > self.budget:
            return False, enc.OVER_BUDGET, 0, height[0]
        return True, 0, 0, height[0]

    # ---------------------------------------------------------------- commands
    def _range_ok(self, opcode, word):
        p = self.params

        def field(lsb, width):
            return (word >> lsb) & ((1 << width) - 1)

        if opcode == enc.SET_WEIGHT:
            return field(8, 4) < 2**p.X_W and field(0, 8) < 2**p.W_W
        if opcode == enc.SET_YALPHA:
            return field(0, 16) >> 2**p.Y_W == 0
        if opcode == enc.WR_NODE:
            return field(16, 5) < p.NODES and field(8, 4) < 2**p.X_W
        if opcode == enc.WR_BRANCH:
            kind, value = field(8, 2), field(0, 8)
            return (field(16, 5) < p.NODES and field(12, 4) < 2**p.Y_W and kind != 3
                    and not (kind == CHILD and value >= p.NODES)
                    and not (kind == LEAF and value >= 2**p.LABEL_W))
        if opcode == enc.SET_BUDGET:
            return field(0, 16) < 2**p.SUM_W
        if opcode == enc.SET_LIN_ROW:
            return field(24, 3) < p.L and field(0, 24) >> (p.M * p.K_MAX) == 0
        if opcode == enc.SET_LIN:
            return field(0, 4) <= p.K_MAX
        if opcode == enc.RUN:
            return 0 < field(0, 8) < 2**p.RUN_W
        if opcode == enc.READ:
            item = field(21, 3)
            if item in (enc.RD_NODE, enc.RD_BRANCH) and field(16, 5) >= p.NODES:
                return False
            if item == enc.RD_BRANCH and field(12, 4) >= 2**p.Y_W:
                return False
            if item == enc.RD_WEIGHT and field(8, 4) >= 2**p.X_W:
                return False
            if item in (enc.RD_ROW_STAGED, enc.RD_ROW_ACTIVE) and field(24, 3) >= p.L:
                return False
            return True
        if opcode == enc.EXT and field(24, 4) == enc.SUB_LIN_TEST:
            return field(0, 8) != 0 and field(0, 8) >> p.L == 0
        if opcode == enc.EXT and field(24, 4) in (enc.SUB_IRQ_MASK, enc.SUB_IRQ_CLEAR):
            return field(0, 16) >> enc.IRQ_N == 0
        if opcode == enc.EXT and field(24, 4) == enc.SUB_SET_PERIOD:
            return field(0, 24) >= enc.PERIOD_MIN
        if opcode == enc.EXT and field(24, 4) == enc.SUB_READ_EXT:
            item = field(20, 4)
            return item <= enc.XI_STATE2 and not (item == enc.XI_TRACE_ENTRY
                                                  and field(0, 5) >= p.NODES)
        return True

    def command(self, word):
        """Takes one command word; returns the list of cmd_rx result words it produces."""
        replies = self._command(word)
        for reply in replies:
            if reply >> 30 == 1 and (reply >> 28) & 3 == 0:
                self.irq_event(enc.IRQ_ERROR)
        return replies

    def _command(self, word):
        opcode = word >> 28
        sub = word >> 24 & 0xF
        bank_index = word >> 27 & 1
        if opcode == enc.EXT and sub not in enc.SUBS_DEFINED:
            return [enc.error(enc.UNKNOWN_OP, opcode, sub)]
        if not self._range_ok(opcode, word):
            return [enc.error(enc.RANGE, opcode, sub)]
        writes = (enc.CLEAR, enc.SET_WEIGHT, enc.SET_YALPHA, enc.WR_NODE, enc.WR_BRANCH)
        if opcode in writes:
            if bank_index == self.active:
                return [enc.error(enc.ACTIVE_BANK, opcode)]
            self._write(self.banks[bank_index], opcode, word)
            return []
        if opcode == enc.SET_BUDGET:
            self.budget = word & 0xFFFF
        elif opcode == enc.SET_LIN_ROW:
            self.lin_staged[word >> 24 & 7] = word & 0xFFFFFF
        elif opcode == enc.SET_LIN:
            self.lin_k = word & 0xF
            self.lin_rows = list(self.lin_staged)
            self.inj_armed, self.inj_bits = False, 0
        elif opcode == enc.VALIDATE:
            return [self._validate_command(bool(word & 1))]
        elif opcode == enc.SWAP:
            if not self.banks[1 - self.active].validated:
                return [enc.error(enc.NOT_VALIDATED, opcode)]
            if self.busy:  # cmd_rx stalls until the running experiment's boundary
                self._swap_at_boundary()
            else:
                self.active = 1 - self.active
        elif opcode == enc.RUN:
            if self.per_active:
                return [enc.error(enc.PERIODIC, opcode)]
            if self.busy:
                return [enc.error(enc.BUSY, opcode)]
            if not self.banks[self.active].validated:
                return [enc.error(enc.NO_TREE, opcode)]
            periodic = bool(word >> 13 & 1)
            if periodic:
                self.per_active, self.per_count = True, word & 0xFF
                self.per_stop = bool(word >> 14 & 1)
            self._begin_run(word & 0xFF, periodic or bool(word >> 12 & 1), periodic)
        elif opcode == enc.ABORT:
            self.repeats = 0
            if self.busy:
                self.aborted = True
            if self.per_active:
                self.per_active = False
                if not self.busy:
                    # The end word of the check: an all-zero SUMMARY, no period's RUN.
                    self.run_number += 1
                    self.verdicts.append((self.run_number, enc.summary(0, 0)))
                    self.irq_event(enc.IRQ_RUN_DONE)
        elif opcode == enc.STATUS:
            if self.busy:
                raise ValueError("STATUS during a RUN depends on timing; drain first")
            return [self.status_word()]
        elif opcode == enc.READ:
            return [self._read(word)]
        elif opcode == enc.EXT and sub == enc.SUB_CLEAR_FAIL:
            if self.busy:
                raise ValueError("CLEAR_FAIL during a RUN depends on timing; drain first")
            self.fail, self.bank_error = False, False
        elif opcode == enc.EXT and sub == enc.SUB_LIN_TEST:
            if self.lin_k == 0:
                return [enc.error(enc.NOT_ARMED, opcode, sub)]
            self.inj_armed, self.inj_bits = True, word & 0xFF
        elif opcode == enc.EXT and sub == enc.SUB_TRACE_MODE:
            if self.busy:
                raise ValueError("TRACE_MODE during a RUN depends on timing; drain first")
            self.trace.set_mode(word & 3)
        elif opcode == enc.EXT and sub == enc.SUB_IRQ_MASK:
            self.irq_mask = word & 0x1FF
        elif opcode == enc.EXT and sub == enc.SUB_IRQ_CLEAR:
            self.irq_status &= ~(word & 0x1FF)
        elif opcode == enc.EXT and sub == enc.SUB_SET_PERIOD:
            self.period = word & 0xFFFFFF
        elif opcode == enc.EXT and sub == enc.SUB_READ_EXT:
            return [self.read_ext(word >> 20 & 0xF, word & 0x1F)]
        return []

    # ---------------------------------------------------------------- periodic check
    def _begin_run(self, count, quiet, periodic):
        self.run_number += 1
        self.repeats = count - 1
        self.quiet = quiet
        self.per_run = periodic
        self.completed, self.non_ok, self.first_non_ok = 0, 0, (0, 0)
        self.index = 0
        self.aborted = False
        if not self.banks[self.active].validated:
            # A period's start on a bank that lost its validation: cancelled at once.
            self.repeats = 0
            self._finish_run(True)
            return
        self._start()

    def period_start(self):
        """A period start of the active check: its RUN begins (the previous one has ended)."""
        assert self.per_active and not self.busy
        self._begin_run(self.per_count, True, True)

    def overrun(self):
        """A period start that found the previous RUN still going or a start pending."""
        assert self.per_active
        self.per_overruns += 1
        self.irq_event(enc.IRQ_OVERRUN)

    def read_ext(self, item, index=0):
        trace = self.trace
        if item == enc.XI_TRACE_HDR:
            return trace.header_word()
        if item == enc.XI_TRACE_VERDICT:
            return trace.verdict_word()
        if item == enc.XI_TRACE_ENTRY:
            return trace.entry_word(index)
        if item == enc.XI_IRQ:
            return enc.ext_irq(self.irq_status, self.irq_mask)
        if item == enc.XI_PERIOD:
            return enc.ext_value(item, self.period)
        if item == enc.XI_PER_DONE:
            return enc.ext_value(item, self.per_done)
        if item == enc.XI_PER_FAILED:
            return enc.ext_value(item, self.per_failed)
        if item == enc.XI_PER_OVERRUN:
            return enc.ext_value(item, self.per_overruns)
        if self.busy:
            raise ValueError("STATE2 during a RUN depends on timing; drain first")
        # Stop on fail and count are the last check's while no check is active (0 after reset).
        return enc.ext_state2(self.per_active, False, self.per_stop, trace.mode,
                              trace.kept is not None, trace.frozen, False, self.per_count)

    def _swap_at_boundary(self):
        """SWAP while a RUN goes on: the running experiment ends on the old bank, the pointer
        flips at its boundary and the next repeat runs on the new bank."""
        word = self.current
        self.current = None
        self.active = 1 - self.active
        self.current = word
        # The boundary bookkeeping of advance(), with the new bank already active.
        self.advance()

    def _validate_command(self, recheck):
        bank_index = self.active if recheck else 1 - self.active
        bank = self.banks[bank_index]
        passed, reason, node, weight = self._validate(bank)
        self.irq_event(enc.IRQ_VALIDATE_DONE)
        if not passed:
            bank.validated = False
            if reason in (enc.PARITY, enc.TABLE_PARITY):
                self.bank_error = True
                self.irq_event(enc.IRQ_BANK_ERROR)
        elif not recheck:
            bank.validated = True
        return enc.validate_report(passed, bank_index, recheck, reason, node, weight)

    def _read(self, word):
        item, bank_index = word >> 21 & 7, word >> 27 & 1
        node, response, symbol, row = word >> 16 & 0x1F, word >> 12 & 0xF, word >> 8 & 0xF, \
            word >> 24 & 7
        bank = self.banks[bank_index]
        if item == enc.RD_LIN_K:
            return enc.read_lin_k(self.lin_k, self.inj_armed, self.inj_bits)
        if item == enc.RD_NODE:
            return enc.read_node(bank_index, not bank.hdr_ok(node), node, bank.used[node],
                                 bank.sync[node], bank.x[node])
        if item == enc.RD_BRANCH:
            if not bank.defined[node][response]:
                raise ValueError("READ of a branch slot not written since reset or CLEAR")
            return enc.read_branch(bank_index, not bank.branch_ok(node, response), node,
                                   response, bank.kind[node][response],
                                   bank.value[node][response])
        if item == enc.RD_WEIGHT:
            return enc.read_weight(bank_index, not bank.weight_ok(symbol), symbol,
                                   bank.weights[symbol])
        if item == enc.RD_YALPHA:
            return enc.read_yalpha(bank_index, not bank.yalpha_ok(), bank.yalpha)
        if item == enc.RD_BUDGET:
            return enc.read_budget(self.budget)
        if item == enc.RD_ROW_STAGED:
            return enc.read_row(False, row, self.lin_staged[row])
        used = (1 << (self.lin_k * self.params.M)) - 1
        return enc.read_row(True, row, self.lin_rows[row] & used)

    def _write(self, bank, opcode, word):
        bank.validated = False
        if opcode == enc.CLEAR:
            bank.clear()
        elif opcode == enc.SET_WEIGHT:
            bank.write_weight(word >> 8 & 0xF, word & 0xFF)
        elif opcode == enc.SET_YALPHA:
            bank.write_yalpha(word & 0xFFFF)
        elif opcode == enc.WR_NODE:
            bank.write_node(word >> 16 & 0x1F, word >> 8 & 0xF, word >> 12 & 1)
        elif opcode == enc.WR_BRANCH:
            bank.write_branch(word >> 16 & 0x1F, word >> 12 & 0xF, word >> 8 & 3, word & 0xFF)

    def upset(self, array, bank_index, indices, bit):
        """A single-bit upset deposited into a bank's storage."""
        self.banks[bank_index].upset(array, list(indices), bit)

    def lin_injection_used(self):
        """The bench reports that the armed LIN_TEST injection met its checked record."""
        self.inj_armed, self.inj_bits = False, 0

    def status_word(self, lin_alarm=False, lin_count=0):
        """The STATUS report while idle. lin_chk's alarm and count depend on the lin traffic,
        which the bench drives: the caller gives them."""
        return enc.status_report(self.active, self.banks[0].validated, self.banks[1].validated,
                                 enc.WS_IDLE, 0, self.lin_k > 0, lin_alarm, lin_count,
                                 self.stray, self.fail, self.bank_error)


def run_tree(tree, target, budget=None, count=1, params=Params()):
    """The verdict words of RUN count for a StoredTree against a target: the tree is written to
    bank B, validated with the reset budget and swapped in; then the budget (if given) is set,
    so it may be below the tree's heaviest path as a budget lowered after validation is."""
    seq = Sequencer(params, target)
    for word in enc.tree_words(tree, enc.BANK_B):
        seq.command(word)
    passed = seq.command(enc.validate())[0] >> 26 & 1
    assert passed and seq.command(enc.swap()) == [], "the tree does not validate"
    if budget is not None:
        seq.command(enc.set_budget(budget))
    assert seq.command(enc.run(count)) == []
    seq.drain()
    return [word for _, word in seq.verdicts]
