# =============================================================================
# tb_top_apply.py
# Group layout writes at every cycle of the passes
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles

from slecmodel import codec
from slecmodel import regmap as rm
from slectb import AdaptiveTopEnv, defer_tick

QUIET = 300

# Edge after the tick edge at which the reception pass takes its snapshot, and
# the last one at which a completed write is still in it
SNAPSHOT_EDGE = 3

# Write offsets from the tick, in cycles, across the reception pass and COMMIT
OFFSETS = range(-6, 100)
CHECK_EVERY = 4

# Starting layout: six channels over three groups, two of them reserved
START_GROUPS = (0, 0, 1, 1, 2, 2)
START_RESERVE = (1, 1)

# MSEL 0 and D 1, a transfer span of 16 frames, so that the layouts of the
# review finding can meet quantum ends every 16 frames
SHORT_XFER = rm.ch_xfer(msel=0, d=1)
SHORT_QUANTUM = rm.transfer_span(SHORT_XFER)


class ApplyEnv(AdaptiveTopEnv):
    """Top-level environment with the scheduler in the model and the model's
    reception pass placed at the block's snapshot edge."""

    def new_model(self):
        model = super().new_model()
        defer_tick(self, model, SNAPSHOT_EDGE)
        return model


async def feed(env):
    """Frames for every channel that the model enables, planned once the
    model has taken the tick."""
    while True:
        tick = await env.wait_tick()
        await ClockCycles(env.dut.clk, SNAPSHOT_EDGE + 1)
        plan = env.traffic.plan(env.model.reception_tags(), env.model.period_cycles)
        env.drive(tick, plan)


def candidates(env):
    """Writes of ENABLE, GROUP and GROUP_RESERVE that the model would accept."""
    model = env.model
    groups = env.params["NUM_GROUPS"]
    found = []
    for channel in range(env.num_channels):
        ctrl = model.shadow[channel][rm.CH_CTRL]
        found.append((rm.cfg_addr(channel, rm.CH_CTRL), ctrl ^ rm.CTRL_ENABLE))
        group = (ctrl >> rm.CTRL_GROUP_LSB) & 7
        for other in (0, 1, 2, 3):
            if other != group and other < groups:
                moved = (ctrl & ~(7 << rm.CTRL_GROUP_LSB)) | (other << rm.CTRL_GROUP_LSB)
                found.append((rm.cfg_addr(channel, rm.CH_CTRL), moved))
    for group in range(min(groups, 4)):
        for value in range(3):
            if value != model.group_reserve[group]:
                found.append((rm.GROUP_BASE + 4 * group, value))
    return [(addr, data) for addr, data in found if not model.write_error(addr, data)]


async def layout_write(env, addr, data):
    """One write at the present cycle. Returns the cycles it took."""
    expected = env.model.write_error(addr, data)
    start = env.cycle
    await env.apb.host.write(addr, data)
    seen = bool(int(env.dut.s_apb_pslverr.value))
    if seen != expected:
        raise AssertionError(f"cycle {env.cycle}: write 0x{addr:05x} = 0x{data:08x} "
                             f"PSLVERR {int(seen)}, expected {int(expected)}")
    env.model.write(addr, data)
    env.apb.accesses += 1
    return env.cycle - start


@cocotb.test()
async def test_layout_writes_at_each_cycle(dut):
    """ENABLE, GROUP and GROUP_RESERVE writes at every cycle offset of the
    reception pass and COMMIT, with the scheduler compared with the model."""
    env = ApplyEnv(dut, cocotb.RANDOM_SEED)
    rng = env.rng
    await env.start()
    await env.until(env.monitor.ticks[-1] + QUIET)

    for group, value in enumerate(START_RESERVE):
        await env.apb.write(rm.GROUP_BASE + 4 * group, value)
    for channel, group in enumerate(START_GROUPS):
        await env.configure(channel, law=codec.LINEAR, group=group)
    feeder = cocotb.start_soon(feed(env))
    await env.wait_tick()

    durations = []
    refused = 0
    for step, offset in enumerate(OFFSETS):
        await env.quiet()
        next_tick = env.monitor.ticks[-1] + env.monitor.period_length
        await env.until(next_tick + offset)
        choices = candidates(env)
        if rng.random() < 0.1:
            addr, data = rm.GROUP_BASE + 4 * rng.randrange(4), env.params["NUM_SLOTS"]
        else:
            addr, data = rng.choice(choices)
        error = env.model.write_error(addr, data)
        refused += error
        cycles = await layout_write(env, addr, data)
        durations.append(((addr >= rm.CH_CFG_BASE, error), cycles))
        if step % CHECK_EVERY == CHECK_EVERY - 1:
            await env.check_registers()
            await env.check_channels()

    await env.check_registers()
    await env.check_channels()
    feeder.cancel()
    await env.settle()

    # A write held by a pass takes longer than the quickest write of its kind
    # and outcome
    quickest = {kind: min(c for k, c in durations if k == kind) for kind, _ in durations}
    waited = sum(1 for kind, cycles in durations if cycles > quickest[kind] + 4)
    dut._log.info(f"{len(OFFSETS)} layout writes, {waited} held by a pass, {refused} refused; "
                  f"{env.summary()}")
    assert waited >= 10, f"only {waited} writes met a pass"


