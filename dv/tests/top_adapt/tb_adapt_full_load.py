# =============================================================================
# tb_adapt_full_load.py
# Frame load at full size with every foreground valid
# =============================================================================

import os
import time

import cocotb

from adapt_env import EchoCall, open_env, short_path
from slecmodel import codec
from slecmodel import regmap as rm
from slecmodel.adapt.memory import CLEAR
from slecmodel.tone import CH_TONE_RESET

LOAD_TARGET = 315000

# A transfer qualifies in the first whole interval that a slot holds
THETA = 255
GAMMA = 255
QUALIFY = 1
MSEL = 0
HANG = 0

# The first half stays urgent and the second half never turns urgent by its
# ERLE, so that the quantum end after the second half has transferred hands
# every slot back to the first.
ERLE_FIRST = 255
ERLE_SECOND = 0

STATE_HOLD = 1 << 2

# Band-limited noise at the default purity sets TONE_PRESENT on a few
# channels at most block ends. With 512 channels the csr outcomes of the open
# state offers then outgrow what the model can keep apart, so the purity is
# raised to its maximum. The disabler still runs on every channel.
TONE_PURITY = 255
CH_TONE_QUIET = (CH_TONE_RESET & ~0xFF00) | (TONE_PURITY << 8)

# Until a model explains the echo, the detector takes the ERL at its 6 dB
# floor, so a path near 6 dB reads as near-end speech and with NEAR_GATE set
# its first transfer comes long after the run. The paths start at 10 dB.
ERL_LOWEST = 10.0
ERL_HIGHEST = 20.0


def quantum_end(model, quantum, ahead=0):
    """Whether a BOUNDARY ends a quantum: the last one processed (ahead 0)
    or the one processed ahead periods later."""
    return (model.adapt.boundaries + ahead) % quantum == 0


async def set_inhibit(env, channel, inhibit):
    await env.configure(channel, law=codec.LINEAR, hpf=False, inhibit=inhibit)


async def check_state(env, channels, held):
    """ST_STATE of each channel, compared with the model including the
    foreground-valid bit. Returns the channels read as holding a slot."""
    holding = []
    async with env.quiet_part():
        for channel in channels:
            value = await env.apb.read(rm.stat_addr(channel, rm.ST_STATE))
            assert value & rm.STATE_FG_VALID, f"channel {channel}: foreground not valid"
            if value & STATE_HOLD:
                holding.append(channel)
    assert len(holding) == held, f"{len(holding)} channels hold a slot, expected {held}"
    return holding


@cocotb.test()
async def test_full_load(dut):
    limit = int(os.environ.get("ADAPT_FRAMES", "80"))
    warm_cycles = int(os.environ.get("WARM_CYCLES", "0"))
    env = await open_env(dut)
    model = env.model
    slots = env.params["NUM_SLOTS"]
    period_cycles = env.params["FRAME_INIT"]
    quantum = env.params["QUANTUM_INIT"]
    assert env.num_channels == 2 * slots, "needs two channels for every slot"
    assert quantum >= rm.transfer_span(rm.ch_xfer(msel=MSEL, d=QUALIFY)), \
        "the transfer rule refuses a quantum shorter than the transfer span"
    memory = model.adapt.memory

    # Every channel has a call. The second half waits with INHIBIT set, so
    # that it requests no slot.
    rng = env.numpy_rng
    calls = []
    for _ in range(env.num_channels):
        erl = float(rng.uniform(ERL_LOWEST, ERL_HIGHEST))
        path = short_path(rng, env.num_taps, erl_db=erl, max_delay=64)
        calls.append(EchoCall(rng, limit + 8, path))
    if warm_cycles:
        await env.apb.write(rm.FRAME_CYCLES, warm_cycles)
    for channel in range(env.num_channels):
        erle = ERLE_FIRST if channel < slots else ERLE_SECOND
        await env.apb.write(rm.cfg_addr(channel, rm.CH_TIME), HANG | (erle << 16))
        await env.apb.write(rm.cfg_addr(channel, rm.CH_TONE), CH_TONE_QUIET)
        await env.start_call(channel, calls[channel], msel=MSEL, theta=THETA, gamma=GAMMA,
                             qualify=QUALIFY, inhibit=channel >= slots)
    await env.wait_tick()

    rows = []
    measured = []
    waiting = list(range(slots, env.num_channels))
    swapped = set()
    released = False
    valid_before = 0
    started = time.monotonic()

    async def step(index, tick):
        nonlocal released, valid_before
        number = len(model.outputs) - 1
        output = model.outputs[number]
        valid = sum(memory.fg_valid)
        row = (number, len(output.slots), len(output.copies), len(output.transfers), valid,
               env.cycle - tick, env.monitor.period_length)
        rows.append(row)
        clears = sum(1 for copy in output.copies if copy[0] == CLEAR)
        dut._log.info(f"period {number:3d}: {row[1]:3d} slots held, {row[2]:3d} copies "
                      f"({row[3]:3d} transfers, {clears:3d} clears), {valid:3d} foregrounds "
                      f"valid, IDLE {row[5]:7d} cycles after the tick of a {row[6]}-cycle "
                      f"period, {time.monotonic() - started:.0f} s")

        # A quantum end processed with every foreground valid and every slot held
        if (quantum_end(model, quantum) and row[1] == slots and row[6] == period_cycles
                and valid_before == env.num_channels):
            measured.append(row)
        valid_before = valid

        # A channel of the first half that has transferred hands its slot to
        # one of the second half at the next BOUNDARY
        for channel in range(slots):
            if channel not in swapped and memory.fg_valid[channel] and waiting:
                await set_inhibit(env, channel, True)
                await set_inhibit(env, waiting.pop(0), False)
                swapped.add(channel)

        # With every foreground valid the first half requests again, and the
        # measured quantum end runs at full length
        if not released and valid == env.num_channels:
            if warm_cycles:
                await env.apb.write(rm.FRAME_CYCLES, period_cycles)
            for channel in range(slots):
                await set_inhibit(env, channel, False)
            released = True

    while not any(row[2] > slots for row in measured):
        assert len(rows) < limit, f"no handover with every foreground valid in {limit} periods"
        await env.run_echo(1, check_every=0, between=step)
    await env.check_registers()
    await check_state(env, range(env.num_channels), slots)
    await env.check_adaptation(range(0, env.num_channels, 64))

    # The quantum end with the most copies against the target
    worst = max(measured, key=lambda row: (row[2], row[5]))
    dut._log.info(f"quantum-end period {worst[0]} with {worst[2]} copies ({worst[3]} transfers) "
                  f"and every foreground valid: COMMIT, PROCESS and BOUNDARY end {worst[5]} "
                  f"cycles after the tick, target {LOAD_TARGET} of {period_cycles}")
    assert worst[2] > slots, f"the most copies in one BOUNDARY were {worst[2]}"
    assert worst[4] == env.num_channels, f"{worst[4]} foregrounds valid after the quantum end"
    assert worst[5] <= LOAD_TARGET, f"the frame ends {worst[5]} cycles after its tick"

    # The work of a period does not depend on FRAME_CYCLES, so the shortened
    # periods are held to the same bound
    late = [(number, cycles) for number, _, _, _, _, cycles, _ in rows if cycles > LOAD_TARGET]
    assert not late, f"periods ending later than {LOAD_TARGET} cycles after the tick: {late}"
    dut._log.info(env.summary())
