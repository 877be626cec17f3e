# =============================================================================
# tb_adapt_disable.py
# Channel disabled while it holds a slot
# =============================================================================

import os

import cocotb

from adapt_env import EchoCall, open_env, short_path
from slecmodel import codec
from slecmodel import regmap as rm

CALLS = (0, 1, 2, 3)
DISABLED = 1
SETTINGS = dict(msel=0, theta=240, gamma=128, qualify=1)


@cocotb.test()
async def test_disable_while_holding(dut):
    frames = int(os.environ.get("ADAPT_FRAMES", "16"))
    env = await open_env(dut)
    model = env.model
    sched = model.adapt.sched
    rng = env.numpy_rng
    taps = env.num_taps
    assert len(CALLS) <= env.params["NUM_SLOTS"], "every call must hold a slot"

    for channel in CALLS:
        call = EchoCall(rng, 2 * frames + 32, short_path(rng, taps))
        await env.start_call(channel, call, **SETTINGS)
    held = []

    # ENABLE is cleared in the quiet part of one period, so the slot still
    # runs the channel in the PROCESS of the next period. The regions are read
    # in three periods only, because the reads of one period outlast it.
    async def disable_then_read(index, tick):
        if index == frames:
            assert sched.entries[DISABLED].hold, f"channel {DISABLED} holds no slot"
            held.append(sched.entries[DISABLED].slot)
            await env.configure(DISABLED, law=codec.LINEAR, hpf=False, enable=False)
            dut._log.info(f"channel {DISABLED} disabled at cycle {env.cycle}, slot {held[0]}")
        elif frames < index <= frames + 3:
            dut._log.info(f"index {index} cycle {env.cycle}: holding "
                          f"{sched.entries[DISABLED].hold}")
            await env.read_region(rm.RB_PARK, DISABLED, taps)
            await env.read_region(rm.RB_BG, held[0], taps)

    await env.wait_tick()
    await env.run_echo(frames + 4, check_every=0, between=disable_then_read)
    await env.settle()
    dut._log.info(env.summary())


@cocotb.test()
async def test_tail_change_while_disabled(dut):
    frames = int(os.environ.get("ADAPT_FRAMES", "16"))
    env = await open_env(dut)
    model = env.model
    memory = model.adapt.memory
    sched = model.adapt.sched
    rng = env.numpy_rng
    taps = env.num_taps
    blocks = taps // 64
    assert blocks > 1, "needs a build with more than one tail block"

    for channel in CALLS:
        call = EchoCall(rng, 2 * frames + 32, short_path(rng, taps, max_delay=48))
        await env.start_call(channel, call, **SETTINGS)

    # The channel is disabled first and its slot released, then TAIL alone
    # changes while ENABLE stays clear
    async def disable_then_shorten(index, tick):
        if index == frames:
            assert memory.fg_valid[DISABLED], f"channel {DISABLED} had no transfer"
            await env.configure(DISABLED, law=codec.LINEAR, hpf=False, enable=False)
            dut._log.info(f"channel {DISABLED} disabled at cycle {env.cycle}")
        elif index == frames + 3:
            assert not sched.entries[DISABLED].hold, f"channel {DISABLED} still holds a slot"
            await env.configure(DISABLED, law=codec.LINEAR, hpf=False, enable=False,
                                tail=blocks // 2)
            dut._log.info(f"channel {DISABLED} set to {blocks // 2} blocks at cycle {env.cycle}")
        elif index > frames + 3:
            dut._log.info(f"cycle {env.cycle}: model park valid {memory.park_valid[DISABLED]}, "
                          f"foreground valid {memory.fg_valid[DISABLED]}")
            async with env.quiet_part():
                await env.apb.read(rm.stat_addr(DISABLED, rm.ST_STATE))
            await env.read_region(rm.RB_FG, DISABLED, taps // 2)

    await env.wait_tick()
    await env.run_echo(frames + 6, check_every=0, between=disable_then_shorten)
    await env.settle()
    dut._log.info(env.summary())
