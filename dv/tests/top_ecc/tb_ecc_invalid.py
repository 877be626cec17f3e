# =============================================================================
# tb_ecc_invalid.py
# Injections and reads outside valid data
# =============================================================================

import cocotb

from adapt_env import EchoCall, short_path
from ecc_env import QUICK, element_bit, open_env
from slecmodel import codec
from slecmodel import regmap as rm
from slecmodel.ecc import BACKGROUND, FOREGROUND, HISTORY, PARK, STORED_BITS

CONVERGE_LIMIT = 60
SHORT_TAIL = 1


def counts(env):
    return [env.count(memory) for memory in range(4)]


async def short_call(env, channel, frames):
    """A call with a tail of one block on the 256-tap build."""
    rng = env.numpy_rng
    call = EchoCall(rng, frames, short_path(rng, 64 * SHORT_TAIL))
    await env.start_call(channel, call, **QUICK)
    await env.configure(channel, law=codec.LINEAR, hpf=False, nlp=False, tail=SHORT_TAIL)


# -----------------------------------------------------------------------------
# No count from invalid words
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_invalid_regions(dut):
    env = await open_env(dut)
    env.backpressure()
    model = env.model
    memory = model.adapt.memory
    words = env.num_taps // 16
    history_words = env.num_taps // 8 + 1
    await env.write_scrub(8)

    # Channel 0 frozen without a foreground, channel 1 on a short tail
    await env.start_calls((0,), 200, inhibit=True)
    await short_call(env, 1, 200)
    await env.wait_tick()
    await env.until_model(lambda: memory.fg_valid[1] and memory.park_valid[1], CONVERGE_LIMIT)
    free = [slot for slot in range(env.params["NUM_SLOTS"]) if model.adapt.sched.owner[slot] is None]
    assert free, "no free slot"

    # A new call on channel 2 has filled a few history words
    await env.start_calls((2,), 200)
    await env.run_ecc(2)
    injections = [
        (FOREGROUND, 0, 1, element_bit(FOREGROUND, 3, 4)),
        (FOREGROUND, 1, words - 2, element_bit(FOREGROUND, 0, 0)),
        (PARK, 1, words - 1, element_bit(PARK, 9, 12)),
        (PARK, 5, 0, element_bit(PARK, 1, 1)),
        (BACKGROUND, free[-1], 2, element_bit(BACKGROUND, 4, 22)),
        (HISTORY, 2, history_words - 2, element_bit(HISTORY, 2, 7)),
        (HISTORY, 6, 0, element_bit(HISTORY, 0, 15)),
    ]
    for memory_kind, index, word, bit in injections:
        await env.inject(memory_kind, index, word, bit)
        await env.run_ecc(1)

    # Refused: index, word and bit beyond the memory, and START while BUSY
    async with env.quiet_part():
        await env.inject(FOREGROUND, env.num_channels, 0, 0)
        await env.inject(BACKGROUND, env.params["NUM_SLOTS"], 0, 0)
        await env.inject(FOREGROUND, 0, words, 0)
        await env.inject(HISTORY, 0, history_words, 0)
        await env.inject(PARK, 0, 0, STORED_BITS[PARK])
        await env.inject(FOREGROUND, 3, 0, 1, 2)
        await env.apb.write(rm.INJECT_CTRL, rm.INJECT_START)
    await env.run_ecc(2)

    # The free slot is granted and written before it becomes valid
    await env.start_calls((3,), 200)
    await env.run_ecc(6, channels=(0, 1, 2, 3))
    await env.read_region(rm.RB_FG, 1, env.num_taps, chunk=64)
    await env.read_region(rm.RB_PARK, 1, env.num_taps, chunk=64)
    await env.settle()
    await env.check_log()
    dut._log.info(f"counts {[hex(value) for value in counts(env)]}")
    assert not any(counts(env)), "the model counted an invalid word"


# -----------------------------------------------------------------------------
# Readback beyond the tail of a slot after reset
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_readback_beyond_tail(dut):
    channel = 1
    env = await open_env(dut)
    model = env.model
    await short_call(env, channel, 60)
    await env.wait_tick()
    await env.until_model(lambda: env.slot_of(channel) is not None
                          and model.adapt.memory.bg_valid[env.slot_of(channel)], 8)
    slot = env.slot_of(channel)
    await env.read_region(rm.RB_BG, slot, env.num_taps, chunk=64)
    await env.read_region(rm.RB_PARK, channel, env.num_taps, chunk=64)
    await env.run_ecc(2)
    await env.check_log()
    assert not any(counts(env)), "the model counted a read beyond the tail"


# -----------------------------------------------------------------------------
# New call and tail change while errors wait for the scrubber
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_changes_while_scrubbed(dut):
    retailed, renewed = 4, 5
    env = await open_env(dut)
    env.backpressure()
    memory = env.model.adapt.memory
    words = env.num_taps // 16
    await env.write_scrub(8)
    await env.start_calls((retailed, renewed), 300)
    await env.wait_tick()
    await env.until_model(lambda: memory.fg_valid[retailed] and memory.fg_valid[renewed],
                          CONVERGE_LIMIT)

    # A corrected word beyond the short tail and an uncorrectable one
    await env.inject(FOREGROUND, retailed, words - 3, element_bit(FOREGROUND, 6, 9))
    await env.run_ecc(1)
    await env.inject(FOREGROUND, renewed, 5, element_bit(FOREGROUND, 2, 3),
                     element_bit(FOREGROUND, 2, 11))
    await env.run_ecc(2)

    # The changes land while the scrubber walks the two regions
    async def inside():
        region = env.scrub_address(retailed, 0)
        if not region <= env.model.scrub_pointer < env.scrub_address(renewed, words):
            return False
        await env.configure(retailed, law=codec.LINEAR, hpf=False, nlp=False, tail=SHORT_TAIL)
        await env.apb.write(rm.cfg_addr(renewed, rm.CH_CMD), rm.CMD_NEW_CALL)
        return True
    await env.step_until(inside, 2 * env.addresses // 8)
    await env.run_ecc(16, channels=(retailed, renewed))
    await env.settle()
    await env.read_region(rm.RB_FG, retailed, env.num_taps, chunk=64)
    await env.read_region(rm.RB_FG, renewed, env.num_taps, chunk=64)
    await env.check_log()
