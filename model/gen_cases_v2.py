"""The release 2.0 top-level cases (doc/spec.rst version 2.0): the periodic in-field check, the
failure trace in every mode, the interrupt and its sources, and the walker's checked copies. Each
case masks every interrupt source in, so the bench's per-cycle check of irq means something
throughout. Written by model.gen_cases with the other cases; do not edit the case files."""

import numpy as np

from . import encode as enc
from . import gen_cases as gc
from . import linear
from .periodic import Experiment, run_span, schedule
from .trees import CHILD, LEAF, NONE, Node, StoredTree

ALL_IRQ = (1 << enc.IRQ_N) - 1


def path3(yalpha=(0, 1, 2, 3)):
    """Nodes 0, 1, 2 with x 0, 1, 2 (weights 1, 2, 3), branch 0 on, LEAF 1 at the end."""
    return gc.path_tree([0, 1, 2], [1, 2, 3, 4], label=1, yalpha=yalpha)


def no_match_tree():
    """One node x=0 (weight 3); only branch 1 is a LEAF, so a target answering 0 gives
    NO_MATCH at node 0 after one step."""
    branches = [(NONE, 0)] * gc.PARAMS.branches
    branches[1] = (LEAF, 2)
    return StoredTree([Node(0, False, branches)], [3, 0, 0, 0], {0, 1, 2, 3})


def one_node_tree():
    branches = [(LEAF, 3)] * gc.PARAMS.branches
    return StoredTree([Node(0, False, branches)], [1, 0, 0, 0], {0, 1, 2, 3})


class Periodic:
    """Keeps a periodic check of a case in step with the model: the host waits for each period
    start (periodwait) and the period's expected words are placed there, before they can come."""

    def __init__(self, case, period, count, stop=False):
        self.case, self.period, self.count = case, period, count
        case.cmd(enc.set_period(period), f"SET_PERIOD {period}")
        self.arm_stop = stop

    def plan(self, starts, overruns=()):
        """The bench's per_starts and per_overruns: each RUN's start strobe (the arm's run_start,
        then period_tmr's start) in cycles from the arm strobe, as periodic.schedule gives them,
        and the period starts that are overruns."""
        self.case.raw("per_starts " + " ".join(str(s) for s in starts))
        self.case.raw("per_overruns " + " ".join(str(k) for k in overruns))

    def arm(self):
        self.case.drain()
        self.case.cmd(enc.run(self.count, periodic=True, stop=self.arm_stop),
                      f"RUN {self.count} periodic{' stop' if self.arm_stop else ''}")

    def _anchor(self):
        anchor = []
        self.case.anchors[self.case.seq.run_number + 1] = anchor
        self.case.lines.append(anchor)

    def wait(self, index, offset=-1):
        self.case.raw(f"periodwait {index} {offset}")

    def start(self, index, overrun=False):
        """Period `index` starts (or, with overrun, finds the previous RUN going and starts
        when it ends): the previous RUN has ended by then."""
        self.wait(index)
        self.case.drain_model()
        if overrun:
            self.case.seq.overrun()
        if not self.case.seq.per_active:
            return False
        self._anchor()
        self.case.seq.period_start()
        return True

    def start_failing(self, index):
        """Period `index` starts with the target's next response 3, so its first experiment
        fails (ILLEGAL_Y or NO_MATCH, by the tree's alphabet)."""
        self.wait(index, -2)
        self.case.raw("illegal 3 1")
        self.case.drain_model()
        self.case.target.illegal = (3, 1)
        self.start(index)

    def abort(self, note="ABORT"):
        seq = self.case.seq
        if seq.per_active and not seq.busy:
            self._anchor()
        self.case.cmd(enc.abort(), note)

    def counters(self):
        case = self.case
        case.drain()
        for item in (enc.XI_PER_DONE, enc.XI_PER_FAILED, enc.XI_PER_OVERRUN, enc.XI_PERIOD,
                     enc.XI_IRQ):
            case.cmd(enc.read_ext(item), f"READ_EXT {enc.XITEM_NAMES[item]}")


def setup(case, tree=None, note="path of three nodes"):
    case.table(gc.single_state_machine())
    case.init(0)
    case.cmd(enc.irq_mask(ALL_IRQ), "IRQ_MASK: every source")
    case.load(tree or path3(), note=note)


def clear_irq(case):
    case.cmd(enc.irq_clear(ALL_IRQ), "IRQ_CLEAR all")


