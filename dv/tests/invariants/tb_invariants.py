# =============================================================================
# tb_invariants.py
# Echo run and forced faults for the invariant checker
# =============================================================================

import json
import os
import random
import re
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Force, Release
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, with_timeout
from cocotb.utils import get_sim_time

from slecmodel import codec
from slecmodel import regmap as rm

PHASE_IDLE, PHASE_COMMIT, PHASE_PROCESS, PHASE_BOUNDARY = range(4)
COPY_TRANSFER, COPY_CLEAR = range(2)
MEM_FG, MEM_BG, MEM_HIST, MEM_PARK = range(4)

DEFINES = (Path(__file__).resolve().parents[3] / "rtl" / "include" / "slec_defs.vh").read_text()
BG_READ_LATENCY = int(re.search(r"`define\s+SLEC_BG_RD_LAT\s+(\d+)", DEFINES).group(1))

# Echo path of the clean run: taps 2 to 4 in Q15, about 6 dB of loss
ECHO = ((2, 13107), (3, -8192), (4, 3277))
AMPLITUDE = 8000
CLOCK_PS = 2000
SHORT_PERIOD = 2048
# THETA 224, GAMMA 32 and MSEL 0, so an interval is eight frames
XFER_FIELDS = 224 | (32 << 8)
# The transfer span of MSEL 0 and D 3, the longest that the bench enables
QUANTUM = rm.transfer_span(XFER_FIELDS | (3 << 20))
# MU 255 (a step of almost one) and FLOOR 16, to converge quickly
ADAPT_FAST = 255 | (16 << 16)
PHASE_START = {
    PHASE_COMMIT: "frame_tick",
    PHASE_PROCESS: "seq_process_start",
    PHASE_BOUNDARY: "seq_boundary_start",
}
WINDOW_FILE = os.environ.get("SLEC_WINDOWS", "windows.json")
WINDOWS = []


def now():
    return get_sim_time("ps")


