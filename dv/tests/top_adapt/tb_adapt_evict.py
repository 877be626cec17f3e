# =============================================================================
# tb_adapt_evict.py
# Transfer that qualifies at the quantum end evicting its slot
# =============================================================================

import os

import cocotb

from slecmodel.adapt import CLEAR, TRANSFER
from adapt_env import EchoCall, open_env, rehearse, short_path
from slecmodel import codec
from slecmodel import regmap as rm

EVICTED = 1
NEWCOMER = 6
SHARED_GROUP = 1
OTHERS = (0, 2, 3, 4, 5, 7)
THETA = 224
GAMMA = 32
QUALIFY = 1
INTERVAL_FRAMES = 8
AFTER_FRAMES = 16
READ_CHUNK = 16

# MSEL 0 gives eight-frame intervals, and with D = 1 a transfer span of two
# of them, which is the quantum of the run after the first
XFER = rm.ch_xfer(theta=THETA, gamma=GAMMA, msel=0, d=QUALIFY)
QUANTUM = rm.transfer_span(XFER)


async def start_grouped_call(env, channel, call, group):
    """Linear channel without high-pass."""
    await env.apb.write(rm.cfg_addr(channel, rm.CH_XFER), XFER)
    await env.configure(channel, law=codec.LINEAR, hpf=False, group=group)
    env.echo.calls[channel] = call


@cocotb.test()
async def test_transfer_in_eviction_frame(dut):
    limit = int(os.environ.get("ADAPT_FRAMES", "120"))
    env = await open_env(dut)
    model = env.model
    adapt = model.adapt
    assert env.params["QUANTUM_INIT"] % INTERVAL_FRAMES == 0 and QUANTUM % INTERVAL_FRAMES == 0, \
        "interval of channel 1 must end on every quantum end"
    assert env.num_channels == 8 and env.params["NUM_SLOTS"] == 4

    # Channel 1 keeps its slot through the reservation of group 1
    rng = env.numpy_rng
    taps = env.num_taps
    await env.apb.write(rm.GROUP_BASE + 4 * SHARED_GROUP, 1)
    for channel in OTHERS + (EVICTED,):
        group = SHARED_GROUP if channel == EVICTED else 0
        call = EchoCall(rng, limit + 8, short_path(rng, taps))
        await start_grouped_call(env, channel, call, group)
    await env.apb.write(rm.QUANTUM, QUANTUM)
    newcomer = EchoCall(rng, limit + 8, short_path(rng, taps))

    # As the last interval of a quantum starts, the calls are rehearsed on a
    # copy of the model up to the quantum end. Where channel 1 transfers
    # there, a new call in its group takes the group's reserved pick at that
    # quantum end. The caps then keep channel 1 from a general pick, so it
    # loses its slot there.
    armed = []

    async def arm(index, tick):
        if armed:
            # Statistics of channel 1 are steady until its next interval end
            if len(model.outputs) == armed[0] + 2:
                for offset in (rm.ST_STATE, rm.ST_ERL, rm.ST_ERLE, rm.ST_XFER_COUNT):
                    await env.apb.read(rm.stat_addr(EVICTED, offset))
            return
        holding = adapt.sched.entries[EVICTED].hold
        last = adapt.quantum_length - adapt.quantum_frames == INTERVAL_FRAMES
        if not (last and holding):
            return
        target = adapt.boundaries + INTERVAL_FRAMES - 1
        copy = rehearse(model, env.echo.calls, lambda copy: copy.adapt.boundaries > target,
                        INTERVAL_FRAMES)
        if copy is not None and EVICTED in copy.outputs[target].transfers:
            armed.append(target)
            await start_grouped_call(env, NEWCOMER, newcomer, SHARED_GROUP)

    await env.wait_tick()
    index = 0
    while index < limit and (not armed or len(model.outputs) <= armed[0] + AFTER_FRAMES):
        index += await env.run_echo(1, check_every=1 if index % 4 == 3 else 0, between=arm)
    assert armed, f"channel {EVICTED} never transferred at a quantum end in the rehearsals"
    await env.settle()

    # The model must show the transfer and the eviction in one BOUNDARY
    boundary = armed[0]
    output = model.outputs[boundary]
    evicted = [slot for channel, slot in output.releases if channel == EVICTED]
    dut._log.info(f"BOUNDARY {boundary}: transfers {output.transfers}, "
                  f"releases {output.releases}, grants {output.grants}")
    assert EVICTED in output.transfers, f"channel {EVICTED} did not transfer at {boundary}"
    assert evicted, f"channel {EVICTED} kept its slot at {boundary}"
    assert NEWCOMER in [channel for channel, _ in output.grants], \
        f"channel {NEWCOMER} was not granted at {boundary}"
    kinds = [(kind, slot) for kind, _, slot, _ in output.copies]
    clears = [place for place, entry in enumerate(kinds) if entry == (CLEAR, evicted[0])]
    assert kinds.index((TRANSFER, evicted[0])) < min(clears, default=len(kinds)), \
        "the model clears the evicted slot before the transfer"
    assert model.adapt.memory.fg_valid[EVICTED]
    assert any(model.adapt.memory.foreground[EVICTED]), "the transferred foreground is zero"

    # Foreground and park region of channel 1, against the model
    await env.read_region(rm.RB_FG, EVICTED, taps, chunk=READ_CHUNK)
    await env.read_region(rm.RB_PARK, EVICTED, taps, chunk=READ_CHUNK)

    # Every channel's statistics after the traffic-free periods
    if os.environ.get("ALL_STATISTICS") == "1":
        await env.check_adaptation()
    dut._log.info(env.summary())