# ---------------------------------------------------------------- periodic
def case_periodic_upset():
    case = gc.Case("periodic_upset", "periodic check of 24 periods planned, an upset of the "
                   "active bank before period 12: a BANK_ERROR period ends the check")
    setup(case)
    span = run_span([Experiment(3)] * 2)[0]
    per = Periodic(case, 100, 2)
    out = schedule(100, [span] * 13, 1200)
    per.plan(out.starts)
    case.comment(f"each period's RUN: 2 experiments of 3 steps, {span} cycles, all OK: no word")
    case.cmd(enc.run(1), "RUN while idle is fine")
    case.drain()
    per.arm()
    case.cmd(enc.run(1), "RUN during the check: PERIODIC")
    case.cmd(enc.run(1, periodic=True), "periodic RUN during the check: PERIODIC")
    case.cmd(enc.set_period(63), "SET_PERIOD 63: RANGE")
    case.cmd(enc.set_period(0), "SET_PERIOD 0: RANGE")
    case.cmd(enc.read_ext(enc.XI_PERIOD), "READ_EXT PERIOD: still 100")
    for index in range(1, 12):
        per.start(index)
        if index == 5:
            case.drain_model()
            per.wait(5, 40)
            case.cmd(enc.read_ext(enc.XI_STATE2), "READ_EXT STATE2 between periods")
    case.comment("node 1's sync bit flips before period 12: its first experiment ends in")
    case.comment("BANK_ERROR at node 1, the repeat is cancelled, the SUMMARY ends the check")
    case.drain_model()
    per.wait(12, -20)
    case.seq.upset("node_sync", case.seq.active, (1,), 0)
    case.raw("upset node_sync 1 1  # active bank B, node 1")
    per.start(12)
    case.drain()
    per.counters()
    case.cmd(enc.run(1), "RUN: the bank lost its validation, NO_TREE")
    case.status()
    return case


def case_periodic_overrun():
    case = gc.Case("periodic_overrun", "a slow target in period 3 makes period 4 an overrun; "
                   "the grid does not move; ABORT ends the check")
    setup(case, one_node_tree())
    fast = run_span([Experiment(1)])[0]
    slow = run_span([Experiment(1)], latency=70)[0]
    spans = [fast] * 3 + [slow] + [fast] * 4
    out = schedule(64, spans, 64 * 7)
    assert out.overruns == [4], out
    per = Periodic(case, 64, 1)
    per.plan(out.starts, out.overruns)
    case.comment(f"RUN spans: {fast} cycles, {slow} with the response 70 cycles after x;")
    case.comment(f"starts {out.starts}, overrun at period 4")
    per.arm()
    for index in range(1, 8):
        if index == 3:
            case.raw("periodwait 3 -2")
            case.raw("latency 70 70")
            per.start(3)
            case.raw("periodwait 3 4")
            case.raw("latency 1 1")
        else:
            per.start(index, overrun=index in out.overruns)
    case.drain_model()
    per.wait(7, 10)
    per.abort("ABORT after period 7's RUN: the all-zero SUMMARY")
    per.counters()
    return case


def case_periodic_abort_edge():
    case = gc.Case("periodic_abort_edge", "ABORT at a period start, strobe in that cycle (no "
                   "RUN starts) and one cycle later (the RUN started and ends with SUMMARY)")
    setup(case)
    span = run_span([Experiment(3)] * 2)[0]
    for strobe_offset, periods in ((0, 3), (1, 2)):
        per = Periodic(case, 80, 2)
        out = schedule(80, [span] * (periods + 1), 80 * periods)
        # An ABORT strobe in a period start's cycle keeps that start from being driven: the
        # start is counted as an overrun ("Otherwise the start is an overrun"), then the check
        # ends.
        per.plan(out.starts[:periods + strobe_offset], [periods] if strobe_offset == 0 else [])
        per.arm()
        for index in range(1, periods):
            per.start(index)
        case.drain_model()
        case.comment(f"ABORT word taken in cycle g{strobe_offset - 1:+d} of period {periods}, "
                     f"its strobe in g{strobe_offset:+d}")
        per.wait(periods, strobe_offset - 1)
        if strobe_offset == 1:
            per._anchor()
            case.seq.period_start()
        else:
            case.seq.overrun()
        per.abort()
        per.counters()
    return case


def case_periodic_stop():
    case = gc.Case("periodic_stop", "stop on fail: period 2 fails (NO_MATCH), its verdict and "
                   "SUMMARY end the check; without stop the next period runs as scheduled")
    setup(case)
    span = run_span([Experiment(3)] * 2)[0]
    bad = run_span([Experiment(1, enc.ILLEGAL_Y), Experiment(3)], sends_summary=True)[0]
    # The check with stop comes last: its end is the last thing the case checks.
    for stop in (False, True):
        per = Periodic(case, 100, 2, stop=stop)
        spans = [span, span, bad] + [span] * 3
        out = schedule(100, spans[:3] if stop else spans, 100 * (2 if stop else 5))
        per.plan(out.starts)
        per.arm()
        per.start(1)
        per.start_failing(2)
        if not stop:
            for index in range(3, 6):
                per.start(index)
            case.drain_model()
            per.wait(5, 30)
            per.abort()
        per.counters()
        case.clear_fail()
        clear_irq(case)
    return case


