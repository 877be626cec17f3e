# =============================================================================
# tb_tone.py
# slec_tone unit testbench
# =============================================================================

import os
import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

CHANNELS = int(os.environ.get("TONE_CHANNELS", "16"))
SEED = int(os.environ.get("TONE_SEED", "1"))

FS = 8000
FULL_SCALE_DBM0 = 22650
FREQ_2100 = 17203
FREQ_2225 = 18227
RELEASE_RESET = 0x00FA_0708
RELEASE_TIME = 250

# ---------------------------------------------------------------------------
# Configuration fields of the apply broadcast
# ---------------------------------------------------------------------------
CFG_TONE = 8
CFG_LEVEL = 132
CFG_PURITY = 140
CFG_REVERSAL = 148
CFG_MIN_TIME = 149


def channel_cfg(tone=1, level=90, purity=128, reversal=1, min_time=75):
    return ((tone << CFG_TONE) | (level << CFG_LEVEL) | (purity << CFG_PURITY)
            | (reversal << CFG_REVERSAL) | (min_time << CFG_MIN_TIME))


# ---------------------------------------------------------------------------
# Test signals, one sample array per stream
# ---------------------------------------------------------------------------
def amplitude(dbm0):
    return FULL_SCALE_DBM0 * 10 ** (dbm0 / 20)


def tone(frames, freq, dbm0, start_ms, stop_ms, reversal_ms=None, phase=0.4,
         reversal_deg=180):
    t = np.arange(frames * 8) / FS
    angle = 2 * np.pi * freq * t + phase
    if reversal_ms:
        flips = np.floor(np.maximum(t - start_ms / 1000, 0) / (reversal_ms / 1000))
        angle = angle + np.deg2rad(reversal_deg) * flips
    gate = (t >= start_ms / 1000) & (t < stop_ms / 1000)
    return np.round(amplitude(dbm0) * np.cos(angle) * gate).astype(np.int64)


def noise(frames, rms, rng):
    return np.round(rng.normal(0, rms, frames * 8)).astype(np.int64)


def speech_like(frames, rng):
    """Pulse train through three formant resonators with a syllabic envelope."""
    from scipy.signal import lfilter
    count = frames * 8
    excitation = np.zeros(count)
    pitch = 0
    while pitch < count:
        excitation[pitch] = 1.0
        pitch += int(FS / rng.uniform(100, 220))
    signal = np.zeros(count)
    for formant, width in ((700, 110), (1220, 120), (2600, 160)):
        radius = np.exp(-np.pi * width / FS)
        theta = 2 * np.pi * formant / FS
        signal += lfilter([1.0], [1, -2 * radius * np.cos(theta), radius * radius], excitation)
    envelope = 0.5 * (1 - np.cos(2 * np.pi * 4 * np.arange(count) / FS))
    signal = signal * envelope
    signal = signal / np.max(np.abs(signal)) * amplitude(-10)
    return np.round(signal).astype(np.int64)


def clip16(samples):
    return np.clip(samples, -32768, 32767)


