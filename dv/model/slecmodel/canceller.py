# =============================================================================
# canceller.py
# Echo history, foreground model and replica of one channel
# =============================================================================

from .codec import FRAME_SAMPLES, sat16

HISTORY_FRAMES = 129
HISTORY_SAMPLES = HISTORY_FRAMES * FRAME_SAMPLES


class ChannelCanceller:
    def __init__(self, num_taps):
        self.num_taps = num_taps
        self.history = []
        self.fg_valid = False
        self.fg_coefs = [0] * num_taps

    def new_call(self):
        self.history = []
        self.fg_valid = False

    def set_foreground(self, coefs):
        assert len(coefs) == self.num_taps
        assert all(-32768 <= c <= 32767 for c in coefs)
        self.fg_coefs = list(coefs)
        self.fg_valid = True

    def commit(self, samples):
        """Append one frame of filtered receive-in, oldest sample first."""
        assert len(samples) == FRAME_SAMPLES
        self.history.extend(samples)
        if len(self.history) > HISTORY_SAMPLES:
            del self.history[:len(self.history) - HISTORY_SAMPLES]

    def lag(self, element):
        """History element e, where 0 is the newest committed sample."""
        if element >= len(self.history):
            return 0
        return self.history[-1 - element]

    def replica(self, tail):
        """y for the eight samples of the most recently committed frame."""
        if not self.fg_valid:
            return [0] * FRAME_SAMPLES
        out = []
        for offset in range(FRAME_SAMPLES):
            newest = FRAME_SAMPLES - 1 - offset
            acc = 0
            for tap in range(tail):
                acc += self.fg_coefs[tap] * self.lag(newest + tap)
            assert -(1 << 47) <= acc < (1 << 47)
            out.append(sat16((acc + (1 << 14)) >> 15))
        return out

    def cancel(self, send_in, tail):
        replica = self.replica(tail)
        return [sat16(z - y) for z, y in zip(send_in, replica)]
