# =============================================================================
# tb_cover_overrun.py
# Overrun while the suppressor holds the end of PROCESS
# =============================================================================

import cocotb
from cocotb.triggers import RisingEdge

from slecmodel import HELD, LOST, TAKEN, codec
from slecmodel import regmap as rm
from slectb import TopEnv

LAWS = (codec.LINEAR, codec.ALAW, codec.ULAW)
RELEASE = 300
# Frames of the period still to come when send-out stops, tried in turn
OFFSETS = (6, 7, 5, 8, 4, 9, 10)
# Cycles that the stall may last before the attempt is given up
WATCH = 400


async def open_env(dut):
    env = TopEnv(dut, cocotb.RANDOM_SEED)
    await env.start()
    await env.until(env.monitor.ticks[-1] + 300)
    for channel in range(env.num_channels):
        await env.configure(channel, law=LAWS[channel % 3], hpf=env.rng.random() < 0.5)
    await env.wait_tick()
    await env.run_periods(2)
    return env


async def stall_near_end(env, remaining, seen):
    """Stop send-out once slec_fg has handed the frame that leaves remaining
    frames to come. When slec_nlp then holds back the end of PROCESS with
    frames still inside, the stall is kept. Otherwise send-out is released
    early enough for the period to end before its tick."""
    dut = env.dut
    last = env.num_channels - 1 - remaining
    while True:
        await RisingEdge(dut.clk)
        if int(dut.u_nlp.fg_cf_valid.value) and int(dut.u_nlp.fg_cf_ready.value) and \
                int(dut.u_nlp.fg_cf_channel.value) == last:
            break
    env.monitor.hold = True
    for _ in range(WATCH):
        await RisingEdge(dut.clk)
        if int(dut.u_nlp.done_pending_reg.value) and not int(dut.u_nlp.nlp_done.value):
            seen.append(env.cycle)
            return
    env.monitor.hold = False


async def held_period(env, ticks):
    """Periods of traffic until send-out stops with the end of PROCESS held
    by slec_nlp, then held across ticks ticks. Returns whether it happened."""
    for remaining in OFFSETS:
        seen = []
        tick = env.monitor.ticks[-1]
        plan = env.traffic.plan(env.model.reception_tags(), env.model.period_cycles)
        env.drive(tick, plan)
        cocotb.start_soon(stall_near_end(env, remaining, seen))
        await env.wait_tick()
        if not seen:
            await env.run_periods(1)
            continue
        if ticks == 2:
            await env.run_periods(1, check=False)
        tick = env.monitor.ticks[-1]
        await env.until(tick + RELEASE // 2)
        await env.apb.read(rm.STATUS)
        await env.apb.read(rm.OVERRUN_COUNT)
        await env.apb.read(rm.LOST_COUNT)
        await env.until(tick + RELEASE)
        env.monitor.hold = False
        env.dut._log.info(f"send-out stopped {remaining} frames before the end, "
                          f"NLP held PROCESS at cycle {seen[0]}")
        return True
    return False


@cocotb.test()
async def test_overrun_nlp_stall(dut):
    """Send-out stops while the last frames of a period are still ahead of
    slec_nlp and stays low across one tick, later across two. Every frame
    is compared with the model, and exactly one period is lost."""
    env = await open_env(dut)
    model = env.model

    assert await held_period(env, ticks=1), "the NLP never held the end of PROCESS"
    assert env.monitor.outcomes[-1] == HELD
    await env.run_periods(3)
    assert model.overrun_count == 1 and model.lost_count == 0

    assert await held_period(env, ticks=2), "the NLP never held the end of PROCESS"
    assert env.monitor.outcomes[-2:] == [HELD, LOST]
    await env.run_periods(3)
    await env.settle()
    assert env.monitor.outcomes[-5:] == [TAKEN] * 5
    assert model.overrun_count == 2 and model.lost_count == 1
    dut._log.info(env.summary())
