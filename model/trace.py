"""The failure trace of twig-seq (doc/spec.rst, "trace_buf" and the walker's trace port): which
experiment each mode keeps, and the READ_EXT words of the kept trace."""

from dataclasses import dataclass, field

from . import encode as enc


@dataclass
class Trace:
    """One recorded experiment: its steps (node, x, y, has_y), its verdict fields and its index
    in its RUN (1 for the first)."""

    steps: list = field(default_factory=list)
    status: int = 0
    leaf: int = 0
    weight_sum: int = 0
    index: int = 1


def experiment_trace(steps, verdict_word, index):
    """The trace of an experiment from its steps and its verdict word (never a SUMMARY)."""
    status, leaf, weight_sum, length = enc.decode_verdict(verdict_word)
    assert status not in (enc.LIN_MISMATCH, enc.SUMMARY)
    assert length == len(steps), "a trace's length is its verdict's steps"
    return Trace(list(steps), status, leaf, weight_sum, index)


class TraceBuf:
    """Mode, the kept trace, frozen and seq. experiment_end() returns whether the experiment
    was kept (the edge irq TRACE is raised)."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.mode = enc.TR_OFF
        self.kept = None
        self.frozen = False
        self.seq = 0

    def set_mode(self, mode):
        """TRACE_MODE: the new mode, and the kept trace and frozen cleared (re-arm)."""
        assert 0 <= mode < 4
        self.mode, self.kept, self.frozen = mode, None, False

    def keeps(self, status):
        if self.mode == enc.TR_ALL:
            return True
        if status == enc.OK:
            return False
        if self.mode == enc.TR_LAST_FAIL:
            return True
        return self.mode == enc.TR_FIRST_FAIL and not self.frozen

    def experiment_end(self, trace):
        if not self.keeps(trace.status):
            return False
        self.kept = trace
        self.seq = (self.seq + 1) % 4
        if self.mode == enc.TR_FIRST_FAIL:
            self.frozen = True
        return True

    # ---------------------------------------------------------------- READ_EXT
    def header_word(self):
        kept = self.kept
        if kept is None:
            return enc.ext_trace_hdr(0)
        return enc.ext_trace_hdr(self.mode, True, self.frozen, self.seq, kept.status, kept.index,
                                 len(kept.steps))

    def verdict_word(self):
        kept = self.kept
        if kept is None:
            return enc.ext_trace_verdict()
        return enc.ext_trace_verdict(True, kept.leaf, self.seq, kept.weight_sum)

    def entry_word(self, index):
        kept = self.kept
        if kept is None:
            return enc.ext_trace_entry(index)
        entry = kept.steps[index] if index < len(kept.steps) else None
        return enc.ext_trace_entry(index, True, self.seq, entry)

    def words(self, nodes):
        """READ_EXT words a host reads back a trace with: header, verdict, then one entry per
        step and one past the end (valid 0), never beyond NODES-1."""
        length = len(self.kept.steps) if self.kept else 0
        return ([self.header_word(), self.verdict_word()]
                + [self.entry_word(i) for i in range(min(length + 1, nodes))])
