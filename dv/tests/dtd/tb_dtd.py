# =============================================================================
# tb_dtd.py
# Detector cocotb tests on frame-level stimulus
# =============================================================================

import math
import os
import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from slecmodel.detector import NearEndDetector  # noqa: E402

CFG_W = 158
NEAR_MARGIN_LSB = 87
NEAR_HOLD_LSB = 95
PATH_MARGIN_LSB = 103
NEAR_GATE_BIT = 111

STAT_STATE = 0
STAT_NEAR_FRAMES = 6
LEVEL_MAX = (1 << 19) - 1
LATENCY = 8
FIFO_DEPTH = 4

DEFAULTS = {"near_margin": 12, "near_hold": 32, "path_margin": 24}
STAT_IDS = {"detect_state": STAT_STATE, "near_frames": STAT_NEAR_FRAMES}
CSR_TURN = 12


def db(value):
    return 10.0 ** (value / 20.0)


def level(value):
    return max(0, min(LEVEL_MAX, int(round(value))))


# -----------------------------------------------------------------------------
# Speech-like frame levels
# -----------------------------------------------------------------------------
class Talker:
    """Frame levels of syllabic bursts with a per-frame spread of 3 dB."""

    def __init__(self, rng, base, steady=False):
        self.rng = rng
        self.base = base
        self.steady = steady
        self.left = 0
        self.on = True

    def next(self):
        if not self.steady:
            if self.left == 0:
                self.on = not self.on
                self.left = self.rng.randint(15, 40) if self.on else self.rng.randint(5, 20)
            self.left -= 1
            if not self.on:
                return self.base * 0.003
        return self.base * db(self.rng.gauss(0.0, 3.0))


class Channel:
    """Echo path, near end and error levels of one channel."""

    def __init__(self, rng, erl=15.0, delay=20, far=24000.0):
        self.rng = rng
        self.far = Talker(rng, far)
        self.history = [0.0] * 200
        self.erl = erl
        self.delay = delay
        self.near = None
        self.fg_erle = 30.0
        self.bg_erle = 32.0
        self.change_frame = None
        self.frame = 0
        self.slot = True

    def step(self):
        x = self.far.next()
        self.history = [x] + self.history[:-1]
        echo = self.history[self.delay] * db(-self.erl)
        near = self.near.next() if self.near else 0.0
        z = echo + near
        if self.change_frame is not None:
            age = self.frame - self.change_frame
            ef = echo * db(-3.0) + near
            eb = echo * max(db(-self.bg_erle), math.exp(-age / 10.0)) + near
        else:
            ef = echo * db(-self.fg_erle) + near
            eb = echo * db(-self.bg_erle) + near * 1.2
        self.frame += 1
        return level(x), level(z), level(ef), level(eb)


