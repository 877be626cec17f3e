# =============================================================================
# tb_gate_ecc.py
# Injections into invalid data on the block netlist
# =============================================================================

import cocotb
from cocotb.simtime import get_sim_time
from cocotb.triggers import FallingEdge, RisingEdge

from slecmodel import codec
from slecmodel import regmap as rm
from slecmodel.ecc import BACKGROUND, CODE_BITS, DATA_BITS, FOREGROUND, HISTORY, MEMORIES, \
    MEMORY_NAMES, PARK
from slectb import TopEnv, scrub_cycles

QUIET = 300
PERIOD_CYCLES = 2048
CALL = 0
FOREGROUND_CHANNEL = 3
PARK_CHANNEL = 5
PERIODS_AFTER = 3

ECC_IRQ = (1 << rm.IRQ_ECC_CORRECTED) | (1 << rm.IRQ_ECC_UNCORRECT)
STATE_HOLDING = 1 << 2
STATE_SLOT_LSB = 8
SAMPLES_PER_LAG = 8


def stored_bit(data_bit):
    return CODE_BITS * (data_bit // DATA_BITS) + data_bit % DATA_BITS


# -----------------------------------------------------------------------------
# Unknown bits at the ports
# -----------------------------------------------------------------------------
# The APB host reads unknown bits as zero, so read data and PSLVERR are
# sampled here at the falling edge on which the host takes them.
class UnknownWatch:
    def __init__(self, dut):
        self.dut = dut
        self.faults = []
        self.reads = 0

    def start(self):
        self._check_irq()
        cocotb.start_soon(self._watch_irq())
        cocotb.start_soon(self._watch_reads())

    def fault(self, message):
        self.faults.append(message)
        self.dut._log.error(message)

    def _check_irq(self):
        if not self.dut.irq.value.is_resolvable:
            self.fault(f"irq {self.dut.irq.value} at {get_sim_time('ns')} ns")

    async def _watch_irq(self):
        while True:
            await self.dut.irq.value_change
            self._check_irq()

    async def _watch_reads(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.s_apb_pready)
            while True:
                await FallingEdge(dut.clk)
                if str(dut.s_apb_pready.value) != "1":
                    break
                if str(dut.s_apb_psel.value) != "1" or str(dut.s_apb_penable.value) != "1" \
                        or str(dut.s_apb_pwrite.value) != "0":
                    continue
                self.reads += 1
                data, error = dut.s_apb_prdata.value, dut.s_apb_pslverr.value
                if not (data.is_resolvable and error.is_resolvable):
                    address = dut.s_apb_paddr.value
                    self.fault(f"read of 0x{address.to_unsigned():05x} returned {data} "
                               f"with PSLVERR {error}")


# -----------------------------------------------------------------------------
# Environment
# -----------------------------------------------------------------------------
# The netlist has no phase signal, so the model's IDLE step runs from the
# quiet part. The quiet part is entered within a few polls of STATUS after
# IDLE begins, and it then waits for the injection and the scrub visits of
# that IDLE to end, so that every later read sees what the model holds.
class GateEnv(TopEnv):
    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.idles = 0

    async def reset(self, cycles=6, on_release=None):
        self.idles = 0
        await super().reset(cycles, on_release)

    async def quiet(self):
        await super().quiet()
        ticks = len(self.monitor.ticks)
        if self.idles == ticks:
            return
        while self.idles < ticks - 1:
            self.model.idle()
            self.idles += 1
        await self.until(self.cycle + scrub_cycles(self.model.scrub_words))
        self.model.idle()
        self.idles = ticks

    async def arm(self, memory, index, word, bits):
        addr = rm.inject_addr(memory, index, word)
        async with self.quiet_part():
            await self.apb.write(rm.INJECT_ADDR, addr)
            await self.apb.write(rm.INJECT_BITS, rm.inject_bits(*bits))
            if await self.apb.write(rm.INJECT_CTRL, rm.INJECT_START):
                raise AssertionError(f"injection into {MEMORY_NAMES[memory]} {index} word "
                                     f"{word} refused")
            if not await self.apb.read(rm.INJECT_CTRL) & rm.INJECT_BUSY:
                raise AssertionError("BUSY clear after START")
        self.dut._log.info(f"cycle {self.cycle}: injection into {MEMORY_NAMES[memory]} "
                           f"{index} word {word}, stored bits {bits}")

    async def landed(self):
        async with self.quiet_part():
            if await self.apb.read(rm.INJECT_CTRL) & rm.INJECT_BUSY:
                raise AssertionError(f"cycle {self.cycle}: BUSY still set in the IDLE "
                                     "after START")

    async def read_back(self, kind, index, element):
        async with self.quiet_part():
            await self.apb.write(rm.RB_ADDR, rm.rb_addr(kind, index, element))
            value = await self.apb.read(rm.RB_DATA)
        if value:
            raise AssertionError(f"readback kind {kind} index {index} element {element} "
                                 f"of invalid data returned 0x{value:08x}")

    async def check_log(self):
        async with self.quiet_part():
            for memory in MEMORIES:
                count = await self.apb.read(rm.ecc_count_addr(memory))
                capture = await self.apb.read(rm.ecc_capture_addr(memory))
                if count or capture:
                    raise AssertionError(
                        f"cycle {self.cycle}: {MEMORY_NAMES[memory]} ECC_COUNT 0x{count:08x} "
                        f"ECC_CAPTURE 0x{capture:08x}, expected zero")
            status = await self.apb.read(rm.IRQ_STATUS)
            if status & ECC_IRQ:
                raise AssertionError(f"cycle {self.cycle}: IRQ_STATUS 0x{status:08x}")
            if str(self.dut.irq.value) != "0":
                raise AssertionError(f"cycle {self.cycle}: irq {self.dut.irq.value}")

    async def call_slot(self):
        async with self.quiet_part():
            state = await self.apb.read(rm.stat_addr(CALL, rm.ST_STATE))
        if not state & STATE_HOLDING:
            return None
        return (state >> STATE_SLOT_LSB) & 0xFF


# -----------------------------------------------------------------------------
# Test
# -----------------------------------------------------------------------------
# One injection lands per IDLE, so each step arms the next one in the quiet
# part after the previous has landed. The call on channel 0 keeps both
# engines and the scrubber reading the memories around the injected words.
@cocotb.test()
async def test_injection_into_invalid_data(dut):
    env = GateEnv(dut, cocotb.RANDOM_SEED)
    watch = UnknownWatch(dut)
    history_lag = None
    slots = env.params["NUM_SLOTS"]

    await env.start()
    watch.start()
    await env.until(env.monitor.ticks[-1] + QUIET)
    await env.apb.write(rm.FRAME_CYCLES, PERIOD_CYCLES)
    await env.apb.write(rm.IRQ_ENABLE, ECC_IRQ)
    await env.configure(CALL, law=codec.LINEAR)
    await env.wait_tick()

    # History at the fill count of the call, as it will stand once the
    # injection lands after the next COMMIT
    async def history():
        nonlocal history_lag
        lag = env.model._history_fill(CALL) + 1
        history_lag = lag
        await env.arm(HISTORY, CALL, lag, (stored_bit(21),))
        return rm.RB_HIST, CALL, SAMPLES_PER_LAG * lag

    async def foreground():
        await env.arm(FOREGROUND, FOREGROUND_CHANNEL, 1, (stored_bit(40),))
        return rm.RB_FG, FOREGROUND_CHANNEL, 16 + 2

    async def park():
        await env.arm(PARK, PARK_CHANNEL, 2, (stored_bit(3), stored_bit(17)))
        return rm.RB_PARK, PARK_CHANNEL, 32

    # A slot that the only enabled channel does not hold has never been valid
    async def background():
        slot = slots - 1 if held[-1] != slots - 1 else 0
        await env.arm(BACKGROUND, slot, 3, (stored_bit(100), stored_bit(120)))
        return rm.RB_BG, slot, 48

    steps = (history, foreground, park, background)
    pending = []
    held = []

    async def between(index, tick):
        held.append(await env.call_slot())
        if pending:
            await env.landed()
            if index == 1:
                fill = env.model._history_fill(CALL)
                dut._log.info(f"history lag {history_lag} landed at fill count {fill}")
                if history_lag < fill:
                    raise AssertionError("history injection landed below the fill count")
            await env.read_back(*pending.pop())
        await env.check_log()
        if index < len(steps):
            pending.append(await steps[index]())

    await env.run_periods(len(steps) + PERIODS_AFTER, between=between)
    await env.settle(1)
    await env.check_log()
    await env.check_channels()

    # The engines read history around the injected lag only while the call
    # holds a slot.
    dut._log.info(f"{env.summary()}, call slot by period {held}, {watch.reads} reads watched")
    assert any(slot is not None for slot in held[1:]), "the call held no slot after the " \
        "history injection"
    assert watch.reads, "no APB read was watched"
    assert not watch.faults, f"{len(watch.faults)} unknown port values, first {watch.faults[0]}"
