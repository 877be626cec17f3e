# =============================================================================
# tb_adapt_full_load.py
# Frame load at full size with every slot held
# =============================================================================

import os

import cocotb

from adapt_env import EchoCall, open_env, short_path

LOAD_TARGET = 315000


@cocotb.test()
async def test_full_load(dut):
    frames = int(os.environ.get("ADAPT_FRAMES", "3"))
    env = await open_env(dut)
    slots = env.params["NUM_SLOTS"]
    assert env.num_channels == 2 * slots, "needs two channels for every slot"

    # Every channel urgent from its first frame, twice as many as slots
    rng = env.numpy_rng
    for channel in range(env.num_channels):
        call = EchoCall(rng, frames + 8, short_path(rng, env.num_taps, max_delay=64))
        await env.start_call(channel, call, msel=0, theta=255, gamma=255, qualify=1)
    await env.wait_tick()

    # Cycles from each tick to the IDLE phase, as STATUS reports it
    ends = []

    async def measure(index, tick):
        ends.append((len(env.model.outputs) - 1, env.cycle - tick))

    await env.run_echo(frames, check_every=0, between=measure)
    await env.check_adaptation(range(0, env.num_channels, 64))

    model = env.model
    rows = []
    for number, cycles in ends:
        output = model.outputs[number]
        held = len(output.slots)
        rows.append((number, held, len(output.copies), cycles))
    dut._log.info("\n".join(f"period {number:3d}: {held:3d} slots held, {copies:3d} copies, "
                            f"IDLE {cycles:7d} cycles after the tick"
                            for number, held, copies, cycles in rows))

    full = [row for row in rows if row[1] == slots]
    assert full, "no period ran with every slot held"
    worst = max(full, key=lambda row: (row[2], row[3]))
    dut._log.info(f"quantum-end period {worst[0]} with {worst[2]} copies: COMMIT, PROCESS and "
                  f"BOUNDARY end {worst[3]} cycles after the tick, target {LOAD_TARGET} of "
                  f"{model.period_cycles}")
    assert worst[2] == 2 * slots, f"the most copies in one BOUNDARY were {worst[2]}"
    assert worst[3] <= LOAD_TARGET, f"the frame ends {worst[3]} cycles after its tick"
    for number, _, _, cycles in rows:
        assert cycles <= LOAD_TARGET, f"period {number} ends {cycles} cycles after its tick"
    dut._log.info(env.summary())