# -----------------------------------------------------------------------------
# Bench
# -----------------------------------------------------------------------------
class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.rng = random.Random(cocotb.RANDOM_SEED)
        self.num_channels = int(dut.NUM_CHANNELS.value)
        self.num_slots = int(dut.NUM_SLOTS.value)
        self.tail = int(dut.NUM_TAPS.value) // 64
        self.enabled = set()
        self.history = {}
        self.traffic = None
        self.start_time = None

        for prefix in ("s_axis_rin", "s_axis_sin"):
            getattr(dut, prefix + "_tvalid").value = 0
        dut.s_apb_psel.value = 0
        dut.s_apb_penable.value = 0
        dut.s_apb_pprot.value = 0
        dut.m_axis_sout_tready.value = 1
        dut.rst_n.value = 0
        Clock(dut.clk, 2, unit="ns").start()

    # -------------------------------------------------------------------------
    # Reset and configuration
    # -------------------------------------------------------------------------
    async def reset(self):
        if self.traffic is not None:
            self.traffic.cancel()
            self.traffic = None
        await FallingEdge(self.dut.clk)
        for prefix in ("s_axis_rin", "s_axis_sin"):
            getattr(self.dut, prefix + "_tvalid").value = 0
        self.dut.s_apb_psel.value = 0
        self.dut.s_apb_penable.value = 0
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, 4)
        self.dut.rst_n.value = 1
        self.enabled = set()
        self.history = {}
        await RisingEdge(self.dut.frame_tick)
        self.traffic = cocotb.start_soon(self._traffic())

    async def apb(self, addr, data=None):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.s_apb_paddr.value = addr
        dut.s_apb_pwrite.value = int(data is not None)
        dut.s_apb_pwdata.value = 0 if data is None else data
        dut.s_apb_pstrb.value = 0xF
        dut.s_apb_psel.value = 1
        dut.s_apb_penable.value = 0
        await FallingEdge(dut.clk)
        dut.s_apb_penable.value = 1
        while True:
            await ReadOnly()
            if int(dut.s_apb_pready.value):
                value = int(dut.s_apb_prdata.value)
                error = int(dut.s_apb_pslverr.value)
                break
            await FallingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.s_apb_psel.value = 0
        dut.s_apb_penable.value = 0
        assert not error, f"APB access to 0x{addr:05x} refused"
        return value

    async def enable(self, channels, echo=False, d=3):
        for channel in channels:
            if echo:
                await self.apb(rm.cfg_addr(channel, rm.CH_ADAPT), ADAPT_FAST)
            await self.apb(rm.cfg_addr(channel, rm.CH_XFER), XFER_FIELDS | (d << 20))
            await self.apb(rm.cfg_addr(channel, rm.CH_TIME), 8 | (8 << 16))
            await self.apb(rm.cfg_addr(channel, rm.CH_CTRL), rm.ch_ctrl(hpf=False, tail=self.tail))
            self.enabled.add(channel)
            self.history[channel] = [0] * 8 if echo else None

    async def disable(self, channels):
        for channel in channels:
            value = rm.ch_ctrl(enable=False, hpf=False, tail=self.tail)
            await self.apb(rm.cfg_addr(channel, rm.CH_CTRL), value)
            self.enabled.discard(channel)

    async def start(self, channels=(), period=SHORT_PERIOD, **fields):
        await self.reset()
        await self.apb(rm.QUANTUM, QUANTUM)
        if period is not None:
            await self.apb(rm.FRAME_CYCLES, period)
        await self.enable(channels, **fields)

    async def ticks(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.frame_tick)

    # -------------------------------------------------------------------------
    # Traffic
    # -------------------------------------------------------------------------
    def frame(self, channel):
        samples = [self.rng.randint(-AMPLITUDE, AMPLITUDE) for _ in range(8)]
        past = self.history[channel]
        if past is None:
            echo = [self.rng.randint(-AMPLITUDE, AMPLITUDE) for _ in range(8)]
        else:
            line = past + samples
            echo = []
            for index in range(8):
                total = sum(gain * line[8 + index - delay] for delay, gain in ECHO)
                echo.append((total + (1 << 14)) >> 15)
            self.history[channel] = line[-8:]
        return codec.pack_words(codec.LINEAR, samples), codec.pack_words(codec.LINEAR, echo)

    async def _traffic(self):
        while True:
            receive, send = [], []
            for channel in sorted(self.enabled):
                words_x, words_z = self.frame(channel)
                receive.append((channel, words_x))
                send.append((channel, words_z))
            rin = cocotb.start_soon(self._send("s_axis_rin", receive))
            sin = cocotb.start_soon(self._send("s_axis_sin", send))
            await rin
            await sin
            await RisingEdge(self.dut.frame_tick)

    async def _send(self, prefix, frames):
        dut = self.dut
        tdata = getattr(dut, prefix + "_tdata")
        tuser = getattr(dut, prefix + "_tuser")
        tlast = getattr(dut, prefix + "_tlast")
        tvalid = getattr(dut, prefix + "_tvalid")
        tready = getattr(dut, prefix + "_tready")
        for channel, words in frames:
            for index, word in enumerate(words):
                await FallingEdge(dut.clk)
                tdata.value = word
                tuser.value = channel
                tlast.value = int(index == len(words) - 1)
                tvalid.value = 1
                while True:
                    await ReadOnly()
                    if int(tready.value):
                        break
                    await FallingEdge(dut.clk)
        await FallingEdge(dut.clk)
        tvalid.value = 0

    # -------------------------------------------------------------------------
    # Fault helpers
    # -------------------------------------------------------------------------
    async def until(self, condition, phase=None, cycles=40000, what="condition"):
        """Poll mid-cycle and return in the cycle where condition() holds.
        With a phase, only that phase is polled."""
        deadline = now() + cycles * CLOCK_PS
        grace = 0
        while now() < deadline:
            if phase is not None and self.phase() != phase and grace == 0:
                start = getattr(self.dut, PHASE_START[phase])
                try:
                    await with_timeout(RisingEdge(start), deadline - now(), "ps")
                except TimeoutError:
                    break
                grace = 8
            await FallingEdge(self.dut.clk)
            grace = max(grace - 1, 0)
            if condition():
                return
        raise AssertionError(f"no {what} within {cycles} cycles")

    async def pulse(self, values):
        """Force each handle across the next rising edge, then release it."""
        if self.start_time is None:
            self.start_time = now()
        for handle, value in values.items():
            handle.value = Force(value)
        await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)
        for handle in values:
            handle.value = Release()

    def inject_request(self, memory, index=0, word=0, bit=0):
        """Force a pending injection of one bit onto the request wires, and
        return the handles for release."""
        dut = self.dut
        if self.start_time is None:
            self.start_time = now()
        values = {dut.inject_valid: 1, dut.inject_mem: memory, dut.inject_index: index,
                  dut.inject_word: word, dut.inject_first: bit, dut.inject_first_en: 1,
                  dut.inject_second: 0, dut.inject_second_en: 0}
        for handle, value in values.items():
            handle.value = Force(value)
        return list(values)

    async def idle_second_cycle(self):
        """Wait for the next IDLE and return in its second cycle, once the
        checker has taken a pending injection."""
        await self.until(lambda: self.phase() == PHASE_PROCESS, PHASE_PROCESS)
        await self.until(lambda: self.phase() == PHASE_IDLE)
        await FallingEdge(self.dut.clk)

    async def grants(self, count):
        dut = self.dut
        seen = []
        while len(seen) < count:
            await self.until(lambda: int(dut.grant_valid.value), PHASE_BOUNDARY, what="grant")
            seen.append((int(dut.grant_channel.value), int(dut.grant_slot.value)))
        return seen

    def phase(self):
        return int(self.dut.seq_phase.value)

    def evaluating(self, channel, end=True):
        xfer = self.dut.u_xfer
        return (int(xfer.pass_write.value) and int(xfer.s5_channel_reg.value) == channel
                and int(xfer.s5_end_reg.value) == int(end))

    def command(self, kind):
        dut = self.dut
        return (int(dut.copy_cmd_valid.value) and int(dut.copy_cmd_ready.value)
                and int(dut.copy_cmd_kind.value) == kind)

    async def interval_end(self, channel, end=True):
        await self.until(lambda: self.evaluating(channel, end), PHASE_BOUNDARY, cycles=120000,
                         what="evaluation")

    async def command_taken(self, kind):
        await self.until(lambda: self.command(kind), PHASE_BOUNDARY, what=f"copy command {kind}")


