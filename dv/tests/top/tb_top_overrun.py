# =============================================================================
# tb_top_overrun.py
# Send-out backpressure, held ticks and lost periods
# =============================================================================

import cocotb

from slecmodel import HELD, LOST, TAKEN, codec
from slecmodel import regmap as rm
from slectb import TopEnv

LAWS = (codec.LINEAR, codec.ALAW, codec.ULAW)
RELEASE = 300

# History reads wait out the cycles around a tick. A read that reaches the
# memory just before COMMIT is answered after the tick with the older history,
# while the model commits the new frame at the tick.
TICK_GUARD = 32


async def open_env(dut):
    env = TopEnv(dut, cocotb.RANDOM_SEED)
    await env.start()
    await env.until(env.monitor.ticks[-1] + 300)
    await env.apb.write(rm.IRQ_ENABLE, 0x7FF)
    for channel in range(env.num_channels):
        await env.configure(channel, law=LAWS[channel % 3], hpf=env.rng.random() < 0.5)
    await env.wait_tick()
    await env.run_periods(2)
    return env


async def read_history(env, channels, count):
    for channel in channels:
        await env.apb.write(rm.RB_ADDR, rm.rb_addr(rm.RB_HIST, channel, 0))
        for _ in range(count):
            next_tick = env.monitor.ticks[-1] + env.model.period_cycles
            if next_tick - env.cycle < TICK_GUARD:
                await env.until(next_tick + TICK_GUARD)
            await env.apb.read(rm.RB_DATA)


# -----------------------------------------------------------------------------
# Backpressure without overrun
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_backpressure(dut):
    env = await open_env(dut)
    for probability in (0.7, 0.3, 0.1):
        env.monitor.ready_probability = probability
        await env.run_periods(3)
    env.monitor.ready_probability = 1.0
    await env.settle()
    assert env.monitor.held_ticks() == 0
    dut._log.info(env.summary())


# -----------------------------------------------------------------------------
# One held tick
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_one_overrun(dut):
    """Send-out held low across one tick: the tick is held and no frame is lost."""
    env = await open_env(dut)
    env.monitor.hold = True
    await env.run_periods(1)
    assert env.monitor.outcomes[-1] == HELD
    tick = env.monitor.ticks[-1]
    await env.until(tick + RELEASE // 2)
    await env.apb.read(rm.STATUS)
    await env.apb.read(rm.OVERRUN_COUNT)
    await env.until(tick + RELEASE)
    env.monitor.hold = False
    await env.run_periods(4)
    await env.settle()
    assert env.model.overrun_count == 1 and env.model.lost_count == 0
    dut._log.info(env.summary())


# -----------------------------------------------------------------------------
# Two ticks while held: one lost period
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_two_overruns(dut):
    """Send-out held low across two ticks: exactly one period per channel is
    lost, its receive-in still lands in the history in its place."""
    env = await open_env(dut)
    env.monitor.hold = True
    await env.run_periods(2)
    assert env.monitor.outcomes[-2:] == [HELD, LOST]
    tick = env.monitor.ticks[-1]
    await env.until(tick + RELEASE // 2)
    await env.apb.read(rm.STATUS)
    await env.apb.read(rm.LOST_COUNT)
    await env.until(tick + RELEASE)
    env.monitor.hold = False

    # The history now holds, from lag 0: the period just committed, the one
    # taken late, the lost one and the one before it.
    half = env.num_channels // 2

    async def first_half(index, tick):
        await read_history(env, range(half), 32)

    async def second_half(index, tick):
        await read_history(env, range(half, env.num_channels), 40)

    await env.run_periods(1)
    await env.run_periods(1, between=first_half)
    await env.run_periods(1, between=second_half)
    await env.run_periods(2)
    await env.settle()
    assert env.monitor.outcomes[-6:] == [TAKEN] * 6
    assert env.model.overrun_count == 1 and env.model.lost_count == 1
    dut._log.info(env.summary())