def case_periodic_swap():
    case = gc.Case("periodic_swap", "a new tree written, validated and swapped in during a "
                   "periodic check: the SWAP is taken between the two experiments of a period")
    setup(case)
    span = run_span([Experiment(3)] * 2)[0]
    per = Periodic(case, 120, 2)
    per.arm()
    case.comment("the shadow bank is written and validated while the check runs")
    for index in range(1, 3):
        per.start(index)
    bank = 1 - case.seq.active
    for word in enc.tree_words(no_match_tree(), bank):
        case.cmd(word)
    case.cmd(enc.validate(), "VALIDATE the new tree")
    per.start(3)
    case.comment("SWAP taken in g+1 of period 3: experiment 1 runs on the old tree, the swap")
    case.comment("is taken at its boundary and experiment 2 gets NO_MATCH on the new one")
    case.raw("periodwait 3 1")
    case.seq.command(enc.swap())
    case.raw(f"cmd {enc.swap():08X}  # SWAP")
    # The swap pending at the boundary starts experiment 2 one cycle later.
    swap_span = run_span([Experiment(3), Experiment(1, enc.NO_MATCH)], sends_summary=True)[0] + 1
    fail_span = run_span([Experiment(1, enc.NO_MATCH)] * 2, sends_summary=True)[0]
    spans = [span, span, span, swap_span, fail_span, fail_span]
    out = schedule(120, spans, 120 * 5)
    # per_starts is read by the bench when the check is armed: it is placed before the arm.
    arm_line = next(i for i, line in enumerate(case.lines)
                    if isinstance(line, str) and line.startswith("cmd B0002002"))
    case.lines.insert(arm_line, "per_starts " + " ".join(str(s) for s in out.starts))
    case.lines.insert(arm_line, "per_overruns")
    for index in (4, 5):
        per.start(index)
    case.drain_model()
    per.wait(5, 40)
    per.abort()
    per.counters()
    case.status()
    return case


def case_state2_after_check():
    case = gc.Case("state2_after_check", "READ_EXT STATE2 after reset, during a periodic check "
                   "and after it has ended (by stop on fail, by ABORT): stop on fail and count "
                   "keep the last check's values while no check is active, 0 after reset")
    state2 = enc.read_ext(enc.XI_STATE2)
    case.cmd(state2, "READ_EXT STATE2 after reset: every field 0")
    setup(case)
    case.cmd(enc.trace_mode(enc.TR_LAST_FAIL), "TRACE_MODE LAST_FAIL")
    span = run_span([Experiment(3)] * 2)[0]
    bad = run_span([Experiment(1, enc.NO_MATCH), Experiment(3)], sends_summary=True)[0]
    per = Periodic(case, 100, 2, stop=True)
    per.plan(schedule(100, [span, span, bad], 200).starts)
    per.arm()
    per.start(1)
    case.drain_model()
    per.wait(1, 40)
    case.cmd(state2, "READ_EXT STATE2 between periods: active, stop, count 2")
    per.start_failing(2)
    case.drain()
    case.cmd(state2, "READ_EXT STATE2 after the check ended on its failing period: stop and "
             "count kept")
    case.clear_fail()
    case.run(3)
    case.drain()
    case.cmd(state2, "READ_EXT STATE2 after a RUN that is not periodic: still the check's")
    span = run_span([Experiment(3)])[0]
    per = Periodic(case, 80, 1)
    per.plan(schedule(80, [span] * 2, 80).starts)
    per.arm()
    per.start(1)
    case.drain_model()
    per.wait(1, 30)
    per.abort("ABORT between periods: the all-zero SUMMARY ends the check")
    case.drain()
    case.cmd(state2, "READ_EXT STATE2 after the ABORT: no stop, count 1")
    case.drain()
    case.reset(4)
    case.cmd(state2, "READ_EXT STATE2 after reset: every field 0 again")
    return case


# ---------------------------------------------------------------- trace
def read_trace(case, note=""):
    """READ_EXT of the kept trace entry by entry: header, verdict, every entry and one past
    its end."""
    case.drain()
    if note:
        case.comment(note)
    length = len(case.seq.trace.kept.steps) if case.seq.trace.kept else 0
    case.cmd(enc.read_ext(enc.XI_TRACE_HDR), "READ_EXT TRACE_HDR")
    case.cmd(enc.read_ext(enc.XI_TRACE_VERDICT), "READ_EXT TRACE_VERDICT")
    for index in range(min(length + 1, gc.PARAMS.NODES)):
        case.cmd(enc.read_ext(enc.XI_TRACE_ENTRY, index), f"READ_EXT TRACE_ENTRY {index}")
    case.cmd(enc.read_ext(enc.XI_STATE2), "READ_EXT STATE2")


