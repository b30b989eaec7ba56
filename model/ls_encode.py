"""lin_solve command and result words (doc/lin_solve.rst, "Command encoding" and "Result
words") and a command-level model of the block: registers, checks, error words and the answer
of every command, with SOLVE answered by ls_model."""

from dataclasses import dataclass

import numpy as np

from . import ls_model

# Opcodes
NOP, CLEAR, SET_DIM, WR_A, WR_B, WR_C, WR_D, CAPTURE, SOLVE, READ, STATUS, ABORT = range(12)
OPCODE_NAMES = ("NOP", "CLEAR", "SET_DIM", "WR_A", "WR_B", "WR_C", "WR_D", "CAPTURE", "SOLVE",
                "READ", "STATUS", "ABORT")

# READ targets
T_A, T_B, T_C, T_D, T_SAMPLE, T_DIM = range(6)

# Result word types
HEADER, INIT_MASK, INIT_VALUE, FINAL_MASK, FINAL_VALUE, CAPTURE_WORD, READ_WORD = range(1, 8)
STATUS_WORD, ERROR_WORD = 8, 9
GROUP_TYPES = (HEADER, INIT_MASK, INIT_VALUE, FINAL_MASK, FINAL_VALUE)
OPERATION_TYPES = GROUP_TYPES + (CAPTURE_WORD,)

# Status codes
UNIQUE, PARTIAL, INCONSISTENT, ABORTED, TIMEOUT, CAPTURED = range(6)
STATUS_NAMES = ("UNIQUE", "PARTIAL", "INCONSISTENT", "ABORTED", "TIMEOUT", "CAPTURED")

# Error reasons
UNKNOWN_OP, RANGE, BUSY, NO_DIM, NO_WINDOW = range(1, 6)
REASON_NAMES = {UNKNOWN_OP: "UNKNOWN_OP", RANGE: "RANGE", BUSY: "BUSY", NO_DIM: "NO_DIM",
                NO_WINDOW: "NO_WINDOW"}

# STATUS op
OP_IDLE, OP_CAPTURE, OP_SOLVE = range(3)


@dataclass(frozen=True)
class Params:
    N: int = 8
    M: int = 4
    L: int = 2
    T_MAX: int = 16
    CAPTURE_TIMEOUT: int = 1024


BIG = Params(16, 8, 8, 32)


# ------------------------------------------------------------------ commands
def nop(junk=0):
    return (NOP << 28) | junk


def clear():
    return CLEAR << 28


def set_dim(n, m, l):
    return (SET_DIM << 28) | (n << 16) | (m << 8) | l


def wr_row(matrix, row, mask):
    opcode = {"A": WR_A, "B": WR_B, "C": WR_C, "D": WR_D}[matrix]
    return (opcode << 28) | (row << 16) | mask


def capture(length):
    return (CAPTURE << 28) | length


def solve():
    return SOLVE << 28


def read(target, index=0):
    return (READ << 28) | (target << 24) | (index << 16)


def status():
    return STATUS << 28


def abort():
    return ABORT << 28


# ------------------------------------------------------------------ results
def header(status_code, rank=0, window=0, sample=0, output=0):
    return (HEADER << 28) | (status_code << 25) | (rank << 20) | (window << 14) | (sample << 9) \
        | (output << 6)


def state_word(kind, bits):
    return (kind << 28) | bits


def capture_word(status_code, taken, length):
    return (CAPTURE_WORD << 28) | (status_code << 25) | (taken << 16) | length


def read_word(target, index, data):
    return (READ_WORD << 28) | (target << 24) | (index << 16) | data


def status_word(op, window, errors):
    return (STATUS_WORD << 28) | (op << 26) | (window << 20) | errors


def error_word(reason, opcode):
    return (ERROR_WORD << 28) | (reason << 24) | (opcode << 20)


def group_words(status_code, rank, window, sample, output, s0_mask, s0_value, st_mask, st_value):
    return [header(status_code, rank, window, sample, output),
            state_word(INIT_MASK, s0_mask), state_word(INIT_VALUE, s0_value),
            state_word(FINAL_MASK, st_mask), state_word(FINAL_VALUE, st_value)]


