# =============================================================================
# tb_cover_slots.py
# Slot handovers, re-grants and changes while holding
# =============================================================================

import os

import cocotb
import numpy as np

from slecmodel.adapt import CLEAR
from adapt_env import EchoCall, open_env, short_path
from slecmodel import codec
from slecmodel import regmap as rm

FLOOR_CHANNEL = 0
CONVERGED = 2
HOLDERS = (4, 5)
NEWCOMER = 6
FLOOR_FIELD = 0xFFFF
FLOOR_POWER = FLOOR_FIELD << 16
# D = 1 and relaxed conditions, so that the foreground is valid early
SETTINGS = dict(msel=0, theta=240, gamma=128, qualify=1)
AFTER_FRAMES = 24


async def set_floor(env, channel, field):
    """CH_ADAPT with the reset step size and proportionality."""
    value = rm.CFG_RESET_FIXED[rm.CH_ADAPT] & 0xFFFF
    await env.apb.write(rm.cfg_addr(channel, rm.CH_ADAPT), value | (field << 16))


async def set_inhibit(env, channel, inhibit):
    await env.configure(channel, law=codec.LINEAR, hpf=False, inhibit=inhibit)


def running_power(frames, taps):
    """Largest sum of x squared over any window of the tail."""
    samples = np.concatenate([np.asarray(frame, dtype=np.int64) for frame in frames])
    squares = np.concatenate([np.zeros(taps, dtype=np.int64), samples ** 2])
    window = np.convolve(squares, np.ones(taps, dtype=np.int64), mode="valid")
    return int(window.max())


def slot_of(model, channel):
    entry = model.adapt.sched.entries[channel]
    return entry.slot if entry.hold else None


def stream_resets(model, boundary, channel):
    return [slot for slot, owner, reset, _ in model.outputs[boundary].slots
            if owner == channel and reset]


# -----------------------------------------------------------------------------
# Slot handed from a channel at the power floor to a converged channel
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_handover_from_floor(dut):
    limit = int(os.environ.get("ADAPT_FRAMES", "160"))
    env = await open_env(dut)
    model = env.model
    quantum = env.params["QUANTUM_INIT"]
    assert env.params["NUM_SLOTS"] == 4

    # One channel held under its floor, one that converges, two more holders
    rng = env.numpy_rng
    taps = env.num_taps
    calls = {}
    for channel in (FLOOR_CHANNEL, CONVERGED) + HOLDERS + (NEWCOMER,):
        calls[channel] = EchoCall(rng, limit + AFTER_FRAMES + 8, short_path(rng, taps))
    peak = running_power(calls[FLOOR_CHANNEL].receive_in, taps)
    assert peak < FLOOR_POWER, f"receive-in power {peak} reaches the floor {FLOOR_POWER}"
    await set_floor(env, FLOOR_CHANNEL, FLOOR_FIELD)
    for channel in (FLOOR_CHANNEL, CONVERGED) + HOLDERS:
        await env.start_call(channel, calls[channel], **SETTINGS)

    # Free the converged channel's slot for a newcomer, then, once the
    # newcomer holds it, hand the converged channel the floor channel's slot.
    # Both steps avoid quantum ends, where the reallocation would choose the
    # slots instead.
    steps = []

    async def step(index, tick):
        boundary = model.adapt.boundaries
        if boundary % quantum in (0, quantum - 1):
            return
        if not steps and model.adapt.memory.fg_valid[CONVERGED] and \
                slot_of(model, CONVERGED) is not None and slot_of(model, FLOOR_CHANNEL) is not None:
            steps.append(boundary)
            await set_inhibit(env, CONVERGED, True)
            await env.start_call(NEWCOMER, calls[NEWCOMER], **SETTINGS)
        elif len(steps) == 1 and boundary >= steps[0] + 1 and \
                slot_of(model, NEWCOMER) is not None:
            steps.append(boundary)
            await set_inhibit(env, CONVERGED, False)
            await set_inhibit(env, FLOOR_CHANNEL, True)

    await env.wait_tick()
    index = 0
    while index < limit and (len(steps) < 2 or len(model.outputs) < steps[1] + AFTER_FRAMES):
        await env.run_echo(1, check_every=4, between=step)
        index += 1
    assert len(steps) == 2, f"the handover was not reached in {limit} periods"
    await env.settle()

    # The model shows the floor channel's slot going to the converged channel
    handover = steps[1]
    output = model.outputs[handover]
    released = [slot for channel, slot in output.releases if channel == FLOOR_CHANNEL]
    granted = [slot for channel, slot in output.grants if channel == CONVERGED]
    dut._log.info(f"BOUNDARY {handover}: releases {output.releases}, grants {output.grants}")
    assert released and granted == released, "the floor channel's slot went elsewhere"
    slot = granted[0]
    assert model.adapt.memory.fg_valid[CONVERGED]
    assert slot in stream_resets(model, handover + 1, CONVERGED), "slot not reset at handover"
    assert (CLEAR, CONVERGED, slot) in [copy[:3] for copy in output.copies]

    # Background, statistics and transfers against the model
    await env.read_region(rm.RB_BG, slot, taps)
    await env.check_adaptation()
    dut._log.info(env.summary())


