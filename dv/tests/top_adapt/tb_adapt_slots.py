# =============================================================================
# tb_adapt_slots.py
# Slots handed over at quantum ends, park, warm load and slot reset
# =============================================================================

import os

import cocotb

from slecmodel.adapt import CLEAR
from adapt_env import EchoCall, call_span, open_env, short_path
from slecmodel import regmap as rm

LOUD_CHANNEL = 3
LOUD_DBFS = -6.0
QUIET_DBFS = -42.0
# Relaxed conditions with D = 1, so that warm-loaded models reach the
# foreground. The transfer span of 16 frames is also the quantum of the run.
SETTINGS = dict(msel=0, theta=240, gamma=128, qualify=1)


@cocotb.test()
async def test_slot_handover(dut):
    frames = int(os.environ.get("ADAPT_FRAMES", "96"))
    switch = frames // 2
    env = await open_env(dut)
    assert env.num_channels > env.params["NUM_SLOTS"], "needs more channels than slots"

    # Every channel requests, one of them loud
    rng = env.numpy_rng
    taps = env.num_taps
    for channel in range(env.num_channels):
        level = LOUD_DBFS if channel == LOUD_CHANNEL else -20.0
        call = EchoCall(rng, frames + 8, short_path(rng, taps), level_dbfs=level)
        await env.start_call(channel, call, **SETTINGS)
    await env.apb.write(rm.QUANTUM, call_span(**SETTINGS))

    # The loud call ends and a quiet one starts on the same channel
    switch_at = []

    async def new_call(index, tick):
        if index % 8 == 5:
            for slot in range(env.params["NUM_SLOTS"]):
                await env.read_region(rm.RB_BG, slot, 4)
        if index == switch - 1:
            switch_at.append(len(env.model.outputs))
            quiet = EchoCall(rng, frames + 8, short_path(rng, taps), level_dbfs=QUIET_DBFS)
            await env.start_call(LOUD_CHANNEL, quiet, new_call=True, **SETTINGS)

    await env.wait_tick()
    await env.run_echo(frames, check_every=2, between=new_call)
    await env.settle()
    await env.check_adaptation()

    # Eviction, and a grant of a channel that held a slot before, took place
    releases = sum(len(output.releases) for output in env.model.outputs)
    clears = sum(1 for output in env.model.outputs for copy in output.copies
                 if copy[0] == CLEAR)
    dut._log.info(f"{releases} releases, {clears} grants, transfers {env.model.xfer_counts}")
    assert releases and clears, "no slot was handed over"
    parked = set()
    from_park = 0
    for output in env.model.outputs:
        parked.update(channel for channel, _ in output.releases)
        from_park += sum(1 for kind, channel, _, _ in output.copies
                         if kind == CLEAR and channel in parked)
    assert from_park, "no channel was granted again after a release"
    resets = [number for number, output in enumerate(env.model.outputs)
              for _, channel, reset, _ in output.slots if reset and channel == LOUD_CHANNEL]
    assert resets and resets[-1] >= switch_at[0], \
        "the quiet call never ran on a reset slot"

    # Park regions and the slots as they stand
    for channel in range(env.num_channels):
        await env.read_region(rm.RB_PARK, channel, taps)
    for slot in range(env.params["NUM_SLOTS"]):
        await env.read_region(rm.RB_BG, slot, taps)
    dut._log.info(env.summary())
