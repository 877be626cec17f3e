# =============================================================================
# env.py
# Top-level testbench environment
# =============================================================================

import random
from contextlib import asynccontextmanager

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge
from cocotb.utils import get_sim_steps

from slecmodel import TAKEN, SlecModel
from slecmodel import regmap as rm
from slecmodel.adapt_hook import AdaptiveSlecModel

from .ecc import EccHelper, scrub_cycles
from .framer import StreamDriver, Traffic
from .monitor import PortMonitor
from .registers import RegisterHelper
from .timing import Candidates, PassWatch

STREAMS = (rm.STREAM_RIN, rm.STREAM_SIN)
CLOCK_NS = 2

# Quiet part of a period
PHASE_MASK = 3
PHASE_IDLE = 0
PHASE_COMMIT = 1
PHASE_PROCESS = 2
PHASE_BOUNDARY = 3
POLL_GAP = 4
QUIET_PERIODS = 4

# An access started this close to the next tick waits for the next quiet
# part. An RB_DATA read takes more than eight cycles while the memory answers.
ACCESS_CYCLES = 32

# A frame's events and counts are raised after its last beat, once it has been
# filtered (up to 16 cycles), so a check leaves this many cycles after the
# last frame offered.
FRAME_CYCLES_AFTER = 32


def build_parameters(dut):
    names = ("NUM_CHANNELS", "NUM_TAPS", "NUM_SLOTS", "NUM_GROUPS", "TONE_EN",
             "CNG_EN", "IPNLMS_EN", "FRAME_INIT", "QUANTUM_INIT")
    return {name: int(getattr(dut, name).value) for name in names}


def model_options(params):
    """Keyword arguments of the block model for a build."""
    return dict(num_channels=params["NUM_CHANNELS"], num_taps=params["NUM_TAPS"],
                num_slots=params["NUM_SLOTS"], num_groups=params["NUM_GROUPS"],
                tone_en=params["TONE_EN"], cng_en=params["CNG_EN"],
                ipnlms_en=params["IPNLMS_EN"], frame_init=params["FRAME_INIT"],
                quantum_init=params["QUANTUM_INIT"])


def defer_tick(env, model, edges):
    """Moves the model's tick from the tick edge to the falling edge after
    the given number of further clock edges."""
    take = model.tick

    # No beat is accepted between the tick and the end of the reception pass,
    # so a later tick changes only which writes the pass sees first. The
    # falling edge orders it after every write completed at the last edge.
    async def late_tick():
        await ClockCycles(env.dut.clk, edges)
        await FallingEdge(env.dut.clk)
        outcome = take()
        assert outcome == TAKEN, f"cycle {env.cycle}: tick {outcome}"

    def deferred():
        cocotb.start_soon(late_tick())
        return TAKEN

    model.tick = deferred