def save_windows():
    with open(WINDOW_FILE, "w") as handle:
        json.dump(WINDOWS, handle, indent=1)


async def run_fault(dut, bench, name, expect, body):
    bench.start_time = None
    await body(bench, dut)
    await ClockCycles(dut.clk, 200)
    assert bench.start_time is not None, f"{name}: nothing was forced"
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 2)
    WINDOWS.append(dict(name=name, expect=expect, start=bench.start_time, end=now()))
    save_windows()
    dut._log.info("fault %s forced at %d ps", name, bench.start_time)


# =============================================================================
# Clean run
# =============================================================================
class BoundaryCounts:
    """Counts the copy traffic of every BOUNDARY and the warm reads of every
    PROCESS, polling only inside them."""

    def __init__(self, dut):
        self.dut = dut
        self.releases = 0
        self.transfers = 0
        self.loaded_words = 0
        self.warm_words = 0
        self.task = cocotb.start_soon(self._run())
        self.warm_task = cocotb.start_soon(self._warm())

    async def _warm(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.seq_process_start)
            for _ in range(8):
                await FallingEdge(dut.clk)
                if int(dut.seq_phase.value) == PHASE_PROCESS:
                    break
            # A warm read answered with a non-zero word read a parked model
            warm = [False] * BG_READ_LATENCY
            while int(dut.seq_phase.value) == PHASE_PROCESS:
                if warm.pop(0) and int(dut.bg_coef_rd_rsp_valid.value):
                    self.loaded_words += int(dut.bg_coef_rd_rsp_data.value) != 0
                reading = int(dut.bg_coef_rd_req_valid.value) and int(dut.bg_coef_rd_req_warm.value)
                warm.append(bool(reading))
                self.warm_words += reading
                await FallingEdge(dut.clk)

    async def _run(self):
        dut = self.dut
        mem = dut.u_mem
        while True:
            await RisingEdge(dut.seq_boundary_start)
            while True:
                await FallingEdge(dut.clk)
                if int(dut.seq_phase.value) != PHASE_BOUNDARY:
                    break
                self.releases += int(dut.release_valid.value)
                if int(dut.copy_cmd_valid.value) and int(dut.copy_cmd_ready.value):
                    self.transfers += int(dut.copy_cmd_kind.value) == COPY_TRANSFER


