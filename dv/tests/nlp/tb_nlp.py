# =============================================================================
# tb_nlp.py
# slec_nlp cocotb tests
# =============================================================================

import math
import os
import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge
from scipy import signal

SAMPLES = 8
TIMEOUT_CYCLES = 400000

STAT_STATE = 0
STAT_NOISE = 5
STAT_NEAR_CLIPPED = 7
STATE_SUPPRESS = 1 << 16

# Apply broadcast field positions
CFG_NLP = 6
CFG_CNG = 7
CFG_NLP_MARGIN = 112
CFG_NLP_ATTACK = 120
CFG_NLP_RELEASE = 124
CFG_TAIL = 14

# CH_NLP reset values
MARGIN_RESET = 64
ATTACK_RESET = 2
RELEASE_RESET = 32

FAR_LOUD = 40000
FULL_SCALE_DBM0 = 22650


# -----------------------------------------------------------------------------
# Stimulus helpers
# -----------------------------------------------------------------------------
def pack(samples):
    word = 0
    for i, v in enumerate(samples):
        word |= (int(v) & 0xFFFF) << (16 * i)
    return word


def unpack(word):
    out = []
    for i in range(SAMPLES):
        v = (word >> (16 * i)) & 0xFFFF
        out.append(v - 0x10000 if v & 0x8000 else v)
    return out


def level(samples):
    return sum(abs(int(v)) for v in samples)


def small_frame(rng, peak=12):
    """A residual well under the far-end level, never all zero."""
    samples = [rng.randint(-peak, peak) for _ in range(SAMPLES)]
    samples[rng.randrange(SAMPLES)] = rng.choice([-peak, peak])
    return samples


def loud_frame(rng):
    return [rng.choice([-1, 1]) * rng.randint(8000, 20000)
            for _ in range(SAMPLES)]


def cfg_word(nlp=1, cng=1, margin=MARGIN_RESET, attack=ATTACK_RESET,
             release=RELEASE_RESET, tail=0):
    return (nlp << CFG_NLP | cng << CFG_CNG | margin << CFG_NLP_MARGIN |
            attack << CFG_NLP_ATTACK | release << CFG_NLP_RELEASE | tail << CFG_TAIL)


def rms_dbm0(dbm0):
    """RMS value of a signal at dbm0 in the 16-bit linear scale."""
    return FULL_SCALE_DBM0 / math.sqrt(2) * 10 ** (dbm0 / 20)


def band_noise(rng_np, count, rms):
    """Gaussian noise limited to 300 to 3,400 Hz at 8 kHz."""
    b, a = signal.butter(6, [300 / 4000, 3400 / 4000], btype="band")
    x = signal.lfilter(b, a, rng_np.standard_normal(count + 2000))[2000:]
    x = x / np.std(x) * rms
    return np.clip(np.round(x), -32768, 32767).astype(int)


