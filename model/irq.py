"""irq_ctl of twig-seq (doc/spec.rst, "irq_ctl"): nine sticky status bits under a mask, and the
registered level irq. Cycle model: step() is one clock edge."""

from . import encode as enc

ALL_SOURCES = (1 << enc.IRQ_N) - 1


class IrqCtl:
    """status and mask as registered; irq equals OR(status AND mask) of the last edge."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.status = 0
        self.mask = 0

    @property
    def irq(self):
        return bool(self.status & self.mask)

    def step(self, events=0, clear=0, mask=None):
        """One edge: the event strobes, the IRQ_CLEAR strobe's bits and the IRQ_MASK strobe's
        mask (None: no strobe) of the cycle that ends. An event at its clear's edge stays set."""
        assert 0 <= events <= ALL_SOURCES and 0 <= clear <= ALL_SOURCES
        self.status = (self.status & ~clear & ALL_SOURCES) | events
        if mask is not None:
            assert 0 <= mask <= ALL_SOURCES
            self.mask = mask
        return self.irq

    def word(self):
        """The READ_EXT IRQ answer."""
        return enc.ext_irq(self.status, self.mask, self.irq)


def irq_trace(cycles, events=(), clears=(), masks=()):
    """The irq output cycle by cycle: events, clears and masks are (cycle, bits) strobes; a
    strobe in cycle c acts at the end of c, so it shows from cycle c+1. Returns irq for cycles
    0..cycles-1 and the status in each."""
    ctl = IrqCtl()
    ev, cl, mk = {}, {}, {}
    for cycle, bits in events:
        ev[cycle] = ev.get(cycle, 0) | bits
    for cycle, bits in clears:
        cl[cycle] = cl.get(cycle, 0) | bits
    for cycle, bits in masks:
        mk[cycle] = bits
    irq, status = [], []
    for cycle in range(cycles):
        irq.append(ctl.irq)
        status.append(ctl.status)
        ctl.step(ev.get(cycle, 0), cl.get(cycle, 0), mk.get(cycle))
    return irq, status
