# =============================================================================
# tb_top_reset.py
# Register map, access rules, reset and the first cycles after it
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles

from slecmodel import codec
from slecmodel import regmap as rm
from slectb import TopEnv, item, random_words

LAWS = (codec.LINEAR, codec.ALAW, codec.ULAW)
QUIET = 300


async def open_env(dut):
    env = TopEnv(dut, cocotb.RANDOM_SEED)
    await env.start()
    await env.until(env.monitor.ticks[-1] + QUIET)
    return env


def global_addresses(env):
    groups = [rm.GROUP_BASE + 4 * g for g in range(8)]
    return [rm.ID, rm.BUILD, rm.SLOTS, rm.FRAME_CYCLES, rm.QUANTUM, rm.STATUS,
            rm.IRQ_STATUS, rm.IRQ_ENABLE, rm.EVENT, rm.EVENT_STATUS,
            rm.OVERRUN_COUNT, rm.LOST_COUNT, rm.RANGE_COUNT, rm.RB_ADDR] + groups


# -----------------------------------------------------------------------------
# Reset values
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_reset_values(dut):
    env = await open_env(dut)
    for addr in global_addresses(env):
        await env.apb.read(addr)
    for channel in range(env.num_channels):
        for offset in (rm.CH_CTRL, rm.CH_ADAPT, rm.CH_XFER, rm.CH_TIME, rm.CH_CMD):
            await env.apb.read(rm.cfg_addr(channel, offset))
        for offset in range(rm.ST_STATE, rm.ST_ERRORS + 4, 4):
            await env.apb.read(rm.stat_addr(channel, offset))
    # RB_DATA of a foreground never transferred is zero and steps the element
    await env.apb.read(rm.RB_DATA)
    await env.apb.read(rm.RB_DATA)
    await env.apb.read(rm.RB_ADDR)
    dut._log.info(env.summary())