def case_trace_modes():
    case = gc.Case("trace_modes", "the failure trace in every mode, every ending, read back "
                   "entry by entry; quiet RUN the same as loud; re-arm")
    machine = gc.single_state_machine()
    # Alphabet {0, 1, 2}: the injected response 3 is ILLEGAL_Y.
    setup(case, path3((0, 1, 2)))
    for mode in range(4):
        case.cmd(enc.trace_mode(mode), f"TRACE_MODE {enc.TRACE_MODE_NAMES[mode]}")
        case.comment("RUN 3 all OK, then RUN 3 whose first experiment gets response 3: ILLEGAL_Y")
        case.cmd(enc.run(3), "RUN 3")
        case.drain()
        case.raw("illegal 3 1")
        case.target.illegal = (3, 1)
        case.cmd(enc.run(3), "RUN 3, the first fails (ILLEGAL_Y)")
        read_trace(case, f"mode {enc.TRACE_MODE_NAMES[mode]}")
    case.cmd(enc.trace_mode(enc.TR_LAST_FAIL), "TRACE_MODE LAST_FAIL")
    case.comment("BUDGET at node 2: budget 3 lets nodes 0 and 1 run (1 + 2), x of node 2 never")
    case.cmd(enc.set_budget(3), "SET_BUDGET 3")
    case.cmd(enc.run(1), "RUN 1")
    read_trace(case, "BUDGET: two entries, node 2 has none")
    case.cmd(enc.set_budget(511), "SET_BUDGET 511")
    case.comment("TIMEOUT: node 1's response never comes (its transition never answers)")
    case.table(gc.mealy.Mealy([[0] * 4], [[0, -1, 0, 0]], 1))
    case.init(0)
    case.cmd(enc.run(1), "RUN 1: TIMEOUT at node 1")
    read_trace(case, "TIMEOUT: entry 1 without its response (has_y 0)")
    case.table(machine)
    case.init(0)
    case.comment("NO_MATCH at an unused child (CHECK cycle): node 2 made unused by two upsets")
    case.upset("node_used", case.seq.active, (2,), 0, "node 2 unused")
    case.upset("node_hdr_par", case.seq.active, (2,), 0, "and its parity")
    case.cmd(enc.run(1), "RUN 1")
    read_trace(case, "NO_MATCH after CHECK: nodes 0 and 1")
    case.comment("BANK_ERROR at node 1 (sync bit), x taken in its first cycle: has_y 0")
    case.load(path3((0, 1, 2)), note="again")
    case.upset("node_sync", case.seq.active, (1,), 0, "node 1 sync bit")
    case.cmd(enc.run(2), "RUN 2")
    read_trace(case, "BANK_ERROR: node 1 without a response")
    case.clear_fail()
    case.comment("a quiet RUN records the same: ALL keeps its last experiment")
    case.load(path3(), note="again")
    case.cmd(enc.trace_mode(enc.TR_ALL), "TRACE_MODE ALL")
    case.cmd(enc.run(4, quiet=True), "RUN 4 quiet")
    read_trace(case, "quiet RUN: experiment 4 kept")
    case.comment("READ_EXT while an experiment is recording: the kept trace (experiment 1),")
    case.comment("never the one being recorded")
    case.latency(25, 25)
    case.cmd(enc.run(2), "RUN 2, slow target")
    case.wait_verdicts(len(case.seq.verdicts) + 1)
    case.raw("idle 30")
    case.cmd(enc.read_ext(enc.XI_TRACE_HDR), "READ_EXT TRACE_HDR during experiment 2")
    for index in range(3):
        case.cmd(enc.read_ext(enc.XI_TRACE_ENTRY, index), f"READ_EXT TRACE_ENTRY {index}")
    case.drain()
    case.latency(1, 1)
    case.cmd(enc.read_ext(enc.XI_TRACE_ENTRY, gc.PARAMS.NODES), "TRACE_ENTRY index NODES: RANGE")
    case.cmd(enc.read_ext(9), "READ_EXT item 9: RANGE")
    case.clear_fail()
    case.comment("re-arm: TRACE_MODE clears the kept trace; with none kept every other field of")
    case.comment("TRACE_HDR is 0, the mode among them (STATE2 shows the mode)")
    case.cmd(enc.trace_mode(enc.TR_FIRST_FAIL), "TRACE_MODE FIRST_FAIL")
    read_trace(case, "nothing kept after the re-arm")
    return case