# -----------------------------------------------------------------------------
# Environment
# -----------------------------------------------------------------------------
class Env:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.channels = int(os.environ["DTD_CHANNELS"])
        self.cls_ready_rate = 1.0
        self.stat_ready_rate = 1.0
        self.cls_hold_low = False
        self.stat_hold_low = False
        self.stat_turn = 0
        self.clock = 0
        self.period = 0
        self.beats_sent = []
        self.frames = {c: [] for c in range(self.channels)}
        self.cls_seen = []
        self.stats = []
        self.cfg = [dict(DEFAULTS) for _ in range(self.channels)]
        self.model = NearEndDetector(self.channels)
        self.model_frames = {c: [] for c in range(self.channels)}
        self.model_stats = []
        self.model_pushed = []

    def idle_inputs(self):
        dut = self.dut
        for name in ("init_valid", "apply_valid", "apply_new_call", "apply_tail_change",
                     "tone_fst_valid", "tone_fst_disabled", "fg_fst_valid", "bg_fst_valid"):
            getattr(dut, name).value = 0

    async def cycle(self, **drive):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.idle_inputs()
        for name, value in drive.items():
            getattr(dut, name).value = value
        self.clock += 1
        cls_ready = 0 if self.cls_hold_low else int(self.rng.random() < self.cls_ready_rate)
        if self.stat_hold_low:
            stat_ready = 0
        elif self.stat_turn:
            stat_ready = int(self.clock % self.stat_turn == 0)
        else:
            stat_ready = int(self.rng.random() < self.stat_ready_rate)
        dut.cls_ready.value = cls_ready
        dut.stat_ready.value = stat_ready

        # Outputs in the ordinary cycle after the entry edge are abandoned,
        # and the unit is idle in the later reset cycles.
        if not int(dut.rst_n.value):
            return
        if int(dut.dtd_fst_valid.value):
            channel = int(dut.dtd_fst_channel.value)
            self.frames[channel].append({
                "period": self.period,
                "x": int(dut.dtd_fst_x_level.value),
                "z": int(dut.dtd_fst_z_level.value),
                "tone": int(dut.dtd_fst_tone_disabled.value),
                "far": int(dut.dtd_fst_far_level.value),
                "near": int(dut.dtd_fst_near_end.value),
                "path": int(dut.dtd_fst_path_change.value),
            })
        if int(dut.cls_valid.value) and cls_ready:
            self.cls_seen.append((self.period, int(dut.cls_channel.value),
                                  int(dut.cls_urgent.value), int(dut.cls_active.value)))
        if int(dut.stat_valid.value) and stat_ready:
            self.stats.append((self.period, int(dut.stat_channel.value), int(dut.stat_id.value),
                               int(dut.stat_value.value)))

    async def reset(self, cycles=4):
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await self.cycle()
        self.dut.rst_n.value = 1
        for channel in range(self.channels):
            await self.cycle(init_valid=1, init_index=channel)
        await self.cycle()

    def encode(self, channel):
        word = self.rng.getrandbits(CFG_W)
        cfg = self.cfg[channel]
        for lsb, value in ((NEAR_MARGIN_LSB, cfg["near_margin"]), (NEAR_HOLD_LSB, cfg["near_hold"]),
                           (PATH_MARGIN_LSB, cfg["path_margin"])):
            word = (word & ~(0xFF << lsb)) | (value << lsb)
        return word

    def register(self, channel):
        cfg = self.cfg[channel]
        return cfg["near_margin"] | (cfg["near_hold"] << 8) | (cfg["path_margin"] << 16)

    async def apply_pass(self, new_call=(), tail_change=()):
        for channel in range(self.channels):
            self.model.apply(channel, self.register(channel), channel in new_call,
                             channel in tail_change)
            await self.cycle(apply_valid=1, apply_channel=channel, apply_cfg=self.encode(channel),
                             apply_new_call=int(channel in new_call),
                             apply_tail_change=int(channel in tail_change))
        for _ in range(3):
            await self.cycle()

    async def frame_pass(self, beats, gap_rate=0.0):
        self.model.start_pass()
        for channel, x, z in sorted(beats):
            beat, pushed = self.model.beat(channel, x, z)
            if pushed:
                self.model_pushed.append((self.period, channel))
            self.model_frames[channel].append((beat.far_level, int(beat.near_end),
                                               int(beat.path_change)))
            while self.rng.random() < gap_rate:
                await self.cycle()
            await self.cycle(tone_fst_valid=1, tone_fst_channel=channel, tone_fst_x_level=x,
                             tone_fst_z_level=z, tone_fst_disabled=int(self.rng.random() < 0.05))
        for _ in range(LATENCY + 4):
            await self.cycle()

    async def process(self, ef_levels, eb_levels, spacing=1):
        strobes = []
        for channel in sorted(ef_levels):
            strobes.append(channel)
        bg = sorted(eb_levels)
        index = 0
        for channel in strobes:
            drive = {"fg_fst_valid": 1, "fg_fst_channel": channel, "fg_fst_level": ef_levels[channel]}
            for update in self.model.foreground_level(channel, ef_levels[channel]):
                self.model_stats.append((update.channel, STAT_IDS[update.kind], update.value))
            if index < len(bg):
                self.model.background_level(bg[index], eb_levels[bg[index]])
                drive.update(bg_fst_valid=1, bg_fst_channel=bg[index],
                             bg_fst_level=eb_levels[bg[index]])
                index += 1
            await self.cycle(**drive)
            for _ in range(spacing - 1):
                await self.cycle()
        while index < len(bg):
            self.model.background_level(bg[index], eb_levels[bg[index]])
            await self.cycle(bg_fst_valid=1, bg_fst_channel=bg[index], bg_fst_level=eb_levels[bg[index]])
            index += 1
        for _ in range(4):
            await self.cycle()

    async def period_run(self, models, enabled=None, new_call=(), spacing=1, gap_rate=0.0,
                         cls_in_process=False):
        """One period: apply pass, frame pass, PROCESS strobes. With
        cls_in_process, class updates are taken only from PROCESS on, as
        slec_sched takes them."""
        enabled = range(self.channels) if enabled is None else enabled
        if cls_in_process:
            self.cls_hold_low = True
        await self.apply_pass(new_call=new_call)
        beats, ef, eb = [], {}, {}
        for channel in enabled:
            x, z, e_f, e_b = models[channel].step()
            beats.append((channel, x, z))
            ef[channel] = e_f
            if models[channel].slot:
                eb[channel] = e_b
        await self.frame_pass(beats, gap_rate=gap_rate)
        if cls_in_process:
            self.cls_hold_low = False
        await self.process(ef, eb, spacing=spacing)
        await self.settle()
        self.period += 1

    async def settle(self, limit=None):
        """Idle until the statistics stream has been quiet for four cycles,
        as the rest of a real period would. Returns the cycles taken."""
        limit = limit or 200 * self.channels + 200
        quiet, cycles = 0, 0
        while quiet < 4:
            await self.cycle()
            cycles += 1
            quiet = 0 if int(self.dut.stat_valid.value) else quiet + 1
            assert cycles < limit, f"statistics still flowing after {cycles} cycles"
        return cycles - 4

    def check_model(self):
        """Beats and the statistics stream against the reference model."""
        for channel in range(self.channels):
            seen = [(f["far"], f["near"], f["path"]) for f in self.frames[channel]]
            assert seen == self.model_frames[channel], f"channel {channel}: beats differ from the model"
        seen = [(c, i, v) for (_, c, i, v) in self.stats]
        for index, (got, want) in enumerate(zip(seen, self.model_stats)):
            assert got == want, f"update {index}: seen {got}, expected {want}"
        assert len(seen) == len(self.model_stats), (
            f"{len(seen)} statistics updates, expected {len(self.model_stats)}")

    async def drain(self, cycles=200):
        saved = (self.cls_ready_rate, self.stat_ready_rate, self.cls_hold_low, self.stat_hold_low,
                 self.stat_turn)
        self.cls_ready_rate, self.stat_ready_rate, self.cls_hold_low = 1.0, 1.0, False
        self.stat_hold_low, self.stat_turn = False, 0
        for _ in range(cycles):
            await self.cycle()
        (self.cls_ready_rate, self.stat_ready_rate, self.cls_hold_low, self.stat_hold_low,
         self.stat_turn) = saved


