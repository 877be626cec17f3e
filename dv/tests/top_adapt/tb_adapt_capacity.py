# =============================================================================
# tb_adapt_capacity.py
# Engine cycles per channel-frame and slot-frame
# =============================================================================

import os

import cocotb

from adapt_env import EchoCall, open_env, short_path

FG_TARGET = 560
BG_TARGET = 1100
# Copy commands move TAIL x 4 words plus one cycle, and three more after a
# change of direction.
COPY_SETUP = 1
TURN_CYCLES = 3


def copy_cycles(copies):
    total = 0
    previous = None
    for kind, _, _, tail in copies:
        total += 4 * tail + COPY_SETUP
        direction = kind == "warm"
        if previous is not None and direction != previous:
            total += TURN_CYCLES
        previous = direction
    return total


@cocotb.test()
async def test_capacity(dut):
    frames = int(os.environ.get("ADAPT_FRAMES", "40"))
    strict = os.environ.get("CAPACITY_STRICT", "1") == "1"
    env = await open_env(dut)
    env.watch_busy()

    # Loose conditions and D = 1 so that transfers come early at 1,024 taps
    rng = env.numpy_rng
    for channel in range(env.num_channels):
        call = EchoCall(rng, frames + 8, short_path(rng, env.num_taps, max_delay=64))
        await env.start_call(channel, call, msel=0, theta=255, gamma=255, qualify=1)
    await env.wait_tick()
    await env.run_echo(frames, check_every=4)
    await env.settle()
    await env.check_adaptation()

    # Busy pulses by period, matched with the model's channel and slot counts
    periods = env.model.periods
    fg_rows = [cycles / periods[ticks - 1][1] for ticks, cycles in env.busy["fg"]
               if periods[ticks - 1][1]]
    bg_rows = [cycles / periods[ticks - 1][2] for ticks, cycles in env.busy["bg"]
               if periods[ticks - 1][2]]
    transfers = sum(len(output.transfers) for output in env.model.outputs)
    assert fg_rows and bg_rows, "no busy pulse was seen"
    assert transfers, "the run had no transfer"

    # Copy traffic runs in BOUNDARY and is spread over the run's frames
    copies = sum(copy_cycles(output.copies) for output in env.model.outputs)
    fg_copy = copies / sum(row[1] for row in periods)
    bg_copy = copies / sum(row[2] for row in periods)
    fg_average, fg_worst = sum(fg_rows) / len(fg_rows), max(fg_rows)
    bg_average, bg_worst = sum(bg_rows) / len(bg_rows), max(bg_rows)
    dut._log.info(
        f"\n{env.num_channels} channels, {env.num_taps} taps, {len(fg_rows)} periods, "
        f"{transfers} transfers, {copies} copy cycles\n"
        f"{'':24}{'average':>9}{'worst':>9}{'copy':>7}{'total':>9}{'target':>8}\n"
        f"{'FG per channel-frame':24}{fg_average:9.1f}{fg_worst:9.1f}{fg_copy:7.1f}"
        f"{fg_worst + fg_copy:9.1f}{FG_TARGET:8d}\n"
        f"{'BG per slot-frame':24}{bg_average:9.1f}{bg_worst:9.1f}{bg_copy:7.1f}"
        f"{bg_worst + bg_copy:9.1f}{BG_TARGET:8d}")
    if strict:
        assert fg_worst + fg_copy <= FG_TARGET, f"FG worst frame {fg_worst + fg_copy:.1f} cycles"
        assert bg_worst + bg_copy <= BG_TARGET, f"BG worst frame {bg_worst + bg_copy:.1f} cycles"
    dut._log.info(env.summary())