def aborted_group(window):
    return group_words(ABORTED, 0, window, 0, 0, 0, 0, 0, 0)


def describe(word):
    kind = word >> 28
    if kind == HEADER:
        return (f"HEADER {STATUS_NAMES[(word >> 25) & 7] if (word >> 25) & 7 < 6 else '?'} "
                f"rank={(word >> 20) & 31} T={(word >> 14) & 63} sample={(word >> 9) & 31} "
                f"out={(word >> 6) & 7}")
    names = {INIT_MASK: "INIT_MASK", INIT_VALUE: "INIT_VALUE", FINAL_MASK: "FINAL_MASK",
             FINAL_VALUE: "FINAL_VALUE"}
    if kind in names:
        return f"{names[kind]} {word & 0xFFFF:04X}"
    if kind == CAPTURE_WORD:
        return (f"CAPTURE {STATUS_NAMES[(word >> 25) & 7]} taken={(word >> 16) & 63} "
                f"T={word & 63}")
    if kind == READ_WORD:
        return (f"READ {('A', 'B', 'C', 'D', 'SAMPLE', 'DIM')[(word >> 24) & 7]} "
                f"index={(word >> 16) & 31} data={word & 0xFFFF:04X}")
    if kind == STATUS_WORD:
        return f"STATUS op={(word >> 26) & 3} winlen={(word >> 20) & 63} errors={word & 255}"
    if kind == ERROR_WORD:
        reason = (word >> 24) & 15
        opcode = (word >> 20) & 15
        name = OPCODE_NAMES[opcode] if opcode < len(OPCODE_NAMES) else f"0x{opcode:X}"
        return f"ERROR {REASON_NAMES.get(reason, '?')} {name}"
    return "?"