# -----------------------------------------------------------------------------
# Access rules
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_access_rules(dut):
    env = await open_env(dut)
    apb = env.apb
    channels = env.num_channels
    tail_limit = env.num_taps // 64
    groups = env.params["NUM_GROUPS"]
    history = env.num_taps + 8

    # PSTRB other than 0xF
    for strb in (0x0, 0x1, 0x7, 0xE):
        await apb.write(rm.IRQ_ENABLE, 0x7FF, strb=strb)
        await apb.write(rm.cfg_addr(1, rm.CH_ADAPT), 0x12345678, strb=strb)
    await apb.read(rm.IRQ_ENABLE)
    await apb.read(rm.cfg_addr(1, rm.CH_ADAPT))

    # unmapped addresses and channels beyond the build
    unmapped = [0x00001, 0x00006, 0x00083, rm.cfg_addr(1, 2), 0x0003C, 0x00060, 0x0007C,
                0x0009C, 0x0FFFC, rm.stat_addr(2, 0x1C), rm.stat2_addr(0, 0x0C),
                rm.stat2_addr(3, 0x10), rm.stat2_addr(7, 0x1C), 0x3FFFC,
                rm.cfg_addr(channels, rm.CH_CTRL), rm.cfg_addr(511, rm.CH_ADAPT),
                rm.cfg_addr(2047, rm.CH_CMD), rm.cfg_addr(channels, rm.CH_TONE),
                rm.stat_addr(channels, rm.ST_FRAMES), rm.stat_addr(2047, rm.ST_STATE),
                rm.stat2_addr(channels, rm.ST_NOISE)]
    for addr in unmapped:
        await apb.read(addr)
        await apb.write(addr, 0xFFFFFFFF)

    # read-only registers
    for addr in (rm.ID, rm.BUILD, rm.SLOTS, rm.STATUS, rm.EVENT, rm.EVENT_STATUS,
                 rm.OVERRUN_COUNT, rm.LOST_COUNT, rm.RANGE_COUNT, rm.RB_DATA,
                 rm.ecc_count_addr(0), rm.ecc_capture_addr(3),
                 rm.stat_addr(0, rm.ST_FRAMES), rm.stat_addr(5, rm.ST_STATE),
                 rm.stat2_addr(1, rm.ST_NOISE), rm.stat2_addr(6, rm.ST_NEAR_CLIPPED)):
        await apb.write(addr, 0x5A5A5A5A)
        await apb.read(addr)

    # illegal field values
    await apb.write(rm.FRAME_CYCLES, 0)
    await apb.write(rm.FRAME_CYCLES, rm.FRAME_CYCLES_MIN - 1)
    await apb.write(rm.FRAME_CYCLES, 0xFFF00000)
    await apb.write(rm.QUANTUM, 0)
    await apb.write(rm.QUANTUM, 0xFFFF0000)
    for group in range(groups, 8):
        await apb.write(rm.GROUP_BASE + 4 * group, 0)
    ctrl = rm.cfg_addr(2, rm.CH_CTRL)
    for value in (rm.ch_ctrl(enable=False, law=3, tail=1),
                  rm.ch_ctrl(enable=False, tail=0),
                  rm.ch_ctrl(enable=False, tail=tail_limit + 1),
                  rm.ch_ctrl(enable=False, tail=31),
                  rm.ch_ctrl(enable=False, tail=1, group=7)):
        await apb.write(ctrl, value)
    await apb.write(rm.cfg_addr(2, rm.CH_XFER), 0x000F20E0)
    for addr in (rm.FRAME_CYCLES, rm.QUANTUM, ctrl, rm.cfg_addr(2, rm.CH_XFER)):
        await apb.read(addr)

    # group reservations may not exceed the slot count
    slots = env.params["NUM_SLOTS"]
    await apb.write(rm.GROUP_BASE, slots - 1)
    await apb.write(rm.GROUP_BASE + 4, 2)
    await apb.write(rm.GROUP_BASE + 4, 1)
    await apb.write(rm.GROUP_BASE, slots)
    await apb.write(rm.GROUP_BASE + 4 * (groups - 1), 0x1FF)
    for group in range(groups):
        await apb.read(rm.GROUP_BASE + 4 * group)

    # unused bits read as zero
    await apb.write(rm.IRQ_ENABLE, 0xFFFFFFFF)
    await apb.write(rm.RB_ADDR, 0xFFFFFFFF)
    for offset in (rm.CH_ADAPT, rm.CH_XFER, rm.CH_TIME, rm.CH_DETECT, rm.CH_NLP, rm.CH_TONE):
        await apb.write(rm.cfg_addr(4, offset), 0xFFFFFFFF)
    await apb.write(ctrl, rm.ch_ctrl(enable=False, law=2, bypass=True, mute=True,
                                     hpf=False, ipnlms=True, inhibit=True,
                                     group=groups - 1, tail=tail_limit) | 0xFFE0F800)
    await apb.write(ctrl, rm.ch_ctrl(enable=False, law=2, tail=tail_limit) | 0x0000F800)
    for addr in (rm.IRQ_ENABLE, rm.RB_ADDR, ctrl, rm.cfg_addr(4, rm.CH_ADAPT),
                 rm.cfg_addr(4, rm.CH_XFER), rm.cfg_addr(4, rm.CH_TIME),
                 rm.cfg_addr(4, rm.CH_CMD), rm.cfg_addr(4, rm.CH_DETECT),
                 rm.cfg_addr(4, rm.CH_NLP), rm.cfg_addr(4, rm.CH_TONE)):
        await apb.read(addr)

    # tone globals keep every bit
    for addr in (rm.TONE_FREQ, rm.TONE_RELEASE):
        await apb.read(addr)
        await apb.write(addr, 0xA5A5FFFF)
        await apb.read(addr)

    # readback outside the build
    for kind, index, element in ((rm.RB_FG, 0, env.num_taps), (rm.RB_FG, channels, 0),
                                 (rm.RB_BG, slots, 0), (rm.RB_BG, 0, env.num_taps),
                                 (rm.RB_HIST, 0, history),
                                 (rm.RB_HIST, channels, 0), (rm.RB_PARK, 0, env.num_taps),
                                 (rm.RB_PARK, 511, 0)):
        await apb.write(rm.RB_ADDR, rm.rb_addr(kind, index, element))
        await apb.read(rm.RB_DATA)
    for kind, index, element in ((rm.RB_FG, channels - 1, env.num_taps - 1),
                                 (rm.RB_HIST, channels - 1, history - 1)):
        await apb.write(rm.RB_ADDR, rm.rb_addr(kind, index, element))
        await apb.read(rm.RB_DATA)
    dut._log.info(env.summary())