# ---------------------------------------------------------------- irq
def read_irq(case, note=""):
    case.drain()
    case.cmd(enc.read_ext(enc.XI_IRQ), note or "READ_EXT IRQ")


def case_irq_sources():
    rng = np.random.default_rng(4200)
    case = gc.Case("irq_sources", "each of the nine interrupt sources set and cleared, the mask, "
                   "and clears at the edge of a new event")
    case.table(gc.single_state_machine())
    case.init(0)
    case.comment("out of reset everything is masked: events set status, irq stays low")
    case.load(path3(), note="VALIDATE_DONE")
    case.cmd(enc.run(1), "RUN 1: RUN_DONE")
    read_irq(case)
    case.raw("irq 0")
    case.cmd(enc.irq_mask(1 << enc.IRQ_RUN_DONE), "IRQ_MASK RUN_DONE")
    read_irq(case)
    case.raw("irq 1")
    clear_irq(case)
    read_irq(case)
    case.raw("irq 0")
    case.cmd(enc.irq_mask(ALL_IRQ), "IRQ_MASK all")
    # ERROR comes last in the case: what is checked before it does not depend on its edge.
    for source in [b for b in range(enc.IRQ_N) if b != enc.IRQ_ERROR]:
        case.comment(f"source {enc.IRQ_NAMES[source]}")
        clear_irq(case)
        if source == enc.IRQ_VERDICT:
            case.raw("illegal 3 1")
            case.drain_model()
            case.target.illegal = (3, 1)
            case.cmd(enc.run(1), "RUN 1: ILLEGAL_Y")
        elif source == enc.IRQ_BANK_ERROR:
            case.load(path3(), note="again")
            case.upset("yalpha_par", case.seq.active, (), 0, "alphabet parity")
            case.cmd(enc.run(1), "RUN 1: BANK_ERROR at the root")
        elif source == enc.IRQ_LIN_ALARM:
            automaton = linear.random_automaton(rng, 4, gc.PARAMS.M, gc.PARAMS.L, 1, 1)
            gc.lin_directives(case, automaton)
            case.raw("linstate 0110")
            masks = linear.rows_to_masks(automaton.reconstruction(1), automaton.m)
            gc.set_lin(case, masks, 1)
            case.cmd(enc.lin_test(1), "LIN_TEST 1")
            case.raw("linrun 10 0")
            case.seq.lin_injection_used()
            case.seq.irq_event(enc.IRQ_LIN_ALARM)
        elif source == enc.IRQ_PERIOD_FAIL:
            case.load(path3(), note="again")
            per = Periodic(case, 100, 1)
            span = run_span([Experiment(3)])[0]
            bad = run_span([Experiment(1, enc.NO_MATCH)], sends_summary=True)[0]
            per.plan(schedule(100, [span, bad], 100).starts)
            per.arm()
            per.start_failing(1)
            case.drain_model()
            per.wait(1, 40)
            per.abort()
        elif source == enc.IRQ_OVERRUN:
            case.load(one_node_tree(), note="one node")
            per = Periodic(case, 64, 1)
            fast = run_span([Experiment(1)])[0]
            slow = run_span([Experiment(1)], latency=70)[0]
            out = schedule(64, [slow, fast, fast], 64 * 2)
            per.plan(out.starts, out.overruns)
            case.latency(70, 70)
            per.arm()
            case.raw("idle 3")
            case.raw("latency 1 1")
            per.start(1, overrun=True)
            per.start(2)
            case.drain_model()
            per.wait(2, 20)
            per.abort()
        elif source == enc.IRQ_TRACE:
            case.cmd(enc.trace_mode(enc.TR_ALL), "TRACE_MODE ALL")
            case.cmd(enc.run(1), "RUN 1")
        elif source == enc.IRQ_VALIDATE_DONE:
            case.cmd(enc.validate(), "VALIDATE")
        else:
            case.cmd(enc.run(2), "RUN 2")
        read_irq(case, f"READ_EXT IRQ after {enc.IRQ_NAMES[source]}")
        case.raw("irq 1")
        case.cmd(enc.irq_clear(1 << source), f"IRQ_CLEAR {enc.IRQ_NAMES[source]}")
        read_irq(case)
        case.clear_fail()
    case.comment("a clear of VERDICT around the edge of a NO_MATCH verdict: RUN taken in e, its")
    case.comment("response accepted in e+3 and the verdict made at that edge; IRQ_CLEAR after 0,")
    case.comment("1 and 2 NOPs strobes in e+2 (before: stays set), e+3 (same edge: stays set) and")
    case.comment("e+4 (after: cleared)")
    case.load(no_match_tree(), note="NO_MATCH at node 0")
    for nops in range(3):
        clear_irq(case)
        case.cmd(enc.run(1), "RUN 1: NO_MATCH")
        for _ in range(nops):
            case.cmd(enc.nop(), "NOP")
        case.cmd(enc.irq_clear(1 << enc.IRQ_VERDICT), "IRQ_CLEAR VERDICT")
        if nops < 2:
            case.seq.irq_event(enc.IRQ_VERDICT)
        read_irq(case)
        case.clear_fail()
    case.cmd(enc.irq_mask(0), "IRQ_MASK 0")
    read_irq(case)
    case.raw("irq 0")
    case.cmd(enc.irq_mask(ALL_IRQ), "IRQ_MASK all")
    case.comment("source ERROR")
    clear_irq(case)
    case.cmd(enc.nop(), "NOP: the clear's edge before the error's")
    case.cmd(enc.nop(), "NOP")
    case.cmd(enc.ext_sub(9), "sub-opcode 9: UNKNOWN_OP")
    read_irq(case, "READ_EXT IRQ after ERROR")
    case.raw("irq 1")
    case.cmd(enc.irq_clear(1 << enc.IRQ_ERROR), "IRQ_CLEAR ERROR")
    read_irq(case)
    case.comment("a clear and a new ERROR event at one edge: IRQ_CLEAR then a bad word at once,")
    case.comment("and with one and two NOPs between (the bit stays set where the edges meet)")
    for nops in range(3):
        clear_irq(case)
        case.cmd(enc.ext_sub(12), "sub-opcode 12: UNKNOWN_OP")
        case.drain()
        case.cmd(enc.irq_clear(1 << enc.IRQ_ERROR), "IRQ_CLEAR ERROR")
        for _ in range(nops):
            case.cmd(enc.nop(), "NOP")
        case.cmd(enc.ext_sub(13), "sub-opcode 13: UNKNOWN_OP")
        read_irq(case)
    return case


