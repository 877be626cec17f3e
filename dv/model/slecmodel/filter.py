# =============================================================================
# filter.py
# DC-blocking high-pass filter, bit exact
# =============================================================================

from .codec import sat16

ACC_BITS = 26


class DcBlocker:
    def __init__(self):
        self.reset()

    def reset(self):
        self.previous = 0
        self.acc = 0

    def step(self, sample, enabled):
        self.acc = ((sample - self.previous) << 8) + self.acc - (self.acc >> 8)
        self.previous = sample
        # The recursion is bounded well inside 26 bits, so no wrap is modelled.
        assert -(1 << (ACC_BITS - 1)) <= self.acc < (1 << (ACC_BITS - 1))
        return sat16((self.acc + 128) >> 8) if enabled else sample

    def frame(self, samples, enabled):
        return [self.step(s, enabled) for s in samples]