@cocotb.test()
async def test_rb_data_write_refused(dut):
    """A refused write to RB_DATA must leave RB_ADDR alone."""
    env = await open_env(dut)
    await env.apb.write(rm.RB_DATA, 0x5A5A5A5A)
    await env.apb.read(rm.RB_ADDR)
    await env.apb.read(rm.RB_DATA)


@cocotb.test()
async def test_unmapped_write_aliases(dut):
    """A refused write to an unmapped address must change no register."""
    env = await open_env(dut)
    channels = env.num_channels
    rw = [rm.FRAME_CYCLES, rm.QUANTUM, rm.IRQ_ENABLE, rm.RB_ADDR, rm.GROUP_BASE,
          rm.TONE_FREQ, rm.TONE_RELEASE, rm.ECC_SCRUB, rm.INJECT_ADDR, rm.INJECT_BITS,
          rm.cfg_addr(0, rm.CH_ADAPT),
          rm.cfg_addr(channels - 1, rm.CH_TIME), rm.cfg_addr(0, rm.CH_DETECT),
          rm.cfg_addr(channels - 1, rm.CH_TONE)]
    for addr in (0x0003C, 0x00060, 0x0007C, 0x0009C, 0x0FFFC, rm.stat_addr(2, 0x1C),
                 rm.stat2_addr(0, 0x0C), 0x3FFFC, rm.cfg_addr(channels, rm.CH_CTRL),
                 rm.cfg_addr(511, rm.CH_ADAPT), rm.cfg_addr(channels, rm.CH_NLP),
                 rm.stat_addr(channels, rm.ST_FRAMES)):
        await env.apb.write(addr, 0xFFFFFFFF)
        for other in rw:
            await env.apb.read(other)



@cocotb.test()
async def test_taps_beyond_tail(dut):
    """Foreground and park taps at or above the tail read as zero."""
    env = await open_env(dut)
    await env.configure(5, law=codec.ALAW, tail=1)
    await env.configure(6, enable=False, tail=1)
    await env.wait_tick()
    await env.run_periods(2)
    await env.until(env.monitor.ticks[-1] + QUIET)
    for channel in (5, 6):
        for kind in (rm.RB_FG, rm.RB_PARK):
            await env.apb.write(rm.RB_ADDR, rm.rb_addr(kind, channel, 62))
            for _ in range(6):
                await env.apb.read(rm.RB_DATA)
    await env.settle()


@cocotb.test()
async def test_sharing_rule(dut):
    """Random CH_CTRL and GROUP_RESERVE writes against the group sharing
    rule, in the quiet part of each period so that ENABLE meets no pass."""
    env = await open_env(dut)
    rng = env.rng
    groups = env.params["NUM_GROUPS"]
    refused = 0
    for _ in range(4):
        tick = env.monitor.ticks[-1]
        await env.until(tick + QUIET)
        while env.cycle < tick + env.model.period_cycles - 400:
            if rng.random() < 0.3:
                group = rng.randrange(groups)
                addr = rm.GROUP_BASE + 4 * group
                refused += await env.apb.write(addr, rng.randint(0, 5))
            else:
                channel = rng.randrange(env.num_channels)
                addr = rm.cfg_addr(channel, rm.CH_CTRL)
                value = rm.ch_ctrl(enable=rng.random() < 0.7, group=rng.randrange(groups),
                                   law=rng.choice(LAWS), tail=1)
                refused += await env.apb.write(addr, value)
            await env.apb.read(addr)
        await env.wait_tick()
    await env.settle()
    assert refused >= 10, f"only {refused} writes were refused"
    dut._log.info(env.summary())