@cocotb.test()
async def test_clean_echo_run(dut):
    bench = Bench(dut)
    save_windows()
    counts = BoundaryCounts(dut)
    await bench.start(range(4), period=None, echo=True)

    transfers = [0] * 4
    for period in range(160):
        await bench.ticks(1)
        if period % 8 == 7:
            for channel in range(4):
                transfers[channel] = await bench.apb(rm.stat_addr(channel, rm.ST_XFER_COUNT))
            if min(transfers) >= 1 and sum(transfers) >= 6:
                break
    dut._log.info("transfers %s after %d periods", transfers, period + 1)
    assert min(transfers) >= 1 and sum(transfers) >= 6, \
        f"transfers {transfers}: the echo run did not converge"

    # New calls outrank the converged channels at the next quantum end, and
    # once they leave, the evicted channels load their parked models again.
    await bench.enable(range(4, 8), echo=True)
    await bench.ticks(QUANTUM + 2)
    # A regrant is read from park in the PROCESS after its BOUNDARY
    await bench.disable(range(4, 8))
    await bench.ticks(4)
    dut._log.info("%d releases, %d transfers, %d warm reads, %d of them non-zero",
                  counts.releases, counts.transfers, counts.warm_words, counts.loaded_words)
    assert counts.releases >= 8, "the converged channels were not evicted and released"
    assert counts.loaded_words, "no warm slot read a parked model"


# =============================================================================
# Ownership and the slot stream
# =============================================================================
def granted(dut, other_than):
    return int(dut.grant_valid.value) and int(dut.grant_channel.value) != other_than


async def grant_slot_held(bench, dut):
    await bench.start([0, 1])
    (first, slot), = await bench.grants(1)
    await bench.until(lambda: granted(dut, first), PHASE_BOUNDARY, what="second grant")
    await bench.pulse({dut.grant_slot: slot})


async def grant_channel_holding(bench, dut):
    await bench.start([0, 1])
    (first, _), = await bench.grants(1)
    await bench.until(lambda: granted(dut, first), PHASE_BOUNDARY, what="second grant")
    await bench.pulse({dut.grant_channel: first})


async def release_wrong_slot(bench, dut):
    await bench.start([0, 1])
    held = dict(await bench.grants(2))
    await bench.disable([1])
    await bench.until(lambda: int(dut.release_valid.value), PHASE_BOUNDARY, what="release")
    await bench.pulse({dut.release_slot: held[0]})


async def grant_in_process(bench, dut):
    await bench.start([0])
    await bench.grants(1)
    await bench.until(lambda: bench.phase() == PHASE_PROCESS, PHASE_PROCESS)
    await bench.pulse({dut.grant_valid: 1})


def stream_take(dut):
    return int(dut.slot_valid.value) and int(dut.slot_ready.value)


async def stream_channel_twice(bench, dut):
    await bench.start([0, 1])
    await bench.grants(2)
    await bench.until(lambda: stream_take(dut) and int(dut.slot_occupied.value)
                      and int(dut.slot_channel.value) == 1, PHASE_PROCESS, what="stream entry")
    await bench.pulse({dut.slot_channel: 0})


async def stream_out_of_order(bench, dut):
    await bench.start()
    await bench.until(lambda: stream_take(dut) and int(dut.slot_index.value) == 0, PHASE_PROCESS,
                      what="stream entry")
    await bench.pulse({dut.slot_index: 1})


async def stream_outside_process(bench, dut):
    await bench.start()
    await bench.until(lambda: bench.phase() == PHASE_IDLE)
    await bench.pulse({dut.slot_valid: 1, dut.slot_ready: 1})