# -----------------------------------------------------------------------------
# Harness
# -----------------------------------------------------------------------------
class Harness:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.channels = 1 << len(dut.cf_channel)
        self.cng_built = os.environ.get("NLP_CNG_EN", "1") != "0"
        self.frames = []
        self.applies = []
        self.beats = []
        self.sent = []
        self.received = []
        self.stats = []
        self.cf_ready_prob = 1.0
        self.stat_ready_prob = 1.0
        self.valid_prob = 1.0
        self.in_reset = False
        self.cycle = 0
        self.accept_cycles = []
        self.done_request = False
        self.done_driven = []
        self.done_seen = []
        self.done_errors = []

    async def start(self):
        self.dut.rst_n.value = 0
        self.idle_inputs()
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start(start_high=False))
        for _ in range(4):
            await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        cocotb.start_soon(self.run())
        await self.initialize()

    async def initialize(self):
        dut = self.dut
        for c in range(self.channels):
            await FallingEdge(dut.clk)
            dut.init_valid.value = 1
            dut.init_index.value = c
        await FallingEdge(dut.clk)
        dut.init_valid.value = 0

    async def reset(self, cycles=3):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.in_reset = True
        dut.rst_n.value = 0
        self.frames.clear()
        self.applies.clear()
        self.beats.clear()
        for _ in range(cycles):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.in_reset = False
        self.sent.clear()
        self.received.clear()
        self.stats.clear()
        self.done_request = False
        self.done_driven.clear()
        self.done_seen.clear()

    def idle_inputs(self):
        dut = self.dut
        dut.init_valid.value = 0
        dut.init_index.value = 0
        dut.apply_valid.value = 0
        dut.apply_channel.value = 0
        dut.apply_cfg.value = 0
        dut.apply_new_call.value = 0
        dut.apply_tail_change.value = 0
        dut.dtd_fst_valid.value = 0
        dut.dtd_fst_channel.value = 0
        dut.dtd_fst_x_level.value = 0
        dut.dtd_fst_z_level.value = 0
        dut.dtd_fst_tone_disabled.value = 0
        dut.dtd_fst_far_level.value = 0
        dut.dtd_fst_near_end.value = 0
        dut.dtd_fst_path_change.value = 0
        dut.fg_done.value = 0
        self.idle_frame()
        dut.cf_ready.value = 0
        dut.stat_ready.value = 0

    def idle_frame(self):
        dut = self.dut
        dut.fg_cf_valid.value = 0
        dut.fg_cf_channel.value = 0
        dut.fg_cf_data.value = 0
        dut.fg_cf_raw.value = 0
        dut.fg_cf_flags.value = 0
        dut.fg_cf_law.value = 0
        dut.fg_cf_bypass.value = 0
        dut.fg_cf_mute.value = 0

    def drive_frame(self, frame):
        dut = self.dut
        dut.fg_cf_valid.value = 1
        dut.fg_cf_channel.value = frame["channel"]
        dut.fg_cf_data.value = pack(frame["data"])
        dut.fg_cf_raw.value = pack(frame["raw"])
        dut.fg_cf_flags.value = frame["flags"]
        dut.fg_cf_law.value = frame["law"]
        dut.fg_cf_bypass.value = int(frame["bypass"])
        dut.fg_cf_mute.value = int(frame["mute"])

    async def run(self):
        """Drive and sample at the falling edge, where inputs are set for
        the next rising edge and outputs are stable."""
        dut = self.dut
        current = None
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if self.in_reset:
                current = None
                self.idle_inputs()
                continue

            # nlp_done answers an earlier fg_done with every frame gone
            if int(dut.nlp_done.value):
                self.done_seen.append(self.cycle)
                if len(self.done_seen) > len(self.done_driven):
                    self.done_errors.append(f"cycle {self.cycle}: nlp_done without fg_done")
                if len(self.received) != len(self.sent) or int(dut.cf_valid.value):
                    self.done_errors.append(
                        f"cycle {self.cycle}: nlp_done with "
                        f"{len(self.sent) - len(self.received)} frames inside")

            # fg_done one cycle after the last frame was accepted, as slec_fg
            dut.fg_done.value = 0
            if self.done_request and current is None and not self.frames:
                dut.fg_done.value = 1
                self.done_driven.append(self.cycle)
                self.done_request = False

            # Outputs accepted at the coming edge
            cf_ready = int(self.rng.random() < self.cf_ready_prob)
            dut.cf_ready.value = cf_ready
            if cf_ready and int(dut.cf_valid.value):
                self.received.append({
                    "channel": int(dut.cf_channel.value),
                    "data": unpack(int(dut.cf_data.value)),
                    "raw": unpack(int(dut.cf_raw.value)),
                    "bypass": int(dut.cf_bypass.value),
                    "mute": int(dut.cf_mute.value),
                })
            stat_ready = int(self.rng.random() < self.stat_ready_prob)
            dut.stat_ready.value = stat_ready
            if stat_ready and int(dut.stat_valid.value):
                self.stats.append((int(dut.stat_channel.value),
                                   int(dut.stat_id.value),
                                   int(dut.stat_value.value)))

            # Apply and detector beats, one of each kind per cycle
            if self.applies:
                a = self.applies.pop(0)
                dut.apply_valid.value = 1
                dut.apply_channel.value = a["channel"]
                dut.apply_cfg.value = a["cfg"]
                dut.apply_new_call.value = int(a.get("new_call", 0))
                dut.apply_tail_change.value = int(a.get("tail_change", 0))
            else:
                dut.apply_valid.value = 0
                dut.apply_new_call.value = 0
                dut.apply_tail_change.value = 0
            if self.beats:
                b = self.beats.pop(0)
                dut.dtd_fst_valid.value = 1
                dut.dtd_fst_channel.value = b["channel"]
                dut.dtd_fst_far_level.value = b["far"]
                dut.dtd_fst_z_level.value = b["z"]
                dut.dtd_fst_x_level.value = b["far"] if b["x"] is None else b["x"]
                dut.dtd_fst_near_end.value = int(b["near"])
                dut.dtd_fst_tone_disabled.value = int(b["tone"])
                dut.dtd_fst_path_change.value = 0
            else:
                dut.dtd_fst_valid.value = 0

            # Cancelled frames, held until accepted
            if current is None:
                if self.frames and self.rng.random() < self.valid_prob:
                    current = self.frames.pop(0)
                    self.drive_frame(current)
                else:
                    self.idle_frame()
            if current is not None and int(dut.fg_cf_ready.value):
                self.sent.append(current)
                self.accept_cycles.append(self.cycle)
                current = None

    async def wait_idle(self):
        for _ in range(TIMEOUT_CYCLES):
            if (not self.frames and not self.applies and not self.beats and
                    len(self.received) >= len(self.sent) and
                    not int(self.dut.stat_valid.value)):
                break
            await RisingEdge(self.dut.clk)
        else:
            raise AssertionError(
                f"time-out: {len(self.received)} of {len(self.sent)} frames")
        for _ in range(20):
            await RisingEdge(self.dut.clk)

    async def period(self, configs, beats, frames, new_call=()):
        """One COMMIT (apply pass, then detector beats) and one PROCESS."""
        for c in range(self.channels):
            self.applies.append({"channel": c, "cfg": configs[c],
                                 "new_call": c in new_call})
        self.beats.extend(beats)
        while self.applies or self.beats:
            await RisingEdge(self.dut.clk)
        start = len(self.received)
        self.frames.extend(frames)
        await self.wait_idle()
        return self.received[start:]


    async def wait_done(self, count):
        """Wait until nlp_done has been seen count times in all."""
        for _ in range(TIMEOUT_CYCLES):
            if len(self.done_seen) >= count:
                return
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"time-out: nlp_done seen {len(self.done_seen)} of {count} times")

    async def period_done(self, configs, beats, frames, new_call=(), stall_last=0, hold=0):
        """One COMMIT and one PROCESS that ends at nlp_done, as the sequencer
        will. With stall_last, the other frames leave first, cf_ready then
        falls, and the last stall_last frames are sent into the stalled unit
        and held there for hold cycles after fg_done."""
        for c in range(self.channels):
            if configs[c] is not None:
                self.applies.append({"channel": c, "cfg": configs[c],
                                     "new_call": c in new_call})
        self.beats.extend(beats)
        while self.applies or self.beats:
            await RisingEdge(self.dut.clk)
        start = len(self.received)
        goal = len(self.done_seen) + 1
        split = len(frames) - stall_last
        self.frames.extend(frames[:split])
        if stall_last:
            while len(self.sent) < start + split or len(self.received) < len(self.sent):
                await RisingEdge(self.dut.clk)
            self.cf_ready_prob = 0.0
            self.frames.extend(frames[split:])
        self.done_request = True
        if stall_last:
            while self.done_request:
                await RisingEdge(self.dut.clk)
            assert len(self.sent) - len(self.received) == stall_last, \
                "fg_done before the stalled frames were taken"
            for _ in range(hold):
                await RisingEdge(self.dut.clk)
            assert len(self.done_seen) < goal, "nlp_done while send-out was stalled"
            self.cf_ready_prob = 1.0
        await self.wait_done(goal)
        assert not self.done_errors, self.done_errors[0]
        return self.received[start:]