# -----------------------------------------------------------------------------
# Converged channel re-granted into a slot unused since reset
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_regrant_unused_slot(dut):
    limit = int(os.environ.get("ADAPT_FRAMES", "160"))
    env = await open_env(dut)
    model = env.model
    quantum = env.params["QUANTUM_INIT"]

    # A single call takes the first slot, so the others stay unused
    rng = env.numpy_rng
    taps = env.num_taps
    call = EchoCall(rng, limit + AFTER_FRAMES + 8, short_path(rng, taps))
    await env.start_call(CONVERGED, call, **SETTINGS)
    used = set()
    steps = []

    async def step(index, tick):
        boundary = model.adapt.boundaries
        for output in model.outputs:
            used.update(slot for _, slot in output.grants)
        if boundary % quantum in (0, quantum - 1):
            return
        if not steps and model.adapt.memory.fg_valid[CONVERGED] and \
                slot_of(model, CONVERGED) is not None:
            steps.append(boundary)
            await set_inhibit(env, CONVERGED, True)
        elif len(steps) == 1 and boundary >= steps[0] + 1:
            steps.append(boundary)
            await set_inhibit(env, CONVERGED, False)
        elif len(steps) >= 2:
            await env.apb.read(rm.stat_addr(CONVERGED, rm.ST_XFER_COUNT))
            await env.apb.read(rm.stat_addr(CONVERGED, rm.ST_STATE))

    await env.wait_tick()
    index = 0
    while index < limit and (len(steps) < 2 or len(model.outputs) < steps[1] + AFTER_FRAMES):
        await env.run_echo(1, check_every=4, between=step)
        index += 1
    assert len(steps) == 2, f"the re-grant was not reached in {limit} periods"
    await env.settle()

    # The re-grant took a slot that no channel had held since reset
    regrant = steps[1]
    output = model.outputs[regrant]
    granted = [slot for channel, slot in output.grants if channel == CONVERGED]
    earlier = {slot for past in model.outputs[:regrant] for _, slot in past.grants}
    dut._log.info(f"BOUNDARY {regrant}: grants {output.grants}, slots used before {earlier}")
    assert granted and granted[0] not in earlier, "the re-grant reused a slot"
    slot = granted[0]
    assert (CLEAR, CONVERGED, slot) in [copy[:3] for copy in output.copies]
    transfers = [number for number, past in enumerate(model.outputs)
                 if number > regrant and CONVERGED in past.transfers]
    assert transfers, "no transfer followed the re-grant"
    dut._log.info(f"transfers after the re-grant at {transfers[:8]}")

    await env.read_region(rm.RB_BG, slot, taps)
    await env.check_adaptation()
    dut._log.info(env.summary())


# -----------------------------------------------------------------------------
# Law, tail and group changed while slots are held
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_changes_while_holding(dut):
    frames = int(os.environ.get("ADAPT_FRAMES", "24"))
    env = await open_env(dut)
    model = env.model
    rng = env.numpy_rng
    taps = env.num_taps
    assert taps >= 128, "the tail change needs two blocks of 64 taps"
    law_channel, tail_channel, group_channel = HOLDERS + (NEWCOMER,)
    for channel in (law_channel, tail_channel, group_channel):
        call = EchoCall(rng, 2 * frames + 8, short_path(rng, taps // 2))
        await env.start_call(channel, call, **SETTINGS)
    await env.wait_tick()
    await env.run_echo(frames // 2, check_every=4)
    holding = [channel for channel in (law_channel, tail_channel, group_channel)
               if slot_of(model, channel) is not None]
    assert len(holding) == 3, f"only {holding} hold a slot"

    # The law channel's call ends with the change, because its frames stay
    # linear. The tail halves and the group moves with their calls running.
    async def change(index, tick):
        if index == 0:
            del env.echo.calls[law_channel]
            await env.configure(law_channel, law=codec.ALAW, hpf=False)
            await env.configure(tail_channel, law=codec.LINEAR, hpf=False, tail=taps // 128)
            await env.configure(group_channel, law=codec.LINEAR, hpf=False, group=1)

    await env.run_echo(frames // 2, check_every=2, between=change)
    await env.settle()
    await env.check_adaptation()
    dut._log.info(env.summary())
