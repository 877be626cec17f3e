# =============================================================================
# tb_adapt_path.py
# Path change on a channel that loses its slot
# =============================================================================

import os

import cocotb

from adapt_env import EchoCall, call_span, open_env, rehearse, short_path
from slecmodel import codec
from slecmodel import regmap as rm

CHANNEL = 2
CONTENDERS = (4, 5, 6, 7)
# D = 1 gives a transfer span of 16 frames, which is also the quantum of the
# run outside the stretched one
SETTINGS = dict(msel=0, qualify=1, nlp=False)
QUANTUM = call_span(**SETTINGS)
STATE_PARK_VALID = 1 << 4
DETECT_FRAMES = 100

# The plan leads the change by a quantum and a span, so that the stretched
# quantum, which starts at the quantum end after the plan, is at least a span
# long
PLAN_LEAD = 2 * QUANTUM


@cocotb.test()
async def test_path_change_regrant_later(dut):
    converge = int(os.environ.get("CONVERGE_FRAMES", "130"))
    after = int(os.environ.get("AFTER_FRAMES", "60"))
    env = await open_env(dut)
    model = env.model
    adapt = model.adapt
    sched = adapt.sched
    memory = adapt.memory
    quantum = QUANTUM
    slots = env.params["NUM_SLOTS"]
    assert len(CONTENDERS) == slots
    assert CHANNEL not in CONTENDERS and max(CONTENDERS) < env.num_channels

    rng = env.numpy_rng
    taps = env.num_taps
    total = converge + DETECT_FRAMES + 2 * quantum + after
    first, second = short_path(rng, taps), short_path(rng, taps)
    call = EchoCall(rng, total, first, change=(converge, second))
    contenders = {channel: EchoCall(rng, total, short_path(rng, taps))
                  for channel in CONTENDERS}
    await env.start_call(CHANNEL, call, **SETTINGS)
    await env.apb.write(rm.QUANTUM, quantum)

    plan = {}
    parked = []

    # Rehearsal of the call on a copy of the model finds the frame and the
    # BOUNDARY of the declaration. The next quantum is then stretched to
    # end in that BOUNDARY, where four new calls outrank the channel.
    def declared(copy):
        decisions = copy.decisions[CHANNEL]
        return bool(decisions) and decisions[-1][1]

    async def make_plan():
        copy = rehearse(model, {CHANNEL: call}, declared, DETECT_FRAMES + PLAN_LEAD)
        assert copy is not None, "no path change declared in the rehearsal"
        boundary = copy.adapt.boundaries
        start = adapt.boundaries + 1
        if adapt.quantum_frames:
            start += adapt.quantum_length - adapt.quantum_frames
        length = boundary - start + 1
        assert length >= QUANTUM, f"quantum of {length} below the transfer span {QUANTUM}"
        plan.update(frame=len(copy.decisions[CHANNEL]) - 1, boundary=boundary, start=start)
        await env.apb.write(rm.QUANTUM, length)
        dut._log.info(f"declaration expected for frame {plan['frame']} in BOUNDARY "
                      f"{boundary}, quantum of {length} from BOUNDARY {start}")

    async def step(index, tick):
        if not plan:
            if call.position >= converge - PLAN_LEAD:
                assert memory.fg_valid[CHANNEL] and memory.park_valid[CHANNEL], \
                    f"channel {CHANNEL} not converged before the change"
                await make_plan()
            return

        # QUANTUM returns to the run's value once the stretched quantum has
        # read its length
        if not plan.get("restored") and adapt.boundaries >= plan["start"]:
            await env.apb.write(rm.QUANTUM, quantum)
            plan["restored"] = True

        # New calls in the reception period of the declaring frame
        if not plan.get("contended") and call.position >= plan["frame"]:
            assert call.position == plan["frame"], "new calls a period late"
            for channel, contender in contenders.items():
                await env.start_call(channel, contender, **SETTINGS)
            plan["contended"] = True

        # Slot and park after the declaring BOUNDARY, up to the next grant.
        # The new calls end there, so that the channel keeps its slot and
        # converges on the new path.
        if adapt.boundaries > plan["boundary"] and not plan.get("granted"):
            entry = sched.entries[CHANNEL]
            parked.append((adapt.boundaries, entry.hold, memory.park_valid[CHANNEL]))
            if entry.hold:
                plan["granted"] = True
                for channel in contenders:
                    await env.configure(channel, law=codec.LINEAR, hpf=False, enable=False)
                return
            if len(parked) == 2:
                async with env.quiet_part():
                    state = await env.apb.read(rm.stat_addr(CHANNEL, rm.ST_STATE))
                assert bool(state & STATE_PARK_VALID) == memory.park_valid[CHANNEL], \
                    f"ST_STATE 0x{state:x}, model park valid {memory.park_valid[CHANNEL]}"
                await env.read_region(rm.RB_PARK, CHANNEL, taps)

    def checked(index):
        near = plan and plan["frame"] - 4 <= call.position <= plan["frame"]
        return 1 if index % 8 == 7 and not near else 0

    await env.wait_tick()
    index = 0
    while index < total and (not plan or adapt.boundaries < plan["boundary"] + 2 * quantum
                             + after):
        index += await env.run_echo(1, check_every=checked(index), between=step)
    await env.settle()

    # The case as the model ran it
    assert plan, "the rehearsal never ran"
    decisions = [frame for frame, entry in enumerate(model.decisions[CHANNEL]) if entry[1]]
    boundary = plan["boundary"]
    output = model.outputs[boundary - 1]
    releases = [channel for channel, _ in output.releases]
    grants = [channel for channel, _ in output.grants]
    later = [number + 1 for number, entry in enumerate(model.outputs)
             if number >= boundary and CHANNEL in [c for c, _ in entry.grants]]
    transfers = [number + 1 for number, entry in enumerate(model.outputs)
                 if CHANNEL in entry.transfers]
    dut._log.info(f"declared at frames {decisions}, BOUNDARY {boundary}: quantum end "
                  f"{output.quantum_end}, releases {releases}, grants {grants}; "
                  f"(BOUNDARY, holding, park valid) after it {parked}, later grants "
                  f"{later}, transfers {transfers}")
    assert decisions == [plan["frame"]], "declaration not where the rehearsal put it"
    assert output.quantum_end and CHANNEL in releases, f"slot kept in BOUNDARY {boundary}"
    assert sorted(grants) == sorted(CONTENDERS), f"grants {grants} in BOUNDARY {boundary}"
    assert later and later[0] > boundary + 1, "no grant in a later BOUNDARY"
    assert [hold for _, hold, _ in parked].count(False) >= 2, \
        "park state not seen between the declaration and the next grant"
    assert not any(valid for _, hold, valid in parked if not hold), \
        "park valid between the declaration and the next grant"
    assert [frame for frame in transfers if frame < boundary], "no transfer before the change"
    assert [frame for frame in transfers if frame > later[0]], "no transfer after the grant"

    # Models and counts after the traffic
    await env.check_adaptation([CHANNEL])
    await env.read_region(rm.RB_FG, CHANNEL, taps)
    await env.read_region(rm.RB_PARK, CHANNEL, taps)
    dut._log.info(env.summary())