async def start(dut, seed=1):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    env = Env(dut, seed)
    env.idle_inputs()
    dut.cls_ready.value = 1
    dut.stat_ready.value = 1
    await env.reset()
    return env


def near_runs(frames):
    return [f["near"] for f in frames]


# -----------------------------------------------------------------------------
# Near-end onset within two frames and release after NEAR_HOLD
# -----------------------------------------------------------------------------
@cocotb.test()
async def onset_and_release(dut):
    env = await start(dut, seed=11)
    hold = 10
    models = []
    for channel in range(env.channels):
        env.cfg[channel]["near_hold"] = hold
        models.append(Channel(env.rng, erl=15.0 + 5.0 * (channel % 2), delay=5 + 10 * channel))
    onset, stop = 300, 360
    for frame in range(420):
        if frame == onset:
            for model in models:
                model.near = Talker(env.rng, model.far.base, steady=True)
        if frame == stop:
            for model in models:
                model.near = None
        await env.period_run(models)
    env.check_model()
    for channel in range(env.channels):
        near = near_runs(env.frames[channel])
        first = next(i for i in range(onset, len(near)) if near[i])
        assert first - onset <= 2, f"channel {channel}: onset at frame {first}, speech from {onset}"
        assert all(near[onset + 2:stop]), f"channel {channel}: near end dropped during speech"
        assert all(near[stop:stop + hold]), f"channel {channel}: released before NEAR_HOLD"
        assert not any(near[stop + hold:stop + hold + 40]), f"channel {channel}: not released"