# ---------------------------------------------------------------- checked copies
def case_copy_window():
    case = gc.Case("copy_window", "upsets of the weights and the alphabet after the node's "
                   "first cycle: the walker uses its checked copies; the next experiment's start "
                   "or a VALIDATE re-check finds the upset")
    setup(case)
    for array, indices, bit, note, stall in (
            ("sym_weight", (0,), 1, "weight of the root's symbol, before its response",
             "latency 20 20"),
            ("sym_weight", (1,), 0, "weight of node 1's symbol, before node 1", "latency 20 20"),
            ("yalpha", (), 0, "alphabet bit 0, before the root's response", "latency 20 20"),
            ("yalpha_par", (), 0, "alphabet parity", "latency 20 20")):
        case.load(path3(), note="again")
        case.comment(f"{note}: deposited while the root waits ({stall})")
        case.raw(stall)
        case.cmd(enc.run(2), "RUN 2")
        case.raw("idle 4")
        case.upset(array, case.seq.active, indices, bit, note, quiet_first=False)
        # back to an always-ready target before experiment 2, which the model has so
        case.raw("latency 1 1")
        case.drain()
        gc._fault_effects(case)
    case.comment("the VALIDATE re-check during the RUN finds it (TABLE_PARITY); the running")
    case.comment("experiment ends OK on its copies, the repeats are cancelled")
    case.load(path3(), note="again")
    case.raw("latency 20 20")
    case.cmd(enc.run(3), "RUN 3")
    case.raw("idle 4")
    case.upset("sym_weight", case.seq.active, (2,), 0, "weight of node 2's symbol",
               quiet_first=False)
    case.cmd(enc.validate(active=True), "VALIDATE active")
    case.drain()
    case.raw("latency 1 1")
    gc._fault_effects(case)
    return case



# ---------------------------------------------------------------- a period start's first boundary
# Cycle 0 is the arm strobe's cycle (model/periodic.py); period k starts in g = k*P. The cycle of
# period_tmr's start starts the first experiment or is no boundary: with a swap pending, or with
# the active bank not validated, the RUN's first boundary is g+1 (the walker, "RUN bookkeeping").
# The trees fit every parameter set: path3 and no_match_tree where the set has their symbols,
# nodes, weights, responses and labels, else (the narrow set) a path of two nodes of weight 1
# and a one-node NO_MATCH tree of weight 1.
def _defaults_fit():
    p = gc.PARAMS
    return p.X_W >= 2 and p.Y_W >= 2 and p.NODES >= 3 and p.W_W >= 2 and p.LABEL_W >= 2


def _all_responses():
    return range(2**gc.PARAMS.Y_W)


def boundary_path():
    if _defaults_fit():
        return path3()
    return gc.path_tree([0, 1], [1, 1], label=1, yalpha=_all_responses())


def boundary_new_tree():
    """NO_MATCH at node 0 after one step, against a target answering 0."""
    if _defaults_fit():
        return no_match_tree()
    branches = [(NONE, 0)] * gc.PARAMS.branches
    branches[1] = (LEAF, 1)
    return StoredTree([Node(0, False, branches)], [1, 0], set(_all_responses()))