def frame(channel, data, bypass=False, mute=False, raw=None, flags=0, law=0):
    return {"channel": channel, "data": list(data),
            "raw": list(raw) if raw is not None else [0x1111 * (channel % 15 + 1)] * SAMPLES,
            "flags": flags, "law": law, "bypass": bypass, "mute": mute}


def beat(channel, far=0, z=0, near=False, tone=False, x=None):
    return {"channel": channel, "far": far, "z": z, "near": near, "tone": tone, "x": x}


def suppressed(sent, got):
    return got["data"] != sent["data"]


def stats_of(h, channel, stat_id):
    return [v for c, i, v in h.stats if c == channel and i == stat_id]


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def pass_when_off(dut):
    """NLP clear: every frame leaves unchanged, also under backpressure."""
    h = Harness(dut, cocotb.RANDOM_SEED)
    await h.start()
    h.cf_ready_prob = 0.6
    h.stat_ready_prob = 0.5
    configs = [cfg_word(nlp=0)] * h.channels
    for _ in range(6):
        beats = [beat(c, far=FAR_LOUD, z=h.rng.randint(0, 3000)) for c in range(h.channels)]
        frames = [frame(c, small_frame(h.rng)) for c in range(h.channels)]
        got = await h.period(configs, beats, frames)
        for s, g in zip(frames, got):
            assert g["channel"] == s["channel"]
            assert g["data"] == s["data"], f"channel {s['channel']} changed with NLP clear"
            assert g["bypass"] == 0
    assert not [1 for _, i, v in h.stats if i == STAT_STATE and v & STATE_SUPPRESS], \
        "suppressing reported with NLP clear"