# -----------------------------------------------------------------------------
# Echo alone at the measured ERL is never near-end speech
# -----------------------------------------------------------------------------
@cocotb.test()
async def echo_alone(dut):
    env = await start(dut, seed=12)
    erls = [6.0, 8.0, 10.0, 12.0, 15.0, 18.0, 20.0, 25.0]
    models = [Channel(env.rng, erl=erls[c % len(erls)], delay=env.rng.randint(0, 100))
              for c in range(env.channels)]
    for _ in range(1500):
        await env.period_run(models)
    env.check_model()
    for channel in range(env.channels):
        count = sum(near_runs(env.frames[channel]))
        assert count == 0, (f"channel {channel}: {count} near-end frames on echo alone at "
                            f"ERL {models[channel].erl} dB, delay {models[channel].delay}")
        assert not any(f["path"] for f in env.frames[channel])


# -----------------------------------------------------------------------------
# A path change on a converged channel is declared once within 100 frames
# -----------------------------------------------------------------------------
@cocotb.test()
async def path_change(dut):
    env = await start(dut, seed=13)
    models = [Channel(env.rng, erl=15.0, delay=10 + 5 * c) for c in range(env.channels)]
    change = 400
    for frame in range(change + 150):
        if frame == change:
            for model in models:
                model.erl = 12.0
                model.delay += 7
                model.change_frame = model.frame
        await env.period_run(models)
    await env.drain()
    env.check_model()
    for channel in range(env.channels):
        paths = [i for i, f in enumerate(env.frames[channel]) if f["path"]]
        assert len(paths) == 1, f"channel {channel}: path changes at {paths}"
        assert change <= paths[0] < change + 100, f"channel {channel}: declared at {paths[0]}"
        classes = [entry for entry in env.cls_seen if entry[1] == channel]
        assert len(classes) == 1 and classes[0][2] == 1, f"channel {channel}: class {classes}"

        # A change to an echo louder by about NEAR_MARGIN may be declared near
        # end until the background has learnt it, so only the path-change bit
        # is required here. The model check above covers the near-end frames.
        states = [v for (_, c, i, v) in env.stats if c == channel and i == STAT_STATE]
        assert any(v & 0x80 for v in states), f"channel {channel}: STATE updates {states}"


# -----------------------------------------------------------------------------
# Double talk at any level never reads as a path change
# -----------------------------------------------------------------------------
@cocotb.test()
async def double_talk(dut):
    env = await start(dut, seed=14)
    models = [Channel(env.rng, erl=6.0 + 2.0 * c, delay=env.rng.randint(0, 100))
              for c in range(env.channels)]
    for frame in range(1600):
        if frame >= 300 and frame % 200 == 0:
            for model in models:
                rel = env.rng.choice([0.0, -6.0, -10.0, -20.0, -30.0])
                model.near = Talker(env.rng, model.far.base * db(rel))
        if frame >= 300 and frame % 200 == 150:
            for model in models:
                model.near = None
        await env.period_run(models)
    env.check_model()
    for channel in range(env.channels):
        paths = [i for i, f in enumerate(env.frames[channel]) if f["path"]]
        assert not paths, f"channel {channel}: path change in double talk at {paths}"


# -----------------------------------------------------------------------------
# A new call or a tail change restarts the detector
# -----------------------------------------------------------------------------
@cocotb.test()
async def new_call_reset(dut):
    env = await start(dut, seed=15)
    models = [Channel(env.rng, erl=15.0, delay=5) for _ in range(env.channels)]
    for model in models:
        model.near = Talker(env.rng, model.far.base, steady=True)
    for _ in range(100):
        await env.period_run(models)
    for model in models:
        model.near = None
        model.far = Talker(env.rng, 100.0, steady=True)
        model.history = [0.0] * len(model.history)
    restart = env.period
    await env.period_run(models, new_call=(0, 1, 2), )
    for channel in range(env.channels):
        frame = env.frames[channel][restart]
        if channel < 3:
            assert frame["far"] == frame["x"], f"channel {channel}: far level kept over a new call"
            assert frame["near"] == 0, f"channel {channel}: hold kept over a new call"
        else:
            assert frame["far"] > frame["x"], f"channel {channel}: far level lost"
            assert frame["near"] == 1, f"channel {channel}: hold lost"
    await env.drain()
    env.check_model()
    for channel in range(env.channels):
        states = [v for (_, c, i, v) in env.stats if c == channel and i == STAT_STATE]
        expected = [0x40, 0x00] if channel < 3 else [0x40]
        assert states == expected, f"channel {channel}: STATE updates {states}"


