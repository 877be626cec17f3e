# =============================================================================
# tb_quantum_rule.py
# Rule settings, transfers after them and mid-quantum grants
# =============================================================================

import cocotb

from rule_env import CALL_CTRL, open_rule_env
from slecmodel import regmap as rm
from slecmodel.adapt.scheduler import URGENT

ALL_CHANNELS = range(8)
SLOT_CHANNELS = range(4)

XFER_LONG = 0x005320E0       # MSEL 3, D 5, span 384
XFER_LONG_D3 = 0x003320E0    # MSEL 3, D 3, span 256
XFER_RESET_D4 = 0x004120E0   # MSEL 1, D 4, span 80
XFER_MSEL2 = 0x003220E0      # MSEL 2, D 3, span 128


async def enable(env, channels):
    """CH_CTRL of every call. Returns the channels the block refused."""
    refused = []
    for channel in channels:
        if await env.user_write(rm.cfg_addr(channel, rm.CH_CTRL), CALL_CTRL):
            refused.append(channel)
    return refused


async def probe(env, writes):
    """Writes at and beyond the rule once the calls are enabled. A write
    that the block takes and that changes the register is undone, so that
    the calls run with the settings the user chose."""
    for addr, data in writes:
        before = await env.apb.read(addr)
        if not await env.user_write(addr, data) and data != before:
            await env.user_write(addr, before)
        await env.apb.read(addr)


# -----------------------------------------------------------------------------
# Long intervals on a 256-frame quantum
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_long_interval(dut):
    env = await open_rule_env(dut)
    async with env.quiet_part():
        await env.user_write(rm.FRAME_CYCLES, 2048)
        await env.user_write(rm.QUANTUM, 256)
        for channel in ALL_CHANNELS:
            await env.user_write(rm.cfg_addr(channel, rm.CH_XFER), XFER_LONG)
        refused = await enable(env, ALL_CHANNELS)
        await env.read_settings(ALL_CHANNELS)

        # D 3 brings the span to 256 and keeps the 64-frame interval. A
        # QUANTUM of 384 would also do, but it lengthens every quantum and
        # the wait of an urgent call with it.
        for channel in refused:
            await env.user_write(rm.cfg_addr(channel, rm.CH_XFER), XFER_LONG_D3)
        await enable(env, refused)
        await probe(env, [(rm.QUANTUM, 255),
                          (rm.cfg_addr(0, rm.CH_XFER), XFER_LONG),
                          (rm.QUANTUM, 256)])
        await env.read_settings(ALL_CHANNELS)
    await env.run_calls(ALL_CHANNELS)


# -----------------------------------------------------------------------------
# Eight calls on four slots with a 16-frame quantum
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_short_quantum(dut):
    env = await open_rule_env(dut)
    async with env.quiet_part():
        await env.user_write(rm.QUANTUM, 16)
        refused = await enable(env, ALL_CHANNELS)
        await env.read_settings(ALL_CHANNELS)

        # Only MSEL 0 with D 1 fits a span of 16, the weakest qualification
        # the register allows, so QUANTUM goes up to the reset span of 64.
        if refused:
            await env.user_write(rm.QUANTUM, 64)
        await enable(env, refused)
        await probe(env, [(rm.QUANTUM, 16),
                          (rm.cfg_addr(7, rm.CH_XFER), XFER_MSEL2),
                          (rm.QUANTUM, 64)])
        await env.read_settings(ALL_CHANNELS)
    await env.run_calls(ALL_CHANNELS)


# -----------------------------------------------------------------------------
# A slot for each of four calls with an 8-frame quantum
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_quantum_below_interval(dut):
    env = await open_rule_env(dut)
    async with env.quiet_part():
        await env.user_write(rm.QUANTUM, 8)
        refused = await enable(env, SLOT_CHANNELS)
        await env.read_settings(SLOT_CHANNELS)

        # No CH_XFER has a span of 8 or less, so QUANTUM goes up to 64
        if refused:
            await env.user_write(rm.QUANTUM, 64)
        await enable(env, refused)
        await probe(env, [(rm.QUANTUM, 8),
                          (rm.cfg_addr(3, rm.CH_XFER), XFER_RESET_D4),
                          (rm.QUANTUM, 64)])
        await env.read_settings(SLOT_CHANNELS)
    await env.run_calls(SLOT_CHANNELS)


# -----------------------------------------------------------------------------
# Mid-quantum grants to an echo call among calls without echo
# -----------------------------------------------------------------------------
ECHO_CHANNEL = 7
QUIET_CHANNELS = range(7)

# Positions of the BOUNDARY that follows an IDLE, counted from 0 in each
# quantum. Interval ends of channel 7 fall at positions 9, 25, 41 and 57.
ENABLE_POSITION = 9
RELEASE_POSITION = 10
RETURN_POSITION = 44
CHECK_SPACING = 8
CHECK_POSITION = 4
CHECK_SPILL = 4