def cycle_note(case, period):
    case.comment(f"cycles from the arm strobe (cycle 0; the RUN word is taken in -1); period k "
                 f"starts in g = k*{period}")


def busy_edge(case, index, offset):
    """busy high in cycle g(index)+offset and low in the next: `busy` reads the cycle that
    ended at the edge periodwait returns at."""
    case.raw(f"periodwait {index} {offset + 1}")
    case.raw("busy 1")
    case.raw(f"periodwait {index} {offset + 2}")
    case.raw("busy 0")


def case_periodic_lost_flag():
    case = gc.Case("periodic_lost_flag", "a VALIDATE re-check fails OVER_BUDGET between two "
                   "periods: the next period's RUN is cancelled at its first boundary, one "
                   "cycle after the start, with one SUMMARY of 0 experiments, and the check ends")
    tree = boundary_path()
    heaviest = tree.heaviest_path()
    setup(case, tree, f"path of {len(tree.nodes)} nodes")
    per = Periodic(case, 200, 1)
    cycle_note(case, 200)
    # No period's RUN applies a symbol after the arm's: the one of period 1 never starts.
    per.plan([0])
    span = run_span([Experiment(len(tree.nodes))])[0]
    case.comment(f"the arm's RUN: 1 experiment of {len(tree.nodes)} steps, all OK, idle again "
                 f"in cycle {span}")
    per.arm()
    case.drain_model()
    case.comment(f"after the first RUN: a budget one below the heaviest path ({heaviest}), then "
                 "the")
    case.comment("re-check of the active bank fails OVER_BUDGET and its validated flag falls")
    per.wait(0, 50)
    case.cmd(enc.set_budget(heaviest - 1), f"SET_BUDGET {heaviest - 1}")
    case.cmd(enc.validate(active=True), "VALIDATE active: OVER_BUDGET")
    case.comment("period start g = 200 with the walker idle: no experiment can start in g, the")
    case.comment("first boundary is g+1, where the repeat is cancelled; the SUMMARY (completed")
    case.comment("0) is offered in g+2, the check ends at its end, busy falls in g+3")
    per.start(1)
    case.raw("walkat 1 2")
    busy_edge(case, 1, 2)
    case.drain()
    case.fail_pin()
    per.counters()
    case.cmd(enc.run(1), "RUN: the active bank is not validated, NO_TREE")
    case.status()
    return case


def case_periodic_swap_start():
    case = gc.Case("periodic_swap_start", "a SWAP taken in the cycle before a period start, "
                   "the walker idle between periods: the swap is taken in the start's cycle and "
                   "the period's experiment starts one cycle later, on the new tree")
    tree = boundary_path()
    setup(case, tree, f"path of {len(tree.nodes)} nodes")
    case.load(boundary_new_tree(), swap=False, note="the new tree, validated, not swapped in")
    per = Periodic(case, 150, 1)
    cycle_note(case, 150)
    # Period 1 (g = 150): swap_req is high in g, the pointer flips at the end of g, the RUN's
    # first experiment starts in g+1 (its x valid in g+2).
    per.plan([0, 151])
    per.arm()
    case.comment("SWAP taken in g-1 = 149: swap_req is high in the period start's cycle g")
    per.wait(1, -1)
    case.drain_model()
    case.cmd(enc.swap(), "SWAP")
    per._anchor()
    case.seq.period_start()
    case.comment("experiment of period 1 on the new tree, started in g+1: x valid in g+2, the")
    case.comment("response in g+3, NO_MATCH valid in g+4 and taken, its SUMMARY in g+5")
    case.raw("walkat 1 4")
    case.raw("walkat 1 5")
    case.drain_model()
    case.comment("ABORT taken in g+100, strobe in g+101: the all-zero SUMMARY in g+102")
    per.wait(1, 60)
    case.raw("busy 1")
    per.wait(1, 100)
    case.raw("walkat 1 102")
    per.abort("ABORT between periods: the all-zero SUMMARY")
    busy_edge(case, 1, 102)
    case.fail_pin()
    per.counters()
    case.status()
    return case


