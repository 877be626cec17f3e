# =============================================================================
# release_env.py
# Calls, release writes and transfer deadlines of the stress test
# =============================================================================

from collections import Counter
from dataclasses import dataclass

import cocotb
import numpy as np

import signals
from adapt_env import AdaptEnv, EchoCall
from rule_env import CALL_CTRL, TickTraffic
from signals.noise import FULL_SCALE
from slecmodel import regmap as rm
from slectb.env import ACCESS_CYCLES

FRAME_SAMPLES = 8
FAR_RMS = 2500.0
LINE_NOISE_RMS = 1.0
ERL_RANGE = (6.0, 20.0)
LATEST_DELAY = 8
DISPERSION = 32
ECHO_FRAMES = 320
CHECK_EVERY = 4

# Transfer settings, both with a span of (1 + 1) x 8 = 16 frames
QUANTUM = 16
NOISE_XFER = rm.ch_xfer(msel=0, d=1)

# The echo calls qualify in the first whole interval of a holding, so that
# their deadline rests on the scheduler alone. Hangover and near-end gating
# are off for the same reason, because a 6 dB path can be taken for near-end
# speech and a spoiled interval is outside the bound.
ECHO_XFER = rm.ch_xfer(theta=255, gamma=255, msel=0, d=1)
ECHO_TIME = 8 << 16
ECHO_DETECT = rm.ch_detect(12, 32, 24)

# Release writes on the calls without echo. Most holds end in the last two
# IDLE phases of a quantum, so that every call requests at the quantum end and
# a slot granted in mid-quantum meets urgent waiters there.
RELEASE_BITS = (rm.CTRL_BYPASS, rm.CTRL_INHIBIT)
MOST_RELEASED = 4
SET_TRIES = 2
HOLD_PERIODS = (1, 20)
EDGE_RATE = 0.6
INSIDE_RATE = 0.3
HOLDER_SHARE = 0.5
CLEAR_BEFORE_END = 0.6
RESTART_DELAY = (1, QUANTUM)
DRAIN_QUANTA = 8

# Room left in IDLE after a write placed at a random cycle
WRITE_ROOM = 160


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------
class LineCall(EchoCall):
    """Band-limited far end and line noise on send-in, with the echo of a
    sparse path when one is given."""

    def __init__(self, rng, frames, path=None):
        far = signals.band_limited_noise(rng, frames * FRAME_SAMPLES,
                                         20.0 * np.log10(FAR_RMS / FULL_SCALE))
        near = LINE_NOISE_RMS * rng.standard_normal(len(far))
        self.path = path
        if path is None:
            receive_in, send_in = signals.to_int16(far), signals.to_int16(near)
        else:
            mix = signals.double_talk(far, path, near=near)
            receive_in, send_in = mix.receive_in, mix.send_in
        self.receive_in = signals.frames_of(receive_in)
        self.send_in = signals.frames_of(send_in)
        self.position = 0


@dataclass
class CallRecord:
    """One echo call. Indices count model outputs, one per BOUNDARY."""
    channel: int
    erl_db: float
    start: int = None
    count_before: int = 0
    transfer: int = None
    seen: int = None
    valid_seen: int = None
    restart_at: int = None


class CallTraffic(TickTraffic):
    """A period tagged NEW_CALL moves its channel on to the next queued call."""

    def __init__(self, rng, env):
        super().__init__(rng)
        self.env = env
        self.queued = {}

    def plan(self, tags, period_cycles):
        model = self.env.model
        for channel, queue in self.queued.items():
            if queue and tags[channel].new_call:
                call, record = queue.pop(0)
                self.calls[channel] = call
                if record is not None:
                    record.start = len(model.outputs)
                    record.count_before = model.xfer_counts[channel]
                    self.env.current[channel] = record
        return super().plan(tags, period_cycles)