# =============================================================================
# Qualification and transfer requests
# =============================================================================
async def qualify_first_interval(bench, dut):
    await bench.start([0])
    await bench.grants(1)
    await bench.interval_end(0)
    await bench.pulse({dut.u_xfer.s5_qualify: 1})


async def qualify_disabled(bench, dut):
    await bench.start([0])
    await bench.apb(rm.cfg_addr(5, rm.CH_XFER), XFER_FIELDS | (3 << 20))
    await bench.grants(1)
    await bench.interval_end(5)
    await bench.pulse({dut.u_xfer.s5_qualify: 1})


# After the first interval end that follows the grant, the channel's interval
# is clean, so only the forced length is wrong.
async def qualify_short_interval(bench, dut):
    await bench.start([0])
    await bench.grants(1)
    await bench.interval_end(0)
    await bench.interval_end(0, end=False)
    await bench.pulse({dut.u_xfer.s5_end_reg: 1, dut.u_xfer.s5_qualify: 1})


async def request_early(bench, dut):
    await bench.start([0])
    await bench.grants(1)
    await bench.interval_end(0)
    await bench.pulse({dut.u_xfer.s5_xfer: 1})


async def request_without_slot(bench, dut):
    await bench.start(range(6), period=None)
    held = dict(await bench.grants(bench.num_slots))
    waiting = min(set(range(6)) - set(held))
    await bench.interval_end(waiting)
    await bench.pulse({dut.u_xfer.s5_xfer: 1})


async def request_withheld(bench, dut):
    await bench.start([0], d=1)
    await bench.grants(1)
    await bench.interval_end(0)
    await bench.pulse({dut.u_xfer.s5_qualify: 1, dut.u_xfer.s5_xfer: 0})


# =============================================================================
# Copy commands
# =============================================================================
async def clear_other_slot(bench, dut):
    await bench.start([0])
    await bench.command_taken(COPY_CLEAR)
    await bench.pulse({dut.copy_cmd_slot: int(dut.copy_cmd_slot.value) ^ 1})


async def transfer_unrequested(bench, dut):
    mem = dut.u_mem
    await bench.start([0])
    await bench.command_taken(COPY_CLEAR)
    await bench.pulse({dut.copy_cmd_kind: COPY_TRANSFER})
    await bench.until(lambda: int(mem.copy_fg_ce.value) and int(mem.copy_fg_we.value),
                      PHASE_BOUNDARY, what="foreground write")
    await bench.pulse({mem.fg_addr: int(mem.fg_addr.value) ^ 1})


async def command_tail(bench, dut):
    await bench.start([0])
    await bench.command_taken(COPY_CLEAR)
    await bench.pulse({dut.copy_cmd_tail: bench.tail + 1})


async def done_without_command(bench, dut):
    await bench.start()
    await bench.until(lambda: bench.phase() == PHASE_IDLE)
    await bench.pulse({dut.copy_done: 1})


async def start_without_command(bench, dut):
    await bench.start()
    await bench.until(lambda: bench.phase() == PHASE_IDLE)
    await bench.pulse({dut.u_mem.u_copy.start: 1})


async def foreground_write_outside_copy(bench, dut):
    mem = dut.u_mem
    await bench.start()
    await bench.until(lambda: bench.phase() == PHASE_IDLE)
    await bench.pulse({mem.copy_fg_ce: 1, mem.copy_fg_we: 1})


async def foreground_read_by_copy(bench, dut):
    mem = dut.u_mem
    await bench.start()
    await bench.until(lambda: bench.phase() == PHASE_IDLE)
    await bench.pulse({mem.copy_fg_ce: 1, mem.copy_fg_we: 0})


async def transfer_reads_other_slot(bench, dut):
    copy = dut.u_mem.u_copy
    await bench.start([0])
    await bench.command_taken(COPY_CLEAR)
    await bench.pulse({dut.copy_cmd_kind: COPY_TRANSFER})
    await bench.until(lambda: int(copy.busy_reg.value) and int(copy.issue.value), PHASE_BOUNDARY,
                      what="transfer")
    await bench.pulse({copy.source_bg_reg: 1, copy.source_tail_reg: bench.tail,
                       copy.slot_reg: int(copy.slot_reg.value) ^ 1})