@cocotb.test()
async def bypass_mute_tone(dut):
    """Bypass and mute pass unchanged, a tone-disabled frame leaves bypassed."""
    h = Harness(dut, cocotb.RANDOM_SEED + 1)
    await h.start()
    h.cf_ready_prob = 0.7
    configs = [cfg_word(attack=0)] * h.channels
    for p in range(8):
        beats, frames, kinds = [], [], []
        for c in range(h.channels):
            kind = (c + p) % 4
            kinds.append(kind)
            beats.append(beat(c, far=FAR_LOUD, z=100, tone=(kind == 3)))
            frames.append(frame(c, small_frame(h.rng), bypass=(kind == 1), mute=(kind == 2)))
        got = await h.period(configs, beats, frames)
        for s, g, kind in zip(frames, got, kinds):
            if kind == 0:
                assert suppressed(s, g), f"channel {s['channel']} not suppressed"
                continue
            assert g["data"] == s["data"], f"channel {s['channel']} kind {kind} changed"
            assert g["bypass"] == int(kind in (1, 3)), f"channel {s['channel']} bypass"
            assert g["mute"] == int(kind == 2)


@cocotb.test()
async def attack_and_release(dut):
    """Suppression starts at frame ATTACK + 1 and ends RELEASE frames after
    the far end stops."""
    h = Harness(dut, cocotb.RANDOM_SEED + 2)
    await h.start()
    h.cf_ready_prob = 0.8
    attacks = [(c * 5) % 16 for c in range(h.channels)]
    releases = [(c * 3) % 9 for c in range(h.channels)]
    configs = [cfg_word(attack=attacks[c], release=releases[c]) for c in range(h.channels)]
    history = {c: [] for c in range(h.channels)}

    # Far-end talk
    for _ in range(18):
        beats = [beat(c, far=FAR_LOUD, z=500) for c in range(h.channels)]
        frames = [frame(c, small_frame(h.rng)) for c in range(h.channels)]
        got = await h.period(configs, beats, frames)
        for s, g in zip(frames, got):
            history[s["channel"]].append(suppressed(s, g))
    for c in range(h.channels):
        want = [n >= attacks[c] for n in range(18)]
        assert history[c] == want, f"channel {c} attack {attacks[c]}: {history[c]}"

    # Far end silent, residual still low
    for c in range(h.channels):
        history[c] = []
    for _ in range(10):
        beats = [beat(c, far=0, z=500) for c in range(h.channels)]
        frames = [frame(c, small_frame(h.rng)) for c in range(h.channels)]
        got = await h.period(configs, beats, frames)
        for s, g in zip(frames, got):
            history[s["channel"]].append(suppressed(s, g))
    for c in range(h.channels):
        want = [n < releases[c] for n in range(10)]
        assert history[c] == want, f"channel {c} release {releases[c]}: {history[c]}"

    # Suppressing bit reported once on, once off
    for c in range(h.channels):
        states = [v & STATE_SUPPRESS for v in stats_of(h, c, STAT_STATE)]
        want = [STATE_SUPPRESS, 0] if attacks[c] == 0 else [0, STATE_SUPPRESS, 0]
        assert states == want, f"channel {c} STATE updates {states}"


@cocotb.test()
async def near_end_passes(dut):
    """The first near-end frame passes, a quiet declared near end in the
    hangover is suppressed and counted."""
    h = Harness(dut, cocotb.RANDOM_SEED + 3)
    await h.start()
    configs = [cfg_word(attack=0, release=20)] * h.channels
    for _ in range(3):
        beats = [beat(c, far=FAR_LOUD) for c in range(h.channels)]
        frames = [frame(c, small_frame(h.rng)) for c in range(h.channels)]
        got = await h.period(configs, beats, frames)
        assert all(suppressed(s, g) for s, g in zip(frames, got))

    # Near-end speech at the receive-in level: passes at once
    beats = [beat(c, far=FAR_LOUD, near=(c % 2 == 0)) for c in range(h.channels)]
    frames = [frame(c, loud_frame(h.rng)) for c in range(h.channels)]
    got = await h.period(configs, beats, frames)
    for s, g in zip(frames, got):
        assert g["data"] == s["data"], f"channel {s['channel']} clipped the first near-end frame"

    # Hangover ended: a low frame with far activity needs a new attack of
    # zero frames, so it is suppressed again; a declared near end is not
    beats = [beat(c, far=FAR_LOUD, near=True) for c in range(h.channels)]
    frames = [frame(c, small_frame(h.rng)) for c in range(h.channels)]
    got = await h.period(configs, beats, frames)
    for s, g in zip(frames, got):
        assert g["data"] == s["data"], f"channel {s['channel']} suppressed after release"

    # Suppress again, then a quiet declared near end inside the hangover
    beats = [beat(c, far=FAR_LOUD) for c in range(h.channels)]
    frames = [frame(c, small_frame(h.rng)) for c in range(h.channels)]
    got = await h.period(configs, beats, frames)
    assert all(suppressed(s, g) for s, g in zip(frames, got))
    beats = [beat(c, far=FAR_LOUD, near=True) for c in range(h.channels)]
    frames = [frame(c, small_frame(h.rng)) for c in range(h.channels)]
    got = await h.period(configs, beats, frames)
    for s, g in zip(frames, got):
        assert suppressed(s, g), f"channel {s['channel']} released in the hangover"
    for c in range(h.channels):
        assert stats_of(h, c, STAT_NEAR_CLIPPED) == [1], f"channel {c} clipped count"


