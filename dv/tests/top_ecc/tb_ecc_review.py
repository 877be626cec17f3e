# =============================================================================
# tb_ecc_review.py
# Review cases of the error correction
# =============================================================================

import cocotb
from cocotb.triggers import RisingEdge

from adapt_env import rehearse
from ecc_env import TAPS_PER_WORD, element_bit, open_env
from slecmodel import codec, ecc
from slecmodel import regmap as rm
from slecmodel.ecc import BACKGROUND, CODES, FOREGROUND

CONVERGE_LIMIT = 40
INTERVAL_FRAMES = 8
PHASE_BOUNDARY = 3
TRANSFERS = 3


def signed32(value):
    return value & 0xFFFFFFFF


def next_transfer(env, channel, limit):
    """Outputs index of the channel's next transfer, played on a copy of
    the model, or None within limit periods."""
    copy = rehearse(env.model, env.echo.calls,
                    lambda model: channel in model.outputs[-1].transfers, limit)
    return None if copy is None else len(copy.outputs) - 1


async def watch_word(env, array, address, changes, stop):
    """Cycles at which one RAM element changes, until stop() holds."""
    value = array[address].value
    while not stop():
        await RisingEdge(env.dut.clk)
        now = array[address].value
        if now != value:
            changes.append(env.cycle)
            value = now


async def read_burst(env, channel, word, reads, stop):
    """Back-to-back RB_DATA reads of one foreground word, bypassing the
    model, until stop() holds. Each read is (start, end, element, data,
    PSLVERR)."""
    host = env.apb.host
    first = TAPS_PER_WORD * word
    while not stop():
        await host.write(rm.RB_ADDR, rm.rb_addr(rm.RB_FG, channel, first))
        for element in range(first, first + TAPS_PER_WORD):
            start = env.cycle
            raw = await host.read(rm.RB_DATA)
            reads.append((start, env.cycle, element, int.from_bytes(raw, "little"),
                          int(env.dut.s_apb_pslverr.value)))


# -----------------------------------------------------------------------------
# E1: readback of a foreground word in the cycle after a transfer's last write
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_readback_after_transfer_write(dut):
    channel = 2
    env = await open_env(dut)
    model = env.model
    memory = model.adapt.memory
    dut_phase = env.phase_signal
    words = env.num_taps // TAPS_PER_WORD
    last = words - 1
    await env.start_calls((channel,), 200)
    await env.wait_tick()
    await env.until_model(lambda: memory.fg_valid[channel], CONVERGE_LIMIT)

    # In the quiet part before a transfer the last word is found in the RAM
    # model, and the burst starts with the BOUNDARY of the transfer.
    crossings = []
    for _ in range(TRANSFERS):
        plan = {}

        async def arm():
            if next_transfer(env, channel, 1) != len(model.outputs):
                return False
            taps = memory.foreground[channel][TAPS_PER_WORD * last:TAPS_PER_WORD * words]
            stored = ecc.encode(ecc.pack(FOREGROUND, taps), CODES[FOREGROUND])
            plan["array"], plan["address"] = env.find_word(FOREGROUND, stored)
            plan["old"] = [int(value) for value in taps]
            env.boundary_hooks.append(lambda: plan.update(started=env.cycle))
            return True
        await env.step_until(arm, 2 * INTERVAL_FRAMES)

        # The tick that processes the transfer has passed. The reads run from
        # the first cycle of BOUNDARY until it has ended.
        limit = env.cycle + 2 * model.period_cycles
        while "started" not in plan:
            if env.cycle > limit:
                raise AssertionError(f"cycle {env.cycle}: no BOUNDARY after the tick")
            await RisingEdge(dut.clk)
        changes, reads = [], []

        def done():
            return int(dut_phase.value) != PHASE_BOUNDARY
        watcher = cocotb.start_soon(watch_word(env, plan["array"], plan["address"],
                                               changes, done))
        await read_burst(env, channel, last, reads, done)
        await watcher
        await env.apb.write(rm.RB_ADDR, rm.rb_addr(rm.RB_FG, channel, 0))

        new = [int(value) for value in
               memory.foreground[channel][TAPS_PER_WORD * last:TAPS_PER_WORD * words]]
        for start, end, element, data, error in reads:
            tap = element - TAPS_PER_WORD * last
            allowed = {signed32(plan["old"][tap]), signed32(new[tap])}
            assert not error, f"PSLVERR on the read of tap {element} ending at cycle {end}"
            assert data in allowed, (f"tap {element} read 0x{data:08x} at cycle {end}, "
                                     f"expected one of {[hex(v) for v in allowed]}")
        assert changes, "the transfer did not write the last word"
        written = changes[-1]
        crossing = [read for read in reads if read[0] < written < read[1]]
        crossings += crossing
        dut._log.info(f"last word written at cycle {written}, reads across it "
                      f"{[(start, end) for start, end, *_ in crossing]}")
        await env.run_ecc(1)
        await env.check_log()
    assert crossings, "no readback waited for the last write of a transfer"
    await env.settle()
    await env.check_log()


# -----------------------------------------------------------------------------
# E5: errors in two memories read in one PROCESS under backpressure
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_two_memories_backpressure(dut):
    frozen, adapting = 0, 1
    env = await open_env(dut)
    env.backpressure((0.5, 0.3))
    memory = env.model.adapt.memory
    await env.start_calls((frozen, adapting), 200)
    await env.wait_tick()
    await env.until_model(lambda: memory.fg_valid[frozen] and env.slot_of(adapting) is not None,
                          CONVERGE_LIMIT)
    await env.configure(frozen, law=codec.LINEAR, hpf=False, nlp=False, inhibit=True)
    await env.write_scrub(0)
    await env.run_ecc(2)

    # The foreground error lands one IDLE ahead of the background error, and
    # its capture is cleared so that both are captured in the same PROCESS.
    last = env.num_taps // TAPS_PER_WORD - 1
    await env.inject(FOREGROUND, frozen, last, element_bit(FOREGROUND, 11, 6))
    await env.run_ecc(1)
    await env.inject(BACKGROUND, env.slot_of(adapting), 0, element_bit(BACKGROUND, 0, 3))
    await env.run_ecc(1)
    await env.clear_log(1 << FOREGROUND)
    await env.run_ecc(3, channels=(frozen, adapting))
    dut._log.info(f"captures foreground {[hex(v) for v in env.model.ecc_captures(FOREGROUND)]}, "
                  f"background {[hex(v) for v in env.model.ecc_captures(BACKGROUND)]}")
    assert env.corrected(BACKGROUND) == 1 and env.corrected(FOREGROUND) >= 2, \
        "the model did not read both errors"
    await env.settle()
    await env.check_log()