# =============================================================================
# Park path
# =============================================================================
def park_writing(dut):
    return int(dut.bg_coef_wr_valid.value) and int(dut.bg_coef_wr_park.value)


async def park_write_other_channel(bench, dut):
    await bench.start([0])
    await bench.grants(1)
    await bench.until(lambda: park_writing(dut), PHASE_PROCESS, what="park write")
    await bench.pulse({dut.bg_coef_wr_channel: 1})


async def warm_read_other_channel(bench, dut):
    await bench.start([0])
    await bench.grants(1)
    await bench.until(lambda: int(dut.bg_coef_rd_req_valid.value), PHASE_PROCESS,
                      what="coefficient read")
    await bench.pulse({dut.bg_coef_rd_req_warm: 1, dut.bg_coef_rd_req_channel: 1})


async def park_write_misplaced(bench, dut):
    mem = dut.u_mem
    await bench.start([0])
    await bench.grants(1)
    await bench.until(lambda: int(mem.park_write_valid2_reg.value), PHASE_PROCESS,
                      what="park write")
    await bench.pulse({mem.park_write_addr2_reg: int(mem.park_write_addr2_reg.value) ^ (1 << 2)})


async def park_write_outside_sweep(bench, dut):
    mem = dut.u_mem
    await bench.start()
    await bench.until(lambda: bench.phase() == PHASE_IDLE)
    await bench.pulse({mem.park_ce: 1, mem.park_we: 1})


async def park_write_dropped(bench, dut):
    mem = dut.u_mem
    await bench.start([0])
    await bench.grants(1)
    await bench.until(lambda: int(mem.park_write_valid2_reg.value), PHASE_PROCESS,
                      what="park write")
    await bench.pulse({mem.park_ce: 0, mem.park_we: 0})


# =============================================================================
# Foreground memory and FG-valid
# =============================================================================
async def foreground_write_in_process(bench, dut):
    mem = dut.u_mem
    await bench.start([0])
    await bench.grants(1)
    await bench.until(lambda: bench.phase() == PHASE_PROCESS, PHASE_PROCESS)
    await bench.pulse({mem.fg_ce: 1, mem.fg_we: 1})


async def foreground_valid_flips(bench, dut):
    mem = dut.u_mem
    await bench.start([0])
    await bench.grants(1)
    await bench.until(lambda: bench.phase() == PHASE_IDLE)
    channel = int(mem.copy_fgv_set_channel.value)
    await bench.pulse({mem.copy_fgv_set_valid: 1})
    await bench.until(lambda: int(dut.apply_valid.value) and int(dut.apply_channel.value) == channel,
                      PHASE_COMMIT, what="apply beat")
    await bench.pulse({mem.u_flags.apply_reset: 1})


# =============================================================================
# Background engine
# =============================================================================
async def sweep_other_slot(bench, dut):
    await bench.start([0, 1])
    held = dict(await bench.grants(2))
    await bench.until(lambda: int(dut.bg_coef_rd_req_valid.value)
                      and int(dut.u_bg.run_channel_reg.value) == 0, PHASE_PROCESS, what="sweep")
    await bench.pulse({dut.u_bg.run_slot_reg: held[1]})


async def background_write_in_idle(bench, dut):
    await bench.start()
    await bench.until(lambda: bench.phase() == PHASE_IDLE)
    await bench.pulse({dut.bg_coef_wr_valid: 1})


async def valid_other_slot(bench, dut):
    await bench.start([0, 1])
    held = dict(await bench.grants(2))
    await bench.until(lambda: int(dut.bg_bgv_set_valid.value)
                      and int(dut.bg_bgv_set_slot.value) == held[0], PHASE_PROCESS,
                      what="BG-valid set")
    await bench.pulse({dut.bg_bgv_set_slot: held[1]})