# -----------------------------------------------------------------------------
# First cycles after reset
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_first_cycle_after_reset(dut):
    """An APB write and an AXI frame offered in the first cycle after reset,
    and offered around the first tick, which ends the idle ports."""
    env = await open_env(dut)
    first_tick = env.monitor.first_tick

    def offer(delay, value):
        async def go():
            if delay:
                await ClockCycles(dut.clk, delay)
            env.apb.write_nowait(rm.cfg_addr(3, rm.CH_ADAPT), value)
            words = random_words(env.rng, codec.LINEAR)
            env.drive(env.cycle, [[item(0, env.num_channels + 5, words)],
                                  [item(0, 0, words)]])
        return lambda: cocotb.start_soon(go())

    for delay in [0] + list(range(first_tick - 3, first_tick + 3)):
        value = 0x00200040 + delay
        await env.reset(on_release=offer(delay, value))
        await env.wait_tick()
        await env.apb.wait()
        env.model.write(rm.cfg_addr(3, rm.CH_ADAPT), value)
        await env.until(env.monitor.ticks[-1] + QUIET)

        # A write waiting since the release edge completes only after the tick
        first_pready = env.monitor.first_pready
        if first_pready is None or first_pready <= first_tick:
            raise AssertionError(f"PREADY first high at edge {first_pready} after the "
                                 f"release edge, the first tick is at edge {first_tick}")
        await env.apb.read(rm.cfg_addr(3, rm.CH_ADAPT))
        await env.apb.read(rm.RANGE_COUNT)
        await env.apb.read(rm.IRQ_STATUS)
        await env.apb.read(rm.stat_addr(0, rm.ST_ERRORS))
        await env.drain_events()
    dut._log.info(env.summary())


# -----------------------------------------------------------------------------
# Reset in mid-traffic
# -----------------------------------------------------------------------------
async def configure_all(env):
    for channel in range(env.num_channels):
        await env.configure(channel, law=LAWS[channel % 3], hpf=env.rng.random() < 0.5,
                            bypass=channel == 4)
    await env.wait_tick()


@cocotb.test()
async def test_reset_mid_traffic(dut):
    env = await open_env(dut)
    rng = env.rng
    await configure_all(env)
    await env.run_periods(2)

    # during send-out, during frame reception, during the reception pass,
    # during a held tick, during the initialization stream, and a pulse of one
    # cycle during frame reception
    for case in ("send-out", "frames", "reception", "held", "init", "pulse"):
        tick = env.monitor.ticks[-1]
        plan = env.traffic.plan(env.model.reception_tags(), env.model.period_cycles)
        env.drive(tick, plan)
        if case == "send-out":
            env.monitor.ready_probability = 0.5
            await env.until(tick + rng.randint(120, 300))
        elif case == "frames":
            await env.until(tick + rng.randint(600, 1500))
        elif case == "reception":
            await env.wait_tick()
            await env.until(env.monitor.ticks[-1] + rng.randint(1, 6))
        elif case == "held":
            env.monitor.hold = True
            await env.wait_tick()
            await env.until(env.monitor.ticks[-1] + rng.randint(20, 200))
        elif case == "init":
            await env.reset()
            await env.until(env.cycle + rng.randint(1, env.num_channels))
        else:
            env.monitor.ready_probability = 0.5
            await env.until(tick + rng.randint(600, 1500))
        dut._log.info(f"reset during {case} at cycle {env.cycle}")
        env.monitor.ready_probability = 1.0
        if case == "pulse":
            await env.reset(cycles=1)
            await env.wait_tick()
        else:
            await env.start()
        await env.until(env.monitor.ticks[-1] + QUIET)
        await env.check_registers()
        await configure_all(env)
        await env.run_periods(2)
    await env.settle()
    dut._log.info(env.summary())