def case_periodic_swap_pending():
    case = gc.Case("periodic_swap_pending", "RUNs longer than the period: every period start "
                   "is an overrun; a SWAP taken during a RUN waits for its end, and the pending "
                   "start comes in that cycle with the swap requested: its experiment starts "
                   "one cycle later, on the new tree")
    setup(case)
    case.load(no_match_tree(), swap=False, note="the new tree, validated, not swapped in")
    latency = 30
    case.latency(latency)
    span = run_span([Experiment(3)], latency=latency)[0]
    out = schedule(90, [span, span], 2 * 90)
    assert span > 90 and out.starts == [0, span] and out.overruns == [1, 2], (span, out)
    # The start pending since period 2 is driven in the cycle RUN 2 has ended (2*span), with
    # swap_req high: the pointer flips at the end of that cycle and the experiment starts in
    # the next.
    per = Periodic(case, 90, 1)
    cycle_note(case, 90)
    per.plan(out.starts + [2 * span + 1], out.overruns)
    case.comment(f"every RUN on the old tree: 3 steps of {latency + 1} cycles, {span} cycles; "
                 f"starts 0 and {span}, overruns at periods 1 (g = 90) and 2 (g = 180)")
    per.arm()
    per.start(1, overrun=True)
    case.comment(f"SWAP taken in cycle 140, during RUN 2 ({span}..{2 * span}): it waits for its "
                 "end; the pending")
    case.comment(f"start of period 2 is driven in cycle {2 * span}, with swap_req high, and its "
                 f"experiment starts in {2 * span + 1}")
    per.wait(1, 50)
    case.cmd(enc.swap(), "SWAP")
    per.start(2, overrun=True)
    start = 2 * span + 1 - 2 * 90
    case.comment(f"period 2's RUN on the new tree, started in g+{start}: x valid in g+{start + 1}, "
                 f"the response in g+{start + 1 + latency},")
    case.comment(f"NO_MATCH valid in g+{start + 2 + latency} and taken, its SUMMARY in "
                 f"g+{start + 3 + latency}; ABORT before period 3")
    case.raw(f"walkat 2 {start + 2 + latency}")
    case.raw(f"walkat 2 {start + 3 + latency}")
    case.drain_model()
    per.wait(3, -20)
    case.raw("busy 1")
    case.raw("walkat 3 -18")
    per.abort("ABORT between periods: the all-zero SUMMARY")
    busy_edge(case, 3, -18)
    case.drain()
    case.fail_pin()
    case.latency(1)
    per.counters()
    case.status()
    return case


def one_node_zero_tree():
    """One node x=0 (weight 1) whose output alphabet is {0}; response 0 is LEAF 1."""
    branches = [(NONE, 0)] * gc.PARAMS.branches
    branches[0] = (LEAF, 1)
    return StoredTree([Node(0, False, branches)], [1, 0], {0})


def case_periodic_abort_twice():
    case = gc.Case("periodic_abort_twice", "two ABORT words right after a failing period's "
                   "verdict: the first strobes in the cycle its SUMMARY is taken, the second "
                   "after the check has ended and has no effect")
    setup(case, one_node_zero_tree(), "one node, output alphabet {0}")
    # Response 3 (1 where Y_W = 1) is outside the alphabet.
    bad = min(3, 2**gc.PARAMS.Y_W - 1)
    per = Periodic(case, 100, 1)
    cycle_note(case, 100)
    per.plan([0, 100])
    per.arm()
    case.comment(f"period 1's response is {bad}, outside the alphabet {{0}}: ILLEGAL_Y")
    per.wait(1, -2)
    case.raw(f"illegal {bad} 1")
    case.drain_model()
    case.target.illegal = (bad, 1)
    per.start(1)
    case.comment("g = 100: x valid in g+1, response in g+2, the ILLEGAL_Y verdict made at the")
    case.comment("end of g+2, taken by res_tx in g+3; the SUMMARY offered and taken in g+4.")
    case.comment("ABORT words taken in g+3 and g+4, strobes in g+4 (the RUN's last cycle: it is")
    case.comment("the check's last RUN) and g+5 (no check active, no RUN: no effect); busy is")
    case.comment("high in g+5 (active in g+4, no ends) and low from g+6")
    case.raw("walkat 1 3")
    case.raw("walkat 1 4")
    case.raw("periodwait 1 3")
    case.cmd(enc.abort(), "ABORT")
    case.cmd(enc.abort(), "ABORT")
    busy_edge(case, 1, 5)
    case.drain()
    case.fail_pin()
    per.counters()
    case.status()
    return case

V2_CASES = [case_periodic_upset, case_periodic_overrun, case_periodic_abort_edge,
            case_periodic_stop, case_periodic_swap, case_trace_modes, case_irq_sources,
            case_copy_window, case_periodic_swap_pending, case_state2_after_check]
# The cases that hold at a set whose every field is at least as wide as at the defaults (the
# interrupt case commits lin_chk rows of M=4, L=2).
V2_WIDE_CASES = [case for case in V2_CASES if case is not case_irq_sources]
# Built from the parameters, written at every set (gen_cases.main).
V2_PARAM_CASES = [case_periodic_lost_flag, case_periodic_swap_start, case_periodic_abort_twice]
