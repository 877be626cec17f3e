# =============================================================================
# tb_adapt_quantum_end.py
# Engine cycles at a quantum end with every slot transferring
# =============================================================================

import os

import cocotb

from adapt_env import EchoCall, open_env, short_path
from slecmodel import regmap as rm
from slecmodel.adapt import CLEAR, TRANSFER
from tb_adapt_capacity import BG_TARGET, FG_TARGET, engine_rows

INTERVAL_FRAMES = 8
STATE_HOLD = 1 << 2
STATE_FG_VALID = 1 << 3

# Holders lose their slots at the first quantum end after the waiters start,
# win them back at the second and lose them again at the third, when every
# foreground is valid.
HANDOVERS = 3

# HANG at its reset value and an ERLE threshold of 0, so that no channel turns
# urgent and every quantum end hands the slots to the waiters
CH_TIME_TRACKING = 128

# Loose conditions and D = 1, so that a converging background transfers at
# every interval end
SETTINGS = dict(msel=0, theta=255, gamma=255, qualify=1)


def next_quantum_end(adapt):
    """BOUNDARY count of the next quantum end of the adaptation model."""
    return adapt.boundaries + adapt.quantum_length - adapt.quantum_frames - 1


@cocotb.test()
async def test_quantum_end(dut):
    frames = int(os.environ.get("ADAPT_FRAMES", "72"))
    warm_frames = int(os.environ.get("WARM_FRAMES", "16"))
    ipnlms = os.environ.get("IPNLMS", "0") == "1"
    env = await open_env(dut)
    env.watch_busy()
    slots = env.params["NUM_SLOTS"]
    adapt = env.model.adapt
    assert adapt.quantum_length % INTERVAL_FRAMES == 0, "quantum not a whole number of intervals"

    # Holders end their intervals in the quantum-end BOUNDARY
    phase = -next_quantum_end(adapt) % INTERVAL_FRAMES
    holders = [phase + INTERVAL_FRAMES * k for k in range(slots)]
    waiters = [(phase + 1 + k) % INTERVAL_FRAMES for k in range(slots)]
    assert holders[-1] < env.num_channels, "too few channels to align every holder"
    rng = env.numpy_rng

    async def start(channel):
        call = EchoCall(rng, frames + 8, short_path(rng, env.num_taps, max_delay=64))
        await env.apb.write(rm.cfg_addr(channel, rm.CH_TIME), CH_TIME_TRACKING)
        await env.start_call(channel, call, ipnlms=ipnlms, **SETTINGS)

    for channel in holders:
        await start(channel)

    seen = {"handovers": 0}

    # Waiters start as new calls, urgent at the next quantum end
    async def steer(index, tick):
        outputs = env.model.outputs
        if "start" not in seen and index >= warm_frames and 1 <= adapt.quantum_frames <= 8:
            seen["start"] = len(outputs)
            for channel in waiters:
                await start(channel)
            return
        if "start" not in seen:
            return
        seen["handovers"] = sum(1 for output in outputs[seen["start"]:] if output.quantum_end)

        # Counts before and after the quantum end, read from the block
        last = adapt.quantum_frames == adapt.quantum_length - 1
        if "before" not in seen and last and seen["handovers"] == HANDOVERS - 1:
            seen["target"] = len(outputs)
            async with env.quiet_part():
                seen["before"] = [await env.apb.read(rm.stat_addr(channel, rm.ST_XFER_COUNT))
                                  for channel in holders]
                assert len(outputs) == seen["target"], "the quantum end passed before the reads"
        elif "before" in seen and "after" not in seen:
            assert len(outputs) == seen["target"] + 1, "the reads missed the quantum end"
            async with env.quiet_part():
                seen["after"] = [await env.apb.read(rm.stat_addr(channel, rm.ST_XFER_COUNT))
                                 for channel in holders]
                seen["state"] = {channel: await env.apb.read(rm.stat_addr(channel, rm.ST_STATE))
                                 for channel in holders + waiters}

    await env.wait_tick()
    await env.run_echo(frames, check_every=4, between=steer)
    await env.settle()
    await env.check_adaptation(holders + waiters)
    assert "after" in seen, f"the run ended after {seen['handovers']} handovers"

    # The block transferred every holder and granted every waiter
    target = seen["target"]
    output = env.model.outputs[target]
    counted = [after - before for before, after in zip(seen["before"], seen["after"])]
    granted = {channel: seen["state"][channel] >> 8 & 0xFF for channel in waiters
               if seen["state"][channel] & STATE_HOLD}
    released = [channel for channel in holders if not seen["state"][channel] & STATE_HOLD]
    invalid = [channel for channel, state in seen["state"].items()
               if not state & STATE_FG_VALID]
    kinds = [copy[0] for copy in output.copies]
    dut._log.info(f"quantum end in period {target}: holders {holders} transfer counts "
                  f"{counted}, waiters granted slots {granted}, holders released {released}")
    assert output.quantum_end, "the period read is not a quantum end"
    assert counted == [1] * slots, "not every holder transferred at the quantum end"
    assert sorted(granted.values()) == list(range(slots)), "not every waiter was granted"
    assert released == holders, "not every holder was released"
    assert not invalid, f"foregrounds of {invalid} not valid"
    assert kinds.count(TRANSFER) == slots and kinds.count(CLEAR) == slots, \
        f"model copies {output.copies}"

    # Both engines in the quantum-end frame, charged with its copies
    model = env.model
    fg_rows = {row[0]: row for row in engine_rows(env.busy["fg"], env.busy["copy"],
                                                  model.periods, 1)}
    bg_rows = {row[0]: row for row in engine_rows(env.busy["bg"], env.busy["copy"],
                                                  model.periods, 2)}
    assert target in fg_rows and target in bg_rows, "no busy pulse in the quantum-end frame"
    report = [f"{model.periods[target][1]} {'IPNLMS' if ipnlms else 'NLMS'} channels of "
              f"{env.num_channels}, {env.num_taps} taps, quantum end in period {target}",
              f"{'':34}{'period':>7}{'busy':>7}{'copy':>7}{'units':>7}{'charged':>9}"
              f"{'target':>8}"]
    charged = []
    for name, rows, target_cycles in (("FG per channel-frame", fg_rows, FG_TARGET),
                                      ("BG per slot-frame", bg_rows, BG_TARGET)):
        worst = max(rows.values(), key=lambda row: (row[1] + row[2]) / row[3])
        for label, row in (("quantum end", rows[target]), ("worst", worst)):
            number, busy, copy, units = row
            value = (busy + copy) / units
            charged.append((f"{name}, {label}", value, target_cycles))
            report.append(f"{name + ', ' + label:34}{number:7d}{busy:7d}{copy:7d}{units:7d}"
                          f"{value:9.1f}{target_cycles:8d}")
    dut._log.info("\n".join(report))

    for name, value, target_cycles in charged:
        assert value <= target_cycles, f"{name}: {value:.1f} cycles with copies charged"
    dut._log.info(env.summary())
