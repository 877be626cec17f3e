# =============================================================================
# tb_ecc_correct.py
# Correctable errors in the four memories
# =============================================================================

import os

import cocotb

from ecc_env import element_bit, open_env
from slecmodel import codec
from slecmodel import regmap as rm
from slecmodel.ecc import BACKGROUND, FOREGROUND, HISTORY, PARK

ECC_IRQS = (1 << rm.IRQ_ECC_CORRECTED) | (1 << rm.IRQ_ECC_UNCORRECT)

CHANNELS = (0, 1, 2, 3)
SCRUBBED = 1
SCRUB_WORDS = 4
SCRUB_AHEAD = 4
CONVERGE_LIMIT = 40


@cocotb.test()
async def test_correctable_each_memory(dut):
    frames = int(os.environ.get("ECC_FRAMES", "160"))
    env = await open_env(dut)
    env.backpressure()
    model = env.model
    memory = model.adapt.memory
    await env.write_scrub(SCRUB_WORDS)
    await env.apb.write(rm.IRQ_ENABLE, ECC_IRQS)
    await env.start_calls(CHANNELS, frames)
    await env.wait_tick()
    await env.until_model(lambda: memory.fg_valid[SCRUBBED], CONVERGE_LIMIT)

    # Frozen, so that only the scrubber rewrites its foreground
    await env.configure(SCRUBBED, law=codec.LINEAR, hpf=False, nlp=False, inhibit=True)

    # Foreground, placed so that the scrubber reaches it in the fourth IDLE
    word = 2
    address = env.scrub_address(SCRUBBED, word)

    async def place():
        if env.idles_until(address) != SCRUB_AHEAD:
            return False
        await env.inject(FOREGROUND, SCRUBBED, word, element_bit(FOREGROUND, 7, 3))
        return True
    await env.step_until(place, 2 * env.addresses // SCRUB_WORDS)
    counts = []

    async def follow(index, tick):
        counts.append(env.corrected(FOREGROUND))
        if len(counts) == 2:
            await env.read_region(rm.RB_FG, SCRUBBED, 4 * 16, chunk=4)
    await env.run_ecc(SCRUB_AHEAD + 4, between=follow)
    dut._log.info(f"foreground corrected counts by period {counts}")
    assert counts[-1] == counts[-4] and counts[-1] >= SCRUB_AHEAD, \
        "the model does not count the foreground error until the scrub"

    # Background word of a slot in use, counted once by its sweep
    slot = env.slot_of(3)
    assert slot is not None, "channel 3 holds no slot"
    await env.clear_log(1 << FOREGROUND)
    await env.inject(BACKGROUND, slot, 1, element_bit(BACKGROUND, 5, 20))
    await env.run_ecc(4)
    assert env.corrected(BACKGROUND) == 1, "background error not counted once"

    # History in the window of a slot holder, counted until its word is rewritten
    await env.inject(HISTORY, 2, 3, element_bit(HISTORY, 6, 15))
    await env.run_ecc(env.num_taps // 8 + 3)
    assert env.corrected(HISTORY) > 1, "history error counted once or never"

    # Park of a slot holder, seen by readback before sweep 7 rewrites it
    holder = 0
    assert memory.park_valid[holder], "no park region to read"
    await env.inject(PARK, holder, 0, element_bit(PARK, 2, 9))

    async def read_park(index, tick):
        if index == 0:
            await env.read_region(rm.RB_PARK, holder, 2)
    await env.run_ecc(3, between=read_park)

    # Interrupt bits cleared and the log cleared
    async with env.quiet_part():
        await env.apb.write(rm.IRQ_STATUS, ECC_IRQS)
    await env.clear_log()
    await env.run_ecc(2, channels=CHANNELS)
    await env.settle()
    await env.check_log()
    dut._log.info(env.summary())
