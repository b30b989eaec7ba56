"""Behavioural model of the twig-seq sequencer (doc/spec.rst): command decoding and error policy,
the two tree banks with the swap at the experiment boundary, the validator, the walker with its
verdicts, and the STATUS report. It is not cycle accurate: it gives the result words a host sees,
for scenarios whose outcome does not depend on exact cycle timing."""

from dataclasses import dataclass

from . import encode as enc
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
    def branches(self):
        return 2**self.Y_W


class Bank:
    """One tree bank: used flags, symbols, sync flags, branches, weights, output alphabet and the
    validated flag. Cleared as by CLEAR."""

    def __init__(self, params):
        self.params = params
        self.clear()

    def clear(self):
        p = self.params
        self.used = [False] * p.NODES
        self.x = [0] * p.NODES
        self.sync = [False] * p.NODES
        self.branches = [[(NONE, 0)] * p.branches for _ in range(p.NODES)]
        self.weights = [0] * 2**p.X_W
        self.yalpha = 0
        self.validated = False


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
    (errors, VALIDATE and STATUS reports); walker verdicts go to self.verdicts as
    (run number, word) in the order they arrive. An experiment is computed when it starts; a
    RUN's further experiments start when advance() is called (one verdict taken by the host)
    or when the sequencer is drained."""

    def __init__(self, params=Params(), target=None):
        self.params = params
        self.target = target or Target()
        self.verdicts = []
        self.reset()

    # ---------------------------------------------------------------- state
    def reset(self):
        """Reset: bank A active, both banks cleared, budget 2^SUM_W-1, lin_chk disarmed, walker
        idle, stray count 0. The target keeps its state."""
        self.banks = [Bank(self.params), Bank(self.params)]
        self.active = enc.BANK_A
        self.budget = 2**self.params.SUM_W - 1
        self.lin_staged = [0] * self.params.L
        self.lin_rows = [0] * self.params.L
        self.lin_k = 0
        self.stray = 0
        self.repeats = 0
        self.current = None  # verdict of the running experiment
        self.run_number = 0

    @property
    def busy(self):
        return self.current is not None

    # ---------------------------------------------------------------- walker
    def _experiment(self):
        """One experiment on the active bank with the budget in force, against the target."""
        p, bank, budget = self.params, self.banks[self.active], self.budget
        node, total, steps = 0, 0, 0
        while True:
            weight = bank.weights[bank.x[node]]
            if total + weight > budget:
                return enc.verdict(enc.BUDGET, node, total, steps)
            outcome = self.target.apply(bank.x[node], p.TIMEOUT_CYC)
            if outcome == "x_timeout":
                return enc.verdict(enc.TIMEOUT, node, total, steps)
            total, steps = total + weight, steps + 1
            if outcome == "mute":
                return enc.verdict(enc.TIMEOUT, node, total, steps)
            kind_of_response, response = outcome
            if kind_of_response == "late":
                self.stray += 1
                return enc.verdict(enc.TIMEOUT, node, total, steps)
            if not bank.yalpha >> response & 1:
                return enc.verdict(enc.ILLEGAL_Y, node, total, steps)
            kind, value = bank.branches[node][0 if bank.sync[node] else response]
            if kind == NONE:
                return enc.verdict(enc.NO_MATCH, node, total, steps)
            if kind == LEAF:
                return enc.verdict(enc.OK, value, total, steps)
            node = value

    def _start(self):
        self.current = self._experiment()

    def advance(self):
        """The running experiment's verdict is taken; a pending repeat then starts."""
        assert self.busy
        self.verdicts.append((self.run_number, self.current))
        self.current = None
        if self.repeats > 0:
            self.repeats -= 1
            self._start()

    def drain(self):
        """Runs the current RUN to its end."""
        while self.busy:
            self.advance()

    # ---------------------------------------------------------------- validator
    def _validate(self, bank):
        """The validator's pass over a bank: (pass, reason, node, weight)."""
        p = self.params
        height = [0] * p.NODES
        for node in range(p.NODES - 1, -1, -1):
            if not bank.used[node]:
                continue
            weight = bank.weights[bank.x[node]]
            if weight == 0:
                return False, enc.BAD_SYMBOL, node, 0
            branches = bank.branches[node][:1] if bank.sync[node] else bank.branches[node]
            below = 0
            for kind, value in branches:
                if kind == CHILD:
                    if value <= node or not bank.used[value]:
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
        return True

    def command(self, word):
        """Takes one command word; returns the list of cmd_rx result words it produces."""
        opcode = word >> 28
        bank_index = word >> 27 & 1
        if opcode > enc.STATUS:
            return [enc.error(enc.UNKNOWN_OP, opcode)]
        if not self._range_ok(opcode, word):
            return [enc.error(enc.RANGE, opcode)]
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
        elif opcode == enc.VALIDATE:
            shadow = self.banks[1 - self.active]
            passed, reason, node, weight = self._validate(shadow)
            shadow.validated = passed
            return [enc.validate_report(passed, reason, node, weight)]
        elif opcode == enc.SWAP:
            if not self.banks[1 - self.active].validated:
                return [enc.error(enc.NOT_VALIDATED, opcode)]
            if self.busy:  # cmd_rx stalls until the running experiment's boundary
                verdict = self.current
                self.verdicts.append((self.run_number, verdict))
                self.current = None
                self.active = 1 - self.active
                if self.repeats > 0:
                    self.repeats -= 1
                    self._start()
            else:
                self.active = 1 - self.active
        elif opcode == enc.RUN:
            if self.busy:
                return [enc.error(enc.BUSY, opcode)]
            if not self.banks[self.active].validated:
                return [enc.error(enc.NO_TREE, opcode)]
            self.run_number += 1
            self.repeats = (word & 0xFF) - 1
            self._start()
        elif opcode == enc.ABORT:
            self.repeats = 0
        elif opcode == enc.STATUS:
            if self.busy:
                raise ValueError("STATUS during a RUN depends on timing; drain first")
            return [self.status_word()]
        return []

    def _write(self, bank, opcode, word):
        bank.validated = False
        if opcode == enc.CLEAR:
            bank.clear()
        elif opcode == enc.SET_WEIGHT:
            bank.weights[word >> 8 & 0xF] = word & 0xFF
        elif opcode == enc.SET_YALPHA:
            bank.yalpha = word & 0xFFFF
        elif opcode == enc.WR_NODE:
            node = word >> 16 & 0x1F
            bank.used[node] = True
            bank.x[node] = word >> 8 & 0xF
            bank.sync[node] = bool(word >> 12 & 1)
            bank.branches[node] = [(NONE, 0)] * self.params.branches
        elif opcode == enc.WR_BRANCH:
            node, response, kind = word >> 16 & 0x1F, word >> 12 & 0xF, word >> 8 & 3
            bank.branches[node][response] = (kind, 0 if kind == NONE else word & 0xFF)

    def status_word(self, lin_alarm=False, lin_count=0):
        """The STATUS report while idle. lin_chk's alarm and count depend on the lin traffic,
        which the bench drives: the caller gives them."""
        return enc.status_report(self.active, self.banks[0].validated, self.banks[1].validated,
                                 enc.WS_IDLE, 0, self.lin_k > 0, lin_alarm, lin_count,
                                 self.stray)


def run_tree(tree, target, budget=None, count=1, params=Params()):
    """The verdict words of RUN count for a StoredTree against a target: the tree is written to
    bank B, validated with the reset budget and swapped in; then the budget (if given) is set,
    so it may be below the tree's heaviest path as a budget lowered after validation is."""
    seq = Sequencer(params, target)
    for word in enc.tree_words(tree, enc.BANK_B):
        seq.command(word)
    passed = seq.command(enc.validate())[0] >> 29 & 1
    assert passed and seq.command(enc.swap()) == [], "the tree does not validate"
    if budget is not None:
        seq.command(enc.set_budget(budget))
    assert seq.command(enc.run(count)) == []
    seq.drain()
    return [word for _, word in seq.verdicts]
