# =============================================================================
# tb_reset_entry.py
# Reset entry cycle by cycle, in mid-traffic
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles

from slecmodel import codec
from slecmodel import regmap as rm
from slectb import item, random_words

from reset_steps import (QUIET, RESET_SPAN, check_reset_values, configure_all, dirty_registers,
                         open_env, out_of_range, restart, spoil, traffic_check)


def pending_access(env, watch, start):
    """A random APB transfer offered up to three cycles before edge start, so
    that it is still waiting or just ends there."""
    rng = env.rng
    channel = rng.randrange(env.num_channels)
    choices = [
        (True, rm.cfg_addr(channel, rm.CH_ADAPT), rng.getrandbits(32)),
        (True, rm.IRQ_ENABLE, rm.IRQ_MASK),
        (True, rm.QUANTUM, rng.randint(RESET_SPAN, 2 * RESET_SPAN)),
        (True, rm.cfg_addr(channel, rm.CH_CTRL), rm.ch_ctrl(law=1, tail=1)),
        (False, rm.stat_addr(channel, rm.ST_FRAMES), 0),
        (False, rm.IRQ_STATUS, 0),
    ]
    write, addr, data = rng.choice(choices)
    assert env.apb.idle
    return watch.offer(write, addr, data, start=start - rng.randint(0, 3))


# -----------------------------------------------------------------------------
# The ordinary cycle at the entry edge
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_entry_outputs(dut):
    """The block runs the cycle at the entry edge as usual: a tick due in it
    is issued, a stalled send-out beat stays valid and irq stays high. Every
    port is idle from the next cycle."""
    env, watch = await open_env(dut)
    rng = env.rng

    # tick due in the cycle at the entry edge
    await configure_all(env)
    await env.run_periods(1)
    await ClockCycles(dut.clk, 2)
    entry = watch.ticks[-1] + env.model.period_cycles - 1
    watch.expect(entry, "frame_tick", 0, "the previous period is still running")
    watch.expect(entry + 1, "frame_tick", 1, "the tick falls in the cycle at the entry edge")
    await watch.reset_at(entry, rng.randint(2, 6))
    await restart(env)

    # irq high across the entry edge
    await raise_range(env)
    entry = watch.edge + 20
    watch.expect(entry, "irq", 1, "RANGE is set and enabled")
    watch.expect(entry + 1, "irq", 1, "the cycle at the entry edge is ordinary")
    await watch.reset_at(entry, rng.randint(2, 6))
    await restart(env)

    # send-out stalled with TVALID high
    await configure_all(env)
    tick = env.monitor.ticks[-1]
    env.drive(tick, env.traffic.plan(env.model.reception_tags(), env.model.period_cycles))
    await env.wait_tick()
    env.monitor.hold = True
    edge = await watch.wait_ports(m_axis_sout_tvalid=1, m_axis_sout_tready=0)
    entry = edge + 2
    for at in (entry, entry + 1):
        watch.expect(at, "m_axis_sout_tvalid", 1, "a stalled beat stays valid, and the cycle "
                     "at the entry edge is ordinary")
    await watch.reset_at(entry, rng.randint(2, 6))
    env.monitor.ready_probability = 1.0
    await restart(env)

    # reset again inside the initialization stream, then a clean restart
    release = await watch.reset_at(watch.edge + 3, rng.randint(2, 4))
    await watch.reset_at(release + rng.randint(1, watch.stream_cycles), 1)
    await restart(env)
    await check_reset_values(env)
    await traffic_check(env)
    watch.assert_clean()
    dut._log.info(env.summary())