class TopEnv:
    """With timed set, the model applies configuration at the apply pass and
    reads QUANTUM at the start of BOUNDARY, as the sequencer's signals show
    them, instead of at the tick."""

    def __init__(self, dut, seed, timed=False):
        self.dut = dut
        self.timed = timed
        self.rng = random.Random(seed)
        self.params = build_parameters(dut)
        self.num_channels = self.params["NUM_CHANNELS"]
        self.num_taps = self.params["NUM_TAPS"]
        self.model = None
        self.period_hook = None
        self.quiet_tick = None
        self.phase_signal = getattr(dut, "seq_phase", None)

        dut.rst_n.value = 0
        Clock(dut.clk, CLOCK_NS, unit="ns").start()
        self.monitor = PortMonitor(self, get_sim_steps(CLOCK_NS, "ns"))
        self.drivers = [StreamDriver(self, "s_axis_rin"), StreamDriver(self, "s_axis_sin")]
        timeout = 4 * self.params["FRAME_INIT"] + 1000
        self.apb = RegisterHelper(self, timeout)
        self.traffic = Traffic(self.rng, self.num_channels)
        self.pass_watch = PassWatch(self) if timed else None
        self.ecc = EccHelper(self)
        self.idle_cycle = None
        self.idle_scrub = 0
        if self.phase_signal is not None:
            cocotb.start_soon(self._watch_commit())
            cocotb.start_soon(self._watch_idle())

    def new_model(self):
        return SlecModel(**model_options(self.params))

    # -------------------------------------------------------------------------
    # Reset
    # -------------------------------------------------------------------------
    async def reset(self, cycles=6, on_release=None):
        """Assert reset for a few cycles. on_release runs as rst_n rises, so
        whatever it offers is seen in the first cycle after reset."""
        assert self.apb.idle, "reset with an APB access in flight"
        for driver in self.drivers:
            driver.flush()
        self.apb.guard = None
        self.period_hook = None
        self.quiet_tick = None
        self.monitor.hold = False
        self.dut.rst_n.value = 0
        self.model = None
        self.idle_cycle = None
        self.monitor.on_reset()
        await ClockCycles(self.dut.clk, cycles)
        model = self.new_model()
        if self.timed:
            model.timed = True
            model = Candidates(model)
        self.model = model
        self.dut.rst_n.value = 1
        if on_release is not None:
            on_release()
        await ClockCycles(self.dut.clk, 1)

    async def start(self):
        """Reset and wait for the first tick."""
        await self.reset()
        return await self.monitor.wait_tick()

    # -------------------------------------------------------------------------
    # Timing
    # -------------------------------------------------------------------------
    @property
    def cycle(self):
        return self.monitor.cycle

    async def until(self, cycle):
        await self.monitor.until(cycle)

    async def wait_tick(self):
        return await self.monitor.wait_tick()

    def drive(self, tick_cycle, plan):
        for stream in STREAMS:
            self.drivers[stream].schedule(tick_cycle, plan[stream])

    # -------------------------------------------------------------------------
    # Quiet part of a period
    # -------------------------------------------------------------------------
    # Units update statistics, events and models up to the end of BOUNDARY,
    # while the model applies a whole period at its tick. A check therefore
    # waits until STATUS reads IDLE and must end before the next tick, which
    # the frame timer places exactly.
    async def quiet(self):
        """Wait for the IDLE phase of the running period. A tick crossed on
        the way starts its period through period_hook. While the monitor
        holds send-out, PROCESS cannot end, so BOUNDARY cannot change
        anything either and PROCESS counts as quiet."""
        first = len(self.monitor.ticks)
        while True:
            ticks = len(self.monitor.ticks)
            await self._phase_change()
            await self._streams_done()
            await self._scrub_done()
            since = self.cycle - self.monitor.ticks[-1]
            status = await self.apb.read(rm.STATUS, guarded=False)
            phase = status & PHASE_MASK
            stalled = self.monitor.hold and phase == PHASE_PROCESS
            if len(self.monitor.ticks) == ticks and since > 1 \
                    and (phase == PHASE_IDLE or stalled):
                self.quiet_tick = ticks
                return
            self._crossed(ticks)
            if len(self.monitor.ticks) - first > QUIET_PERIODS:
                raise AssertionError(f"cycle {self.cycle}: no IDLE phase in "
                                     f"{QUIET_PERIODS} periods")

    def _crossed(self, ticks):
        """Start the periods of the ticks seen since the tick count ticks."""
        if self.period_hook is not None:
            for tick in self.monitor.ticks[ticks:]:
                self.period_hook(tick)

    async def _phase_change(self):
        """Skip the polls of STATUS while the sequencer is visibly busy. A
        netlist without the sequencer's phase is polled every few cycles."""
        phase = self.phase_signal
        if phase is None:
            await self.until(self.cycle + POLL_GAP)
            return
        quiet = (PHASE_IDLE, PHASE_PROCESS) if self.monitor.hold else (PHASE_IDLE,)
        while int(phase.value) not in quiet:
            await phase.value_change

    async def _streams_done(self):
        """Wait until no frame is in flight and the last one has been
        reported. Frames arrive in any phase, so IDLE alone does not stop
        them changing the counts."""
        while True:
            if not all(driver.source.idle() for driver in self.drivers):
                await self.until(self.cycle + POLL_GAP)
                continue
            end = self.monitor.last_beat + FRAME_CYCLES_AFTER
            if end <= self.cycle:
                return
            await self.until(end)

    def _ecc_timed(self):
        model = self.model
        return model is not None and model.ecc_touched and self.idle_cycle is not None

    async def _scrub_done(self):
        """Once the model holds a stored error, wait in IDLE until the scrub
        visits of the period have certainly ended, so that the error log
        and the memories hold what the model does."""
        phase = self.phase_signal
        if phase is None or self.model is None or not self.model.ecc_touched:
            return

        # The IDLE watcher may not have run yet in the cycle of the change
        while int(phase.value) == PHASE_IDLE:
            if self.idle_cycle is not None and self.idle_cycle > self.monitor.ticks[-1]:
                await self.until(self.idle_cycle + scrub_cycles(self.idle_scrub))
                return
            await self.until(self.cycle + 1)

    async def _watch_idle(self):
        """Run the model's IDLE step as the sequencer enters IDLE after
        BOUNDARY. With a stored error in the model an IDLE must last for
        every scrub visit, because the model cannot tell how many of them
        an early tick cut off."""
        phase = self.phase_signal
        previous = int(phase.value)
        while True:
            await phase.value_change
            current = int(phase.value)
            if self.model is None or not int(self.dut.rst_n.value):
                previous = current
                continue
            if previous == PHASE_BOUNDARY and current == PHASE_IDLE:
                self.idle_cycle = self.cycle
                self.idle_scrub = self.model.scrub_words
                self.model.idle()
            elif previous == PHASE_IDLE and self._ecc_timed():
                length = self.cycle - self.idle_cycle
                if length < scrub_cycles(self.idle_scrub):
                    self.monitor.fail(f"IDLE of {length} cycles is too short for "
                                      f"{self.idle_scrub} scrub visits; raise FRAME_CYCLES "
                                      "or lower ECC_SCRUB")
            previous = current

    async def _watch_commit(self):
        """Close the model's event window as COMMIT ends. A netlist without
        the phase leaves it open until the next tick or EVENT read."""
        phase = self.phase_signal
        previous = int(phase.value)
        while True:
            await phase.value_change
            current = int(phase.value)
            if previous == PHASE_COMMIT and current != PHASE_COMMIT and self.model is not None:
                self.model.close_event_window()
            previous = current

    def cycles_left(self):
        """Cycles to the next tick or to the next frame offered, which
        both end the quiet part."""
        end = self.monitor.ticks[-1] + self.monitor.period_length
        offers = [driver.next_offer for driver in self.drivers]
        return min([end] + [offer for offer in offers if offer is not None]) - self.cycle

    def _frames_reported(self):
        return (all(driver.source.idle() for driver in self.drivers)
                and self.monitor.last_beat + FRAME_CYCLES_AFTER <= self.cycle)

    async def _stay_quiet(self):
        while self.quiet_tick == len(self.monitor.ticks):
            left = self.cycles_left()

            # A frame offered while quiet() read STATUS is no longer planned,
            # so its report is awaited here before the access.
            if left > ACCESS_CYCLES and not self._frames_reported():
                ticks = len(self.monitor.ticks)
                await self._streams_done()
                self._crossed(ticks)
                continue
            if left > ACCESS_CYCLES:
                return
            end = self.monitor.ticks[-1] + self.monitor.period_length - self.cycle
            if left == end:
                tick = await self.wait_tick()
                if self.period_hook is not None:
                    self.period_hook(tick)
                break

            # A frame offered in this period, wait until it has gone through
            ticks = len(self.monitor.ticks)
            await self.until(self.cycle + max(left, 0) + 1)
            await self._streams_done()
            self._crossed(ticks)
        await self.quiet()

    @asynccontextmanager
    async def quiet_part(self):
        """Hold every APB access of the block inside the quiet part of a
        period. An access that would meet the next tick waits for the quiet
        part of the following period."""
        outer = self.apb.guard
        if outer is None:
            await self._stay_quiet()
        self.apb.guard = self._stay_quiet
        try:
            yield
        finally:
            self.apb.guard = outer

    async def run(self, count, start_period, check=None, between=None, check_every=1):
        """Drive count periods. start_period(index, tick) offers the frames of
        a period at its tick. In the quiet part of every check_every-th
        period check() runs, then between(index, tick). Periods that this
        work outlasts still get their frames, and their between() follows in
        the next quiet part, so a run can end a few periods late. Returns
        the number of periods driven."""
        started = 0

        def begin(tick):
            nonlocal started
            start_period(started, tick)
            started += 1

        outer = self.period_hook
        self.period_hook = begin
        try:
            begin(self.monitor.ticks[-1])
            done = 0
            while done < count:
                async with self.quiet_part():
                    due = check is not None and any(
                        index % check_every == check_every - 1 for index in range(done, started))
                    if due:
                        await check()
                    while done < started:
                        if between is not None:
                            await between(done, self.monitor.ticks[-1])
                        done += 1
                tick = await self.wait_tick()
                if done < count:
                    begin(tick)
        finally:
            self.period_hook = outer
        return started

    # -------------------------------------------------------------------------
    # Configuration
    # -------------------------------------------------------------------------
    async def configure(self, channel, **fields):
        fields.setdefault("tail", self.num_taps // 64)
        await self.apb.write(rm.cfg_addr(channel, rm.CH_CTRL), rm.ch_ctrl(**fields))

    # -------------------------------------------------------------------------
    # Register checks
    # -------------------------------------------------------------------------
    async def check_registers(self, events=True):
        """Compare status, counters and the event FIFO with the model."""
        apb = self.apb
        async with self.quiet_part():
            await apb.read(rm.IRQ_STATUS)
            if bool(int(self.dut.irq.value)) != self.model.irq:
                raise AssertionError(f"cycle {self.cycle}: irq pin {int(self.dut.irq.value)}, "
                                     f"expected {int(self.model.irq)}")
            for addr in (rm.STATUS, rm.OVERRUN_COUNT, rm.LOST_COUNT, rm.RANGE_COUNT):
                await apb.read(addr)
            for channel in range(self.num_channels):
                await apb.read(rm.stat_addr(channel, rm.ST_FRAMES))
                await apb.read(rm.stat_addr(channel, rm.ST_ERRORS))
            if events:
                await self.drain_events()

    async def drain_events(self, limit=64):
        async with self.quiet_part():
            await self.apb.read(rm.EVENT_STATUS)
            for _ in range(limit):
                if not await self.apb.read(rm.EVENT) >> 31:
                    return
        raise AssertionError("event FIFO did not drain")

    async def check_channels(self):
        """Per-channel state that the cancel path fixes."""
        async with self.quiet_part():
            for channel in range(self.num_channels):
                await self.apb.read(rm.stat_addr(channel, rm.ST_STATE))
                await self.apb.read(rm.stat_addr(channel, rm.ST_XFER_COUNT))

    # -------------------------------------------------------------------------
    # Traffic
    # -------------------------------------------------------------------------
    async def run_periods(self, count, edit=None, between=None, check=True):
        """Drive count periods of traffic. edit(index, tick, plan) may change
        the frames; between(index, tick) runs in the quiet part of the period."""
        def start_period(index, tick):
            plan = self.traffic.plan(self.model.reception_tags(), self.model.period_cycles)
            if edit is not None:
                edit(index, tick, plan)
            self.drive(tick, plan)
        return await self.run(count, start_period, check=self.check_registers if check else None,
                              between=between)

    async def settle(self, periods=2):
        """Let traffic-free periods pass so every send-out is compared."""
        for _ in range(periods):
            await self.wait_tick()
        await self.quiet()
        if self.model.expected:
            raise AssertionError(f"{len(self.model.expected)} send-out frames never came")

    def summary(self):
        return (f"{self.monitor.frames_checked} send-out frames and "
                f"{self.apb.accesses} APB accesses checked over "
                f"{len(self.monitor.ticks)} ticks")


class AdaptiveTopEnv(TopEnv):
    """Top-level environment with the background engine, transfer control,
    slot scheduler and copy engine in the model."""

    def new_model(self):
        return AdaptiveSlecModel(**model_options(self.params))
