# =============================================================================
# env.py
# Top-level testbench environment
# =============================================================================

import random

from cocotb.clock import Clock
from cocotb.triggers import ClockCycles

from slecmodel import SlecModel
from slecmodel import regmap as rm

from .framer import StreamDriver, Traffic
from .monitor import PortMonitor
from .registers import RegisterHelper

STREAMS = (rm.STREAM_RIN, rm.STREAM_SIN)


def build_parameters(dut):
    names = ("NUM_CHANNELS", "NUM_TAPS", "NUM_SLOTS", "NUM_GROUPS", "TONE_EN",
             "CNG_EN", "IPNLMS_EN", "FRAME_INIT", "QUANTUM_INIT")
    return {name: int(getattr(dut, name).value) for name in names}


class TopEnv:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.params = build_parameters(dut)
        self.num_channels = self.params["NUM_CHANNELS"]
        self.num_taps = self.params["NUM_TAPS"]
        self.cycle = 0
        self.model = None

        dut.rst_n.value = 0
        Clock(dut.clk, 2, unit="ns").start()
        self.monitor = PortMonitor(self)
        self.drivers = [StreamDriver(self, "s_axis_rin"), StreamDriver(self, "s_axis_sin")]
        timeout = 4 * self.params["FRAME_INIT"] + 1000
        self.apb = RegisterHelper(self, timeout)
        self.traffic = Traffic(self.rng, self.num_channels)

    def new_model(self):
        p = self.params
        return SlecModel(num_channels=p["NUM_CHANNELS"], num_taps=p["NUM_TAPS"],
                         num_slots=p["NUM_SLOTS"], num_groups=p["NUM_GROUPS"],
                         tone_en=p["TONE_EN"], cng_en=p["CNG_EN"],
                         ipnlms_en=p["IPNLMS_EN"], frame_init=p["FRAME_INIT"],
                         quantum_init=p["QUANTUM_INIT"])

    # -------------------------------------------------------------------------
    # Reset
    # -------------------------------------------------------------------------
    async def reset(self, cycles=6, on_release=None):
        """Assert reset for a few cycles. on_release runs as rst_n rises, so
        whatever it offers is seen in the first cycle after reset."""
        assert self.apb.idle, "reset with an APB access in flight"
        for driver in self.drivers:
            driver.flush()
        self.monitor.hold = False
        self.dut.rst_n.value = 0
        self.model = None
        self.monitor.on_reset()
        await ClockCycles(self.dut.clk, cycles)
        self.model = self.new_model()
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
    async def until(self, cycle):
        wait = cycle - self.cycle
        if wait > 0:
            await ClockCycles(self.dut.clk, wait)

    async def wait_tick(self):
        return await self.monitor.wait_tick()

    def drive(self, tick_cycle, plan):
        for stream in STREAMS:
            self.drivers[stream].schedule(tick_cycle, plan[stream])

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
        await apb.read(rm.IRQ_STATUS)
        if bool(int(self.dut.irq.value)) != self.model.irq:
            raise AssertionError(f"cycle {self.cycle}: irq pin "
                                 f"{int(self.dut.irq.value)}, expected {int(self.model.irq)}")
        for addr in (rm.STATUS, rm.OVERRUN_COUNT, rm.LOST_COUNT, rm.RANGE_COUNT):
            await apb.read(addr)
        for channel in range(self.num_channels):
            await apb.read(rm.stat_addr(channel, rm.ST_FRAMES))
            await apb.read(rm.stat_addr(channel, rm.ST_ERRORS))
        if events:
            await self.drain_events()

    async def drain_events(self, limit=64):
        await self.apb.read(rm.EVENT_STATUS)
        for _ in range(limit):
            if not await self.apb.read(rm.EVENT) >> 31:
                return
        raise AssertionError("event FIFO did not drain")

    async def check_channels(self):
        """Per-channel state that the cancel path fixes."""
        for channel in range(self.num_channels):
            await self.apb.read(rm.stat_addr(channel, rm.ST_STATE))
            await self.apb.read(rm.stat_addr(channel, rm.ST_XFER_COUNT))

    # -------------------------------------------------------------------------
    # Traffic
    # -------------------------------------------------------------------------
    async def run_periods(self, count, edit=None, between=None, check=True):
        """Drive count periods of traffic. edit(index, tick, plan) may change
        the frames; between(index, tick) runs in the quiet part of the period."""
        for index in range(count):
            tick = self.monitor.ticks[-1]
            length = self.model.period_cycles
            plan = self.traffic.plan(self.model.reception_tags(), length)
            if edit is not None:
                edit(index, tick, plan)
            self.drive(tick, plan)
            await self.until(tick + int(0.6 * length))
            if check:
                await self.check_registers()
            if between is not None:
                await between(index, tick)
            await self.wait_tick()

    async def settle(self, periods=2):
        """Let traffic-free periods pass so every send-out is compared."""
        for _ in range(periods):
            await self.wait_tick()
        tick = self.monitor.ticks[-1]
        await self.until(tick + int(0.6 * self.model.period_cycles))
        if self.model.expected:
            raise AssertionError(f"{len(self.model.expected)} send-out frames never came")

    def summary(self):
        return (f"{self.monitor.frames_checked} send-out frames and "
                f"{self.apb.accesses} APB accesses checked over "
                f"{len(self.monitor.ticks)} ticks")
