# =============================================================================
# reset_steps.py
# Shared steps of the top-level reset tests
# =============================================================================

import os

import cocotb

from slecmodel import codec
from slecmodel import regmap as rm
from slectb import TopEnv, item, random_words

from reset_watch import ResetWatch

LAWS = (codec.LINEAR, codec.ALAW, codec.ULAW)
QUIET = 300

# Runs of function alone log the cycle checks instead of failing on them
TIMING = os.environ.get("RESET_TIMING", "1") == "1"
GLOBALS = (rm.ID, rm.BUILD, rm.SLOTS, rm.FRAME_CYCLES, rm.QUANTUM, rm.STATUS,
           rm.IRQ_STATUS, rm.IRQ_ENABLE, rm.EVENT_STATUS, rm.EVENT, rm.OVERRUN_COUNT,
           rm.LOST_COUNT, rm.RANGE_COUNT, rm.TONE_FREQ, rm.TONE_RELEASE, rm.RB_ADDR)
CONFIG = (rm.CH_CTRL, rm.CH_ADAPT, rm.CH_XFER, rm.CH_TIME, rm.CH_CMD, rm.CH_DETECT,
          rm.CH_NLP, rm.CH_TONE)
STATS = (rm.ST_STATE, rm.ST_ERL, rm.ST_ERLE, rm.ST_SLOT_TIME, rm.ST_XFER_COUNT,
         rm.ST_FRAMES, rm.ST_ERRORS)
STATS2 = (rm.ST_NOISE, rm.ST_NEAR_FRAMES, rm.ST_NEAR_CLIPPED)

# Transfer spans of the reset CH_XFER and of the longest CH_XFER, which bound
# the QUANTUM values that the transfer rule takes
RESET_SPAN = rm.transfer_span(rm.CFG_RESET_FIXED[rm.CH_XFER])
LONGEST_SPAN = rm.transfer_span(rm.ch_xfer(msel=3, d=15))


async def open_env(dut, timing=TIMING):
    env = TopEnv(dut, cocotb.RANDOM_SEED)
    watch = ResetWatch(env, timing)
    await env.start()
    await env.until(env.monitor.ticks[-1] + QUIET)
    return env, watch


def out_of_range(env):
    return env.num_channels + env.rng.randrange(1, 8)


# -----------------------------------------------------------------------------
# Traffic
# -----------------------------------------------------------------------------
async def configure_all(env):
    """Enable every even channel with a random law and filter setting, and
    wait for the tick that applies it."""
    for channel in range(0, env.num_channels, 2):
        await env.configure(channel, law=LAWS[(channel // 2) % 3],
                            hpf=env.rng.random() < 0.5, bypass=channel == 4)
    await env.wait_tick()


def spoil(env):
    """Plan edit that leaves one receive-in frame out, cuts one send-in frame
    short and adds a frame beyond the build, so that the counters move."""
    def edit(index, tick, plan):
        rng = env.rng
        receive_in, send_in = plan
        if receive_in:
            receive_in.pop(rng.randrange(len(receive_in)))
        if send_in:
            position = rng.randrange(len(send_in))
            entry = send_in[position]
            send_in[position] = item(entry.offset, entry.users[0], entry.words[:-1])
        words = random_words(rng, codec.LINEAR)
        send_in.append(item(rng.randint(60, 400), out_of_range(env), words))
    return edit


async def restart(env):
    """After a reset, wait for the first tick and the quiet part of its
    period, and compare the status registers with a fresh model."""
    await env.wait_tick()
    await env.until(env.monitor.ticks[-1] + QUIET)
    await env.check_registers()


async def traffic_check(env, periods=2):
    """Restart the streams from a frame boundary and compare send-out and
    statistics with the model."""
    await configure_all(env)
    await env.run_periods(periods, edit=spoil(env))
    await env.settle()


# -----------------------------------------------------------------------------
# Register state
# -----------------------------------------------------------------------------
async def dirty_registers(env):
    """Write a value other than the reset value into every writable register.
    Odd channels stay disabled and take random legal configurations. QUANTUM
    is left above every transfer span that they can take, so that any of them
    may be enabled."""
    rng = env.rng
    apb = env.apb
    groups = env.params["NUM_GROUPS"]
    tail_limit = env.num_taps // 64
    await apb.write(rm.IRQ_ENABLE, rm.IRQ_MASK)
    await apb.write(rm.QUANTUM, rng.randint(LONGEST_SPAN, 2 * LONGEST_SPAN))
    await apb.write(rm.FRAME_CYCLES, env.params["FRAME_INIT"] + 256)
    await apb.write(rm.TONE_FREQ, rng.randint(1, 0xFFFF))
    await apb.write(rm.TONE_RELEASE, rng.getrandbits(26))
    for group in range(min(groups, 2)):
        await apb.write(rm.GROUP_BASE + 4 * group, 1)
    await apb.write(rm.RB_ADDR, rm.rb_addr(rm.RB_HIST, 1, 3))
    for channel in range(1, env.num_channels, 2):
        ctrl = rm.ch_ctrl(enable=False, law=rng.randrange(3), bypass=True, mute=True,
                          hpf=False, nlp=False, cng=False, tone=False, ipnlms=True,
                          inhibit=True, group=rng.randrange(groups),
                          tail=rng.randint(1, tail_limit))
        await apb.write(rm.cfg_addr(channel, rm.CH_CTRL), ctrl)
        await apb.write(rm.cfg_addr(channel, rm.CH_ADAPT), rng.getrandbits(32))
        await apb.write(rm.cfg_addr(channel, rm.CH_XFER),
                        (rng.getrandbits(32) & ~(0xF << 20)) | (rng.randint(1, 15) << 20))
        for offset in (rm.CH_TIME, rm.CH_DETECT, rm.CH_NLP, rm.CH_TONE):
            await apb.write(rm.cfg_addr(channel, offset), rng.getrandbits(32))


async def check_reset_values(env):
    """Every register against a fresh model, then every readback kind, which
    must read zero because reset leaves no data valid."""
    apb = env.apb
    for addr in GLOBALS:
        await apb.read(addr)
    for group in range(8):
        await apb.read(rm.GROUP_BASE + 4 * group)
    for channel in range(env.num_channels):
        for offset in CONFIG:
            await apb.read(rm.cfg_addr(channel, offset))
        for offset in STATS:
            await apb.read(rm.stat_addr(channel, offset))
        for offset in STATS2:
            await apb.read(rm.stat2_addr(channel, offset))
    if bool(int(env.dut.irq.value)) != env.model.irq:
        raise AssertionError(f"irq {int(env.dut.irq.value)} after reset")

    slots = env.params["NUM_SLOTS"]
    for kind, count in ((rm.RB_FG, env.num_channels), (rm.RB_BG, slots),
                        (rm.RB_HIST, env.num_channels), (rm.RB_PARK, env.num_channels)):
        for index in sorted({0, count // 2, count - 1}):
            await apb.write(rm.RB_ADDR, rm.rb_addr(kind, index, 0))
            for element in range(3):
                value = await apb.read(rm.RB_DATA)
                if value:
                    raise AssertionError(f"readback kind {kind} index {index} element "
                                         f"{element} reads 0x{value:08x} after reset")
    await apb.write(rm.RB_ADDR, 0)
