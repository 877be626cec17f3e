# =============================================================================
# tb_top_quantum.py
# QUANTUM writes in mid-quantum against the block model
# =============================================================================

import cocotb

from slecmodel import codec
from slecmodel import regmap as rm
from slecmodel.adapt_hook import AdaptiveSlecModel
from slectb import TopEnv

QUIET = 300

# Writes as (frames counted in the running quantum, QUANTUM value, quantum
# ends that must pass after the previous write). The running quantum is 8
# frames long at the start. At frame 0 the write lands between a quantum end
# and the next BOUNDARY, so it sets the quantum that this BOUNDARY begins.
WRITES = (
    (3, 13, 1),
    (9, 4, 1),
    (1, 6, 1),
    (2, 3, 0),
    (0, 5, 2),
    (2, 2, 1),
)
EXPECTED_LENGTHS = (8, 13, 4, 3, 5, 5, 2, 2, 2)

# Cycles left before the next tick that a QUANTUM write needs
WRITE_MARGIN = 64


class QuantumEnv(TopEnv):
    """Top-level environment with the scheduler in the model."""

    def new_model(self):
        p = self.params
        model = AdaptiveSlecModel(num_channels=p["NUM_CHANNELS"], num_taps=p["NUM_TAPS"],
                                  num_slots=p["NUM_SLOTS"], num_groups=p["NUM_GROUPS"],
                                  tone_en=p["TONE_EN"], cng_en=p["CNG_EN"],
                                  ipnlms_en=p["IPNLMS_EN"], frame_init=p["FRAME_INIT"],
                                  quantum_init=p["QUANTUM_INIT"])
        model.state_mask &= ~rm.STATE_FG_VALID
        return model


async def check_slots(env):
    async with env.quiet_part():
        for channel in range(env.num_channels):
            await env.apb.read(rm.stat_addr(channel, rm.ST_STATE))
            await env.apb.read(rm.stat_addr(channel, rm.ST_SLOT_TIME))


def quantum_ends(model):
    return [index for index, output in enumerate(model.outputs) if output.quantum_end]


@cocotb.test()
async def test_quantum_write_mid_quantum(dut):
    """Longer and shorter QUANTUM writes at several points of the running
    quantum, with slot holding, SLOT_TIME and send-out compared with the
    model in every period."""
    env = QuantumEnv(dut, cocotb.RANDOM_SEED)
    await env.start()
    await env.until(env.monitor.ticks[-1] + QUIET)
    assert env.params["QUANTUM_INIT"] == EXPECTED_LENGTHS[0]
    for channel in range(env.num_channels):
        await env.configure(channel, law=codec.LINEAR)
    await env.wait_tick()

    pending = list(WRITES)
    ends_at_write = 0
    written = []

    async def step(index, tick):
        nonlocal ends_at_write
        if pending:
            position, value, ends_between = pending[0]
            fresh = len(quantum_ends(env.model)) - ends_at_write >= ends_between

            # The model takes QUANTUM at the tick and the block at BOUNDARY, so
            # the write must land in the quiet part. The guarded read opens it,
            # and the position is read after it.
            await env.apb.read(rm.QUANTUM)
            adapt = env.model.adapt
            if fresh and adapt.quantum_frames == position and env.cycles_left() > WRITE_MARGIN:
                await env.apb.write(rm.QUANTUM, value)
                seen = adapt.quantum_frames
                assert seen == position, \
                    f"QUANTUM {value} written at frame {seen}, planned {position}"
                written.append((position, value, len(env.model.outputs)))
                ends_at_write = len(quantum_ends(env.model))
                pending.pop(0)
        await check_slots(env)

    # The first write waits for its frame in a quantum that starts after the
    # channels are enabled.
    periods = 2 * EXPECTED_LENGTHS[0] + sum(EXPECTED_LENGTHS)
    await env.run_periods(periods, between=step, check=False)
    await check_slots(env)
    await env.check_registers()
    await env.settle()

    assert not pending, f"writes not made: {pending}"
    position, _, outputs = written[0]
    first = outputs - position - 1
    ends = [index for index in quantum_ends(env.model) if index > first]
    lengths = [later - earlier for earlier, later in zip([first] + ends, ends)]
    assert tuple(lengths[:len(EXPECTED_LENGTHS)]) == EXPECTED_LENGTHS, \
        f"model quanta {lengths}, expected {EXPECTED_LENGTHS}"

    # The comparison only tells the two apart where holders change hands
    handovers = sum(1 for index in ends if env.model.outputs[index].releases)
    assert handovers >= len(EXPECTED_LENGTHS) - 2, f"slots changed hands at {handovers} ends"
    dut._log.info(f"writes {written}, quanta {lengths}, {handovers} handovers; "
                  f"{env.summary()}")