async def history_other_channel(bench, dut):
    await bench.start([0, 1])
    await bench.grants(2)
    await bench.until(lambda: int(dut.bg_hist_req_valid.value) and int(dut.bg_hist_req_ready.value)
                      and int(dut.u_bg.pf_channel_reg.value) == 0, PHASE_PROCESS,
                      what="history request")
    await bench.pulse({dut.u_bg.pf_channel_reg: 1})


async def send_in_other_channel(bench, dut):
    await bench.start([0])
    await bench.grants(1)
    await bench.until(lambda: int(dut.bg_sin_req_valid.value) and int(dut.bg_sin_req_ready.value),
                      PHASE_PROCESS, what="send-in request")
    await bench.pulse({dut.bg_sin_req_channel: int(dut.bg_sin_req_channel.value) ^ 1})


async def level_other_channel(bench, dut):
    await bench.start([0])
    await bench.grants(1)
    await bench.until(lambda: int(dut.bg_fst_valid.value), PHASE_PROCESS, what="e_b level")
    await bench.pulse({dut.bg_fst_channel: int(dut.bg_fst_channel.value) ^ 1})


# =============================================================================
# History commit
# =============================================================================
def commit_take(dut, channel=None):
    return (int(dut.hist_wr_valid.value) and int(dut.hist_wr_ready.value)
            and (channel is None or int(dut.hist_wr_channel.value) == channel))


async def commit_out_of_order(bench, dut):
    await bench.start()
    await bench.until(lambda: commit_take(dut, 2), PHASE_COMMIT, what="commit write")
    await bench.pulse({dut.hist_wr_channel: 3})


async def commit_cut_short(bench, dut):
    await bench.start()
    await bench.until(lambda: commit_take(dut, 3), PHASE_COMMIT, what="commit write")
    await bench.pulse({dut.hist_advance: 1})


# The memory writes the word in the cycle after the handshake.
async def history_write_other_channel(bench, dut):
    await bench.start()
    await bench.until(lambda: commit_take(dut, 2), PHASE_COMMIT, what="commit write")
    await FallingEdge(dut.clk)
    await bench.pulse({dut.u_mem.hist_write_channel1_reg: 5})


async def history_write_dropped(bench, dut):
    await bench.start()
    await bench.until(lambda: commit_take(dut), PHASE_COMMIT, what="commit write")
    await FallingEdge(dut.clk)
    await bench.pulse({dut.u_mem.hist_we: 0})


# =============================================================================
# Error correction
# =============================================================================
async def foreground_read_changed(bench, dut):
    await bench.start([0], echo=True, d=1)
    await bench.until(lambda: int(dut.fg_coef_rsp_valid.value), PHASE_PROCESS, cycles=400000,
                      what="foreground read")
    await bench.pulse({dut.fg_coef_rsp_data: int(dut.fg_coef_rsp_data.value) ^ 1})


# A pending injection into history whose first IDLE write is a foreground one
async def injection_other_memory(bench, dut):
    mem = dut.u_mem
    await bench.start()
    held = bench.inject_request(MEM_HIST)
    await bench.idle_second_cycle()
    await bench.pulse({mem.fg_ce: 1, mem.fg_we: 1})
    for handle in held:
        handle.value = Release()


# The first write makes word 0 of channel 0 known, and the injection write
# then stores it unchanged instead of with bit 0 inverted.
async def injection_wrong_bits(bench, dut):
    mem = dut.u_mem
    await bench.start()
    await bench.until(lambda: bench.phase() == PHASE_IDLE)
    await bench.pulse({mem.fg_ce: 1, mem.fg_we: 1, mem.fg_addr: 0, mem.fg_wdata: 0})
    held = bench.inject_request(MEM_FG)
    await bench.idle_second_cycle()
    await bench.pulse({mem.fg_ce: 1, mem.fg_we: 1, mem.fg_addr: 0, mem.fg_wdata: 0})
    for handle in held:
        handle.value = Release()


async def injection_done_unwritten(bench, dut):
    await bench.start()
    await bench.until(lambda: bench.phase() == PHASE_IDLE)
    await bench.pulse({dut.inject_done: 1})


