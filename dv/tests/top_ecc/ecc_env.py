# =============================================================================
# ecc_env.py
# Top-level environment for error injection and the error log
# =============================================================================

import cocotb
from cocotb.handle import HierarchyArrayObject, HierarchyObject
from cocotb.triggers import FallingEdge
from cocotb.types import LogicArray

from adapt_env import AdaptEnv, EchoCall, short_path
from slecmodel import ecc
from slecmodel import regmap as rm
from slecmodel.ecc import BACKGROUND, CODE_BITS, CODES, DATA_BITS, ELEMENT_BITS, MEMORIES

TAPS_PER_WORD = 16
MEMORY_NAMES = ecc.MEMORY_NAMES

ARRAY_NAMES = {ecc.FOREGROUND: "fg", ecc.PARK: "park", ecc.HISTORY: "hist",
               ecc.BACKGROUND: "bg"}

STATE_CLASS_MASK = 3
CLASS_URGENT = 2
PHASE_BOUNDARY = 3

PERIOD_CYCLES = 3072

# Fast transfers: intervals of 64 samples, D = 1 and relaxed conditions
QUICK = dict(msel=0, theta=240, gamma=128, qualify=1, nlp=False)


# -----------------------------------------------------------------------------
# Stored bit positions
# -----------------------------------------------------------------------------
def stored_bit(data_bit):
    """Stored position of a data bit of a word."""
    return CODE_BITS * (data_bit // DATA_BITS) + data_bit % DATA_BITS


def check_bit(codeword, bit):
    return CODE_BITS * codeword + DATA_BITS + bit


def element_bit(memory, element, bit):
    """Stored position of bit `bit` of a tap or sample, numbered inside its word."""
    return stored_bit(ELEMENT_BITS[memory] * element + bit)


def double_bits(memory, element):
    """Two data bits of the codeword that holds the sign bit of an element.
    A background tap of 24 bits can straddle two codewords, so the second
    bit is taken from the same 32-bit group rather than the same tap."""
    first = ELEMENT_BITS[memory] * element + ELEMENT_BITS[memory] - 1
    group = first // DATA_BITS
    second = group * DATA_BITS + (first % DATA_BITS + DATA_BITS // 2) % DATA_BITS
    return stored_bit(first), stored_bit(second)


# -----------------------------------------------------------------------------
# Environment
# -----------------------------------------------------------------------------
class EccEnv(AdaptEnv):
    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.addresses = self.num_channels * self.num_taps // TAPS_PER_WORD
        self.boundary_hooks = []
        self.draw_ready = None
        cocotb.start_soon(self._watch_boundary())

    async def _watch_boundary(self):
        phase = self.phase_signal
        while True:
            await phase.value_change
            if int(phase.value) == PHASE_BOUNDARY and self.boundary_hooks:
                await FallingEdge(self.dut.clk)
                hooks, self.boundary_hooks = self.boundary_hooks, []
                for hook in hooks:
                    hook()

    async def reset(self, cycles=6, on_release=None):
        self.boundary_hooks = []
        await super().reset(cycles, on_release)

    # -------------------------------------------------------------------------
    # Registers
    # -------------------------------------------------------------------------
    async def write_scrub(self, words):
        async with self.quiet_part():
            await self.apb.write(rm.ECC_SCRUB, words)

    async def inject(self, memory, index, word, first, second=None):
        """Start an injection in the quiet part and read BUSY back."""
        async with self.quiet_part():
            await self.apb.write(rm.INJECT_ADDR, rm.inject_addr(memory, index, word))
            await self.apb.write(rm.INJECT_BITS, rm.inject_bits(first, second))
            await self.apb.write(rm.INJECT_CTRL, rm.INJECT_START)
            await self.apb.read(rm.INJECT_CTRL)

    async def check_log(self, memories=MEMORIES):
        """Counts, captures, BUSY, IRQ_STATUS and the irq pin against the model."""
        async with self.quiet_part():
            for memory in memories:
                await self.apb.read(rm.ecc_count_addr(memory))
                await self.apb.read(rm.ecc_capture_addr(memory))
            await self.apb.read(rm.INJECT_CTRL)
            await self.apb.read(rm.IRQ_STATUS)
            if bool(int(self.dut.irq.value)) != self.model.irq:
                raise AssertionError(f"cycle {self.cycle}: irq pin {int(self.dut.irq.value)}, "
                                     f"expected {int(self.model.irq)}")

    async def clear_log(self, mask=0xF):
        async with self.quiet_part():
            await self.apb.write(rm.ECC_CLEAR, mask)

    async def read_state(self, channel):
        async with self.quiet_part():
            return await self.apb.read(rm.stat_addr(channel, rm.ST_STATE))

    def count(self, memory):
        """The model's ECC_COUNT of a memory."""
        return self.model.ecc_count(memory)

    def corrected(self, memory):
        return self.count(memory) & rm.COUNT_CORRECTED_MASK

    def uncorrectable(self, memory):
        return self.count(memory) >> rm.COUNT_UNCORRECT_LSB

    # -------------------------------------------------------------------------
    # Scrubber position
    # -------------------------------------------------------------------------
    def scrub_address(self, channel, word):
        return channel * self.num_taps // TAPS_PER_WORD + word

    def idles_until(self, address):
        """IDLE phases from now, the next one being 1, until the scrubber
        visits address at the present SCRUB_WORDS, or None."""
        words = self.model.scrub_words
        if not words:
            return None
        distance = (address - self.model.scrub_pointer) % self.addresses
        return distance // words + 1

    # -------------------------------------------------------------------------
    # Periods
    # -------------------------------------------------------------------------
    async def run_ecc(self, count, between=None, check_every=1, channels=(), before=None):
        """Echo traffic for count periods. In the quiet part of every
        check_every-th period before() runs first, then the frame registers,
        the error log and the statistics of the listed channels are compared
        with the model, then between() runs."""
        async def check():
            if before is not None:
                await before()
            await self.check_registers()
            await self.check_log()
            if channels:
                await self.check_adaptation(channels)

        def start_period(index, tick):
            if self.draw_ready is not None:
                self.monitor.ready_probability = self.draw_ready()
            self.drive(tick, self.echo.plan(self.model.reception_tags(),
                                            self.model.period_cycles))
        return await self.run(count, start_period, check=check, between=between,
                              check_every=check_every)

    def backpressure(self, choices=(1.0, 0.8, 0.5, 0.3)):
        """Draw the send-out TREADY probability at every tick."""
        self.draw_ready = lambda: self.rng.choice(choices)

    async def until_model(self, condition, limit, channels=()):
        """Run periods until condition() holds in the model, at most limit."""
        for _ in range(limit):
            if condition():
                return
            await self.run_ecc(1, channels=channels)
        if not condition():
            raise AssertionError(f"model condition not reached in {limit} periods")

    async def step_until(self, step, limit, channels=()):
        """Run periods, awaiting step() in the quiet part of each, until it
        returns a true value, at most limit periods. Returns that value."""
        result = []

        # The step runs ahead of the checks, so that what it places lands in
        # the period that it looked at.
        async def before():
            if not result:
                value = await step()
                if value:
                    result.append(value)
        for _ in range(limit):
            await self.run_ecc(1, before=before, channels=channels)
            if result:
                return result[0]
        raise AssertionError(f"step not done in {limit} periods")

    # -------------------------------------------------------------------------
    # Calls
    # -------------------------------------------------------------------------
    async def start_calls(self, channels, frames, **settings):
        rng = self.numpy_rng
        for channel in channels:
            call = EchoCall(rng, frames, short_path(rng, self.num_taps))
            await self.start_call(channel, call, **{**QUICK, **settings})

    def slot_of(self, channel):
        entry = self.model.adapt.sched.entries[channel]
        return entry.slot if entry.hold else None

    def channel_class(self, channel):
        return self.model.adapt.sched.entries[channel].rep_class

    # -------------------------------------------------------------------------
    # RAM model
    # -------------------------------------------------------------------------
    def ram_arrays(self, width):
        """Behavioural arrays of slec_mem of one stored width."""
        found = []

        def walk(handle, depth):
            for child in handle:
                if child._path.endswith(".mem"):
                    if len(child[0].value) == width:
                        found.append(child)
                elif depth < 6 and isinstance(child, (HierarchyObject, HierarchyArrayObject)):
                    walk(child, depth + 1)
        walk(self.dut.u_mem, 0)
        return sorted(found, key=lambda array: array._path)

    def find_word(self, memory, stored):
        """The one array element of slec_mem that holds a stored word. The
        foreground and park arrays share a width, and a park word can equal
        the foreground word after a transfer, so they are told apart by the
        instance name."""
        width = CODE_BITS * CODES[memory]
        arrays = self.ram_arrays(width)
        named = [array for array in arrays
                 if ARRAY_NAMES[memory] in array._path.split(".")[-2]]
        places = [(array, address) for array in (named or arrays)
                  for address in range(len(array))
                  if array[address].value.is_resolvable
                  and array[address].value.to_unsigned() == stored]
        if len(places) != 1:
            raise AssertionError(f"{len(places)} {MEMORY_NAMES[memory]} RAM words hold "
                                 f"the stored word 0x{stored:x}")
        return places[0]

    def upset_after_process(self, slot, word, bits):
        """Flip stored bits of a background word in the RAM model in the
        first cycle of the next BOUNDARY, after sweep 7 and before the copy,
        and give the model the same upset for its next period."""
        mask = sum(1 << bit for bit in bits)
        self.model.upset_before_boundary(BACKGROUND, slot, word, mask)
        memory = self.model.adapt.memory
        first = TAPS_PER_WORD * word

        def flip():
            taps = memory.background[slot][first:first + TAPS_PER_WORD]
            stored = ecc.encode(ecc.pack(BACKGROUND, taps), CODES[BACKGROUND])
            array, address = self.find_word(BACKGROUND, stored)
            width = len(array[address].value)
            array[address].value = LogicArray.from_unsigned(stored ^ mask, width)
            self.dut._log.info(f"upset of background slot {slot} word {word} at cycle "
                               f"{self.cycle} in {array._path}[{address}]")
        self.boundary_hooks.append(flip)


async def open_env(dut, quiet=300):
    """Reset and lengthen short periods, so that the quiet part holds the
    scrub visits and the checks of one period also under backpressure."""
    env = EccEnv(dut, cocotb.RANDOM_SEED)
    await env.start()
    await env.until(env.monitor.ticks[-1] + quiet)
    if env.params["FRAME_INIT"] < PERIOD_CYCLES:
        await env.apb.write(rm.FRAME_CYCLES, PERIOD_CYCLES)
    return env
