# =============================================================================
# tb_reset_release.py
# Reset release, initialization stream and the first accesses
# =============================================================================

import cocotb

from slecmodel import codec
from slecmodel import regmap as rm
from slectb import random_words

from reset_steps import (check_reset_values, open_env, out_of_range, restart,
                         traffic_check)


def pass_cycles(env):
    return max(env.num_channels + 8, 40)


async def first_accesses(env, watch, cycles, offer_at):
    """Reset for cycles edges. APB transfers and one frame on each slave port
    are offered at offer_at edges after the release edge (1 is the cycle
    after it) and held until taken. Returns the release record and the four
    APB transfers."""
    rng = env.rng
    channels = env.num_channels
    entry = watch.edge + 4
    release_edge = entry + cycles
    start = release_edge + offer_at
    channel = rng.randrange(channels)
    value = rng.getrandbits(32)
    write = watch.offer(True, rm.cfg_addr(channel, rm.CH_ADAPT), value, start=start)
    readback = watch.offer(False, rm.cfg_addr(channel, rm.CH_ADAPT), start=start)
    enable = watch.offer(True, rm.IRQ_ENABLE, rm.IRQ_MASK, start=start)
    status = watch.offer(False, rm.IRQ_ENABLE, start=start)

    # Receive-in carries a frame beyond the build and send-in a frame of a
    # disabled channel, so that the model decides both outcomes.
    rin = random_words(rng, codec.LINEAR)
    sin = random_words(rng, codec.ALAW)
    far = out_of_range(env)
    watch.at(start - 1, lambda: watch.hold_frame(rm.STREAM_RIN, far, rin, stop=start + 4096))
    watch.at(start - 1, lambda: watch.hold_frame(rm.STREAM_SIN, 0, sin, stop=start + 4096))
    await watch.reset_at(entry, cycles)
    await status.finished.wait()
    release = watch.last_release
    assert release.edge == release_edge
    return release, (write, readback, enable, status)


def check_first(env, watch, release, accesses):
    """Bounds that the specification gives for the first accesses."""
    channels = env.num_channels
    write, readback, enable, status = accesses
    tick = release.tick
    if tick is None:
        raise AssertionError("no frame_tick after the release")
    for access in accesses:
        if not access.checked:
            raise AssertionError(f"APB 0x{access.addr:05x} done at {access.done} was not "
                                 "checked against the model")
    # A per-channel access waits at most 2 x NUM_CHANNELS + 32 cycles while a
    # configuration pass runs, counted here from the tick that starts it.
    if write.done > tick + 2 * channels + 32:
        watch.timing_fault(f"per-channel write done {write.done - tick} edges after the "
                           f"first tick, bound {2 * channels + 32}")
    for stream, edge in enumerate(release.tready):
        taken = watch.accepted[stream]
        if edge is None or not taken:
            raise AssertionError(f"stream {stream}: no beat taken after the release")
        if taken[0] != edge:
            watch.timing_fault(f"stream {stream}: first TREADY at {edge}, first beat at "
                               f"{taken[0]}")
        if not tick < edge <= tick + pass_cycles(env):
            watch.timing_fault(f"stream {stream}: first TREADY {edge - tick} edges after "
                               f"the first tick, expected 1 to {pass_cycles(env)}")
    env.dut._log.info(
        f"release at edge {release.edge}: first tick +{tick - release.edge}, first PREADY "
        f"+{release.pready - release.edge}, APB done at "
        f"{[a.done - release.edge for a in accesses]}, first TREADY "
        f"{[e - release.edge for e in release.tready]}")


@cocotb.test()
async def test_first_accesses(dut):
    """After resets of one, two and several cycles, APB transfers and AXI
    frames are held from the cycle after the release edge, and offered
    exactly when the initialization stream ends, so that each is taken in
    the first cycle its port is ready."""
    env, watch = await open_env(dut)
    rng = env.rng
    length = watch.stream_cycles
    for cycles in (1, 2, 3, rng.randint(4, 24)):
        for offer_at in (1, length + 1, length + 2):
            release, accesses = await first_accesses(env, watch, cycles, offer_at)
            await restart(env)
            check_first(env, watch, release, accesses)
            await env.apb.read(rm.RANGE_COUNT)
            await env.apb.read(rm.stat_addr(0, rm.ST_ERRORS))
            await env.drain_events()
    await check_reset_values(env)
    await traffic_check(env)
    watch.assert_clean()
    dut._log.info(env.summary())


@cocotb.test()
async def test_release_idle_ports(dut):
    """Every port is idle from the cycle after the entry edge to the end of
    the initialization stream. An APB access phase is open at the entry edge,
    a new transfer waits from the cycle after the release edge, and both
    slave ports offer a frame from the cycle after the entry edge."""
    env, watch = await open_env(dut)
    rng = env.rng
    for cycles in (1, 2, rng.randint(3, 40)):
        entry = watch.edge + 6
        release_edge = entry + cycles
        before = watch.offer(False, rm.ID, start=entry - 1)
        after = watch.offer(False, rm.ID, start=release_edge + 1)
        for stream in (rm.STREAM_RIN, rm.STREAM_SIN):
            words = random_words(rng, codec.LINEAR)
            channel = out_of_range(env)
            watch.at(entry, lambda s=stream, c=channel, w=words:
                     watch.hold_frame(s, c, w, stop=release_edge + 4096))
        await watch.reset_at(entry, cycles)
        await after.finished.wait()
        await restart(env)
        dut._log.info(f"reset of {cycles} cycles: ID read at the entry edge done "
                      f"{before.done}, abandoned {before.abandoned}; ID read from the release "
                      f"done {after.done - release_edge} edges after the release edge")
    watch.assert_clean()
