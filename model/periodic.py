"""The period schedule of twig-seq's periodic in-field check (doc/spec.rst, "period_tmr" and
the walker's periodic RUNs), in cycles, against always-ready peers and res.

Cycle 0 is the arm strobe's cycle (the RUN word with the periodic bit taken in cycle -1): the
first RUN starts then, and period k starts in cycle k*P. A RUN's start s is the cycle of its
start strobe (run_start, or period_tmr's start: the walker's IDLE cycle that sees it), which is
what the schedule gives. The cycle of the strobe starts the first experiment, whose x is valid in
s+1, or is no boundary (walker, "RUN bookkeeping"): with a swap pending in s the first experiment
starts in s+1 (x in s+2), and a RUN that finds the bank not validated is cancelled at s+1 and
offers its SUMMARY (completed 0) in s+2. From the walker's timing: a step of a target answering
`latency` cycles after it takes x lasts latency+1 cycles; an experiment of L steps that ends at
a node it entered makes its verdict valid (or, OK in a quiet RUN, would have) L*(latency+1) + 1
cycles after its own start, one CHECK cycle later for BUDGET or NO_MATCH at an unused child, and
(L-1)*(latency+1) + 1 + TIMEOUT_CYC after it for a TIMEOUT of the L-th response. The next repeat
starts in the cycle after that. The RUN's end: a word-less end or a SUMMARY in place of the last
OK verdict leaves the walker run_idle in the cycle after the verdict's; a last non-OK verdict is
followed by the SUMMARY one cycle later."""

from dataclasses import dataclass, field

from . import encode as enc

ENTERED, CHECKED, TIMED_OUT = "entered", "check", "timeout"


@dataclass(frozen=True)
class Experiment:
    """One experiment of a period's RUN: steps applied, its status and how it ends."""

    steps: int
    status: int = enc.OK
    ending: str = ENTERED


def verdict_offset(exp, latency, timeout_cyc):
    """Cycles from an experiment's start to the cycle its verdict is (or would be) valid."""
    step = latency + 1
    if exp.ending == TIMED_OUT:
        assert exp.steps >= 1
        return (exp.steps - 1) * step + 1 + timeout_cyc
    return exp.steps * step + 1 + (1 if exp.ending == CHECKED else 0)


def run_span(experiments, latency=1, timeout_cyc=256, sends_summary=False,
             swap_at_start=False):
    """Cycles from a RUN's start strobe to the first cycle the walker is run_idle again, and the
    offsets at which each experiment starts. With swap_at_start a swap is pending in the strobe's
    cycle: the first experiment starts one cycle later. No experiments: the RUN found the bank
    not validated, was cancelled at its first boundary (s+1) and its SUMMARY, offered and taken
    in s+2, ends it."""
    if not experiments:
        return 3, []
    starts, start = [], 1 if swap_at_start else 0
    for i, exp in enumerate(experiments):
        starts.append(start)
        verdict = start + verdict_offset(exp, latency, timeout_cyc)
        if i + 1 < len(experiments):
            start = verdict + 1
            continue
        end = verdict + 1
        if sends_summary and exp.status != enc.OK:
            end += 1  # the SUMMARY follows the last verdict word
        return end, starts


@dataclass
class Schedule:
    """The outcome of a periodic check: every RUN's start cycle, the period starts that were
    overruns, and the RUNs' idle cycles."""

    starts: list = field(default_factory=list)
    overruns: list = field(default_factory=list)  # period indices k whose start was an overrun
    ends: list = field(default_factory=list)


def schedule(period, spans, horizon):
    """Period starts at k*period for k = 1, 2, ... up to horizon (cycle 0 is the arm, whose RUN
    starts at once). spans[i] is RUN i's span (run_span); a RUN that would start after the last
    span given ends the schedule. At a period start the walker must be idle (the previous RUN's
    idle cycle at or before it) with no start pending, else the start is an overrun and one start
    is pending; a pending start is driven in the first cycle the walker is idle."""
    if period < enc.PERIOD_MIN:
        raise ValueError("period below PERIOD_MIN")
    out = Schedule()
    out.starts.append(0)
    idle = spans[0]
    out.ends.append(idle)
    pending = False
    k = 1

    def begin(cycle):
        nonlocal idle
        index = len(out.starts)
        if index >= len(spans):
            return False
        out.starts.append(cycle)
        idle = cycle + spans[index]
        out.ends.append(idle)
        return True

    while k * period <= horizon:
        grid = k * period
        if pending and idle < grid:
            pending = False
            if not begin(idle):
                return out
        if pending and idle == grid:
            raise ValueError("a pending start in a period start's cycle: not fixed by the spec")
        if idle <= grid and not pending:
            if not begin(grid):
                return out
        else:
            out.overruns.append(k)
            pending = True
        k += 1
    return out