# -----------------------------------------------------------------------------
# Class updates beyond the FIFO are retried at the next beat
# -----------------------------------------------------------------------------
async def shared_path_change(dut):
    """Every channel on one path, whose echo changes at frame 300."""
    env = await start(dut, seed=16)
    env.rng.seed(16)
    models = [Channel(random.Random(99), erl=15.0, delay=10) for _ in range(env.channels)]
    return env, models, 300


def louder_echo(models, frame, change):
    if frame == change:
        for model in models:
            model.erl = 12.0
            model.change_frame = model.frame


@cocotb.test()
async def class_retry(dut):
    env, models, change = await shared_path_change(dut)
    for frame in range(change + 100):
        louder_echo(models, frame, change)
        declared = any(f["path"] for c in range(env.channels) for f in env.frames[c])
        env.cls_hold_low = declared and frame < change + 60
        await env.period_run(models)
    await env.drain()
    env.check_model()
    frames = [next(i for i, f in enumerate(env.frames[c]) if f["path"]) for c in range(env.channels)]
    assert len(set(frames)) == 1, f"declarations not in one frame: {frames}"
    channels = [entry[1] for entry in env.cls_seen]
    assert sorted(channels) == list(range(env.channels)), f"class updates {channels}"
    assert channels[:FIFO_DEPTH] == list(range(FIFO_DEPTH)), f"first updates {channels}"
    assert channels == sorted(channels), f"class updates out of channel order {channels}"


# -----------------------------------------------------------------------------
# A fifth declaration of one COMMIT is passed in the next one
# -----------------------------------------------------------------------------
@cocotb.test()
async def class_retry_next_period(dut):
    env, models, change = await shared_path_change(dut)
    for frame in range(change + 100):
        louder_echo(models, frame, change)
        await env.period_run(models, cls_in_process=True)
    await env.drain()
    env.check_model()

    # Every channel declares in one frame, four updates leave in its PROCESS
    # and the rest in the next
    frames = [next(i for i, f in enumerate(env.frames[c]) if f["path"]) for c in range(env.channels)]
    assert len(set(frames)) == 1, f"declarations not in one frame: {frames}"
    declared = env.frames[0][frames[0]]["period"]
    expected = [(declared if c < FIFO_DEPTH else declared + 1, c) for c in range(env.channels)]
    seen = [(period, channel) for period, channel, _, _ in env.cls_seen]
    assert seen == expected, f"class updates {seen}, expected {expected}"
    assert seen == env.model_pushed, f"class updates {seen}, model {env.model_pushed}"


# -----------------------------------------------------------------------------
# Records held back by the csr are delivered whole and in strobe order
# -----------------------------------------------------------------------------
@cocotb.test()
async def stat_backpressure(dut):
    env = await start(dut, seed=17)
    models = [Channel(env.rng, erl=15.0, delay=5 * c) for c in range(env.channels)]
    drains, held = [], []
    for frame in range(400):
        if frame % 100 == 50:
            for model in models:
                model.near = Talker(env.rng, model.far.base * db(env.rng.choice([0.0, 3.0])),
                                    steady=env.rng.random() < 0.5)
        if frame % 100 == 90:
            for model in models:
                model.near = None

        # Every third period the csr takes nothing through PROCESS and long after
        # it, then only one update in each of its turns
        if frame % 3 == 0:
            env.stat_hold_low = True
            await env.apply_pass()
            beats, ef, eb = [], {}, {}
            for channel in range(env.channels):
                x, z, e_f, e_b = models[channel].step()
                beats.append((channel, x, z))
                ef[channel], eb[channel] = e_f, e_b
            await env.frame_pass(beats)
            await env.process(ef, eb)
            for _ in range(4 * env.channels + 50):
                await env.cycle()
            env.stat_hold_low = False
            env.stat_turn = CSR_TURN
            before = len(env.stats)
            drains.append(await env.settle())
            held.append(len(env.stats) - before)
            env.stat_turn = 0
            env.period += 1
        else:
            env.stat_ready_rate = 0.3
            await env.period_run(models)
    await env.drain()
    env.check_model()
    bound = 2 * CSR_TURN * env.channels + CSR_TURN
    assert max(drains) <= bound, f"drain took {max(drains)} cycles, bound {bound}"
    assert max(held) >= env.channels // 2, f"the queue never held records of half the channels {held}"


