# =============================================================================
# tb_ecc_modes.py
# Resets, held ticks, scrub limits and channel changes
# =============================================================================

import cocotb
from cocotb.triggers import RisingEdge

from ecc_env import double_bits, element_bit, open_env
from slecmodel import HELD, codec
from slecmodel import regmap as rm
from slecmodel.ecc import FOREGROUND, MEMORIES

CONVERGE_LIMIT = 40
CHANNELS = (0, 1, 2)
SUBJECT = 1
RELEASE = 300
LONG_PERIOD = 16384
QUANTUM = 32
SCRUB_MAX = 1023
PHASE_IDLE = 0
PHASE_BOUNDARY = 3

FIRST_READS = (rm.INJECT_CTRL, rm.ECC_SCRUB, rm.INJECT_ADDR, rm.INJECT_BITS,
               rm.FRAME_CYCLES, rm.IRQ_STATUS)


async def converged_subject(dut, fill=False):
    """Calls on CHANNELS, and with fill on every other channel without
    adaptation, until the subject has a foreground, which is then frozen."""
    env = await open_env(dut)
    env.backpressure()

    # Quanta of four intervals, twice the transfer span of the calls
    await env.apb.write(rm.QUANTUM, QUANTUM)
    await env.write_scrub(8)
    await env.start_calls(CHANNELS, 300)
    if fill:
        await env.start_calls(range(len(CHANNELS), env.num_channels), 300, inhibit=True)
    await env.wait_tick()
    await env.until_model(lambda: env.model.adapt.memory.fg_valid[SUBJECT], CONVERGE_LIMIT)

    # Frozen, so that only the scrubber rewrites its foreground
    await env.configure(SUBJECT, law=codec.LINEAR, hpf=False, nlp=False, inhibit=True)
    return env


async def first_accesses(env):
    """Log registers read from the first cycle after reset, when PREADY can
    first rise, then traffic again from new calls."""
    async def reads():
        for addr in FIRST_READS:
            await env.apb.read(addr)
        for memory in MEMORIES:
            await env.apb.read(rm.ecc_count_addr(memory))
            await env.apb.read(rm.ecc_capture_addr(memory))
    tasks = []
    await env.reset(on_release=lambda: tasks.append(cocotb.start_soon(reads())))
    await tasks[0]
    await env.wait_tick()
    env.echo.calls.clear()
    await env.start_calls(CHANNELS, 60)
    await env.run_ecc(6, channels=CHANNELS)
    await env.settle()
    await env.check_log()


async def phase_entry(env, phase):
    """The edge at which seq_phase enters phase."""
    signal = env.phase_signal
    while True:
        await signal.value_change
        if int(signal.value) == phase:
            return


# -----------------------------------------------------------------------------
# Reset in mid-scrub
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_reset_in_scrub(dut):
    env = await converged_subject(dut)
    await env.inject(FOREGROUND, SUBJECT, 2, element_bit(FOREGROUND, 4, 5))
    async with env.quiet_part():
        await env.apb.write(rm.FRAME_CYCLES, LONG_PERIOD)
        await env.write_scrub(SCRUB_MAX)
    await env.run_ecc(2)

    # The visits of 1,023 addresses run for about 8,000 cycles of IDLE
    await phase_entry(env, PHASE_BOUNDARY)
    await phase_entry(env, PHASE_IDLE)
    await env.until(env.cycle + 1000)
    await first_accesses(env)


# -----------------------------------------------------------------------------
# Reset in mid-injection
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_reset_in_injection(dut):
    env = await converged_subject(dut)
    await env.inject(FOREGROUND, SUBJECT, 0, *double_bits(FOREGROUND, 1))
    await env.wait_tick()

    # The raw read and write land in the first cycles of the next IDLE
    await phase_entry(env, PHASE_IDLE)
    await RisingEdge(dut.clk)
    await first_accesses(env)


# -----------------------------------------------------------------------------
# A held tick leaves no IDLE
# -----------------------------------------------------------------------------
# Send-out of one period must outgrow the egress FIFO for a hold to stall
# PROCESS, so this case runs on the 16-channel build with every channel in
# a call.
@cocotb.test()
async def test_held_tick(dut):
    env = await converged_subject(dut, fill=True)
    scrub = env.addresses // 8
    await env.write_scrub(scrub)
    await env.inject(FOREGROUND, SUBJECT, 3, element_bit(FOREGROUND, 15, 15))
    idles = env.model.idles
    await env.run_ecc(1)

    # Send-out held from the start of this period across the next tick, so
    # that its BOUNDARY runs into the next COMMIT. Nothing is compared
    # during the hold but BUSY, because the model has already run the
    # BOUNDARY that the block has not.
    env.draw_ready = None
    env.monitor.ready_probability = 1.0
    env.monitor.hold = True
    await env.run_ecc(1, check_every=2)
    assert env.monitor.outcomes[-1] == HELD, "the tick was not held"
    tick = env.monitor.ticks[-1]
    await env.until(tick + RELEASE // 2)
    await env.apb.read(rm.STATUS)
    await env.apb.read(rm.INJECT_CTRL)
    await env.until(tick + RELEASE)
    env.monitor.hold = False

    # One IDLE in the two periods, and the scrubber reaches the error later
    env.backpressure()
    await env.run_ecc(1)
    assert env.model.idles == idles + 1, "the model saw an IDLE in the held period"
    await env.run_ecc(env.addresses // scrub + 2, channels=CHANNELS)
    await env.settle()
    await env.check_log()
    assert env.corrected(FOREGROUND) >= 1, "the injection never landed in the model"


# -----------------------------------------------------------------------------
# SCRUB_WORDS at zero and at its largest value
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_scrub_limits(dut):
    env = await converged_subject(dut)
    await env.write_scrub(0)
    await env.inject(FOREGROUND, SUBJECT, 0, element_bit(FOREGROUND, 0, 0))
    await env.run_ecc(6)
    assert env.corrected(FOREGROUND) >= 4, "the model did not count the error every period"

    # Every address is visited about 32 times in one IDLE of the long period
    await env.inject(FOREGROUND, SUBJECT, 2, *double_bits(FOREGROUND, 8))
    async with env.quiet_part():
        await env.apb.write(rm.FRAME_CYCLES, LONG_PERIOD)
        await env.write_scrub(SCRUB_MAX)
    await env.run_ecc(3)
    dut._log.info(f"foreground count 0x{env.count(FOREGROUND):08x}")
    async with env.quiet_part():
        await env.apb.write(rm.FRAME_CYCLES, env.params["FRAME_INIT"])
        await env.write_scrub(4)
    await env.run_ecc(3, channels=CHANNELS)
    await env.settle()
    await env.check_log()
