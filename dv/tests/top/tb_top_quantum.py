# =============================================================================
# tb_top_quantum.py
# QUANTUM writes against the block model
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

from slecmodel import codec
from slecmodel import regmap as rm
from slectb import AdaptiveTopEnv

QUIET = 300

# MSEL 0 and D 1 give every channel a transfer span of 16 frames, so that the
# transfer rule takes quanta of 16 frames and more
XFER = rm.ch_xfer(msel=0, d=1)

# Writes as (frames counted in the running quantum, QUANTUM value, quantum
# ends that must pass after the previous write). The running quantum is the
# first after reset, 64 frames long. At frame 0 the write lands between a
# quantum end and the next BOUNDARY, so it sets the quantum that this
# BOUNDARY begins.
WRITES = (
    (3, 20, 0),
    (18, 16, 1),
    (1, 24, 1),
    (2, 17, 0),
    (0, 19, 2),
    (16, 16, 1),
)
EXPECTED_LENGTHS = (64, 20, 16, 17, 19, 19, 16, 16, 16)

# Cycles left before the next tick that a QUANTUM write needs
WRITE_MARGIN = 64


class QuantumEnv(AdaptiveTopEnv):
    """Top-level environment with the scheduler in the model, which reads
    QUANTUM at the start of BOUNDARY."""

    def __init__(self, dut, seed):
        super().__init__(dut, seed, timed=True)


async def enable_all(env):
    for channel in range(env.num_channels):
        await env.apb.write(rm.cfg_addr(channel, rm.CH_XFER), XFER)
        await env.configure(channel, law=codec.LINEAR)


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
    await enable_all(env)
    await env.wait_tick()

    pending = list(WRITES)
    ends_at_write = 0
    written = []

    async def step(index, tick):
        nonlocal ends_at_write
        if pending:
            position, value, ends_between = pending[0]
            fresh = len(quantum_ends(env.model)) - ends_at_write >= ends_between

            # The guarded read opens the quiet part, and the position is read
            # after it.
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

    # The first write is made in the first quantum after reset, which the
    # channels join a few frames after it starts.
    periods = WRITES[0][0] + sum(EXPECTED_LENGTHS)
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


# -----------------------------------------------------------------------------
# Writes at the first cycle of a quantum
# -----------------------------------------------------------------------------
PHASE_BOUNDARY = 3

# Edge of the QUANTUM write less the edge that enters the first BOUNDARY of a
# quantum. A write at that edge or before sets the length of the quantum.
EDGE_OFFSETS = (0, 1, -1)
EDGE_VALUES = (16, 17, 18)
EDGE_ATTEMPTS = 6


class EdgeWatch:
    """Ticks, edges that enter BOUNDARY and edges that complete a QUANTUM
    write, on one count of falling edges. The sequencer's phase is read from the
    hierarchy, because STATUS cannot be polled every cycle."""

    def __init__(self, env):
        self.dut = env.dut
        self.falling = 0
        self.ticks = []
        self.boundaries = []
        self.writes = []
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        last = 0
        while True:
            await FallingEdge(dut.clk)
            self.falling += 1
            if int(dut.frame_tick.value):
                self.ticks.append(self.falling)
            phase = int(dut.seq_phase.value)
            if phase == PHASE_BOUNDARY and last != PHASE_BOUNDARY:
                self.boundaries.append(self.falling)
            last = phase
            if (int(dut.s_apb_psel.value) and int(dut.s_apb_penable.value)
                    and int(dut.s_apb_pready.value) and int(dut.s_apb_pwrite.value)
                    and int(dut.s_apb_paddr.value) == rm.QUANTUM):
                self.writes.append(self.falling + 1)


@cocotb.test()
async def test_quantum_write_at_boundary_start(dut):
    """QUANTUM writes one edge before, at and after the edge that enters the
    first BOUNDARY of a quantum, with slot holding and SLOT_TIME compared
    with the model."""
    env = QuantumEnv(dut, cocotb.RANDOM_SEED)
    watch = EdgeWatch(env)
    await env.start()
    await env.until(env.monitor.ticks[-1] + QUIET)
    await enable_all(env)
    await env.wait_tick()

    # Host latency from the call to the edge that completes the write
    await env.quiet()
    start = watch.falling
    await env.apb.write(rm.QUANTUM, env.model.quantum)
    latency = watch.writes[-1] - start

    async def first_period():
        """Tick of a period whose BOUNDARY begins a quantum, with every
        channel made a new call at least one period before."""
        await env.quiet()
        for channel in range(env.num_channels):
            await env.apb.write(rm.cfg_addr(channel, rm.CH_CMD), rm.CMD_NEW_CALL)

        # The COMMIT that starts the calls delays its BOUNDARY, so the search
        # begins after it.
        await env.wait_tick()
        while True:
            await env.wait_tick()
            await env.quiet()
            if env.model.adapt.quantum_frames == 0:
                break
        ticks = len(watch.ticks)
        while len(watch.ticks) == ticks:
            await ClockCycles(dut.clk, 1)
        return watch.ticks[-1]

    # The first BOUNDARY of a quantum follows the grants of the quantum end,
    # so its start is measured on such a period rather than on any period.
    tick = await first_period()
    await env.quiet()
    entry = watch.boundaries[-1] - tick

    # A write placed off its planned edge still counts by the edge it met,
    # and the host latency is corrected for the next attempt.
    seen = []
    entries = []
    plan = list(EDGE_OFFSETS)
    for attempt in range(EDGE_ATTEMPTS):
        if not plan:
            break
        offset = plan[0]
        tick = await first_period()
        old = env.model.adapt.quantum_length
        value = [v for v in EDGE_VALUES if v != old][attempt % 2]
        target = tick + entry + offset
        before = env.model.quantum
        await ClockCycles(dut.clk, target - latency - watch.falling)
        await env.apb.write(rm.QUANTUM, value)
        while watch.boundaries[-1] <= tick:
            await ClockCycles(dut.clk, 1)
        placed = watch.writes[-1] - watch.boundaries[-1]
        entries.append(watch.boundaries[-1] - tick)
        latency += placed - offset
        plan = [o for o in plan if o != placed]

        length = env.model.adapt.quantum_length
        rule = value if placed <= 0 else before
        assert length == rule, \
            f"QUANTUM {value} written at edge {placed}: model quantum {length}, expected {rule}"
        seen.append((placed, old, value, length))

        for _ in range(length + value + 1):
            await check_slots(env)
            await env.wait_tick()
        await check_slots(env)

    await env.check_registers()
    await env.settle()
    assert not plan, f"no write placed at edges {plan}: {seen}, " \
                     f"BOUNDARY at {entries} after the tick, measured {entry}"
    dut._log.info(f"writes (edge, old, new, length) {seen}; {env.summary()}")
