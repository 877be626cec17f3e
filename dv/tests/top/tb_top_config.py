# =============================================================================
# tb_top_config.py
# Configuration writes at random cycles during echo traffic
# =============================================================================

import os
from collections import Counter

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

import signals
from slecmodel import codec
from slecmodel import regmap as rm
from slectb import AdaptiveTopEnv, defer_tick, item

QUIET = 300
CHECK_EVERY = 4

# Edge after the tick edge at which the reception pass takes its sample
SNAPSHOT_EDGE = 3

PHASES = ("IDLE", "COMMIT", "PROCESS", "BOUNDARY")
LAWS = (codec.LINEAR, codec.ALAW, codec.ULAW)

# -----------------------------------------------------------------------------
# Starting configuration
# -----------------------------------------------------------------------------
# Channel settings as (law, group, bypass, mute). Groups 0 and 1 reserve one
# slot each, so that the sharing rule refuses some of the later moves.
START = (
    (codec.LINEAR, 0, False, False),
    (codec.ALAW,   0, False, False),
    (codec.ULAW,   0, False, False),
    (codec.LINEAR, 1, False, False),
    (codec.ALAW,   1, False, False),
    (codec.ULAW,   1, True,  False),
    (codec.ALAW,   2, False, True),
    (codec.LINEAR, 2, False, False),
)
START_RESERVE = (1, 1)
GROUPS_USED = 3

# Short intervals, D = 1, conditions that pass on any gain of the background
# and the largest step, so that transfers come within the first quantum a
# channel holds a slot. The transfer span is 16 frames, the build's QUANTUM,
# so later CH_XFER writes keep MSEL and D and change the conditions only.
START_XFER = 255 | (255 << 8) | (0 << 16) | (1 << 20)
START_ADAPT = 255 | (16 << 16)

# Echo level range in dBFS
LEVELS = (-26.0, -14.0)

# -----------------------------------------------------------------------------
# Write mix
# -----------------------------------------------------------------------------
# Kinds with their weights. The reception fields and the tail are drawn more
# often, because they carry the corner case of a change while holding a slot.
KINDS = (
    ("law",      6),
    ("tail",     4),
    ("group",    5),
    ("hpf",      2),
    ("enable",   2),
    ("new_call", 1),
    ("reserve",  2),
    ("ctrl",     10),
    ("adapt",    3),
    ("xfer",     3),
    ("time",     2),
    ("detect",   4),
    ("nlp",      3),
    ("tone",     2),
)

CTRL_TOGGLES = (rm.CTRL_BYPASS, rm.CTRL_MUTE, rm.CTRL_NLP, rm.CTRL_CNG, rm.CTRL_TONE,
                rm.CTRL_IPNLMS, rm.CTRL_INHIBIT)

# BYPASS and INHIBIT withdraw a channel's slot request, and MUTE hides its
# send-out. Half of the CH_CTRL writes clear one of them where any is set,
# so that few channels stay out of adaptation or of the comparison for long.
CTRL_STOPS = rm.CTRL_BYPASS | rm.CTRL_MUTE | rm.CTRL_INHIBIT
CLEAR_SHARE = 0.5

# Share of writes aimed at a channel that the model shows holding a slot
HOLDER_SHARE = 0.6

# Start window of the writes aimed at a tick, in cycles from it
TICK_WINDOW = (-12, 24)
PHASE_PROCESS = 2
PHASE_BOUNDARY = 3