@cocotb.test()
async def test_entry_beats(dut):
    """Beats held on both slave ports are taken until rst_n falls, while an
    APB write waits. TREADY is already low in the cycle at the entry edge, so
    no beat is taken in it, and nothing taken before it survives the reset."""
    env, watch = await open_env(dut)
    rng = env.rng
    for number in range(3):
        await raise_range(env)
        entry = watch.edge + 40
        for stream in (rm.STREAM_RIN, rm.STREAM_SIN):
            words = [rng.getrandbits(32) for _ in range(64)]
            watch.hold_frame(stream, out_of_range(env), words, stop=entry + 1)
        for port in ("s_axis_rin_tready", "s_axis_sin_tready"):
            watch.expect(entry, port, 1, "a slave port takes one beat per cycle outside a pass")
            watch.expect(entry + 1, port, 0, "TREADY is gated by the reset stage in the "
                         "cycle at the entry edge")
        access = watch.offer(True, rm.cfg_addr(rng.randrange(env.num_channels), rm.CH_ADAPT),
                             rng.getrandbits(32), start=entry - number)

        # TVALID falls while rst_n is still low, as AXI allows only in reset
        await watch.reset_at(entry, rng.randint(3, 6))
        for stream in (rm.STREAM_RIN, rm.STREAM_SIN):
            taken = watch.accepted[stream]
            if not taken or taken[-1] > entry:
                watch.timing_fault(f"stream {stream}: a beat taken in the cycle at the entry "
                                   f"edge {entry}, last beats at {taken[-3:]}")
        dut._log.info(f"APB write offered {number} edges before the entry edge: done "
                      f"{access.done}, abandoned {access.abandoned}")
        await restart(env)
    await check_reset_values(env)
    watch.assert_clean()


async def raise_range(env):
    """Set RANGE with a frame beyond the build and enable its interrupt."""
    rng = env.rng
    env.drive(env.cycle, [[item(1, out_of_range(env), random_words(rng, codec.LINEAR))], []])
    await env.until(env.cycle + QUIET)
    await env.apb.write(rm.IRQ_ENABLE, 1 << rm.IRQ_RANGE)
    await env.check_registers()
    assert int(env.dut.irq.value), "irq low with RANGE set and enabled"


# -----------------------------------------------------------------------------
# Random entry points and lengths
# -----------------------------------------------------------------------------
CASES = ("frames", "send-out", "reception", "initialization", "tick")


def spoiled_plan(env):
    plan = env.traffic.plan(env.model.reception_tags(), env.model.period_cycles)
    spoil(env)(0, env.monitor.ticks[-1], plan)
    return plan


async def entry_point(env, watch, case):
    """Drive one period of traffic and return an entry edge inside the named
    activity."""
    rng = env.rng
    channels = env.num_channels
    env.drive(env.monitor.ticks[-1], spoiled_plan(env))
    now = await watch.wait_ports(frame_tick=1)
    await ClockCycles(env.dut.clk, 1)
    length = env.model.period_cycles
    if case == "frames":
        env.drive(env.monitor.ticks[-1], spoiled_plan(env))
        return now + rng.randint(60, int(0.45 * length))
    if case == "send-out":
        env.monitor.ready_probability = 0.5
        return now + rng.randint(2 * channels + 64, 2 * channels + 400)
    if case == "reception":
        return now + rng.randint(3, channels + 8)
    if case == "tick":
        return now + length - rng.randint(0, 2)
    release = await watch.reset_at(now + rng.randint(40, 400), rng.randint(1, 4))
    return release + rng.randint(1, watch.stream_cycles)


@cocotb.test()
async def test_entry_random_points(dut):
    """Resets of one, two and several cycles at random points of the traffic,
    each with an APB transfer waiting. Before a one-cycle pulse every
    writable register is given another value, and after it every register
    must read its reset value and the model must follow a restart."""
    env, watch = await open_env(dut)
    rng = env.rng
    plan = [(case, cycles) for case in CASES for cycles in (1, 2, rng.randint(3, 12))]
    rng.shuffle(plan)
    for number, (case, cycles) in enumerate(plan):
        await configure_all(env)
        if cycles == 1:
            await dirty_registers(env)
        entry = await entry_point(env, watch, case)
        access = pending_access(env, watch, entry)
        await watch.reset_at(entry, cycles)
        dut._log.info(f"reset of {cycles} cycles during {case} at edge {entry}, APB "
                      f"0x{access.addr:05x} done {access.done} abandoned {access.abandoned}")
        env.monitor.ready_probability = 1.0
        await restart(env)
        if cycles == 1:
            await check_reset_values(env)
        if cycles == 1 or number == len(plan) - 1:
            await traffic_check(env, periods=1)
    watch.assert_clean()
    dut._log.info(env.summary())
