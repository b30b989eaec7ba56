"""The version 2.0 additions of the model against doc/spec.rst: the new command and result
words, the failure trace of each mode, the interrupt status and output, the periodic check's
schedule, words and counters, and the checked copies of the weights and the alphabet."""

import pytest

from model import encode as enc
from model import mealy
from model.irq import IrqCtl, irq_trace
from model.periodic import CHECKED, TIMED_OUT, Experiment, run_span, schedule
from model.sequencer import Sequencer, Target
from model.trace import TraceBuf, experiment_trace
from model.trees import CHILD, LEAF, NONE, Node, StoredTree

from test_release import OK_WORD, TREE, always_zero, loaded, run

# The path of TREE against a target that always answers 0: nodes 0, 1, 3 with x 0, 1, 2.
OK_STEPS = [(0, 0, 0, True), (1, 1, 0, True), (3, 2, 0, True)]


# ---------------------------------------------------------------- words
def test_command_words_by_hand():
    assert enc.trace_mode(enc.TR_LAST_FAIL) == 0xF2000002
    assert enc.irq_mask(0x1FF) == 0xF30001FF
    assert enc.irq_clear(1 << enc.IRQ_RUN_DONE) == 0xF4000100
    assert enc.set_period(64) == 0xF5000040
    assert enc.set_period(enc.PERIOD_RESET) == 0xF5FFFFFF
    assert enc.read_ext(enc.XI_TRACE_ENTRY, 31) == 0xF620001F
    assert enc.read_ext(enc.XI_STATE2) == 0xF6800000
    assert enc.run(4, periodic=True) == 0xB0002004
    assert enc.run(4, periodic=True, stop=True) == 0xB0006004
    assert enc.run(4, quiet=True) == 0xB0001004


def test_result_words_by_hand():
    # TRACE_HDR: mode 2 (LAST_FAIL), kept, seq 1, status NO_MATCH, index 3, length 2
    assert enc.ext_trace_hdr(2, True, False, 1, enc.NO_MATCH, 3, 2) == 0x50A48182
    # nothing kept: every field 0, the mode too
    assert enc.ext_trace_hdr(3) == 0x50000000
    # TRACE_VERDICT: leaf 7, seq 2, weight 300
    assert enc.ext_trace_verdict(True, 7, 2, 300) == 0x5107812C
    # TRACE_ENTRY index 4: seq 3, valid, node 9, has_y, y 2, x 1
    assert enc.ext_trace_entry(4, True, 3, (9, 1, 2, True)) == 0x52E91121
    # has_y 0: y reads 0 whatever the entry holds
    assert enc.ext_trace_entry(0, True, 1, (5, 3, 2, False)) == 0x52650003
    assert enc.ext_trace_entry(2, True, 1, None) == 0x52400800  # past the length: valid 0
    # IRQ: status 0x101, mask 0x100: irq high
    assert enc.ext_irq(0x101, 0x100) == 0x53900101
    assert enc.ext_irq(0x001, 0x100) == 0x53100001
    assert enc.ext_value(enc.XI_PERIOD, 64) == 0x54000040
    assert enc.ext_value(enc.XI_PER_DONE, 1 << 30) == 0x55FFFFFF  # saturating
    assert enc.ext_state2(True, False, True, 1, True, True, False, 5) == 0x58AE0005
    assert enc.error(enc.PERIODIC, enc.RUN) == 0x48B00000
    assert enc.decode_ext(0x58AE0005) == (8, 0xAE0005)
    assert enc.decode_ext(0x48B00000) is None
    assert enc.describe(0x54000040) == "EXT PERIOD 000040"


