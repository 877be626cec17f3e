# =============================================================================
# tb_ecc_random.py
# Random traffic with random injections
# =============================================================================

import os

import cocotb

from ecc_env import QUICK, open_env
from slecmodel import regmap as rm
from slecmodel.ecc import BACKGROUND, CODE_BITS, CODES, HISTORY, MEMORIES, STORED_BITS

CALLS = (0, 1, 2, 3, 4, 5)
SLOW = dict(QUICK, msel=1, theta=224, gamma=32, qualify=3)
SCRUB_CHOICES = (0, 1, 2, 4, 8, 32)
ECC_IRQS = (1 << rm.IRQ_ECC_CORRECTED) | (1 << rm.IRQ_ECC_UNCORRECT)
READ_ELEMENTS = 4
STATS_EVERY = 8


def draw_positions(rng, memory):
    """One bit, two bits of one codeword or two bits of two codewords, and
    now and then a position beyond the word."""
    stored = STORED_BITS[memory]
    if rng.random() < 0.03:
        return (stored + rng.randrange(32),)
    kind = rng.choices(("one", "same", "apart"), weights=(5, 3, 2))[0]
    if kind == "one":
        return (rng.randrange(stored),)
    if kind == "same":
        codeword = rng.randrange(CODES[memory])
        first, second = rng.sample(range(CODE_BITS), 2)
        return CODE_BITS * codeword + first, CODE_BITS * codeword + second
    first, second = rng.sample(range(CODES[memory]), 2)
    return (CODE_BITS * first + rng.randrange(CODE_BITS),
            CODE_BITS * second + rng.randrange(CODE_BITS))


def draw_target(env, rng, memory):
    words = env.num_taps // 8 + 1 if memory == HISTORY else env.num_taps // 16
    count = env.params["NUM_SLOTS"] if memory == BACKGROUND else env.num_channels
    if memory == BACKGROUND:
        held = [env.slot_of(channel) for channel in CALLS if env.slot_of(channel) is not None]
        index = rng.choice(held) if held and rng.random() < 0.8 else rng.randrange(count)
    else:
        index = rng.choice(CALLS) if rng.random() < 0.8 else rng.randrange(count)
    word = rng.randrange(words)
    if rng.random() < 0.04:
        index = count + rng.randrange(4)
    elif rng.random() < 0.04:
        word = words + rng.randrange(4)
    return index, word


@cocotb.test()
async def test_random_injections(dut):
    periods = int(os.environ.get("ECC_PERIODS", "96"))
    env = await open_env(dut)
    rng = env.rng
    env.backpressure()
    await env.apb.write(rm.IRQ_ENABLE, rm.IRQ_MASK)
    for number, channel in enumerate(CALLS):
        await env.start_calls((channel,), periods + 16, **(QUICK if number % 2 else SLOW))
    tally = dict(injections=0, scrubs=0, clears=0, reads=0, calls=0)

    async def step(index, tick):
        if rng.random() < 0.6:
            memory = rng.choice(MEMORIES)
            target = draw_target(env, rng, memory)
            await env.inject(memory, *target, *draw_positions(rng, memory))
            tally["injections"] += 1
        if rng.random() < 0.1:
            await env.write_scrub(rng.choice(SCRUB_CHOICES))
            tally["scrubs"] += 1
        if rng.random() < 0.15:
            await env.clear_log(rng.randrange(16))
            tally["clears"] += 1
        if rng.random() < 0.15:
            async with env.quiet_part():
                await env.apb.write(rm.IRQ_STATUS, ECC_IRQS)
        if rng.random() < 0.25:
            kind = rng.choice(MEMORIES)
            count = env.params["NUM_SLOTS"] if kind == BACKGROUND else env.num_channels
            limit = env.num_taps + (8 if kind == HISTORY else 0)
            async with env.quiet_part():
                await env.apb.write(rm.RB_ADDR, rm.rb_addr(kind, rng.randrange(count),
                                                           rng.randrange(limit)))
                for _ in range(READ_ELEMENTS):
                    await env.apb.read(rm.RB_DATA)
            tally["reads"] += 1
        if rng.random() < 0.04:
            await env.apb.write(rm.cfg_addr(rng.choice(CALLS), rm.CH_CMD), rm.CMD_NEW_CALL)
            tally["calls"] += 1
        if index % STATS_EVERY == STATS_EVERY - 1:
            await env.check_adaptation(CALLS)

    await env.wait_tick()
    await env.run_ecc(periods, between=step)
    await env.settle()
    await env.check_log()
    log = [hex(env.count(memory)) for memory in MEMORIES]
    dut._log.info(f"{tally}, counts {log}, transfers {sum(env.model.xfer_counts)}")
    assert tally["injections"] >= periods // 3, "too few injections"
    dut._log.info(env.summary())