# ------------------------------------------------------------------ command-level model
class Device:
    """lin_solve's registers and answers at command level. The caller says whether the block is
    busy when a command is taken (the timing comes from the specification's command flow) and
    completes captures with the samples the window holds."""

    def __init__(self, params=Params()):
        self.params = params
        self.reset()

    def reset(self):
        params = self.params
        self.a = [0] * params.N
        self.b = [0] * params.N
        self.c = [0] * params.M
        self.d = [0] * params.M
        self.n = self.m = self.l = 0
        self.window = []  # (u, y) raw tap samples
        self.win_len = 0
        self.errors = 0
        self.op = OP_IDLE

    def _reject(self, reason, opcode):
        self.errors = min(self.errors + 1, 255)
        return error_word(reason, opcode)

    def range_error(self, word):
        """The RANGE check of the command table."""
        params = self.params
        opcode = word >> 28
        row = (word >> 16) & 31
        if opcode == SET_DIM:
            return ((word >> 16) & 31) > params.N or ((word >> 8) & 15) > params.M or (word & 15) > params.L
        if opcode in (WR_A, WR_C):
            return row >= (params.N if opcode == WR_A else params.M) or (word & 0xFFFF) >> params.N != 0
        if opcode in (WR_B, WR_D):
            return row >= (params.N if opcode == WR_B else params.M) or (word & 0xFF) >> params.L != 0
        if opcode == CAPTURE:
            length = word & 63
            return length == 0 or length > params.T_MAX
        if opcode == READ:
            target = (word >> 24) & 7
            if target > T_DIM:
                return True
            if target in (T_A, T_B):
                return row >= params.N
            if target in (T_C, T_D):
                return row >= params.M
            if target == T_SAMPLE:
                return row >= self.win_len
        return False

    def command(self, word, busy=None):
        """Answers one command word taken while the block is (not) busy. Returns (replies,
        starts): the reply words of ls_cmd and whether it starts an operation (CAPTURE or
        SOLVE accepted)."""
        params = self.params
        if busy is None:
            busy = self.op != OP_IDLE
        opcode = word >> 28
        if opcode > ABORT:
            return [self._reject(UNKNOWN_OP, opcode)], False
        if self.range_error(word):
            return [self._reject(RANGE, opcode)], False
        if busy and opcode in (CLEAR, SET_DIM, WR_A, WR_B, WR_C, WR_D, CAPTURE, SOLVE):
            return [self._reject(BUSY, opcode)], False
        if opcode == SOLVE and (self.n == 0 or self.m == 0):
            return [self._reject(NO_DIM, opcode)], False
        if opcode == SOLVE and self.win_len == 0:
            return [self._reject(NO_WINDOW, opcode)], False
        row = (word >> 16) & 31
        if opcode == CLEAR:
            self.a = [0] * params.N
            self.b = [0] * params.N
            self.c = [0] * params.M
            self.d = [0] * params.M
            self.n = self.m = self.l = 0
        elif opcode == SET_DIM:
            self.n, self.m, self.l = (word >> 16) & 31, (word >> 8) & 15, word & 15
        elif opcode == WR_A:
            self.a[row] = word & 0xFFFF
        elif opcode == WR_B:
            self.b[row] = word & 0xFF
        elif opcode == WR_C:
            self.c[row] = word & 0xFFFF
        elif opcode == WR_D:
            self.d[row] = word & 0xFF
        elif opcode == CAPTURE:
            self.window = []
            self.win_len = 0
            self.op = OP_CAPTURE
            return [], True
        elif opcode == SOLVE:
            self.op = OP_SOLVE
            return [], True
        elif opcode == READ:
            return [self.read_word(word)], False
        elif opcode == STATUS:
            return [status_word(self.op, self.win_len, self.errors)], False
        return [], False

    def read_word(self, word):
        target = (word >> 24) & 7
        index = (word >> 16) & 31
        if target == T_A:
            data = self.a[index]
        elif target == T_B:
            data = self.b[index]
        elif target == T_C:
            data = self.c[index]
        elif target == T_D:
            data = self.d[index]
        elif target == T_SAMPLE:
            u, y = self.window[index]
            data = (u << 8) | y
        else:
            index = 0
            data = (self.n << 8) | (self.m << 4) | self.l
        return read_word(target, index, data)

    # ------------------------------------------------------------ operations
    def capture_done(self, status_code, samples, length):
        """The capture's end: CAPTURED stores the window; the CAPTURE word."""
        if status_code == CAPTURED:
            assert len(samples) == length
            self.window = list(samples)
            self.win_len = length
        self.op = OP_IDLE
        return capture_word(status_code, len(samples), length)

    def block(self):
        """The runtime block: A, B, C, D restricted to n, m, l (bits beyond used as 0)."""
        n, m, l = self.n, self.m, self.l
        a = [[(self.a[r] >> col) & 1 for col in range(n)] for r in range(n)]
        b = [[(self.b[r] >> k) & 1 for k in range(l)] for r in range(n)]
        c = [[(self.c[i] >> col) & 1 for col in range(n)] for i in range(m)]
        d = [[(self.d[i] >> k) & 1 for k in range(l)] for i in range(m)]
        shape = lambda rows, cols, x: np.asarray(x, dtype=np.int64).reshape(rows, cols)
        return ls_model.LinearBlock(shape(n, n, a), shape(n, l, b), shape(m, n, c),
                                    shape(m, l, d))

    def window_vectors(self):
        n, m, l = self.n, self.m, self.l
        inputs = [[(u >> k) & 1 for k in range(l)] for u, _ in self.window]
        outputs = [[(y >> i) & 1 for i in range(m)] for _, y in self.window]
        return inputs, outputs

    def solution(self):
        inputs, outputs = self.window_vectors()
        block = self.block()
        if self.l == 0:
            inputs = [np.zeros(0, dtype=np.int64) for _ in inputs]
        return ls_model.solve(block, inputs, outputs)

    def solve_done(self, aborted=False):
        """The SOLVE group."""
        self.op = OP_IDLE
        if aborted:
            return aborted_group(self.win_len)
        sol = self.solution()
        if not sol.consistent:
            return group_words(INCONSISTENT, sol.rank, self.win_len, sol.bad_sample,
                               sol.bad_output, 0, 0, 0, 0)
        code = UNIQUE if sol.rank == self.n else PARTIAL
        return group_words(code, sol.rank, self.win_len, 0, 0, sol.s0_mask, sol.s0_value,
                           sol.st_mask, sol.st_value)