@cocotb.test()
async def comfort_noise_level(dut):
    """After 1 s of background noise the comfort noise power is within 2 dB
    of the send-in noise power; silence with CNG clear or not built."""
    h = Harness(dut, cocotb.RANDOM_SEED + 4)
    await h.start()
    rng_np = np.random.default_rng(cocotb.RANDOM_SEED)
    channels = h.channels
    rms = [60.0 * (3 ** (c % 4)) for c in range(channels)]
    configs = [cfg_word(cng=int(c % 4 != 3)) for c in range(channels)]
    quiet_frames = 1000
    talk_frames = 100
    noise = [band_noise(rng_np, 8 * (quiet_frames + talk_frames), rms[c]) for c in range(channels)]

    # Background noise only
    for n in range(quiet_frames):
        beats, frames = [], []
        for c in range(channels):
            z = noise[c][8 * n:8 * n + 8]
            beats.append(beat(c, far=0, z=level(z)))
            frames.append(frame(c, z))
        await h.period(configs, beats, frames)
        if n % 250 == 0:
            dut._log.info("quiet frame %d", n)

    # Far-end single talk on a converged channel: e carries the noise
    out = {c: [] for c in range(channels)}
    sin = {c: [] for c in range(channels)}
    for n in range(quiet_frames, quiet_frames + talk_frames):
        beats, frames = [], []
        for c in range(channels):
            z = noise[c][8 * n:8 * n + 8]
            beats.append(beat(c, far=FAR_LOUD * 4, z=level(z)))
            frames.append(frame(c, z))
        got = await h.period(configs, beats, frames)
        for s, g in zip(frames, got):
            c = s["channel"]
            if n >= quiet_frames + ATTACK_RESET:
                out[c].extend(g["data"])
                sin[c].extend(s["data"])

    for c in range(channels):
        p_out = float(np.mean(np.square(np.array(out[c], dtype=float))))
        p_in = float(np.mean(np.square(np.array(sin[c], dtype=float))))
        if c % 4 == 3 or not h.cng_built:
            assert p_out == 0.0, f"channel {c}: comfort noise with CNG off"
            continue
        ratio = 10 * math.log10(p_out / p_in)
        dut._log.info("channel %d noise rms %.0f: comfort noise %.2f dB", c, rms[c], ratio)
        assert abs(ratio) <= 2.0, f"channel {c}: comfort noise {ratio:.2f} dB off"
        noise_reports = stats_of(h, c, STAT_NOISE)
        mean_level = float(np.mean(np.abs(noise[c][:8 * quiet_frames]))) * 8
        assert noise_reports and 0.5 * mean_level < noise_reports[-1] < 1.2 * mean_level, \
            f"channel {c}: ST_NOISE {noise_reports[-1:]} for a mean level {mean_level:.0f}"


@cocotb.test()
async def throughput(dut):
    """Back-to-back frames with every output ready: one frame every two cycles."""
    h = Harness(dut, cocotb.RANDOM_SEED + 5)
    await h.start()
    configs = [cfg_word(attack=0)] * h.channels
    beats = [beat(c, far=FAR_LOUD * (c % 2), near=(c % 3 == 0)) for c in range(h.channels)]
    frames = [frame(c, small_frame(h.rng)) for c in range(h.channels)] * 8
    h.accept_cycles.clear()
    await h.period(configs, beats, frames)
    gaps = [b - a for a, b in zip(h.accept_cycles, h.accept_cycles[1:])]
    assert max(gaps) <= 2, f"frame spacing up to {max(gaps)} cycles"
    assert len(h.received) == len(frames)


