# =============================================================================
# tb_top_errors.py
# Missing, late, duplicate, malformed and out-of-range frames, events, irq
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles, First

from slecmodel import codec
from slecmodel import regmap as rm
from slectb import TopEnv, item, random_words

LAWS = (codec.LINEAR, codec.ALAW, codec.ULAW)
STREAMS = (rm.STREAM_RIN, rm.STREAM_SIN)


async def open_env(dut, irq_enable=0x7FF):
    env = TopEnv(dut, cocotb.RANDOM_SEED)
    await env.start()
    await env.until(env.monitor.ticks[-1] + 300)
    await env.apb.write(rm.IRQ_ENABLE, irq_enable)
    for channel in range(env.num_channels):
        await env.configure(channel, law=LAWS[channel % 3], hpf=env.rng.random() < 0.5)
    await env.wait_tick()
    return env


def total(env, field):
    return sum(getattr(stats, field) for stats in env.model.stats)


def find(plan, stream, channel):
    for position, entry in enumerate(plan[stream]):
        if entry.users[0] == channel:
            return position
    return None


# -----------------------------------------------------------------------------
# Missing and late
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_missing_and_late(dut):
    env = await open_env(dut)
    rng = env.rng

    def edit(index, tick, plan):
        for stream in STREAMS:
            for channel in rng.sample(range(env.num_channels), 2):
                position = find(plan, stream, channel)
                if position is not None:
                    del plan[stream][position]
        # One frame per period starts just before the next tick and is held
        # across it, so it ends in the next period.
        stream = rng.choice(STREAMS)
        position = find(plan, stream, rng.randrange(env.num_channels))
        if position is not None:
            entry = plan[stream].pop(position)
            offset = env.model.period_cycles - 12
            plan[stream].append(entry._replace(offset=offset, stall=True))

    await env.run_periods(10, edit=edit)
    await env.settle()
    late_seen = total(env, "late")
    assert late_seen >= 5, f"only {late_seen} late frames were produced"
    assert total(env, "missing") >= 20
    dut._log.info(env.summary())


# -----------------------------------------------------------------------------
# Duplicates
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_duplicate(dut):
    env = await open_env(dut)
    rng = env.rng
    tags = env.model.reception_tags

    def edit(index, tick, plan):
        for stream in STREAMS:
            for channel in rng.sample(range(env.num_channels), 3):
                offset = int(0.5 * env.model.period_cycles) + rng.randrange(50)
                words = random_words(rng, tags()[channel].law)
                plan[stream].append(item(offset, channel, words))

    await env.run_periods(8, edit=edit)
    await env.settle()
    assert total(env, "overflow") >= 30
    dut._log.info(env.summary())


# -----------------------------------------------------------------------------
# Malformed frames
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_malformed(dut):
    env = await open_env(dut)
    rng = env.rng
    tags = env.model.reception_tags

    def beats(channel):
        return codec.FRAME_BEATS[tags()[channel].law]

    def edit(index, tick, plan):
        stream = STREAMS[index % 2]
        first, second, third, fourth = rng.sample(range(env.num_channels), 4)
        frames = plan[stream]

        # short
        position = find(plan, stream, first)
        entry = frames[position]
        frames[position] = entry._replace(words=entry.words[:-1], users=entry.users[:-1])

        # long, by one to three beats
        position = find(plan, stream, second)
        entry = frames[position]
        extra = [rng.getrandbits(32) for _ in range(rng.randint(1, 3))]
        frames[position] = entry._replace(words=entry.words + extra,
                                          users=entry.users + [second] * len(extra))

        # TUSER change: the beats of the third channel are dropped and the
        # fourth channel's frame that follows is good
        position = find(plan, stream, third)
        entry = frames[position]
        cut = rng.randint(1, beats(third) - 1)
        words = random_words(rng, tags()[fourth].law)
        frames[position] = entry._replace(words=entry.words[:cut] + words,
                                          users=[third] * cut + [fourth] * len(words))
        del frames[find(plan, stream, fourth)]

        # short frame followed by the channel's good frame
        if index % 3 == 0:
            channel = rng.choice([c for c in range(env.num_channels)
                                  if c not in (first, second, third, fourth)])
            entry = frames[find(plan, stream, channel)]
            frames.append(entry._replace(offset=max(0, entry.offset - 20),
                                         words=entry.words[:1], users=entry.users[:1]))

    await env.run_periods(8, edit=edit)
    await env.settle()
    assert total(env, "malformed") >= 24
    dut._log.info(env.summary())


# -----------------------------------------------------------------------------
# Out of range and disabled channels
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_out_of_range_and_disabled(dut):
    env = await open_env(dut)
    rng = env.rng
    await env.until(env.monitor.ticks[-1] + 300)
    for channel in (1, 6):
        await env.configure(channel, enable=False, law=codec.ALAW)
    await env.wait_tick()

    def edit(index, tick, plan):
        for stream in STREAMS:
            for _ in range(2):
                channel = rng.choice([env.num_channels, env.num_channels + 1, 255, 511])
                offset = rng.randrange(int(0.45 * env.model.period_cycles))
                words = [rng.getrandbits(32) for _ in range(rng.randint(1, 6))]
                plan[stream].append(item(offset, channel, words))
            for channel in (1, 6):
                offset = rng.randrange(int(0.45 * env.model.period_cycles))
                words = random_words(rng, codec.ALAW)[:rng.randint(1, 5)]
                plan[stream].append(item(offset, channel, words))

    await env.run_periods(6, edit=edit)
    await env.settle()
    assert env.model.range_count >= 24
    dut._log.info(env.summary())


