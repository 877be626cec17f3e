# =============================================================================
# tb_top_backlog.py
# Lost periods whose COMMIT outlasts the periods after it
# =============================================================================

import os

import cocotb

from slecmodel import EMPTY, HELD, LOST, TAKEN, codec
from slecmodel import regmap as rm
from slectb import TopEnv

QUANTUM = 64
LOST_PERIODS = 130
# Cycles from the last lost tick to the end of the hold
RELEASE = int(os.environ.get("BACKLOG_RELEASE", "1400"))
# Channels below MISSING send no frame on either stream in the last held
# period. Their MISSING events lengthen the FRAME pass of the long COMMIT and
# so delay the deferred reception pass by a cycle or two each.
MISSING = int(os.environ.get("BACKLOG_MISSING", "0"))
BACKLOG_PERIODS = 6
AFTER_PERIODS = 4
HISTORY_CHANNELS = (0, 5, 10, 15)

# History reads stay clear of the COMMIT at the next tick
TICK_GUARD = 32


async def read_history(env, channel):
    await env.apb.write(rm.RB_ADDR, rm.rb_addr(rm.RB_HIST, channel, 0))
    for _ in range(env.num_taps + 8):
        next_tick = env.monitor.ticks[-1] + env.model.period_cycles
        if next_tick - env.cycle < TICK_GUARD:
            await env.until(next_tick + TICK_GUARD)
        await env.apb.read(rm.RB_DATA)


@cocotb.test()
async def test_tick_in_reception_pass(dut):
    """Send-out held for 130 lost periods at the shortest period, so that the
    COMMIT that writes their history outlasts the next two periods. The tick
    after them meets the deferred reception pass of the one before and closes
    an empty period, which is lost and written as silence while the waiting
    frames are kept."""
    env = TopEnv(dut, cocotb.RANDOM_SEED)
    await env.start()
    await env.until(env.monitor.ticks[-1] + 300)
    await env.apb.write(rm.IRQ_ENABLE, rm.IRQ_MASK)
    await env.apb.write(rm.FRAME_CYCLES, rm.FRAME_CYCLES_MIN)
    await env.apb.write(rm.QUANTUM, QUANTUM)

    # INHIBIT keeps the channels out of the slots, so that PROCESS fits the
    # shortest period, and the block model does not adapt.
    for channel in range(env.num_channels):
        await env.configure(channel, law=codec.ALAW, tail=1, inhibit=True)
    await env.wait_tick()
    await env.run_periods(4)

    def offer(tick):
        env.drive(tick, env.traffic.plan(env.model.reception_tags(), env.model.period_cycles))

    def leave_out(index, tick, plan):
        if index == LOST_PERIODS:
            plan[:] = [[frame for frame in frames if frame.users[0] >= MISSING]
                       for frames in plan]

    # Every period of the hold is lost but the first
    env.monitor.hold = True
    await env.run_periods(LOST_PERIODS + 1, edit=leave_out, check=False)
    assert env.monitor.outcomes[-LOST_PERIODS - 1:] == [HELD] + [LOST] * LOST_PERIODS
    offer(env.monitor.ticks[-1])
    await env.until(env.monitor.ticks[-1] + RELEASE)
    dut._log.info(f"hold released {RELEASE} cycles after the last lost tick")

    # Reception passes wait behind the COMMIT, so the sources wait too
    stuck_limit = env.monitor.stuck_limit
    env.monitor.stuck_limit = 3 * env.model.period_cycles
    env.monitor.backlog = True
    env.monitor.hold = False

    # Frames at every tick, because no quiet part comes until the backlog
    # has been worked off
    first = len(env.monitor.outcomes)
    for _ in range(BACKLOG_PERIODS - 1):
        offer(await env.wait_tick())
    await env.wait_tick()
    backlog = env.monitor.outcomes[first:]
    dut._log.info(f"ticks after the release: {backlog}")
    assert backlog[:3] == [HELD, LOST, EMPTY], "no tick met a reception pass"
    env.monitor.backlog = False
    env.monitor.stuck_limit = stuck_limit

    # The whole history of a channel in each period, the empty one included
    async def history(index, tick):
        await read_history(env, HISTORY_CHANNELS[index])

    await env.run_periods(len(HISTORY_CHANNELS), between=history)
    await env.run_periods(AFTER_PERIODS)
    await env.settle()
    assert env.monitor.outcomes[-AFTER_PERIODS:] == [TAKEN] * AFTER_PERIODS
    dut._log.info(env.summary())