def test_new_command_checks():
    seq = Sequencer()
    for sub in range(7, 16):
        assert seq.command(enc.ext_sub(sub)) == [enc.error(enc.UNKNOWN_OP, enc.EXT, sub)]
    assert seq.command(enc.irq_mask(1 << 9)) == [enc.error(enc.RANGE, enc.EXT, 3)]
    assert seq.command(enc.irq_clear(0x200)) == [enc.error(enc.RANGE, enc.EXT, 4)]
    assert seq.command(enc.set_period(63)) == [enc.error(enc.RANGE, enc.EXT, 5)]
    assert seq.command(enc.set_period(0)) == [enc.error(enc.RANGE, enc.EXT, 5)]
    assert seq.period == enc.PERIOD_RESET  # unchanged
    assert seq.command(enc.set_period(64)) == [] and seq.period == 64
    assert seq.command(enc.read_ext(9)) == [enc.error(enc.RANGE, enc.EXT, 6)]
    assert seq.command(enc.read_ext(enc.XI_TRACE_ENTRY, 31)) == [enc.ext_trace_entry(31)]
    assert seq.command(enc.read_ext(enc.XI_PERIOD)) == [enc.ext_value(enc.XI_PERIOD, 64)]
    assert seq.command(enc.irq_mask(0x1FF)) == [] and seq.irq_mask == 0x1FF
    # every rejected command above raised ERROR
    assert seq.irq_status == 1 << enc.IRQ_ERROR


def test_trace_entry_index_range_follows_nodes():
    from model.sequencer import Params
    seq = Sequencer(Params(NODES=2, X_W=1, Y_W=1, W_W=1, M=1, L=1, K_MAX=8, TIMEOUT_CYC=2,
                           LABEL_W=1, RUN_W=1))
    assert seq.command(enc.read_ext(enc.XI_TRACE_ENTRY, 2)) == [enc.error(enc.RANGE, 0xF, 6)]
    assert seq.command(enc.read_ext(enc.XI_TRACE_ENTRY, 1)) == [enc.ext_trace_entry(1)]


# ---------------------------------------------------------------- trace
def test_trace_modes_keep_by_hand():
    ok = experiment_trace(OK_STEPS, OK_WORD, 1)
    bad = experiment_trace(OK_STEPS[:1], enc.verdict(enc.NO_MATCH, 0, 1, 1), 2)
    bad2 = experiment_trace(OK_STEPS[:2], enc.verdict(enc.ILLEGAL_Y, 1, 3, 2), 3)
    buf = TraceBuf()
    assert [buf.experiment_end(t) for t in (ok, bad, bad2)] == [False] * 3  # OFF
    buf.set_mode(enc.TR_FIRST_FAIL)
    assert [buf.experiment_end(t) for t in (ok, bad, bad2)] == [False, True, False]
    assert buf.kept is bad and buf.frozen and buf.seq == 1
    buf.set_mode(enc.TR_LAST_FAIL)  # re-arm
    assert buf.kept is None and not buf.frozen
    assert [buf.experiment_end(t) for t in (ok, bad, bad2, ok)] == [False, True, True, False]
    assert buf.kept is bad2 and buf.seq == 3
    buf.set_mode(enc.TR_ALL)
    assert [buf.experiment_end(t) for t in (bad, ok)] == [True, True]
    assert buf.kept is ok and buf.seq == 1  # modulo 4
    assert buf.header_word() == enc.ext_trace_hdr(3, True, False, 1, enc.OK, 1, 3)
    assert buf.entry_word(2) == enc.ext_trace_entry(2, True, 1, (3, 2, 0, True))
    assert buf.entry_word(3) == enc.ext_trace_entry(3, True, 1, None)


def traced(seq, mode, count=1, quiet=False):
    assert seq.command(enc.trace_mode(mode)) == []
    words = run(seq, count, quiet)
    return words, seq.trace


def test_trace_of_ok_and_quiet_runs():
    seq = loaded()
    words, trace = traced(seq, enc.TR_ALL, 2)
    assert words == [OK_WORD] * 2
    assert trace.kept.steps == OK_STEPS and trace.kept.index == 2 and trace.seq == 2
    seq2 = loaded()
    words, trace2 = traced(seq2, enc.TR_ALL, 2, quiet=True)
    assert words == [enc.summary(2, 0)]
    assert trace2.kept == trace.kept  # a quiet RUN records the same as a loud one