# -----------------------------------------------------------------------------
# Reset in mid-traffic, initialization in the first cycle after it
# -----------------------------------------------------------------------------
@cocotb.test()
async def reset_mid_traffic(dut):
    env = await start(dut, seed=18)
    models = [Channel(env.rng, erl=15.0, delay=5) for _ in range(env.channels)]
    for model in models:
        model.near = Talker(env.rng, model.far.base, steady=True)
    for _ in range(50):
        await env.period_run(models)
    await env.apply_pass()
    for channel in range(3):
        await env.cycle(tone_fst_valid=1, tone_fst_channel=channel, tone_fst_x_level=1000,
                        tone_fst_z_level=1000)
    env.stat_ready_rate = 0.0
    await env.cycle(fg_fst_valid=1, fg_fst_channel=0, fg_fst_level=10)
    dut.rst_n.value = 0
    # The unit runs one ordinary cycle from the entry edge
    await env.cycle()
    for _ in range(3):
        await env.cycle()
        assert not int(dut.dtd_fst_valid.value) and not int(dut.cls_valid.value)
        assert not int(dut.stat_valid.value)
    dut.rst_n.value = 1
    env.stat_ready_rate = 1.0
    for channel in range(env.channels):
        await env.cycle(init_valid=1, init_index=channel)
        assert not int(dut.dtd_fst_valid.value)
    for c in range(env.channels):
        env.frames[c] = []
    env.stats = []
    for model in models:
        model.near = None
        model.history = [0.0] * len(model.history)
    for _ in range(40):
        await env.period_run(models)
    await env.drain()
    for channel in range(env.channels):
        frames = env.frames[channel]
        assert frames[0]["far"] == frames[0]["x"], f"channel {channel}: state survived reset"
        assert not any(f["near"] for f in frames), f"channel {channel}: near end after reset"
        states = [v for (_, c, i, v) in env.stats if c == channel and i == STAT_STATE]
        assert states == [], f"channel {channel}: STATE updates {states}"


# -----------------------------------------------------------------------------
# Random traffic: gaps, skipped channels, slots and backpressure
# -----------------------------------------------------------------------------
@cocotb.test()
async def random_traffic(dut):
    env = await start(dut, seed=19)
    rng = env.rng
    env.cls_ready_rate = 0.5
    env.stat_ready_rate = 0.6
    models = [Channel(rng, erl=rng.uniform(6.0, 20.0), delay=rng.randint(0, 100))
              for _ in range(env.channels)]
    for channel in range(env.channels):
        env.cfg[channel] = {"near_margin": rng.randint(0, 40), "near_hold": rng.randint(0, 60),
                            "path_margin": rng.randint(8, 40)}
    enabled = set(range(env.channels))
    for frame in range(800):
        new_call = set()
        if frame % 50 == 0:
            enabled = {c for c in range(env.channels) if rng.random() < 0.8}
            new_call = {c for c in enabled if rng.random() < 0.2}
        for model in models:
            model.slot = rng.random() < 0.7
            if rng.random() < 0.01:
                model.near = None if model.near else Talker(rng, model.far.base * db(rng.uniform(-20, 0)))
            if rng.random() < 0.003:
                model.erl = rng.uniform(6.0, 20.0)
                model.change_frame = model.frame
        await env.period_run(models, enabled=sorted(enabled), new_call=new_call,
                             spacing=rng.choice([1, 1, 2, 5]), gap_rate=0.2)
    env.stat_ready_rate = 1.0
    await env.period_run(models, enabled=sorted(enabled), spacing=4)
    await env.drain()
    for channel in range(env.channels):
        counts = sum(v for (_, c, i, v) in env.stats if c == channel and i == STAT_NEAR_FRAMES)
        assert counts == sum(f["near"] for f in env.frames[channel]), f"channel {channel}"
    declared = sum(f["path"] for c in range(env.channels) for f in env.frames[c])
    assert len(env.cls_seen) == declared, f"{len(env.cls_seen)} class updates, {declared} declarations"
    env.check_model()
