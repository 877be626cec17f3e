# =============================================================================
# tb_top_cancel.py
# Laws, bypass, mute and configuration timing
# =============================================================================

import cocotb

from slecmodel import codec
from slecmodel import regmap as rm
from slectb import TopEnv, item

LAWS = (codec.LINEAR, codec.ALAW, codec.ULAW)
QUIET = 300
TICK_GUARD = 32


async def open_env(dut):
    env = TopEnv(dut, cocotb.RANDOM_SEED)
    await env.start()
    await env.until(env.monitor.ticks[-1] + QUIET)
    return env


async def read_history(env, channel, count):
    """A history read that reaches memory just before a tick may be answered
    after it, with either frame (interface 7.6), so reads keep clear of it."""
    await env.apb.write(rm.RB_ADDR, rm.rb_addr(rm.RB_HIST, channel, 0))
    for _ in range(count):
        next_tick = env.monitor.ticks[-1] + env.model.period_cycles
        if next_tick - env.cycle < TICK_GUARD:
            await env.until(next_tick + TICK_GUARD)
        await env.apb.read(rm.RB_DATA)


async def read_foreground(env, channel, count):
    await env.apb.write(rm.RB_ADDR, rm.rb_addr(rm.RB_FG, channel, 0))
    for _ in range(count):
        await env.apb.read(rm.RB_DATA)


# -----------------------------------------------------------------------------
# Laws
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_each_law(dut):
    env = await open_env(dut)
    for law in LAWS:
        for channel in range(env.num_channels):
            await env.configure(channel, law=law, hpf=bool(channel & 1))
        await env.wait_tick()
        await env.run_periods(3)
    await env.settle()
    await env.check_channels()
    dut._log.info(env.summary())


@cocotb.test()
async def test_mixed_laws(dut):
    env = await open_env(dut)
    rng = env.rng

    async def reshuffle(index, tick):
        for channel in rng.sample(range(env.num_channels), 3):
            await env.configure(channel, law=rng.choice(LAWS), hpf=rng.random() < 0.5)

    for channel in range(env.num_channels):
        await env.configure(channel, law=LAWS[channel % 3], hpf=rng.random() < 0.5)
    await env.wait_tick()
    await env.run_periods(9, between=reshuffle)
    await env.settle()
    for channel in range(env.num_channels):
        await read_history(env, channel, 24)
        await read_foreground(env, channel, 4)
    await env.check_channels()
    dut._log.info(env.summary())


# -----------------------------------------------------------------------------
# Bypass and mute
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_bypass_and_mute(dut):
    env = await open_env(dut)
    rng = env.rng

    def settings():
        return dict(law=rng.choice(LAWS), hpf=rng.random() < 0.5,
                    bypass=rng.random() < 0.5, mute=rng.random() < 0.3)

    async def change(index, tick):
        for channel in rng.sample(range(env.num_channels), 4):
            await env.configure(channel, **settings())

    def drop_send_in(index, tick, plan):
        # A bypassed channel without send-in gives silence.
        if index % 3 == 1:
            plan[rm.STREAM_SIN] = [entry for entry in plan[rm.STREAM_SIN]
                                   if entry.users[0] % 4 != 1]

    for channel in range(env.num_channels):
        await env.configure(channel, **settings())
    await env.wait_tick()
    await env.run_periods(9, edit=drop_send_in, between=change)
    await env.settle()
    dut._log.info(env.summary())


