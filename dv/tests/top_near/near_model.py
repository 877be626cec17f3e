# =============================================================================
# near_model.py
# Block model driven frame by frame for the detector and NLP figures
# =============================================================================

import sys
from pathlib import Path

import numpy as np

DV = Path(__file__).resolve().parents[2]
for folder in (DV, DV / "model"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import signals  # noqa: E402
from signals.measure import erle_db  # noqa: E402
from slecmodel.adapt import URGENT  # noqa: E402
from slecmodel import codec  # noqa: E402
from slecmodel import regmap as rm  # noqa: E402
from slecmodel.adapt_hook import AdaptiveSlecModel  # noqa: E402

FRAME_SAMPLES = 8
MEASURE_SETTLE = 160
MEASURE_FRAMES = 250


class ModelDriver:
    """The adaptive block model fed with linear frames, one period per call
    of period(). Every frame offered in a period is processed at its tick."""

    def __init__(self, num_channels=8, num_taps=64, num_slots=None, quantum=256, cng_en=1):
        self.model = AdaptiveSlecModel(num_channels=num_channels, num_taps=num_taps,
                                       num_slots=num_slots or num_channels, cng_en=cng_en,
                                       frame_init=4096, quantum_init=quantum)
        self.num_taps = num_taps
        self.model.tick()

    def write(self, addr, value):
        assert not self.model.write(addr, value), f"write 0x{addr:05x} refused"

    def set_ctrl(self, channel, **fields):
        fields.setdefault("law", codec.LINEAR)
        fields.setdefault("hpf", False)
        fields.setdefault("tail", self.num_taps // 64)
        self.write(rm.cfg_addr(channel, rm.CH_CTRL), rm.ch_ctrl(**fields))

    def start_call(self, channel, msel=0, theta=224, gamma=32, qualify=3, detect=None,
                   suppress=None, **ctrl):
        xfer = theta | (gamma << 8) | (msel << 16) | (qualify << 20)
        self.write(rm.cfg_addr(channel, rm.CH_XFER), xfer)
        if detect is not None:
            self.write(rm.cfg_addr(channel, rm.CH_DETECT), detect)
        if suppress is not None:
            self.write(rm.cfg_addr(channel, rm.CH_NLP), suppress)
        self.set_ctrl(channel, **ctrl)

    def idle(self):
        """A period without frames, so that new reception fields take hold."""
        return self.period({})

    def period(self, frames):
        """frames maps a channel to (x, z). Returns send-out samples per channel."""
        model = self.model
        tags = model.reception_tags()
        for channel, pair in frames.items():
            assert tags[channel].enable, f"channel {channel} is not enabled"
            for stream, samples in zip((rm.STREAM_RIN, rm.STREAM_SIN), pair):
                words = codec.pack_words(codec.LINEAR, [int(v) for v in samples])
                for index, word in enumerate(words):
                    model.beat(stream, word, channel, index == len(words) - 1)
        model.tick()
        out = {entry.channel: codec.decode_words(codec.LINEAR, entry.words)
               for entry in model.expected}
        model.expected.clear()
        if out:
            model.boundary_done()
        return out

    # -------------------------------------------------------------------------
    # Observations of the last period
    # -------------------------------------------------------------------------
    def decision(self, channel):
        """(near_end, path_change, class update pushed) of the last frame."""
        return self.model.decisions[channel][-1]

    def urgent(self, channel):
        return self.model.adapt.sched.channel_class(channel) == URGENT

    def records(self):
        return self.model.outputs[-1].records

    def frozen_erle(self, channels, measure):
        """INHIBIT with the NLP off, then the ratio of send-in to send-out
        power on the measurement signal of each channel."""
        for channel in channels:
            self.set_ctrl(channel, inhibit=True, nlp=False)
        power_in = dict.fromkeys(channels, 0.0)
        power_out = dict.fromkeys(channels, 0.0)
        for frame in range(MEASURE_SETTLE + MEASURE_FRAMES):
            out = self.period({c: (measure[c][0][frame], measure[c][1][frame])
                               for c in channels})
            if frame < MEASURE_SETTLE:
                continue
            for channel in channels:
                power_in[channel] += float(np.sum(measure[channel][1][frame].astype(float) ** 2))
                power_out[channel] += float(np.sum(np.asarray(out[channel], float) ** 2))
        return {c: 10.0 * np.log10(power_in[c] / max(power_out[c], 1e-9)) for c in channels}


def measurement_signal(rng, path, level_dbfs=-20.0):
    frames = MEASURE_SETTLE + MEASURE_FRAMES
    noise = signals.band_limited_noise(rng, frames * FRAME_SAMPLES, level_dbfs)
    mix = signals.double_talk(noise, path)
    return signals.frames_of(mix.receive_in), signals.frames_of(mix.send_in)


def foreground_erle(coefficients, measure, settle=MEASURE_SETTLE):
    """Frozen ERLE of Q1.15 foreground coefficients on a measurement signal,
    with the replica rounding of the foreground engine. The first settle
    frames are left out, as frozen_erle leaves them out."""
    x = np.asarray(measure[0]).reshape(-1).astype(np.int64)
    z = np.asarray(measure[1]).reshape(-1).astype(np.int64)
    acc = np.convolve(x, np.asarray(coefficients).astype(np.int64))[:len(x)]
    replica = np.clip((acc + (1 << 14)) >> 15, -32768, 32767)
    error = np.clip(z - replica, -32768, 32767)
    start = settle * FRAME_SAMPLES
    return erle_db(z[start:], error[start:])
