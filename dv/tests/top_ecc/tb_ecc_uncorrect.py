# =============================================================================
# tb_ecc_uncorrect.py
# Uncorrectable errors and what each reader makes of them
# =============================================================================

import cocotb
import numpy as np

from adapt_env import call_span, rehearse
from ecc_env import (CLASS_URGENT, QUICK, STATE_CLASS_MASK, TAPS_PER_WORD, double_bits,
                     element_bit, open_env)
from slecmodel import codec
from slecmodel import regmap as rm
from slecmodel.ecc import BACKGROUND, FOREGROUND, HISTORY, PARK

CONVERGE_LIMIT = 120
ERLE_CONVERGED = 20 * 256
INTERVAL_FRAMES = 8


def transfers_of(model, channel, first=0):
    return [number for number, output in enumerate(model.outputs)
            if number >= first and channel in output.transfers]


def strongest_word(taps):
    """Word and tap (inside the word) of the largest coefficient."""
    position = int(np.argmax(np.abs(np.asarray(taps))))
    return position // TAPS_PER_WORD, position % TAPS_PER_WORD


async def class_check(env, channel, seen):
    state = await env.read_state(channel)
    expected = env.channel_class(channel)
    if state & STATE_CLASS_MASK != expected:
        raise AssertionError(f"cycle {env.cycle}: channel {channel} class "
                             f"{state & STATE_CLASS_MASK}, expected {expected}")
    seen.append(expected)


async def at_transfer(env, channel, lead, action=None):
    """Rehearse the error-free model in each quiet part until it transfers
    the channel lead to lead + 7 periods on, so that the interval of the
    transfer holds the period that reads an error injected now. Then await
    action(target) in the same quiet part. target indexes the model's
    outputs."""
    async def look():
        base = len(env.model.outputs)
        copy = rehearse(env.model, env.echo.calls,
                        lambda model: channel in model.outputs[-1].transfers,
                        lead + INTERVAL_FRAMES - 1)
        if copy is None:
            return None
        ahead = len(copy.outputs) - base
        if ahead < lead:
            return None
        target = base + ahead - 1
        if action is not None:
            await action(target)
        return target
    return await env.step_until(look, 4 * INTERVAL_FRAMES)


# -----------------------------------------------------------------------------
# Foreground word of a converged channel
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_foreground_converged(dut):
    channel = 2
    env = await open_env(dut)
    env.backpressure()
    model = env.model
    memory = model.adapt.memory
    await env.write_scrub(2)
    await env.start_calls((channel,), 400)

    # The new call stays urgent until the second quantum end that it holds
    # across, so the quanta after the first are the span of the call
    await env.apb.write(rm.QUANTUM, call_span(**QUICK))
    await env.wait_tick()

    def converged():
        record = model.last_record[channel]
        return (memory.fg_valid[channel] and record is not None
                and (record.erle & 0xFFFF) >= ERLE_CONVERGED
                and env.channel_class(channel) != CLASS_URGENT)
    await env.until_model(converged, CONVERGE_LIMIT)

    word, tap = strongest_word(memory.foreground[channel][:env.num_taps])
    first = len(model.outputs)
    await env.inject(FOREGROUND, channel, word, *double_bits(FOREGROUND, tap))

    classes = []

    # The word is read back once with PSLVERR in the period after it lands
    async def watch(index, tick):
        await class_check(env, channel, classes)
        if index == 1:
            await env.read_region(rm.RB_FG, channel, TAPS_PER_WORD * (word + 1))
    await env.run_ecc(3 * INTERVAL_FRAMES, between=watch, channels=(channel,))
    repaired = transfers_of(model, channel, first)
    dut._log.info(f"word {word}, classes {classes}, transfers after the error at periods "
                  f"{repaired}, uncorrectable reads {env.uncorrectable(FOREGROUND)}")
    assert CLASS_URGENT in classes, "the model never made the channel urgent"
    assert repaired, "no transfer repaired the foreground"
    await env.settle()
    await env.read_region(rm.RB_FG, channel, env.num_taps)
    await env.check_log()


# -----------------------------------------------------------------------------
# Background word of an adapting slot
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_background_adapting(dut):
    channel = 3
    env = await open_env(dut)
    env.backpressure()
    model = env.model
    await env.write_scrub(2)
    await env.start_calls((channel, 5), 200)
    await env.wait_tick()
    await env.until_model(lambda: transfers_of(model, channel), CONVERGE_LIMIT)

    # An error injected now is read by the PROCESS two periods on
    slot = env.slot_of(channel)

    async def place(target):
        await env.inject(BACKGROUND, slot, 1, *double_bits(BACKGROUND, 9))
    spoiled = await at_transfer(env, channel, 2, place)
    await env.run_ecc(spoiled - len(model.outputs) + 3, channels=(channel,))
    dut._log.info(f"slot {slot}, interval end at period {spoiled}, transfers "
                  f"{transfers_of(model, channel, spoiled - INTERVAL_FRAMES)}")
    assert channel not in model.outputs[spoiled].transfers, \
        "the model transferred the spoiled interval"
    assert env.uncorrectable(BACKGROUND) == 1, "the model did not count one read"

    # The word was rewritten with fresh check bits by its sweep
    await env.read_region(rm.RB_BG, slot, env.num_taps)
    await env.run_ecc(INTERVAL_FRAMES)
    await env.settle()
    await env.check_log()