def test_trace_timeout_has_no_response():
    seq = loaded()
    seq.target.machine = mealy.Mealy([[0] * 4], [[0, -1, 0, 0]], 1)  # x=1 never answers
    words, trace = traced(seq, enc.TR_FIRST_FAIL)
    assert words == [enc.verdict(enc.TIMEOUT, 1, 3, 2)]
    assert trace.kept.steps == [(0, 0, 0, True), (1, 1, 0, False)]
    assert trace.header_word() == enc.ext_trace_hdr(enc.TR_FIRST_FAIL, True, True, 1,
                                                    enc.TIMEOUT, 1, 2)
    assert trace.entry_word(1) == 0x52610401  # seq 1, valid, node 1, index 1, has_y 0, x 1
    assert trace.entry_word(1) == enc.ext_trace_entry(1, True, 1, (1, 1, 0, False))


def test_trace_bank_error_budget_and_check_endings():
    # BANK_ERROR at node 1 (sync bit upset), x taken in the node's first cycle: has_y 0.
    seq = loaded()
    seq.upset("node_sync", seq.active, (1,), 0)
    words, trace = traced(seq, enc.TR_LAST_FAIL)
    assert words == [enc.verdict(enc.BANK_ERROR, 1, 3, 2)]
    assert trace.kept.steps == [(0, 0, 0, True), (1, 1, 0, False)]
    # BUDGET at node 3: its x is never applied, no step for it.
    seq = loaded()
    seq.command(enc.set_budget(5))
    words, trace = traced(seq, enc.TR_LAST_FAIL)
    assert words == [enc.verdict(enc.BUDGET, 3, 3, 2)]
    assert trace.kept.steps == OK_STEPS[:2] and trace.kept.leaf == 3
    # NO_MATCH at an unused child (CHECK cycle): the parent's step is the last.
    tree = StoredTree(TREE.nodes[:3] + [None], TREE.weights, TREE.yalpha)
    seq = loaded(tree=StoredTree(
        [Node(0, False, [(CHILD, 1), (NONE, 0), (NONE, 0), (NONE, 0)]),
         Node(1, False, [(CHILD, 3), (NONE, 0), (NONE, 0), (NONE, 0)]),
         Node(3, False, [(CHILD, 4), (NONE, 0), (NONE, 0), (NONE, 0)]),
         Node(2, True, [(LEAF, 5), (NONE, 0), (NONE, 0), (NONE, 0)]),
         Node(3, False, [(LEAF, 1), (NONE, 0), (NONE, 0), (NONE, 0)])],
        [1, 2, 3, 4], {0, 1}))
    assert tree.nodes[3] is None
    seq.upset("node_used", seq.active, (3,), 0)
    seq.upset("node_hdr_par", seq.active, (3,), 0)  # parity kept good: a plain unused node
    words, trace = traced(seq, enc.TR_LAST_FAIL)
    assert words == [enc.verdict(enc.NO_MATCH, 1, 3, 2)]
    assert trace.kept.steps == OK_STEPS[:2]
    # ILLEGAL_Y: the response is recorded.
    seq = loaded()
    seq.target.illegal = (3, 1)
    words, trace = traced(seq, enc.TR_LAST_FAIL)
    assert words == [enc.verdict(enc.ILLEGAL_Y, 0, 1, 1)]
    assert trace.kept.steps == [(0, 0, 3, True)]


def test_trace_first_fail_freezes_across_runs_and_rearm():
    seq = loaded()
    seq.command(enc.trace_mode(enc.TR_FIRST_FAIL))
    seq.target.illegal = (3, 1)
    run(seq, 3)
    first = seq.trace.kept
    assert first.index == 1 and seq.trace.frozen
    seq.target.illegal = (2, 1)
    run(seq, 2)
    assert seq.trace.kept is first and seq.trace.seq == 1
    seq.command(enc.trace_mode(enc.TR_FIRST_FAIL))
    assert seq.command(enc.read_ext(enc.XI_TRACE_HDR)) == [enc.ext_trace_hdr(0)]
    seq.target.illegal = (2, 1)
    run(seq, 2)
    assert seq.trace.kept.steps == [(0, 0, 2, True)] and seq.trace.seq == 2