# -----------------------------------------------------------------------------
# Environment
# -----------------------------------------------------------------------------
class StressEnv(AdaptEnv):
    def __init__(self, dut, seed, echo_calls):
        super().__init__(dut, seed)
        self.echo = CallTraffic(self.rng, self)
        channels = list(range(self.num_channels))
        self.echo_channels = sorted(self.rng.sample(channels, echo_calls))
        self.noise_channels = [c for c in channels if c not in self.echo_channels]
        self.span = rm.transfer_span(ECHO_XFER)
        self.records = []
        self.current = {}
        self.released = {}
        self.writes = Counter()
        self.scanned = 0
        self.periods = 0
        self.restarting = True
        self.problems = []

    def problem(self, text):
        self.dut._log.error(text)
        self.problems.append(text)

    async def setting(self, addr, data):
        if await self.apb.write(addr, data):
            raise AssertionError(f"setting 0x{data:08x} at 0x{addr:05x} refused")

    # -------------------------------------------------------------------------
    # Calls
    # -------------------------------------------------------------------------
    def queue_call(self, channel, frames):
        rng = self.numpy_rng
        record = None
        path = None
        if channel in self.echo_channels:
            path = signals.sparse_echo_path(rng, erl_db=float(rng.uniform(*ERL_RANGE)),
                                            delay=int(rng.integers(0, LATEST_DELAY + 1)),
                                            dispersion=DISPERSION, max_length=self.num_taps)
            record = CallRecord(channel, path.erl_db)
            self.records.append(record)
        queue = self.echo.queued.setdefault(channel, [])
        queue.append((LineCall(rng, frames, path), record))

    async def start_calls(self, noise_frames):
        """Transfer settings, QUANTUM, then every channel enabled. QUANTUM
        goes down to the span before the enables so that each of them is
        within the transfer rule."""
        async with self.quiet_part():
            for channel in range(self.num_channels):
                if channel in self.echo_channels:
                    await self.setting(rm.cfg_addr(channel, rm.CH_XFER), ECHO_XFER)
                    await self.setting(rm.cfg_addr(channel, rm.CH_TIME), ECHO_TIME)
                    await self.setting(rm.cfg_addr(channel, rm.CH_DETECT), ECHO_DETECT)
                else:
                    await self.setting(rm.cfg_addr(channel, rm.CH_XFER), NOISE_XFER)
            await self.setting(rm.QUANTUM, QUANTUM)
            for channel in range(self.num_channels):
                frames = ECHO_FRAMES if channel in self.echo_channels else noise_frames
                self.queue_call(channel, frames)
                await self.setting(rm.cfg_addr(channel, rm.CH_CTRL), CALL_CTRL)
        self.dut._log.info(f"echo calls on {self.echo_channels}, "
                           f"calls without echo on {self.noise_channels}")

    def deadline(self, record):
        """Last model output by which the call must have transferred, or None
        while its third quantum end lies ahead.

        The call is urgent and waiting from its first BOUNDARY, so the
        two-quanta bound gives it a slot by its second quantum end. A slot
        granted in mid-quantum before that starts a whole holding at one of
        the next two quantum ends, the third at the latest, and a whole
        holding transfers within the span of its grant. The third quantum
        end may be the first BOUNDARY of the call.
        """
        outputs = self.model.outputs
        ends = [index for index in range(record.start, len(outputs))
                if outputs[index].quantum_end]
        return ends[2] + self.span if len(ends) >= 3 else None

    def _follow_transfers(self):
        outputs = self.model.outputs
        for index in range(self.scanned, len(outputs)):
            for channel in outputs[index].transfers:
                record = self.current.get(channel)
                if record is not None and record.transfer is None and index >= record.start:
                    record.transfer = index
                    record.restart_at = index + self.rng.randint(*RESTART_DELAY)
        self.scanned = len(outputs)

    def _pending(self):
        last = len(self.model.outputs) - 1
        pending = []
        for record in self.records:
            if record.start is None:
                pending.append(record)
            elif record.transfer is None or record.valid_seen is None:
                deadline = self.deadline(record)
                if deadline is None or last <= deadline + 1:
                    pending.append(record)
        return pending

    # -------------------------------------------------------------------------
    # Quiet part of every period
    # -------------------------------------------------------------------------
    async def period_work(self, index, tick):
        last = len(self.model.outputs) - 1
        self._follow_transfers()
        await self._read_channels(last, self.periods % CHECK_EVERY == 0)
        await self._random_cycle()
        await self._move_releases(last)
        await self._restart_calls(last)
        self.periods += 1

    async def _read_channels(self, last, full):
        apb = self.apb
        for channel in range(self.num_channels):
            count = await apb.read(rm.stat_addr(channel, rm.ST_XFER_COUNT))
            state = await apb.read(rm.stat_addr(channel, rm.ST_STATE))
            if full:
                for offset in (rm.ST_ERL, rm.ST_ERLE, rm.ST_SLOT_TIME):
                    await apb.read(rm.stat_addr(channel, offset))
            record = self.current.get(channel)
            if record is None:
                continue
            if record.seen is None and count > record.count_before:
                record.seen = last
            if record.seen is not None and record.valid_seen is None \
                    and state & rm.STATE_FG_VALID:
                record.valid_seen = last

    async def _random_cycle(self):
        spare = self.cycles_left() - ACCESS_CYCLES - WRITE_ROOM
        if spare > 0:
            await self.until(self.cycle + self.rng.randint(0, spare))

    def _quantum_left(self):
        """BOUNDARY phases to the quantum end, 1 when the next one ends it,
        and whether the last one ended a quantum."""
        adapt = self.model.adapt
        done = adapt.quantum_frames
        length = adapt.quantum_length if done else self.model.quantum
        return length - done, done == 0

    async def _move_releases(self, last):
        left, after = self._quantum_left()
        placement = "after" if after else "before" if left <= 2 else "inside"
        for channel, until in list(self.released.items()):
            if last >= until:
                await self.apb.write(rm.cfg_addr(channel, rm.CH_CTRL), CALL_CTRL)
                del self.released[channel]
                self.writes["clear", placement] += 1

        rate = INSIDE_RATE if placement == "inside" else EDGE_RATE
        entries = self.model.adapt.sched.entries
        for _ in range(SET_TRIES):
            if len(self.released) >= MOST_RELEASED or self.rng.random() >= rate:
                return
            free = [c for c in self.noise_channels if c not in self.released]
            holders = [c for c in free if entries[c].hold]
            waiting = [c for c in free if not entries[c].hold]
            choice = holders if self.rng.random() < HOLDER_SHARE else waiting
            channel = self.rng.choice(choice or free)
            await self.apb.write(rm.cfg_addr(channel, rm.CH_CTRL),
                                 CALL_CTRL | self.rng.choice(RELEASE_BITS))
            self.released[channel] = last + self._hold(left)
            self.writes["set", placement] += 1

    def _hold(self, left):
        """Periods until the clear, often to one of the last two IDLE phases
        of the running or the next quantum."""
        if self.rng.random() >= CLEAR_BEFORE_END:
            return self.rng.randint(*HOLD_PERIODS)
        hold = left - self.rng.choice((1, 2))
        return hold if hold > 0 else hold + QUANTUM

    async def _restart_calls(self, last):
        if not self.restarting:
            return
        for channel in self.echo_channels:
            record = self.current.get(channel)
            if record is None or record.restart_at is None or last < record.restart_at:
                continue
            self.queue_call(channel, ECHO_FRAMES)
            await self.apb.write(rm.cfg_addr(channel, rm.CH_CMD), rm.CMD_NEW_CALL)
            record.restart_at = None

    # -------------------------------------------------------------------------
    # Run
    # -------------------------------------------------------------------------
    async def stress(self, periods):
        """Release writes and echo calls restarted after each transfer, then
        no more restarts until every call has met or passed its deadline."""
        await self.wait_tick()
        await self.run_echo(periods, check_every=CHECK_EVERY, between=self.period_work)
        self.restarting = False
        drained = 0
        while self._pending():
            if drained >= DRAIN_QUANTA * QUANTUM:
                raise AssertionError(f"calls still open after {drained} periods: "
                                     f"{self._pending()}")
            drained += await self.run_echo(1, check_every=CHECK_EVERY,
                                           between=self.period_work)
        await self.settle()

    async def finish(self):
        """Deadlines, the case the test is for, and the registers at the end."""
        for record in self.records:
            deadline = self.deadline(record)
            self.dut._log.info(
                f"channel {record.channel}, ERL {record.erl_db:4.1f} dB: start {record.start}, "
                f"transfer {record.transfer} (block {record.seen}), deadline {deadline}")
            # A call with no third quantum end yet transferred before it
            if record.transfer is None or (deadline is not None and record.transfer > deadline):
                self.problem(f"channel {record.channel}: call started at output "
                             f"{record.start} transferred at {record.transfer} in the model, "
                             f"deadline {deadline}")
            if record.seen is None or (deadline is not None and record.seen > deadline):
                self.problem(f"channel {record.channel}: call started at output "
                             f"{record.start}, ST_XFER_COUNT rose at {record.seen}, "
                             f"deadline {deadline}")
            if record.valid_seen is None:
                self.problem(f"channel {record.channel}: call started at output "
                             f"{record.start}, ST_STATE never showed FG-valid")

        grants, reached, kept = self.mid_quantum_grants()
        self.dut._log.info(f"mid-quantum grants to echo calls before their transfer: {grants}, "
                           f"held at the next quantum end: {reached}, kept there: {kept}")
        self.dut._log.info(f"release writes: {dict(sorted(self.writes.items()))}")
        if not reached:
            self.problem("no echo call held a mid-quantum slot at a quantum end before "
                         "its transfer")
        for kind in ("set", "clear"):
            for placement in ("after", "before", "inside"):
                if not self.writes[kind, placement]:
                    self.problem(f"no {kind} write placed {placement} a quantum end")

        async with self.quiet_part():
            for channel in self.echo_channels:
                count = await self.apb.read(rm.stat_addr(channel, rm.ST_XFER_COUNT))
                state = await self.apb.read(rm.stat_addr(channel, rm.ST_STATE))
                if count == 0 or not state & rm.STATE_FG_VALID:
                    self.problem(f"channel {channel}: ST_XFER_COUNT {count}, "
                                 f"ST_STATE 0x{state:08x} at the end")
        await self.check_registers()
        self.dut._log.info(f"{len(self.records)} echo calls, {self.periods} periods, "
                           + self.summary())
        assert not self.problems, "\n".join(self.problems)

    def mid_quantum_grants(self):
        """Grants between quantum ends to echo calls before their transfer,
        how many of those slots were still held at the next quantum end
        with the transfer still to come, and how many were kept there."""
        outputs = self.model.outputs
        grants = reached = kept = 0
        for record in self.records:
            channel = record.channel
            end = record.transfer if record.transfer is not None else len(outputs) - 1
            for index in range(record.start, end + 1):
                granted = [c for c, _ in outputs[index].grants]
                if outputs[index].quantum_end or channel not in granted:
                    continue
                grants += 1
                for later in range(index + 1, min(end, len(outputs) - 1) + 1):
                    released = [c for c, _ in outputs[later].releases]
                    if outputs[later].quantum_end:
                        reached += 1
                        kept += channel not in released
                        break
                    if channel in released:
                        break
        return grants, reached, kept


async def open_stress_env(dut, echo_calls, quiet=300):
    """Reset, wait for the first tick and a quiet stretch after it."""
    env = StressEnv(dut, cocotb.RANDOM_SEED, echo_calls)
    await env.start()
    await env.until(env.monitor.ticks[-1] + quiet)
    return env