# ---------------------------------------------------------------------------
# Harness
# ---------------------------------------------------------------------------
class Harness:

    def __init__(self, dut, frames):
        self.dut = dut
        self.frames = frames
        self.rng = random.Random(SEED)
        self.x = {c: np.zeros(frames * 8, dtype=np.int64) for c in range(CHANNELS)}
        self.z = {c: np.zeros(frames * 8, dtype=np.int64) for c in range(CHANNELS)}
        self.cfg = {c: channel_cfg() for c in range(CHANNELS)}
        self.enabled = set(range(CHANNELS))
        self.new_call = set()
        self.disabled = {c: {} for c in range(CHANNELS)}
        self.classes = []
        self.states = []
        self.expect = []
        self.ready_low = 0.0
        self.frame = 0
        self.lost_at_opening = False

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start())
        for name in ("init_valid", "apply_valid", "ingress_fst_valid", "apply_new_call",
                     "apply_tail_change", "cls_ready", "stat_ready", "seq_lost"):
            getattr(self.dut, name).value = 0
        self.dut.tone_frequency.value = FREQ_2100
        self.dut.tone_release.value = RELEASE_RESET
        await self.reset()
        cocotb.start_soon(self.monitor())
        cocotb.start_soon(self.drive_ready())

    async def reset(self):
        self.dut.rst_n.value = 0
        self.dut.init_valid.value = 0
        self.dut.apply_valid.value = 0
        self.dut.ingress_fst_valid.value = 0
        for _ in range(4):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        for c in range(CHANNELS):
            self.dut.init_valid.value = 1
            self.dut.init_index.value = c
            await RisingEdge(self.dut.clk)
        self.dut.init_valid.value = 0
        await RisingEdge(self.dut.clk)

    async def monitor(self):
        pending = []
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            if self.dut.rst_n.value == 1:
                if self.dut.tone_fst_valid.value == 1:
                    channel = int(self.dut.tone_fst_channel.value)
                    assert pending, "tone_fst beat without an input beat"
                    frame, expected, levels = pending.pop(0)
                    assert channel == expected, f"beat order {channel} != {expected}"
                    assert (int(self.dut.tone_fst_x_level.value),
                            int(self.dut.tone_fst_z_level.value)) == levels
                    self.disabled[channel][frame] = int(self.dut.tone_fst_disabled.value)
                if self.dut.cls_valid.value == 1 and self.dut.cls_ready.value == 1:
                    assert self.dut.cls_urgent.value == 0
                    self.classes.append((self.frame, int(self.dut.cls_channel.value),
                                         int(self.dut.cls_active.value)))
                if self.dut.stat_valid.value == 1 and self.dut.stat_ready.value == 1:
                    value = int(self.dut.stat_value.value)
                    assert int(self.dut.stat_id.value) == 0
                    assert value & ~0x60000 == 0
                    self.states.append((self.frame, int(self.dut.stat_channel.value),
                                        (value >> 17) & 1, (value >> 18) & 1))
                if self.dut.ingress_fst_valid.value == 1:
                    channel = int(self.dut.ingress_fst_channel.value)
                    pending.append((self.frame, channel,
                                    (int(self.dut.ingress_fst_x_level.value),
                                     int(self.dut.ingress_fst_z_level.value))))
            else:
                pending = []

    async def drive_ready(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.dut.cls_ready.value = int(self.rng.random() >= self.ready_low)
            self.dut.stat_ready.value = int(self.rng.random() >= self.ready_low)

    async def lost_period(self, at_opening=False):
        """A lost period: one frame of time passes with no beat."""
        if at_opening:
            self.lost_at_opening = True
        else:
            self.dut.seq_lost.value = 1
            await RisingEdge(self.dut.clk)
            self.dut.seq_lost.value = 0
            for _ in range(self.rng.randint(1, 6)):
                await RisingEdge(self.dut.clk)
        self.frame += 1

    async def period(self):
        dut = self.dut
        for c in range(CHANNELS):
            dut.seq_lost.value = int(c == 0 and self.lost_at_opening)
            dut.apply_valid.value = 1
            dut.apply_channel.value = c
            dut.apply_cfg.value = self.cfg[c]
            dut.apply_new_call.value = int(c in self.new_call)
            dut.apply_tail_change.value = 0
            await RisingEdge(dut.clk)
        dut.apply_valid.value = 0
        dut.apply_new_call.value = 0
        dut.seq_lost.value = 0
        self.lost_at_opening = False
        self.new_call = set()
        for _ in range(self.rng.randint(1, 4)):
            await RisingEdge(dut.clk)
        n = self.frame
        for c in sorted(self.enabled):
            xs = clip16(self.x[c][8 * n:8 * n + 8])
            zs = clip16(self.z[c][8 * n:8 * n + 8])
            dut.ingress_fst_valid.value = 1
            dut.ingress_fst_channel.value = c
            dut.ingress_fst_x_level.value = int(np.sum(np.abs(xs)))
            dut.ingress_fst_z_level.value = int(np.sum(np.abs(zs)))
            dut.ingress_fst_x_data.value = pack(xs)
            dut.ingress_fst_z_data.value = pack(zs)
            await RisingEdge(dut.clk)
            dut.ingress_fst_valid.value = 0
            for _ in range(self.rng.choice((0, 0, 0, 1, 2))):
                await RisingEdge(dut.clk)
        dut.ingress_fst_valid.value = 0
        for _ in range(20):
            await RisingEdge(dut.clk)
        self.frame += 1

    async def run_to(self, frame):
        while self.frame < frame:
            await self.period()

    async def drain(self):
        self.ready_low = 0.0
        for _ in range(40):
            await RisingEdge(self.dut.clk)

    def first_disabled(self, channel, after=0):
        for frame in sorted(self.disabled[channel]):
            if frame >= after and self.disabled[channel][frame]:
                return frame
        return None

    def first_enabled(self, channel, after):
        for frame in sorted(self.disabled[channel]):
            if frame >= after and not self.disabled[channel][frame]:
                return frame
        return None

    def check_reports(self, channels):
        """Reported values alternate per channel and end at the channel's state."""
        for c in channels:
            actives = [a for (_, ch, a) in self.classes if ch == c]
            for before, after in zip(actives, actives[1:]):
                assert before != after, f"channel {c}: repeated class update {actives}"
            states = [(p, d) for (_, ch, p, d) in self.states if ch == c]
            for before, after in zip(states, states[1:]):
                assert before != after, f"channel {c}: repeated state update {states}"
            last = self.disabled[c][max(self.disabled[c])] if self.disabled[c] else 0
            if actives:
                assert actives[-1] == 1 - last, f"channel {c}: class {actives} state {last}"
            if states:
                assert states[-1][1] == last, f"channel {c}: state {states} last {last}"


def pack(samples):
    word = 0
    for k, sample in enumerate(samples):
        word |= (int(sample) & 0xFFFF) << (16 * k)
    return word


def answer(frames, dbm0=-20, start_ms=100, stop_ms=3400, freq=2100, reversal_deg=180):
    return tone(frames, freq, dbm0, start_ms, stop_ms, reversal_ms=450,
                reversal_deg=reversal_deg)


# ---------------------------------------------------------------------------
# Tests
# ---------------------------------------------------------------------------
@cocotb.test()
async def detection_and_rejection(dut):
    """Answer tone on either stream, mode, off-frequency tones, noise, speech, release."""
    frames = 1900
    h = Harness(dut, frames)
    rng = np.random.default_rng(SEED)
    h.x[0] = answer(frames, -20, 100, 1400)
    h.z[1] = answer(frames, -31, 60, 1400, freq=2110)
    h.x[2] = tone(frames, 2100, -15, 100, 1400)
    h.z[3] = tone(frames, 2121, -15, 100, 1400)
    h.cfg[3] = channel_cfg(reversal=0)
    h.x[4] = tone(frames, 2020, -10, 100, 1400)
    h.cfg[4] = channel_cfg(reversal=0)
    h.z[5] = tone(frames, 2180, -10, 100, 1400)
    h.cfg[5] = channel_cfg(reversal=0)
    h.x[6] = noise(frames, 3000, rng)
    h.z[6] = noise(frames, 3000, rng)
    h.cfg[6] = channel_cfg(reversal=0, min_time=10)
    h.x[7] = speech_like(frames, rng)
    h.cfg[7] = channel_cfg(reversal=0, min_time=10)
    h.x[8] = answer(frames, -45, 100, 1400)
    h.x[9] = answer(frames, -20, 100, 1400)
    h.cfg[9] = channel_cfg(tone=0)
    h.ready_low = 0.3
    await h.start()
    await h.run_to(frames)
    await h.drain()

    # Answer tone: after the first reversal, within 12 ms of it
    for channel, start in ((0, 100), (1, 60)):
        first = h.first_disabled(channel)
        assert first is not None, f"channel {channel} not disabled"
        dut._log.info("channel %d disabled %d ms after the first reversal", channel,
                      first - start - 450)
        assert start + 450 <= first <= start + 462, f"channel {channel} disabled at {first}"
        release = h.first_enabled(channel, first)
        assert 1400 + RELEASE_TIME - 1 <= release <= 1400 + RELEASE_TIME + 1, \
            f"channel {channel} released at {release}"

    # Tone alone, by mode
    assert h.first_disabled(2) is None, "tone without reversals disabled with REVERSAL set"
    first = h.first_disabled(3)
    assert first is not None and 396 <= first <= 404, f"REVERSAL clear disabled at {first}"

    # Never disabled
    for channel in (4, 5, 6, 7, 8, 9):
        assert h.first_disabled(channel) is None, f"channel {channel} disabled"

    # One report each way for the detected channels
    for channel in (0, 1, 3):
        assert [a for (_, c, a) in h.classes if c == channel] == [0, 1]
        assert [(p, d) for (_, c, p, d) in h.states if c == channel][-1] == (0, 0)
    for channel in (4, 5, 6, 7, 8, 9):
        assert not [a for (_, c, a) in h.classes if c == channel]
    h.check_reports(range(CHANNELS))


@cocotb.test()
async def second_frequency(dut):
    """A programmed 2,225 Hz tone is detected and 2,100 Hz is not."""
    frames = 700
    h = Harness(dut, frames)
    h.x[0] = answer(frames, -20, 100, 3400, freq=2225)
    h.x[1] = answer(frames, -20, 100, 3400, freq=2100)
    h.z[2] = tone(frames, 2225, -20, 100, 3400)
    h.cfg[2] = channel_cfg(reversal=0)
    await h.start()
    dut.tone_frequency.value = FREQ_2225
    await h.run_to(frames)
    await h.drain()
    first = h.first_disabled(0)
    assert first is not None and 550 <= first <= 562, f"2,225 Hz disabled at {first}"
    assert h.first_disabled(1) is None, "2,100 Hz disabled under 2,225 Hz"
    first = h.first_disabled(2)
    assert first is not None and 396 <= first <= 404, f"2,225 Hz tone alone at {first}"
    h.check_reports(range(CHANNELS))


@cocotb.test()
async def new_call_and_reset_in_tone(dut):
    """New call, TONE cleared and a block reset in mid-tone."""
    frames = 1500
    h = Harness(dut, frames)
    for channel in range(4):
        h.x[channel] = answer(frames, -20, 100, 3400)
    await h.start()
    await h.run_to(600)
    for channel in range(4):
        assert h.disabled[channel][599] == 1, f"channel {channel} not disabled by 600"

    # New call on channel 0, TONE cleared on channel 1
    h.new_call = {0}
    h.cfg[1] = channel_cfg(tone=0)
    await h.run_to(700)
    assert h.disabled[0][600] == 0 and h.disabled[1][600] == 0
    assert h.disabled[2][600] == 1
    # The tone is still on, so channel 0 is detected again at a later reversal
    again = h.first_disabled(0, 600)
    assert again is None or again >= 600 + 300, f"channel 0 detected again at {again}"
    assert h.first_disabled(1, 600) is None
    await h.drain()
    assert [a for (_, c, a) in h.classes if c == 0][:2] == [0, 1]
    assert [a for (_, c, a) in h.classes if c == 1] == [0, 1]

    # Reset in the middle of a pass
    reset_task = cocotb.start_soon(h.period())
    for _ in range(CHANNELS + 3):
        await RisingEdge(dut.clk)
    reset_task.cancel()
    h.classes.clear()
    h.states.clear()
    await h.reset()
    h.cfg[1] = channel_cfg()
    await RisingEdge(dut.clk)
    restart = h.frame
    await h.run_to(restart + 400)
    await h.drain()
    for channel in range(4):
        first = h.first_disabled(channel, restart)
        assert first is None or first >= restart + 300, \
            f"channel {channel} disabled at {first} after reset at {restart}"
    h.check_reports(range(CHANNELS))


@cocotb.test()
async def queue_retry_many_channels(dut):
    """Every channel detects and releases at once under heavy backpressure."""
    frames = 1000
    h = Harness(dut, frames)
    for channel in range(CHANNELS):
        source = h.x if channel % 2 == 0 else h.z
        source[channel] = answer(frames, -20, 100, 600)
    h.ready_low = 0.97
    await h.start()
    await h.run_to(frames)
    await h.drain()
    for channel in range(CHANNELS):
        first = h.first_disabled(channel)
        assert first is not None and 550 <= first <= 562, f"channel {channel} at {first}"
        assert [a for (_, c, a) in h.classes if c == channel] == [0, 1], \
            f"channel {channel} class updates {[a for (_, c, a) in h.classes if c == channel]}"
        states = [(p, d) for (_, c, p, d) in h.states if c == channel]
        assert (1, 1) in states and states[-1] == (0, 0), f"channel {channel} states {states}"
    h.check_reports(range(CHANNELS))


@cocotb.test()
async def steady_tones_off_frequency(dut):
    """Steady tones 25 to 70 Hz off never disable, answer tones 15 Hz off still do."""
    frames = 700
    h = Harness(dut, frames)
    offsets = (25, 32, 40, 48, 55, 60, 70)
    for index, offset in enumerate(offsets):
        h.x[index] = tone(frames, 2100 + offset, -20, 100, 700)
        h.z[7 + index] = tone(frames, 2100 - offset, -20, 100, 700)
    h.x[14] = answer(frames, -20, 100, 700, freq=2115, reversal_deg=155)
    h.z[15] = answer(frames, -31, 100, 700, freq=2085, reversal_deg=205)
    h.ready_low = 0.3
    await h.start()
    await h.run_to(frames)
    await h.drain()

    for channel in range(14):
        assert h.first_disabled(channel) is None, \
            f"steady tone on channel {channel} disabled at {h.first_disabled(channel)}"
    for channel in (14, 15):
        first = h.first_disabled(channel)
        if first is not None:
            dut._log.info("channel %d disabled %d ms after the first reversal", channel,
                          first - 550)
        assert first is not None and 551 <= first <= 562, \
            f"answer tone on channel {channel} disabled at {first}"
    h.check_reports(range(CHANNELS))


@cocotb.test()
async def reversal_across_lost_period(dut):
    """Reversals next to a lost period are seen once, steady tones stay enabled."""
    frames = 1000
    events = (600, 900)
    h = Harness(dut, frames)
    reversals = {}
    for index, delta in enumerate((-3, 0, 1, 4, -2, 0, 2, 5)):
        reversal = events[index // 4] + delta
        source = h.x if index % 2 == 0 else h.z
        source[index] = answer(frames, -20, reversal - 450, frames, freq=2225,
                               reversal_deg=155 if index % 3 else 205)
        reversals[index] = reversal
    for index, offset in enumerate((0, 10, -10, 15)):
        h.x[8 + index] = tone(frames, 2225 + offset, -20, 100, frames)
        h.z[12 + index] = tone(frames, 2225 - offset, -25, 100, frames)
    await h.start()
    dut.tone_frequency.value = FREQ_2225
    await h.run_to(events[0])
    await h.lost_period(at_opening=True)
    await h.run_to(events[1])
    await h.lost_period()
    await h.run_to(frames)
    await h.drain()

    for channel, reversal in reversals.items():
        first = h.first_disabled(channel)
        if first is not None:
            dut._log.info("channel %d disabled %d ms after a reversal next to a lost period",
                          channel, first - reversal)
        assert first is not None and reversal + 1 <= first <= reversal + 12, \
            f"channel {channel} with a reversal at {reversal} disabled at {first}"
    for channel in range(8, 16):
        assert h.first_disabled(channel) is None, \
            f"steady tone on channel {channel} disabled at {h.first_disabled(channel)}"
    h.check_reports(range(CHANNELS))