# ---------------------------------------------------------------- irq
def test_irq_cycles_by_hand():
    # The spec's diagram: event b in c and c+2, clear b in c+2: stays set; irq from c+1.
    irq, status = irq_trace(6, events=[(0, 1), (2, 1)], clears=[(2, 1)], masks=[(-1, 1)])
    assert irq == [False] * 6  # the mask strobe at cycle -1 is never seen: masked out
    ctl = IrqCtl()
    ctl.step(mask=1 << 5)
    seen = [ctl.irq]
    for events, clear in ((1 << 5, 0), (0, 0), (1 << 5, 1 << 5), (0, 0), (0, 1 << 5), (0, 0)):
        seen.append(ctl.step(events, clear))
    assert seen == [False, True, True, True, True, False, False]
    # masked out: status set, irq low; masking in raises irq at the next edge
    ctl = IrqCtl()
    ctl.step(1 << 3)
    assert ctl.status == 8 and not ctl.irq
    assert ctl.step(mask=8) and ctl.word() == enc.ext_irq(8, 8)


def test_irq_sources_from_the_sequencer():
    seq = loaded()
    assert seq.irq_status == 1 << enc.IRQ_VALIDATE_DONE
    seq.command(enc.irq_clear(0x1FF))
    run(seq, 1)
    assert seq.irq_status == 1 << enc.IRQ_RUN_DONE
    seq.command(enc.trace_mode(enc.TR_ALL))
    seq.target.illegal = (3, 1)
    seq.command(enc.irq_clear(0x1FF))
    run(seq, 1)
    assert seq.irq_status == ((1 << enc.IRQ_VERDICT) | (1 << enc.IRQ_TRACE)
                              | (1 << enc.IRQ_RUN_DONE))
    seq.command(enc.irq_clear(0x1FF))
    seq.upset("node_hdr_par", seq.active, (0,), 0)
    run(seq, 1)
    assert seq.irq_status == 0x1FF & ~((1 << enc.IRQ_LIN_ALARM) | (1 << enc.IRQ_PERIOD_FAIL)
                                       | (1 << enc.IRQ_OVERRUN) | (1 << enc.IRQ_ERROR)
                                       | (1 << enc.IRQ_VALIDATE_DONE))
    seq.command(enc.irq_mask(1 << enc.IRQ_ERROR))
    assert seq.command(enc.run(1)) == [enc.error(enc.NO_TREE, enc.RUN)]
    assert seq.command(enc.read_ext(enc.XI_IRQ)) == [
        enc.ext_irq(seq.irq_status, 1 << enc.IRQ_ERROR, True)]


# ---------------------------------------------------------------- periodic schedule
def test_run_span_by_hand():
    two = Experiment(2)
    # One experiment of 2 steps, target answering in the next cycle: x in 1 and 3, responses
    # in 2 and 4, verdict (or the OK not shown) in 5, idle in 6.
    assert run_span([two]) == (6, [0])
    assert run_span([two, two]) == (12, [0, 6])
    # the last verdict not OK: the SUMMARY follows it, idle one cycle later
    assert run_span([two, Experiment(2, enc.NO_MATCH)], sends_summary=True) == (13, [0, 6])
    # latency 40: steps of 41 cycles
    assert run_span([two], latency=40) == (84, [0])
    assert run_span([Experiment(2, enc.BUDGET, CHECKED)]) == (7, [0])
    # TIMEOUT of the second response, TIMEOUT_CYC 256: x in 3, verdict in 3 + 256 - 1 + 1
    assert run_span([Experiment(2, enc.TIMEOUT, TIMED_OUT)], timeout_cyc=256) == (260, [0])


def test_run_span_start_that_begins_no_experiment_at_once():
    two = Experiment(2)
    # A swap pending in the start strobe's cycle: the first experiment starts one cycle later.
    assert run_span([two], swap_at_start=True) == (7, [1])
    assert run_span([two, two], swap_at_start=True) == (13, [1, 7])
    # The bank not validated: cancelled at s+1, the SUMMARY offered and taken in s+2.
    assert run_span([]) == (3, [])