# -----------------------------------------------------------------------------
# Configuration timing
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_processing_change_mid_period(dut):
    """BYPASS and MUTE written while a period's frames arrive apply to that
    period's frames, because they are applied at the COMMIT that processes
    them."""
    env = await open_env(dut)
    rng = env.rng
    for channel in range(env.num_channels):
        await env.configure(channel, law=LAWS[channel % 3], hpf=False)
    await env.wait_tick()

    def midway(index, tick, plan):
        async def write():
            await env.until(tick + env.model.period_cycles // 4)
            channel = rng.randrange(env.num_channels)
            await env.configure(channel, law=LAWS[channel % 3], hpf=False,
                                bypass=index % 2 == 0, mute=index % 3 == 2)
        cocotb.start_soon(write())

    await env.run_periods(8, edit=midway)
    await env.settle()
    dut._log.info(env.summary())


@cocotb.test()
async def test_law_change_at_tick(dut):
    """The first frame of a new law arrives within 10 cycles of the tick, on
    the channel that the reception pass visits last."""
    env = await open_env(dut)
    rng = env.rng
    top = env.num_channels - 1
    for channel in range(env.num_channels):
        await env.configure(channel, law=codec.LINEAR, hpf=rng.random() < 0.5)
    await env.wait_tick()
    await env.run_periods(2)

    for law in (codec.ALAW, codec.ULAW, codec.LINEAR):
        await env.configure(top, law=law, hpf=False)
        await env.wait_tick()
        assert env.model.reception_tags()[top].law == law

        def early(index, tick, plan):
            for stream in (rm.STREAM_RIN, rm.STREAM_SIN):
                rest = [entry._replace(offset=max(entry.offset, 40))
                        for entry in plan[stream] if entry.users[0] != top]
                first = [entry._replace(offset=rng.randint(1, 10))
                         for entry in plan[stream] if entry.users[0] == top]
                plan[stream] = first + rest

        await env.run_periods(1, edit=early)
        await env.run_periods(1)
    await env.settle()
    errors = await env.apb.read(rm.stat_addr(top, rm.ST_ERRORS))
    assert errors == 0, "a frame of the new law was refused"
    dut._log.info(env.summary())


@cocotb.test()
async def test_enable_and_new_call(dut):
    """Disabling and re-enabling, or NEW_CALL, restarts the echo history."""
    env = await open_env(dut)
    for channel in range(env.num_channels):
        await env.configure(channel, law=LAWS[channel % 3], hpf=True)
    await env.wait_tick()
    await env.run_periods(3)

    await env.configure(2, enable=False, law=codec.ALAW)
    await env.apb.write(rm.cfg_addr(5, rm.CH_CMD), rm.CMD_NEW_CALL)
    await env.wait_tick()
    await env.run_periods(1)
    await env.configure(2, law=codec.ALAW, hpf=True)
    # NEW_CALL and ENABLE cleared in one period: no call starts
    await env.apb.write(rm.cfg_addr(6, rm.CH_CMD), rm.CMD_NEW_CALL)
    await env.configure(6, enable=False)
    await env.wait_tick()
    await env.run_periods(2)
    await env.configure(6, law=codec.LINEAR, hpf=False)
    await env.wait_tick()
    await env.run_periods(2)
    for channel in (2, 5):
        await read_history(env, channel, 40)
    await env.settle()
    dut._log.info(env.summary())


@cocotb.test()
async def test_frame_cycles_change(dut):
    """A FRAME_CYCLES write takes effect when the running period ends."""
    env = await open_env(dut)
    for channel in range(env.num_channels):
        await env.configure(channel, law=LAWS[channel % 3], hpf=False)
    await env.wait_tick()
    await env.run_periods(1)
    for cycles in (5000, 2048 + 1500, env.params["FRAME_INIT"]):
        tick = env.monitor.ticks[-1]
        await env.until(tick + env.model.period_cycles // 2)
        await env.apb.write(rm.FRAME_CYCLES, cycles)
        await env.wait_tick()
        await env.run_periods(2)
    await env.apb.read(rm.FRAME_CYCLES)
    await env.settle()
    dut._log.info(env.summary())


# -----------------------------------------------------------------------------
# Reproductions
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_hpf_negative_output(dut):
    env = await open_env(dut)
    await env.configure(0, law=codec.LINEAR, hpf=True)
    await env.wait_tick()
    tick = env.monitor.ticks[-1]
    samples = [2696, -13823, -11118, -31037, 24799, -29310, 20628, -26786]
    frame = codec.pack_words(codec.LINEAR, samples)
    env.drive(tick, [[item(400, 0, frame)], [item(400, 0, frame)]])
    await env.wait_tick()
    await env.settle()
    # y(1) is -13834 and no negative output may clip to -32768
    assert env.monitor.frames_checked >= 1