# -----------------------------------------------------------------------------
# Event FIFO and interrupt
# -----------------------------------------------------------------------------
async def irq_settles(env, level):
    """Wait for the irq pin to take level before the quiet part ends. The
    specification gives no latency from a register write to the pin."""
    left = env.cycles_left()
    while int(env.dut.irq.value) != level:
        if left <= 0:
            raise AssertionError(f"cycle {env.cycle}: irq not {level} in the quiet part")
        await First(env.dut.irq.value_change, ClockCycles(env.dut.clk, left))
        left = env.cycles_left()
    if level != int(env.model.irq):
        raise AssertionError(f"cycle {env.cycle}: irq pin {level}, model {int(env.model.irq)}")


@cocotb.test()
async def test_event_fifo_and_irq(dut):
    env = await open_env(dut, irq_enable=1 << rm.IRQ_EVENT_OVERFLOW)
    model = env.model

    def no_receive_in(index, tick, plan):
        plan[rm.STREAM_RIN] = []

    # Only receive-in events, so the FIFO order and its overflow are exact.
    # The events of the last tick are all in by the IDLE phase of its period.
    await env.run_periods(5, edit=no_receive_in, check=False)
    async with env.quiet_part():
        assert model.event_overflow and len(model.events) == rm.EVENT_FIFO_DEPTH
        assert model.irq and int(dut.irq.value) == 1
        await env.apb.read(rm.EVENT_STATUS)
        await env.apb.read(rm.EVENT_STATUS)
        await env.apb.read(rm.IRQ_STATUS)
        for _ in range(rm.EVENT_FIFO_DEPTH + 1):
            await env.apb.read(rm.EVENT)

        # W1C of one bit leaves the others; the pin follows the enabled bits
        await env.apb.write(rm.IRQ_STATUS, 1 << rm.IRQ_EVENT_OVERFLOW)
        await env.apb.read(rm.IRQ_STATUS)
        await irq_settles(env, 0)
        await env.apb.write(rm.IRQ_ENABLE, 1 << rm.IRQ_MISSING)
        await irq_settles(env, 1)
        await env.apb.write(rm.IRQ_STATUS, 0x7FF)
        await irq_settles(env, 0)

    # CLR_STATS clears one channel at once
    await env.apb.write(rm.cfg_addr(3, rm.CH_CMD), rm.CMD_CLR_STATS)
    await env.apb.read(rm.stat_addr(3, rm.ST_FRAMES))
    await env.apb.read(rm.stat_addr(4, rm.ST_FRAMES))
    await env.wait_tick()
    await env.run_periods(3)
    await env.settle()
    dut._log.info(env.summary())


# -----------------------------------------------------------------------------
# Everything at once
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_random_mix(dut):
    """Random configuration changes, input errors and send-out backpressure.
    Late frames are left out because a law change at their tick is open."""
    env = await open_env(dut)
    rng = env.rng
    tags = env.model.reception_tags
    channels = env.num_channels

    def edit(index, tick, plan):
        env.monitor.ready_probability = rng.choice((1.0, 0.8, 0.4))
        window = int(0.45 * env.model.period_cycles)
        for stream in STREAMS:
            frames = plan[stream]
            for entry in list(frames):
                channel = entry.users[0]
                roll = rng.random()
                if roll < 0.08:
                    frames.remove(entry)
                elif roll < 0.14:
                    frames.append(item(rng.randrange(window), channel,
                                       random_words(rng, tags()[channel].law)))
                elif roll < 0.20:
                    cut = rng.randint(1, len(entry.words) + 2)
                    words = (entry.words + [rng.getrandbits(32)] * 2)[:cut]
                    frames.append(item(max(0, entry.offset - 30), channel, words))
            if rng.random() < 0.3:
                frames.append(item(rng.randrange(window), rng.randrange(channels, 512),
                                   [rng.getrandbits(32) for _ in range(rng.randint(1, 5))]))

    async def change(index, tick):
        for channel in rng.sample(range(channels), 2):
            roll = rng.random()
            if roll < 0.1:
                await env.apb.write(rm.cfg_addr(channel, rm.CH_CMD), rm.CMD_NEW_CALL)
            else:
                await env.configure(channel, enable=roll > 0.2, law=rng.choice(LAWS),
                                    hpf=rng.random() < 0.5, bypass=rng.random() < 0.3,
                                    mute=rng.random() < 0.15)

    await env.run_periods(12, edit=edit, between=change)
    env.monitor.ready_probability = 1.0
    await env.settle()
    dut._log.info(env.summary())


# -----------------------------------------------------------------------------
# Reproductions
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_new_calls_while_adapting(dut):
    """NEW_CALL on channels that hold slots, two per period."""
    env = await open_env(dut)
    await env.run_periods(2)

    async def new_calls(index, tick):
        for channel in ((2 * index) % 8, (2 * index + 3) % 8):
            await env.apb.write(rm.cfg_addr(channel, rm.CH_CMD), rm.CMD_NEW_CALL)

    await env.run_periods(7, between=new_calls)
    await env.settle()
