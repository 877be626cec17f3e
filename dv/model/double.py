# =============================================================================
# double.py
# Double-precision two-model canceller of one channel
# =============================================================================

from dataclasses import dataclass

import numpy as np

FRAME_SAMPLES = 8
REGULARIZATION = 32.0 / 32768.0


@dataclass
class DoubleConfig:
    taps: int = 1024
    mu: float = 0.5
    proportion: float = 0.0
    floor: float = 16.0 * 65536.0
    ipnlms: bool = False
    theta: float = 0.875
    gamma: float = 0.125
    interval: int = 128
    qualify_count: int = 3
    hangover: int = 128
    channel: int = 0
    schedule: tuple = None


class DoubleCanceller:
    """One channel that holds a slot from its first BOUNDARY on.

    The background, the transfer rule and the interval stagger follow the
    bit-exact model, with every quantity in double precision. A schedule of
    BOUNDARY numbers replaces the model's own transfer decisions, so that its
    foreground can be taken at the frames where another model transferred.
    """

    def __init__(self, config):
        self.config = config
        taps = config.taps
        self.window = np.zeros(taps + FRAME_SAMPLES)
        self.background = np.zeros(taps)
        self.foreground = np.zeros(taps)
        self.fg_valid = False
        self.power = 0.0
        self.step = 0.0
        self.gains = np.ones(taps)
        self.boundaries = 0
        self.holding = False
        self.started = False
        self.sums = np.zeros(4)
        self.spoiled = True
        self.count = 0
        self.hang = 0
        self.transfers = []
        self.inhibit = False

    def _gains(self, l1_sum):
        config = self.config
        a = config.proportion
        if not config.ipnlms:
            return None
        return (1 - a) / 2 + (1 + a) * config.taps * np.abs(self.background) \
            / (2 * l1_sum + REGULARIZATION)

    def _background_frame(self, send_in):
        config = self.config
        taps = config.taps
        reverse = self.window[::-1]
        if not self.started:
            self.started = True
            self.step = 0.0
            self.gains = None
            self.power = float(np.sum(self.window[1:taps + 1] ** 2))
            first = True
        else:
            first = False
        errors = np.zeros(FRAME_SAMPLES)
        for k in range(FRAME_SAMPLES):
            current = reverse[7 - k:7 - k + taps]
            previous = reverse[8 - k:8 - k + taps]
            if self.step:
                if self.gains is None:
                    self.background += self.step * previous
                else:
                    self.background += self.step * self.gains * previous
            error = send_in[k] - float(np.dot(self.background, current))
            errors[k] = error
            l1_sum = float(np.sum(np.abs(self.background)))
            if not (first and k == 0):
                self.power += self.window[taps + k] ** 2 - self.window[k] ** 2
            self.gains = self._gains(l1_sum)
            if self.gains is None:
                norm = self.power
            else:
                a = config.proportion
                weighted = (1 + a) * taps * float(np.sum(np.abs(self.background)
                                                        * current ** 2)) \
                    / (2 * l1_sum + REGULARIZATION)
                norm = (1 - a) / 2 * self.power + weighted
            self.step = config.mu * error / max(norm, config.floor)
        return float(np.sum(np.abs(errors)))

    def _boundary(self, levels):
        config = self.config
        frames = config.interval // FRAME_SAMPLES
        end = (self.boundaries + config.channel) % frames == 0
        self.sums += levels
        lx, lz, lef, leb = self.sums
        bad = self.spoiled or not self.holding or self.inhibit
        loss = lz < lx
        qualified = (not bad and leb < config.theta * lef and leb < config.gamma * lz
                     and loss and self.hang == 0)
        transfer = False
        if end:
            transfer = qualified and self.count + 1 >= config.qualify_count
            self.count = self.count + 1 if qualified and not transfer else 0
            self.hang = config.hangover if not loss else max(self.hang - 1, 0)
            self.sums[:] = 0
            self.spoiled = False
        else:
            self.hang = max(self.hang - 1, 0)
            self.spoiled = bad
        if config.schedule is not None:
            transfer = self.boundaries in config.schedule
        if transfer:
            self.foreground = self.background.copy()
            self.fg_valid = True
            self.transfers.append(self.boundaries)
        self.boundaries += 1
        self.holding = not self.inhibit

    def period(self, x, z):
        """Returns e_f for one frame."""
        taps = self.config.taps
        self.window[:-FRAME_SAMPLES] = self.window[FRAME_SAMPLES:]
        self.window[-FRAME_SAMPLES:] = x
        z = np.asarray(z, dtype=float)
        if self.fg_valid:
            reverse = self.window[::-1]
            replica = np.array([np.dot(self.foreground, reverse[7 - k:7 - k + taps])
                                for k in range(FRAME_SAMPLES)])
        else:
            replica = np.zeros(FRAME_SAMPLES)
        error = z - replica
        level_eb = self._background_frame(z) if self.holding else 0.0
        self._boundary(np.array([np.sum(np.abs(x)), np.sum(np.abs(z)),
                                 np.sum(np.abs(error)), level_eb]))
        return error