# -----------------------------------------------------------------------------
# Echo stimulus
# -----------------------------------------------------------------------------
class EchoLine:
    """Linear receive-in and send-in of one channel, replayed from the start
    when it runs out."""

    def __init__(self, rng, frames, taps):
        dispersion = min(48, taps // 2)
        path = signals.sparse_echo_path(rng, delay=int(rng.integers(0, taps - dispersion + 1)),
                                        dispersion=dispersion, max_length=taps)
        level = float(rng.uniform(*LEVELS))
        far = signals.band_limited_noise(rng, frames * codec.FRAME_SAMPLES, level)
        mix = signals.double_talk(far, path)
        self.receive_in = signals.frames_of(mix.receive_in)
        self.send_in = signals.frames_of(mix.send_in)
        self.position = 0

    def next_frame(self):
        index = self.position % len(self.receive_in)
        self.position += 1
        return ([int(v) for v in self.receive_in[index]],
                [int(v) for v in self.send_in[index]])


class EchoTraffic:
    """A frame of echo on both streams for every enabled channel, coded with
    the law that the period's reception fields give it."""

    def __init__(self, rng, lines, window=(0.0, 0.4)):
        self.rng = rng
        self.lines = lines
        self.window = window

    def plan(self, tags, period_cycles):
        rng = self.rng
        first = int(self.window[0] * period_cycles)
        last = int(self.window[1] * period_cycles)
        enabled = [c for c in range(len(self.lines)) if tags[c].enable]
        frames = {c: self.lines[c].next_frame() for c in enabled}

        send_in = []
        offsets = sorted(rng.randint(first, last) for _ in enabled)
        for channel, offset in zip(enabled, offsets):
            words = codec.encode_samples(tags[channel].law, frames[channel][1])
            send_in.append(item(offset, channel, words))

        receive_in = []
        order = list(enabled)
        rng.shuffle(order)
        offsets = sorted(rng.randint(first, last) for _ in order)
        for channel, offset in zip(order, offsets):
            words = codec.encode_samples(tags[channel].law, frames[channel][0])
            receive_in.append(item(offset, channel, words))
        return [receive_in, send_in]


# -----------------------------------------------------------------------------
# Environment
# -----------------------------------------------------------------------------
class ConfigEnv(AdaptiveTopEnv):
    """Model with the apply timing of the block: reception fields at the
    sample of the reception pass and processing fields at the apply pass."""

    def __init__(self, dut, seed):
        super().__init__(dut, seed, timed=True)
        self.numpy_rng = np.random.default_rng(seed)

    async def reset(self, cycles=6, on_release=None):
        await super().reset(cycles, on_release)
        defer_tick(self, self.model, SNAPSHOT_EDGE)


class PhaseWatch:
    """Start edges of the sequencer's phases, so that writes can be aimed
    inside PROCESS and BOUNDARY of the next period."""

    def __init__(self, env):
        self.env = env
        self.changes = []
        cocotb.start_soon(self._run())

    async def _run(self):
        phase = self.env.dut.seq_phase
        while True:
            await phase.value_change
            self.changes.append((self.env.cycle, int(phase.value)))

    def span(self, phase, tick):
        """Offsets from tick of the first and last edge of phase after it, or
        None when that phase has not ended since."""
        starts = [cycle for cycle, value in self.changes if value == phase and cycle > tick]
        if not starts:
            return None
        ends = [cycle for cycle, _ in self.changes if cycle > starts[0]]
        if not ends:
            return None
        return starts[0] - tick, ends[0] - 1 - tick


async def feed(env, traffic):
    """Frames planned once the model has taken the reception sample."""
    while True:
        tick = await env.wait_tick()
        await ClockCycles(env.dut.clk, SNAPSHOT_EDGE + 1)
        env.drive(tick, traffic.plan(env.model.reception_tags(), env.model.period_cycles))


# -----------------------------------------------------------------------------
# Writes
# -----------------------------------------------------------------------------
def holders(model):
    return [c for c, entry in enumerate(model.adapt.sched.entries) if entry.hold]


def with_field(value, lsb, width, field):
    mask = ((1 << width) - 1) << lsb
    return (value & ~mask) | (field << lsb)


def draw_write(env):
    """One write as (kind, channel, address, data)."""
    rng = env.rng
    model = env.model
    held = holders(model)
    if held and rng.random() < HOLDER_SHARE:
        channel = rng.choice(held)
    else:
        channel = rng.randrange(env.num_channels)
    kinds, weights = zip(*KINDS)
    kind = rng.choices(kinds, weights)[0]
    shadow = model.shadow[channel]
    ctrl = shadow[rm.CH_CTRL]
    tails = env.num_taps // 64

    if kind == "law":
        law = (ctrl >> rm.CTRL_LAW_LSB) & 3
        value = with_field(ctrl, rm.CTRL_LAW_LSB, 2, rng.choice([v for v in LAWS if v != law]))
    elif kind == "tail":
        tail = (ctrl >> rm.CTRL_TAIL_LSB) & 0x1F
        choices = [v for v in range(1, tails + 1) if v != tail]
        value = with_field(ctrl, rm.CTRL_TAIL_LSB, 5, rng.choice(choices))
    elif kind == "group":
        group = (ctrl >> rm.CTRL_GROUP_LSB) & 7
        choices = [v for v in range(GROUPS_USED) if v != group]
        value = with_field(ctrl, rm.CTRL_GROUP_LSB, 3, rng.choice(choices))
    elif kind == "hpf":
        value = ctrl ^ rm.CTRL_HPF
    elif kind == "enable":
        # A disabled channel is enabled again more often than not, so that
        # most channels keep carrying calls.
        disabled = [c for c in range(env.num_channels)
                    if not model.shadow[c][rm.CH_CTRL] & rm.CTRL_ENABLE]
        if disabled and rng.random() < 0.7:
            channel = rng.choice(disabled)
            ctrl = model.shadow[channel][rm.CH_CTRL]
        value = ctrl ^ rm.CTRL_ENABLE
    elif kind == "new_call":
        return kind, channel, rm.cfg_addr(channel, rm.CH_CMD), rm.CMD_NEW_CALL
    elif kind == "reserve":
        group = rng.randrange(GROUPS_USED)
        return kind, None, rm.GROUP_BASE + 4 * group, rng.randrange(3)
    elif kind == "ctrl":
        set_bits = [(c, bit) for c in range(env.num_channels) for bit in CTRL_TOGGLES
                    if bit & CTRL_STOPS & model.shadow[c][rm.CH_CTRL]]
        if set_bits and rng.random() < CLEAR_SHARE:
            channel, bit = rng.choice(set_bits)
            ctrl = model.shadow[channel][rm.CH_CTRL]
        else:
            bit = rng.choice(CTRL_TOGGLES)
        value = ctrl ^ bit
    else:
        offset, value = processing_value(rng, kind)
        return kind, channel, rm.cfg_addr(channel, offset), value
    return kind, channel, rm.cfg_addr(channel, rm.CH_CTRL), value


def processing_value(rng, kind):
    """A register of processing fields with values around their reset."""
    if kind == "adapt":
        value = (rng.choice((64, 128, 255)) | ((rng.randrange(-4, 4) & 0xF) << 8)
                 | (rng.choice((4, 16, 64, 1024)) << 16))
        return rm.CH_ADAPT, value
    if kind == "xfer":
        value = rm.ch_xfer(theta=rng.choice((224, 240, 255)), gamma=rng.choice((128, 255)),
                           msel=0, d=1)
        return rm.CH_XFER, value
    if kind == "time":
        return rm.CH_TIME, rng.choice((8, 32, 128, 1023)) | (rng.choice((2, 8, 16, 64)) << 16)
    if kind == "detect":
        value = rm.ch_detect(rng.choice((4, 12, 40)), rng.choice((4, 32, 128)),
                             rng.choice((8, 24, 60)), near_gate=rng.random() < 0.5,
                             path_hang=rng.random() < 0.5)
        return rm.CH_DETECT, value
    if kind == "nlp":
        return rm.CH_NLP, rm.ch_nlp(rng.choice((16, 64, 128)), rng.randrange(4),
                                    rng.choice((4, 32, 100)))
    value = (rng.choice((60, 90, 150)) | (rng.choice((96, 128, 180)) << 8)
             | (rng.randrange(2) << 16) | (rng.choice((25, 75, 120)) << 24))
    return rm.CH_TONE, value


class WriteLog:
    """Where the writes landed: phase, distance from the tick and whether
    the channel held a slot."""

    def __init__(self):
        self.kinds = Counter()
        self.phases = Counter()
        self.refused = 0
        self.near_tick = 0
        self.aimed = Counter()
        self.holding = Counter()

    def summary(self):
        phases = {PHASES[phase]: count for phase, count in sorted(self.phases.items())}
        return (f"{sum(self.kinds.values())} writes, {self.refused} refused, "
                f"{self.near_tick} started within {TICK_WINDOW} of a tick; "
                f"aimed {dict(self.aimed)}; phases {phases}; "
                f"kinds {dict(self.kinds)}; while holding {dict(self.holding)}")


async def random_write(env, log):
    kind, channel, addr, data = draw_write(env)
    held = channel is not None and env.model.adapt.sched.entries[channel].hold
    old = env.model.shadow[channel][rm.CH_CTRL] if channel is not None else 0
    since = env.cycle - env.monitor.ticks[-1]
    until = env.monitor.ticks[-1] + env.monitor.period_length - env.cycle
    refused = await env.apb.write(addr, data)

    log.kinds[kind] += 1
    log.refused += refused
    log.phases[int(env.dut.seq_phase.value)] += 1
    if since <= TICK_WINDOW[1] or until <= -TICK_WINDOW[0]:
        log.near_tick += 1
    if held and not refused and kind in ("law", "tail", "group") and old != data:
        log.holding[kind] += 1


# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------
STATS = (rm.ST_STATE, rm.ST_ERL, rm.ST_ERLE, rm.ST_SLOT_TIME, rm.ST_XFER_COUNT)
STATS2 = (rm.ST_NOISE, rm.ST_NEAR_FRAMES, rm.ST_NEAR_CLIPPED)
CONFIG = (rm.CH_CTRL, rm.CH_ADAPT, rm.CH_XFER, rm.CH_TIME, rm.CH_DETECT, rm.CH_NLP,
          rm.CH_TONE)


async def write_start(env, reserve, settings, registers):
    """Interrupts, group reservations and the starting settings of every
    channel, with the registers written as given before each channel's
    configuration."""
    await env.apb.write(rm.IRQ_ENABLE, rm.IRQ_MASK)
    for group, value in enumerate(reserve):
        await env.apb.write(rm.GROUP_BASE + 4 * group, value)
    for channel, fields in enumerate(settings):
        for register, value in registers.items():
            await env.apb.write(rm.cfg_addr(channel, register), value)
        await env.configure(channel, **fields)


async def check_all(env):
    await env.check_registers()
    async with env.quiet_part():
        for channel in range(env.num_channels):
            for offset in STATS:
                await env.apb.read(rm.stat_addr(channel, offset))
            for offset in STATS2:
                await env.apb.read(rm.stat2_addr(channel, offset))
            for offset in CONFIG:
                await env.apb.read(rm.cfg_addr(channel, offset))
        for group in range(GROUPS_USED):
            await env.apb.read(rm.GROUP_BASE + 4 * group)


# -----------------------------------------------------------------------------
# Test
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_config_writes_in_traffic(dut):
    """Per-channel configuration writes at random cycles while every channel
    carries echo, with send-out, status and counters compared with the
    model applying each field when the block does."""
    periods = int(os.environ.get("CONFIG_PERIODS", "48"))
    env = ConfigEnv(dut, cocotb.RANDOM_SEED)
    rng = env.rng
    await env.start()
    await env.until(env.monitor.ticks[-1] + QUIET)
    assert env.num_taps >= 128, "tail changes need two blocks of 64 taps"

    settings = [dict(law=law, group=group, bypass=bypass, mute=mute)
                for law, group, bypass, mute in START]
    await write_start(env, START_RESERVE, settings, {rm.CH_XFER: START_XFER,
                                                     rm.CH_ADAPT: START_ADAPT})

    # Every echo path fits in the shortest tail
    frames = periods + 16
    lines = [EchoLine(env.numpy_rng, frames, 64) for _ in range(env.num_channels)]
    watch = PhaseWatch(env)
    feeder = cocotb.start_soon(feed(env, EchoTraffic(rng, lines)))
    await env.wait_tick()

    # In every period one write at any cycle, one inside PROCESS and one
    # inside BOUNDARY, placed by the phases of the period before, and one
    # started next to the tick that ends it. The model is compared in the
    # quiet part of every fourth period.
    log = WriteLog()
    last_tick = None
    for index in range(periods):
        tick = env.monitor.ticks[-1]
        length = env.monitor.period_length
        targets = [(tick + rng.randrange(length), "any"),
                   (tick + length + rng.randint(*TICK_WINDOW), "tick")]
        for phase, name in ((PHASE_PROCESS, "PROCESS"), (PHASE_BOUNDARY, "BOUNDARY")):
            span = watch.span(phase, last_tick) if last_tick is not None else None
            if span is not None:
                targets.append((tick + rng.randint(*span), name))
        last_tick = tick
        for target, aim in sorted(targets):
            if env.cycle > target:
                continue
            await env.until(target)
            log.aimed[aim] += 1
            await random_write(env, log)
        if index % CHECK_EVERY == CHECK_EVERY - 1:
            await check_all(env)
        if env.monitor.ticks[-1] == tick:
            await env.wait_tick()

    await check_all(env)
    feeder.cancel()
    await env.settle()
    await check_all(env)

    model = env.model
    transfers = sum(model.xfer_counts)
    dut._log.info(f"{log.summary()}; {transfers} transfers; {model.forks} forks, "
                  f"{model.drops} candidates dropped, {model.merges} merged; {env.summary()}")

    # The run must have reached the cases it is for
    assert transfers >= periods // 64, f"only {transfers} transfers"
    for kind in ("law", "tail", "group"):
        assert log.holding[kind] >= periods // 16, \
            f"{kind} changed {log.holding[kind]} times while holding"
    for phase, name in enumerate(PHASES):
        assert log.phases[phase] >= periods // 4, \
            f"only {log.phases[phase]} writes completed in {name}"
    assert log.near_tick >= periods // 2, f"only {log.near_tick} writes near a tick"