def test_schedule_of_starts_whose_first_experiment_is_late():
    # A period start on a bank that lost its validation: the start is a start all the same.
    out = schedule(200, [6, run_span([])[0]], 200)
    assert out.starts == [0, 200] and out.overruns == []
    # Every RUN longer than the period, the SWAP pending at the second pending start: the RUN
    # from 186 starts its experiment in 187 and the next pending start moves with its end.
    slow = run_span([Experiment(1)], latency=90)[0]
    assert slow == 93
    swapped = run_span([Experiment(1)], latency=90, swap_at_start=True)[0]
    out = schedule(90, [slow, slow, swapped, slow], 90 * 4)
    assert out.starts == [0, 93, 186, 280] and out.overruns == [1, 2, 3, 4]


def test_schedule_start_to_start_and_overruns():
    out = schedule(100, [20] * 5, 450)
    assert out.starts == [0, 100, 200, 300, 400] and out.overruns == []
    # RUN 1 (from 100) is slow: ends at 250; period 2 (200) is an overrun, starts at 250;
    # the grid does not move: period 3 starts at 300.
    out = schedule(100, [20, 150, 20, 20], 350)
    assert out.starts == [0, 100, 250, 300] and out.overruns == [2]
    # RUN 0 spans two period starts: 100 pending, 200 merged into it (overrun, no new RUN)
    out = schedule(100, [230, 20, 20], 350)
    assert out.starts == [0, 230, 300] and out.overruns == [1, 2]
    with pytest.raises(ValueError):
        schedule(100, [200, 20], 300)  # a pending start in a period start's cycle
    with pytest.raises(ValueError):
        schedule(63, [20], 100)


# ---------------------------------------------------------------- periodic words and counters
def periodic(seq, count=2, stop=False):
    assert seq.command(enc.set_period(200)) == []
    assert seq.command(enc.run(count, periodic=True, stop=stop)) == []


def test_periodic_ok_periods_send_nothing_and_abort_ends_with_summary():
    seq = loaded()
    periodic(seq)
    seq.drain()
    assert seq.verdicts == [] and seq.per_active and seq.per_done == 1
    assert seq.command(enc.run(1)) == [enc.error(enc.PERIODIC, enc.RUN)]
    assert seq.command(enc.run(1, periodic=True)) == [enc.error(enc.PERIODIC, enc.RUN)]
    assert seq.command(enc.run(0)) == [enc.error(enc.RANGE, enc.RUN)]  # RANGE first
    for _ in range(19):
        seq.period_start()
        seq.drain()
    assert seq.verdicts == [] and seq.per_done == 20
    assert seq.command(enc.read_ext(enc.XI_STATE2)) == [enc.ext_state2(True, count=2)]
    seq.command(enc.abort())  # between periods: the all-zero SUMMARY
    assert [w for _, w in seq.verdicts] == [enc.summary(0, 0)] and not seq.per_active
    assert seq.command(enc.read_ext(enc.XI_PER_DONE)) == [enc.ext_value(enc.XI_PER_DONE, 20)]
    assert seq.irq_status & (1 << enc.IRQ_RUN_DONE)
    assert not seq.irq_status & (1 << enc.IRQ_PERIOD_FAIL)


def test_state2_keeps_the_last_checks_stop_and_count():
    seq = loaded()
    state2 = enc.read_ext(enc.XI_STATE2)
    assert seq.command(state2) == [enc.ext_state2()]  # after reset: 0
    periodic(seq, count=3, stop=True)
    seq.drain()
    assert seq.command(state2) == [enc.ext_state2(True, stop=True, count=3)]
    seq.command(enc.abort())
    assert not seq.per_active
    # No check active: stop on fail and count keep the last check's values.
    assert seq.command(state2) == [enc.ext_state2(stop=True, count=3)]
    run(seq, 2)  # a RUN that is not periodic leaves them
    assert seq.command(state2) == [enc.ext_state2(stop=True, count=3)]
    periodic(seq, count=1)
    seq.drain()
    seq.command(enc.abort())
    assert seq.command(state2) == [enc.ext_state2(count=1)]
    seq.reset()
    assert seq.command(state2) == [enc.ext_state2()]