@cocotb.test()
async def writes_meet_frames(dut):
    """Apply and detector beats during the frame stream: nothing is lost,
    duplicated or reordered, and a new call restarts the channel."""
    h = Harness(dut, cocotb.RANDOM_SEED + 6)
    await h.start()
    h.cf_ready_prob = 0.5
    h.stat_ready_prob = 0.4
    configs = [cfg_word(attack=0, release=0)] * h.channels
    beats = [beat(c, far=FAR_LOUD) for c in range(h.channels)]
    await h.period(configs, beats, [frame(c, small_frame(h.rng)) for c in range(h.channels)])
    for _ in range(30):
        frames = [frame(c, small_frame(h.rng)) for c in range(h.channels)]
        h.frames.extend(frames)
        for _ in range(h.rng.randint(0, 12)):
            await RisingEdge(dut.clk)
        for c in range(h.channels):
            h.applies.append({"channel": c, "cfg": configs[c],
                              "new_call": h.rng.random() < 0.3})
        h.beats.extend(beat(c, far=FAR_LOUD) for c in range(h.channels))
        await h.wait_idle()
    assert len(h.received) == len(h.sent)


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset in mid-traffic, a frame offered in the first cycle after reset,
    then normal operation."""
    h = Harness(dut, cocotb.RANDOM_SEED + 7)
    await h.start()
    h.cf_ready_prob = 0.3
    configs = [cfg_word(attack=0)] * h.channels
    beats = [beat(c, far=FAR_LOUD) for c in range(h.channels)]
    h.frames.extend(frame(c, small_frame(h.rng)) for c in range(h.channels))
    for _ in range(7):
        await RisingEdge(dut.clk)
    await h.reset()

    # A frame at once, before the initialization stream
    h.frames.append(frame(0, small_frame(h.rng)))
    await h.wait_idle()
    assert len(h.received) == 1 and h.received[0]["channel"] == 0

    h.sent.clear()
    h.received.clear()
    h.stats.clear()
    await h.initialize()
    h.cf_ready_prob = 1.0
    got = []
    for _ in range(3):
        frames = [frame(c, small_frame(h.rng)) for c in range(h.channels)]
        got = await h.period(configs, beats, frames)
    assert all(suppressed(s, g) for s, g in zip(frames, got))
    for c in range(h.channels):
        assert stats_of(h, c, STAT_STATE) == [STATE_SUPPRESS], f"channel {c} STATE updates"


@cocotb.test()
async def random_traffic(dut):
    """Random settings, levels and backpressure on fixed seeds."""
    h = Harness(dut, cocotb.RANDOM_SEED + 8)
    await h.start()
    h.cf_ready_prob = 0.7
    h.stat_ready_prob = 0.6
    h.valid_prob = 0.8
    configs = [cfg_word(nlp=1, cng=0)] * h.channels
    for p in range(60):
        configs = [cfg_word(nlp=int(h.rng.random() < 0.8), cng=0,
                            margin=h.rng.choice([0, 16, 64, 255]),
                            attack=h.rng.randint(0, 3), release=h.rng.randint(0, 4))
                   if h.rng.random() < 0.2 else configs[c] for c in range(h.channels)]
        beats, frames = [], []
        for c in range(h.channels):
            beats.append(beat(c, far=h.rng.choice([0, 300, 600, FAR_LOUD]),
                              z=h.rng.randint(0, 5000), near=h.rng.random() < 0.2,
                              tone=h.rng.random() < 0.05))
            data = loud_frame(h.rng) if h.rng.random() < 0.2 else small_frame(h.rng)
            frames.append(frame(c, data, bypass=h.rng.random() < 0.1, mute=h.rng.random() < 0.1))
        new_call = {c for c in range(h.channels) if h.rng.random() < 0.05}
        got = await h.period(configs, beats, frames, new_call)
        for s, g, b in zip(frames, got, beats):
            c = s["channel"]
            nlp = (configs[c] >> CFG_NLP) & 1
            if suppressed(s, g):
                assert g["data"] == [0] * SAMPLES, f"channel {c}: CNG clear but not silent"
                assert nlp and not s["bypass"] and not s["mute"] and not b["tone"], \
                    f"channel {c}: suppressed a frame the NLP must not touch"
            assert g["bypass"] == int(s["bypass"] or (b["tone"] and not s["mute"])), \
                f"channel {c}: bypass"
    clipped = [i for _, i, _ in h.stats if i == STAT_NEAR_CLIPPED]
    dut._log.info("%d near-end frames clipped in the hangover", len(clipped))


@cocotb.test()
async def stall_at_stream_end(dut):
    """Send-out stalled across the end of the frame stream with the last
    frame still in the input register: nlp_done waits for it, and the next
    COMMIT cannot reach a waiting frame."""
    h = Harness(dut, cocotb.RANDOM_SEED + 9)
    await h.start()
    h.valid_prob = 0.8
    h.stat_ready_prob = 0.7
    suppress = [cfg_word(attack=0)] * h.channels
    passing = [cfg_word(nlp=0)] * h.channels

    # All channels, then one and two, with the next COMMIT right after done
    for active in (range(h.channels), range(1), range(2)):
        active = list(active)
        configs = [suppress[c] if c in active else None for c in range(h.channels)]
        beats = [beat(c, far=FAR_LOUD) for c in active]
        frames = [frame(c, small_frame(h.rng)) for c in active]
        got = await h.period_done(configs, beats, frames, stall_last=min(5, len(active)),
                                  hold=300)
        assert [g["channel"] for g in got] == active
        for s, g in zip(frames, got):
            assert suppressed(s, g), f"channel {s['channel']}: stalled frame not suppressed"

        # New call, NLP clear and the far end silent: passes unchanged
        configs = [passing[c] if c in active else None for c in range(h.channels)]
        beats = [beat(c) for c in active]
        frames = [frame(c, small_frame(h.rng)) for c in active]
        got = await h.period_done(configs, beats, frames, new_call=set(active),
                                  stall_last=1, hold=50)
        for s, g in zip(frames, got):
            assert g["data"] == s["data"], f"channel {s['channel']}: NLP clear but changed"
        for _ in range(50):
            await RisingEdge(dut.clk)
        for c in active:
            states = [v & STATE_SUPPRESS for v in stats_of(h, c, STAT_STATE)]
            assert states[-1:] == [0], f"channel {c}: STATE after the new call {states}"

    assert len(h.done_seen) == len(h.done_driven) == 6


@cocotb.test()
async def state_order_across_periods(dut):
    """One or two channels with ATTACK 1 and a stall at every stream end:
    each frame reads the state its predecessor wrote, so the second frame
    of a channel is the first suppressed one."""
    h = Harness(dut, cocotb.RANDOM_SEED + 10)
    await h.start()
    for active in (range(1), range(2)):
        active = list(active)
        configs = [cfg_word(attack=1) if c in active else None for c in range(h.channels)]
        history = {c: [] for c in active}
        for n in range(4):
            beats = [beat(c, far=FAR_LOUD) for c in active]
            frames = [frame(c, small_frame(h.rng)) for c in active]
            got = await h.period_done(configs, beats, frames,
                                      new_call=set(active) if n == 0 else (),
                                      stall_last=len(active), hold=20 + 10 * n)
            for s, g in zip(frames, got):
                history[s["channel"]].append(suppressed(s, g))
        for c in active:
            assert history[c] == [False, True, True, True], f"channel {c}: {history[c]}"


@cocotb.test()
async def done_without_frames(dut):
    """A period with no enabled channel: nlp_done follows fg_done at once,
    exactly once, and a frame stream under random backpressure still ends
    with exactly one nlp_done per fg_done."""
    h = Harness(dut, cocotb.RANDOM_SEED + 11)
    await h.start()
    for _ in range(3):
        await h.period_done([None] * h.channels, [], [])
        assert h.done_seen[-1] - h.done_driven[-1] <= 2, "nlp_done late on an empty period"
    h.cf_ready_prob = 0.4
    h.stat_ready_prob = 0.5
    h.valid_prob = 0.7
    configs = [cfg_word(attack=0)] * h.channels
    for _ in range(10):
        beats = [beat(c, far=FAR_LOUD) for c in range(h.channels)]
        frames = [frame(c, small_frame(h.rng)) for c in range(h.channels)]
        got = await h.period_done(configs, beats, frames)
        assert len(got) == h.channels
    for _ in range(50):
        await RisingEdge(dut.clk)
    assert len(h.done_seen) == len(h.done_driven) == 13
    assert not h.done_errors, h.done_errors[0]


@cocotb.test()
async def line_noise_on_receive_in(dut):
    """Receive-in line noise at -48 dBm0 keeps the far end active, and the
    comfort noise still reaches the -60 dBm0 send-in noise after 1 s."""
    h = Harness(dut, cocotb.RANDOM_SEED + 5)
    await h.start()
    rng_np = np.random.default_rng(cocotb.RANDOM_SEED + 5)
    channels = h.channels
    configs = [cfg_word(cng=int(c % 4 != 3), tail=1 + c % 4) for c in range(channels)]
    quiet_frames = 1000
    measure_frames = 200
    total = quiet_frames + measure_frames
    far_window = 128
    receive = [np.round(rng_np.normal(0, rms_dbm0(-48), 8 * total)).astype(int)
               for _ in range(channels)]
    send = [band_noise(rng_np, 8 * total, rms_dbm0(-60)) for _ in range(channels)]
    x_levels = [[level(receive[c][8 * n:8 * n + 8]) for n in range(total)]
                for c in range(channels)]

    # The far-end reference of the detector is a peak over about 128 frames
    out = {c: [] for c in range(channels)}
    sin = {c: [] for c in range(channels)}
    far_frames = 0
    for n in range(total):
        beats, frames = [], []
        for c in range(channels):
            z = send[c][8 * n:8 * n + 8]
            far = max(x_levels[c][max(0, n - far_window):n + 1])
            far_frames += far >= 512
            beats.append(beat(c, far=far, x=x_levels[c][n], z=level(z)))
            frames.append(frame(c, z))
        got = await h.period(configs, beats, frames)
        # Frames louder than the margin allows pass, the others carry comfort noise
        if n >= quiet_frames:
            for s, g in zip(frames, got):
                if suppressed(s, g):
                    out[s["channel"]].extend(g["data"])
                sin[s["channel"]].extend(s["data"])
        if n % 250 == 0:
            dut._log.info("frame %d", n)
    assert far_frames > 0.95 * total * channels, "receive-in noise did not keep the far end active"

    for c in range(channels):
        assert len(out[c]) > 0.5 * len(sin[c]), \
            f"channel {c}: {len(out[c]) // SAMPLES} of {measure_frames} frames suppressed"
        p_out = float(np.mean(np.square(np.array(out[c], dtype=float))))
        p_in = float(np.mean(np.square(np.array(sin[c], dtype=float))))
        if c % 4 == 3 or not h.cng_built:
            assert p_out == 0.0, f"channel {c}: comfort noise with CNG off"
            continue
        ratio = 10 * math.log10(p_out / p_in)
        dut._log.info("channel %d: comfort noise %.2f dB against send-in noise", c, ratio)
        assert abs(ratio) <= 2.0, f"channel {c}: comfort noise {ratio:.2f} dB off"


@cocotb.test()
async def hold_after_far_end(dut):
    """Near-end speech that starts as the far end stops is suppressed for
    exactly one tail plus RELEASE frames, while the detector's far-end
    reference stays high."""
    h = Harness(dut, cocotb.RANDOM_SEED + 6)
    await h.start()
    channels = h.channels
    tails = [(1, 2, 4, 16)[c % 4] for c in range(channels)]
    releases = [(32, 8, 0, 32)[(c // 4) % 4] for c in range(channels)]
    configs = [cfg_word(attack=0, release=releases[c], tail=tails[c]) for c in range(channels)]
    talk_frames = 40
    near_frames = 180

    # Far-end talk with a residual far below it
    for _ in range(talk_frames):
        beats = [beat(c, far=FAR_LOUD) for c in range(channels)]
        frames = [frame(c, small_frame(h.rng)) for c in range(channels)]
        got = await h.period(configs, beats, frames)
        assert all(suppressed(s, g) for s, g in zip(frames, got))

    # Far end silent, its reference still high, near end not declared
    history = {c: [] for c in range(channels)}
    for _ in range(near_frames):
        beats = [beat(c, far=FAR_LOUD, x=0) for c in range(channels)]
        frames = [frame(c, [h.rng.choice([-1, 1]) * h.rng.randint(200, 500)
                            for _ in range(SAMPLES)]) for c in range(channels)]
        got = await h.period(configs, beats, frames)
        for s, g in zip(frames, got):
            history[s["channel"]].append(suppressed(s, g))
    for c in range(channels):
        bound = 8 * tails[c] + releases[c]
        want = [n < bound for n in range(near_frames)]
        assert history[c] == want, \
            f"channel {c} tail {tails[c]} release {releases[c]}: " \
            f"{sum(history[c])} frames suppressed, {bound} expected"


@cocotb.test()
async def residual_echo_leaves_noise(dut):
    """Residual echo of far-end speech, 20 dB above the send-in noise, leaves
    the estimate and the comfort noise at the noise level."""
    h = Harness(dut, cocotb.RANDOM_SEED + 7)
    await h.start()
    rng_np = np.random.default_rng(cocotb.RANDOM_SEED + 7)
    channels = h.channels
    configs = [cfg_word(tail=1 + c % 4) for c in range(channels)]
    quiet_frames = 200
    talk_frames = 320
    total = quiet_frames + talk_frames
    noise = [band_noise(rng_np, 8 * total, rms_dbm0(-60)) for _ in range(channels)]
    residual = [band_noise(rng_np, 8 * total, rms_dbm0(-40)) for _ in range(channels)]

    # Syllables of 120 frames with pauses of 40, echo residual only in syllables
    out = {c: [] for c in range(channels)}
    for n in range(total):
        talking = n >= quiet_frames and (n - quiet_frames) % 160 < 120
        beats, frames = [], []
        for c in range(channels):
            e = noise[c][8 * n:8 * n + 8]
            if talking:
                e = np.clip(e + residual[c][8 * n:8 * n + 8], -32768, 32767)
            beats.append(beat(c, far=FAR_LOUD if n >= quiet_frames else 0,
                              x=FAR_LOUD if talking else 0, z=level(e)))
            frames.append(frame(c, e))
        got = await h.period(configs, beats, frames)
        if n >= quiet_frames:
            for s, g in zip(frames, got):
                if suppressed(s, g):
                    out[s["channel"]].extend(g["data"])

    for c in range(channels):
        assert len(out[c]) > 0.5 * SAMPLES * talk_frames, f"channel {c}: too few suppressed"
        if not h.cng_built:
            continue
        p_out = float(np.mean(np.square(np.array(out[c], dtype=float))))
        p_in = float(np.mean(np.square(noise[c][8 * quiet_frames:].astype(float))))
        ratio = 10 * math.log10(p_out / p_in)
        dut._log.info("channel %d: comfort noise %.2f dB against send-in noise", c, ratio)
        assert abs(ratio) <= 2.0, f"channel {c}: comfort noise {ratio:.2f} dB off"