# =============================================================================
# Fault table
# =============================================================================
FAULTS = [
    ("grant_slot_held", ["a_grant_slot_free"], grant_slot_held),
    ("grant_channel_holding", ["a_grant_channel_free"], grant_channel_holding),
    ("release_wrong_slot", ["a_release_pair"], release_wrong_slot),
    ("grant_in_process", ["a_ownership_in_boundary"], grant_in_process),
    ("stream_channel_twice", ["a_stream_channel_once", "a_stream_owner"], stream_channel_twice),
    ("stream_out_of_order", ["a_stream_order"], stream_out_of_order),
    ("stream_outside_process", ["a_stream_in_process"], stream_outside_process),
    ("qualify_first_interval", ["a_qualify_held"], qualify_first_interval),
    ("qualify_disabled", ["a_qualify_config"], qualify_disabled),
    ("qualify_short_interval", ["a_qualify_length"], qualify_short_interval),
    ("request_early", ["a_request_after_d", "a_request_owed"], request_early),
    ("request_without_slot", ["a_request_slot_held"], request_without_slot),
    ("request_withheld", ["a_requests_sent"], request_withheld),
    ("clear_other_slot", ["a_clear_granted"], clear_other_slot),
    ("transfer_unrequested", ["a_transfer_requested", "a_fg_write_order", "a_boundary_complete"],
     transfer_unrequested),
    ("command_tail", ["a_command_tail"], command_tail),
    ("done_without_command", ["a_copy_done_whole"], done_without_command),
    ("start_without_command", ["a_copy_start_owed"], start_without_command),
    ("foreground_write_outside_copy",
     ["a_copy_write_owed", "a_fg_write_in_boundary", "a_fg_write_by_transfer"],
     foreground_write_outside_copy),
    ("foreground_read_by_copy", ["a_fg_no_copy_read"], foreground_read_by_copy),
    ("transfer_reads_other_slot", ["a_bg_copy_read_region"], transfer_reads_other_slot),
    ("park_write_other_channel", ["a_park_write_holder"], park_write_other_channel),
    ("warm_read_other_channel", ["a_warm_read_holder"], warm_read_other_channel),
    ("park_write_misplaced", ["a_park_write_region"], park_write_misplaced),
    ("park_write_outside_sweep", ["a_park_scrub_keeps"], park_write_outside_sweep),
    ("park_write_dropped", ["a_park_write_taken"], park_write_dropped),
    ("foreground_write_in_process", ["a_fg_scrub_keeps"], foreground_write_in_process),
    ("foreground_valid_flips", ["a_fgv_set_by_transfer", "a_fgv_clear_by_reset"],
     foreground_valid_flips),
    ("sweep_other_slot", ["a_bg_read_slot"], sweep_other_slot),
    ("background_write_in_idle", ["a_bg_write_owner", "a_bg_write_slot"], background_write_in_idle),
    ("valid_other_slot", ["a_bg_valid_slot"], valid_other_slot),
    ("history_other_channel", ["a_bg_history_channel"], history_other_channel),
    ("send_in_other_channel", ["a_bg_send_in_channel"], send_in_other_channel),
    ("level_other_channel", ["a_bg_level_channel"], level_other_channel),
    ("commit_out_of_order", ["a_commit_order"], commit_out_of_order),
    ("commit_cut_short", ["a_commit_whole"], commit_cut_short),
    ("history_write_other_channel", ["a_hist_write_channel"], history_write_other_channel),
    ("history_write_dropped", ["a_hist_write_taken"], history_write_dropped),
    ("foreground_read_changed", ["a_fg_read_matches"], foreground_read_changed),
    ("injection_other_memory", ["a_inject_target"], injection_other_memory),
    ("injection_wrong_bits", ["a_inject_bits"], injection_wrong_bits),
    ("injection_done_unwritten", ["a_inject_landed"], injection_done_unwritten),
]


@cocotb.test()
async def test_forced_faults(dut):
    bench = Bench(dut)
    for name, expect, body in FAULTS:
        await run_fault(dut, bench, name, expect, body)
    dut._log.info("%d faults forced", len(FAULTS))