class QuantumAttack:
    """Bypass writes timed against the quantum, so that the echo call is
    granted a slot between quantum ends and meets each quantum end with as
    many urgent calls waiting as there are slots.

    After a quantum end three calls without echo that lost it go idle and
    the echo call waits alone. Before position 10 a holder goes idle and
    its slot passes to the echo call, which then holds two whole intervals
    before the quantum ends, one short of D. Before position 44 the idle
    calls request again.
    """

    def __init__(self, env):
        self.env = env
        self.bypassed = set()
        self.boundaries = None
        self.mid_grants = 0
        self.cases = 0

    async def set_bypass(self, channels, bypass):
        value = CALL_CTRL | rm.CTRL_BYPASS if bypass else CALL_CTRL
        for channel in sorted(channels):
            await self.env.user_write(rm.cfg_addr(channel, rm.CH_CTRL), value)
        if bypass:
            self.bypassed |= set(channels)
        else:
            self.bypassed -= set(channels)

    async def read_states(self):
        for channel in ALL_CHANNELS:
            await self.env.apb.read(rm.stat_addr(channel, rm.ST_STATE))

    def actions(self, length):
        return (0, RELEASE_POSITION, RETURN_POSITION, length - 1)

    async def step(self, index):
        """Writes of the IDLE that the model has reached. Returns whether
        the register checks can run without delaying a later step."""
        env = self.env
        adapt = env.model.adapt
        sched = adapt.sched
        boundaries = adapt.boundaries
        if boundaries == self.boundaries:
            return False
        if self.boundaries is not None and boundaries != self.boundaries + 1:
            env.problem(f"the IDLE after BOUNDARY {self.boundaries} was missed")
        first = self.boundaries is None
        self.boundaries = boundaries
        output = env.model.outputs[-1]
        length = adapt.quantum_length
        position = adapt.quantum_frames
        self.mid_grants += sum(1 for channel, _ in output.grants
                               if channel == ECHO_CHANNEL and not output.quantum_end)

        # Echo call alone on the slots in the first quantum
        if first:
            if position != RELEASE_POSITION:
                env.problem(f"calls enabled before position {position - 1}")
            await self.set_bypass(QUIET_CHANNELS, True)

        # Losers of the quantum end go idle, those that held a slot first
        elif output.quantum_end:
            await self.read_states()
            released = [channel for channel, _ in output.releases]
            losers = [channel for channel in QUIET_CHANNELS
                      if sched.view(sched.entries[channel], False)[0]
                      and not sched.entries[channel].hold]
            losers.sort(key=lambda channel: channel not in released)
            await self.set_bypass(losers[:3], True)

        elif position == RELEASE_POSITION:
            await self.read_states()
            holders = [channel for channel in QUIET_CHANNELS if sched.entries[channel].hold]
            await self.set_bypass(holders[:1], True)

        elif position == RETURN_POSITION:
            await self.set_bypass(set(self.bypassed), False)

        # The case that the writes aim at, as the quantum end meets it
        elif position == length - 1:
            echo = sched.entries[ECHO_CHANNEL]
            waiting = sum(1 for channel in QUIET_CHANNELS
                          if sched.channel_class(channel) == URGENT
                          and not sched.entries[channel].hold)
            if echo.hold and not echo.held_full and waiting >= sched.num_slots:
                self.cases += 1

        if adapt.boundaries != boundaries:
            env.problem(f"the writes after BOUNDARY {boundaries - 1} met the next tick")

        # The checks outlast an IDLE with every slot busy
        spill = range(position, position + CHECK_SPILL + 1)
        return (position % CHECK_SPACING == CHECK_POSITION
                and not any(p % length in self.actions(length) for p in spill))


@cocotb.test()
async def test_mid_quantum_grant(dut):
    env = await open_rule_env(dut)
    while env.model.adapt.quantum_frames != ENABLE_POSITION:
        await env.wait_tick()
    async with env.quiet_part():
        ticks = len(env.monitor.ticks)
        await env.user_write(rm.FRAME_CYCLES, 2048)
        await env.user_write(rm.QUANTUM, 64)
        refused = await enable(env, ALL_CHANNELS)
        if refused or len(env.monitor.ticks) != ticks:
            env.problem(f"calls not enabled in one IDLE, {refused} refused")
        await env.read_settings(ALL_CHANNELS)

    attack = QuantumAttack(env)
    await env.drive_calls([ECHO_CHANNEL], quiet=QUIET_CHANNELS, step=attack.step)
    dut._log.info(f"channel {ECHO_CHANNEL}: {attack.mid_grants} grants between quantum ends, "
                  f"{attack.cases} quantum ends met holding one")
    if attack.mid_grants < 2 or attack.cases < 2:
        env.problem(f"channel {ECHO_CHANNEL} met {attack.cases} quantum ends with a slot "
                    f"granted between them ({attack.mid_grants} such grants), two expected")
    env.finish()