@cocotb.test()
async def test_review_layouts(dut):
    """The layouts of the review finding, written after the reception pass of
    a period that ends a quantum: channels disabled while another group
    reserves, and a disabled channel moved to another group."""
    env = ApplyEnv(dut, cocotb.RANDOM_SEED)
    await env.start()
    await env.until(env.monitor.ticks[-1] + QUIET)
    for channel in range(env.num_channels):
        await env.apb.write(rm.cfg_addr(channel, rm.CH_XFER), SHORT_XFER)
        await env.configure(channel, law=codec.LINEAR, group=0 if channel < 4 else 1)
    await env.apb.write(rm.QUANTUM, SHORT_QUANTUM)
    feeder = cocotb.start_soon(feed(env))
    await env.wait_tick()

    # The model has run the BOUNDARY of a period once it has taken the tick
    # that opens the next one, so it tells which BOUNDARY ends a quantum.
    async def after_reception(writes):
        while True:
            tick = await env.wait_tick()
            await ClockCycles(env.dut.clk, SNAPSHOT_EDGE + 1)
            if env.model.adapt.quantum_frames == 0:
                break
        await env.until(tick + 2 * env.num_channels + 8)
        for addr, data in writes:
            await layout_write(env, addr, data)
        for _ in range(3):
            await env.check_channels()
            await env.wait_tick()

    def ctrl(channel, enable, group):
        return (rm.cfg_addr(channel, rm.CH_CTRL),
                rm.ch_ctrl(enable=enable, law=codec.LINEAR, group=group,
                           tail=env.num_taps // 64))

    # Two channels of group 0 leave while group 2 reserves a slot
    await after_reception([ctrl(2, False, 0), ctrl(3, False, 0), (rm.GROUP_BASE + 8, 1)])

    # Group 0 reserves two slots for three channels, then one of them is
    # disabled and moved to group 1
    await after_reception([(rm.GROUP_BASE + 8, 0), (rm.GROUP_BASE, 2), ctrl(2, True, 0)])
    await after_reception([ctrl(0, False, 0), ctrl(0, False, 1)])
    await after_reception([ctrl(0, True, 1)])

    feeder.cancel()
    await env.check_registers()
    await env.settle()
    dut._log.info(env.summary())


# -----------------------------------------------------------------------------
# Processing-field writes across the apply pass
# -----------------------------------------------------------------------------
# Bits of CH_CTRL that the processing side applies, with BYPASS and MUTE
# drawn more often because send-out shows them in the same period
CTRL_TOGGLES = (rm.CTRL_BYPASS, rm.CTRL_MUTE, rm.CTRL_BYPASS, rm.CTRL_MUTE, rm.CTRL_NLP,
                rm.CTRL_CNG, rm.CTRL_TONE, rm.CTRL_IPNLMS, rm.CTRL_INHIBIT)

# Write start offsets from the tick, across the reception pass, the apply
# pass and the history pass that follows it, in two rounds
PROCESSING_OFFSETS = tuple(range(-4, 60)) * 2

# CH_XFER writes draw MSEL up to 2 and D up to 4. QUANTUM is raised to the
# longest transfer span among them, so that the transfer rule takes them all.
LONGEST_SPAN = rm.transfer_span(rm.ch_xfer(msel=2, d=4))

# Start offsets whose writes can complete near the start of the apply pass,
# run four more times. Half of these writes toggle MUTE, which send-out shows
# in the same period, and half change CH_NLP or CH_ADAPT.
WINDOW_OFFSETS = tuple(range(8, 17)) * 4


class TimedEnv(AdaptiveTopEnv):
    """Top-level environment with the scheduler in the model and the model
    applying configuration at the apply pass."""

    def __init__(self, dut, seed):
        super().__init__(dut, seed, timed=True)


async def feed_at_tick(env):
    """Frames for every channel that the model enables at each tick."""
    while True:
        tick = await env.wait_tick()
        plan = env.traffic.plan(env.model.reception_tags(), env.model.period_cycles)
        env.drive(tick, plan)


def processing_write(env, channels, window):
    """One write of processing fields that changes what the channel does."""
    rng = env.rng
    channel = rng.randrange(channels)
    shadow = env.model.shadow[channel]
    kind = rng.randrange(6)
    if window and kind < 3:
        offset = rm.CH_CTRL
        value = shadow[offset] ^ rm.CTRL_MUTE
    elif window:
        offset = rng.choice((rm.CH_NLP, rm.CH_ADAPT))
        value = shadow[offset] ^ rng.choice((0x20, 0x40))
    elif kind < 3:
        offset = rm.CH_CTRL
        value = shadow[offset] ^ rng.choice(CTRL_TOGGLES)
    elif kind == 3:
        offset = rm.CH_ADAPT
        value = rng.choice((64, 128, 192)) | (rng.randrange(4) << 8) | (16 << 16)
    elif kind == 4:
        offset = rm.CH_XFER
        value = (rng.choice((192, 224, 240)) | (32 << 8) | (rng.randrange(1, 3) << 16)
                 | (rng.randrange(1, 5) << 20))
    else:
        offset = rm.CH_NLP
        value = rm.ch_nlp(rng.choice((32, 64, 96)), rng.randrange(1, 4), rng.choice((8, 32)))
    return rm.cfg_addr(channel, offset), value


@cocotb.test()
async def test_processing_writes_at_each_cycle(dut):
    """Processing-field writes started at every cycle offset from before the
    tick to after the apply pass, with send-out, events and registers
    compared with a model that applies each write at the pass that reads
    it."""
    env = TimedEnv(dut, cocotb.RANDOM_SEED)
    await env.start()
    await env.until(env.monitor.ticks[-1] + QUIET)

    channels = 6
    await env.apb.write(rm.QUANTUM, LONGEST_SPAN)
    for channel in range(channels):
        await env.configure(channel, law=codec.LINEAR)
    feeder = cocotb.start_soon(feed_at_tick(env))
    await env.wait_tick()

    # Completion edges of the writes, relative to the start of the pass of
    # the period they were started in and to the beat of their channel, with
    # the register offset
    placed = []
    watch = env.pass_watch
    for step, offset in enumerate(PROCESSING_OFFSETS + WINDOW_OFFSETS):
        await env.quiet()
        next_tick = env.monitor.ticks[-1] + env.monitor.period_length
        await env.until(next_tick + offset)
        addr, data = processing_write(env, channels, step >= len(PROCESSING_OFFSETS))
        await env.apb.write(addr, data)
        done = env.cycle
        channel = (addr - rm.CH_CFG_BASE) // rm.CH_STRIDE
        while not watch.passes or watch.passes[-1][0] < next_tick:
            await ClockCycles(dut.clk, 1)
        start, first_beat = watch.passes[-1]
        placed.append((offset, done - start, done - first_beat - channel,
                       f"0x{addr % rm.CH_STRIDE:02x}"))
        if step % CHECK_EVERY == CHECK_EVERY - 1:
            await env.check_registers()
            await env.check_channels()

    await env.check_registers()
    await env.check_channels()
    feeder.cancel()
    await env.settle()

    # Writes completed before the pass starts, between its start and the
    # beat of their channel, and after that beat
    before = [item for item in placed if item[1] < 0]
    window = [item for item in placed if item[1] >= 0 and item[2] <= 0]
    after = [item for item in placed if item[2] > 0]
    model = env.model
    dut._log.info(f"{len(placed)} processing writes: {len(before)} before the pass, "
                  f"{len(window)} open {window}, {len(after)} after the beat; "
                  f"{model.forks} forks, {model.drops} candidates dropped, {model.merges} "
                  f"merged, {len(model.models)} left; {env.summary()}")
    assert len(before) >= 4, f"only {len(before)} writes completed before the pass"
    assert len(after) >= 10, f"only {len(after)} writes completed after the pass"