def test_periodic_failing_period_and_stop():
    seq = loaded()
    periodic(seq)
    seq.drain()
    seq.target.illegal = (3, 1)  # the first experiment of the next period fails
    seq.period_start()
    seq.drain()
    bad = enc.verdict(enc.ILLEGAL_Y, 0, 1, 1)
    assert [w for _, w in seq.verdicts] == [bad, enc.summary(2, 1, enc.ILLEGAL_Y, 0)]
    assert seq.per_active and seq.per_failed == 1 and seq.fail
    seq.period_start()
    seq.drain()
    assert len(seq.verdicts) == 2  # an OK period again: no word
    seq.overrun()
    assert seq.per_overruns == 1 and seq.irq_status & (1 << enc.IRQ_OVERRUN)
    # stop on fail: the check ends after its first failing period
    seq = loaded()
    periodic(seq, stop=True)
    seq.drain()
    seq.target.illegal = (3, 1)
    seq.period_start()
    seq.drain()
    assert not seq.per_active and seq.irq_status & (1 << enc.IRQ_RUN_DONE)
    assert seq.command(enc.run(1)) == []  # no longer refused


def test_periodic_bank_error_ends_the_check():
    seq = loaded()
    periodic(seq)
    seq.drain()
    seq.upset("node_sync", seq.active, (1,), 0)
    seq.period_start()
    seq.drain()
    words = [w for _, w in seq.verdicts]
    assert words == [enc.verdict(enc.BANK_ERROR, 1, 3, 2),
                     enc.summary(1, 1, enc.BANK_ERROR, 1)]
    assert not seq.per_active and seq.per_done == 2 and seq.per_failed == 1
    assert seq.command(enc.run(1)) == [enc.error(enc.NO_TREE, enc.RUN)]


def test_periodic_abort_during_a_run():
    seq = loaded()
    periodic(seq, count=3)
    seq.drain()
    seq.period_start()
    seq.command(enc.abort())  # the running experiment ends; its SUMMARY is the last word
    seq.drain()
    assert [w for _, w in seq.verdicts] == [enc.summary(1, 0)]
    assert not seq.per_active and seq.per_done == 2


def test_swap_during_periodic_check_between_experiments():
    seq = loaded()
    other = StoredTree(
        [Node(0, False, [(NONE, 0), (LEAF, 2), (NONE, 0), (NONE, 0)])], [3, 0, 0, 0], {0, 1})
    periodic(seq)
    seq.drain()
    for word in enc.tree_words(other, 1 - seq.active):
        assert seq.command(word) == []
    assert seq.command(enc.validate())[0] >> 26 & 1
    seq.period_start()
    assert seq.command(enc.swap()) == []  # taken at the boundary after experiment 1
    seq.drain()
    assert [w for _, w in seq.verdicts] == [enc.verdict(enc.NO_MATCH, 0, 3, 1),
                                            enc.summary(2, 1, enc.NO_MATCH, 0)]


# ---------------------------------------------------------------- checked copies
def test_copy_upset_after_start_is_found_by_the_next_experiment():
    seq = loaded()
    assert seq.command(enc.run(2)) == []
    # deposited after experiment 1 started: its copies are the good ones (no redo)
    seq.upset("sym_weight", seq.active, (1,), 0)
    seq.drain()
    assert [w for _, w in seq.verdicts] == [OK_WORD, enc.verdict(enc.BANK_ERROR, 0, 1, 1)]
    seq = loaded()
    assert seq.command(enc.run(2)) == []
    seq.upset("yalpha", seq.active, (), 3)
    assert seq.command(enc.validate(active=True)) == [
        enc.validate_report(False, seq.active, True, enc.TABLE_PARITY)]
    seq.drain()
    assert [w for _, w in seq.verdicts] == [OK_WORD]  # repeat 2 cancelled