# -----------------------------------------------------------------------------
# History word in the window of a slot holder
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_history_window(dut):
    channel = 1
    env = await open_env(dut)
    env.backpressure()
    model = env.model
    await env.write_scrub(2)
    await env.start_calls((channel, 6), 300)
    await env.wait_tick()
    await env.until_model(lambda: transfers_of(model, channel), CONVERGE_LIMIT)
    history_words = env.num_taps // 8 + 1

    # One flipped sign bit, corrected on every read
    await env.inject(HISTORY, channel, 2, element_bit(HISTORY, 5, 15))
    await env.run_ecc(history_words + 2, channels=(channel,))

    # Two bits, read as zero until the word is rewritten
    first = len(model.outputs)

    async def place(target):
        await env.inject(HISTORY, channel, 1, *double_bits(HISTORY, 3))
    spoiled = await at_transfer(env, channel, 2, place)
    await env.run_ecc(history_words + 3 * INTERVAL_FRAMES, channels=(channel,))
    later = transfers_of(model, channel, first)
    dut._log.info(f"interval end at period {spoiled}, transfers after the error {later}")
    assert spoiled not in later, "the model transferred the spoiled interval"
    assert later, "no transfer after the history word was rewritten"
    assert env.uncorrectable(HISTORY) > 1, "the model did not count the reads"
    await env.settle()
    await env.read_region(rm.RB_HIST, channel, env.num_taps + 8)
    await env.check_log()


# -----------------------------------------------------------------------------
# Park word read by the warm read of a later grant
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_park_warm_read(dut):
    subject = 4
    rivals = (0, 1, 2, 3)
    env = await open_env(dut)
    env.backpressure()
    model = env.model
    memory = model.adapt.memory
    await env.write_scrub(1)
    await env.start_calls((subject,), 400)
    await env.wait_tick()
    await env.until_model(lambda: memory.park_valid[subject], CONVERGE_LIMIT)

    # New calls take every slot at a quantum end
    await env.start_calls(rivals, 400)
    await env.until_model(lambda: env.slot_of(subject) is None, 4 * env.params["QUANTUM_INIT"])
    assert memory.park_valid[subject], "park region lost with the slot"
    word, tap = strongest_word(memory.park[subject][:env.num_taps])
    await env.inject(PARK, subject, word, *double_bits(PARK, tap))
    await env.run_ecc(2)

    # A released slot goes back to the subject, whose sweep 0 reads the park
    await env.configure(rivals[0], law=codec.LINEAR, hpf=False, enable=False)
    await env.until_model(lambda: env.slot_of(subject) is not None, 8)
    grant = len(model.outputs)
    await env.run_ecc(2, channels=(subject,))
    slot = env.slot_of(subject)
    dut._log.info(f"park word {word}, granted slot {slot} at period {grant}, park "
                  f"uncorrectable reads {env.uncorrectable(PARK)}")
    assert env.uncorrectable(PARK) >= 1, "the model saw no warm read of the word"
    await env.read_region(rm.RB_BG, slot, env.num_taps)
    await env.run_ecc(4, channels=(subject,))
    await env.settle()
    await env.check_log()


# -----------------------------------------------------------------------------
# Transfer of a background word upset after PROCESS
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_transfer_of_upset(dut):
    channel = 6
    env = await open_env(dut)
    env.backpressure()
    model = env.model
    await env.write_scrub(2)
    await env.start_calls((channel,), 200)
    await env.wait_tick()
    await env.until_model(lambda: transfers_of(model, channel), CONVERGE_LIMIT)

    # The upset is armed in the quiet part before the period of the transfer
    target = await at_transfer(env, channel, 2)
    slot = env.slot_of(channel)
    word = 1

    async def arm():
        if len(model.outputs) != target:
            return False
        env.upset_after_process(slot, word, double_bits(BACKGROUND, 4))
        return True
    await env.step_until(arm, INTERVAL_FRAMES + 2)
    await env.run_ecc(1)
    assert channel in model.outputs[target].transfers, "the transfer moved"
    assert not any(model.adapt.memory.foreground[channel][16 * word:16 * word + 16]), \
        "the model did not write the foreground word as zero"

    # The foreground word reads as zero, the background word is read once
    # more by its sweep and rewritten
    await env.read_region(rm.RB_FG, channel, env.num_taps)
    await env.run_ecc(4, channels=(channel,))
    assert env.uncorrectable(BACKGROUND) == 2, "the model did not count both reads"
    await env.settle()
    await env.check_log()
