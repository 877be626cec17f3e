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

# -----------------------------------------------------------------------------
# Memories and stored layout
# -----------------------------------------------------------------------------
FOREGROUND, BACKGROUND, HISTORY, PARK = 0, 1, 2, 3
MEMORIES = (FOREGROUND, BACKGROUND, HISTORY, PARK)
NAMES = {FOREGROUND: "foreground", BACKGROUND: "background", HISTORY: "history",
         PARK: "park"}

DATA_BITS = 32
CHECK_BITS = 7
CODE_BITS = DATA_BITS + CHECK_BITS
TAPS_PER_WORD = 16
SAMPLES_PER_WORD = 8
CODEWORDS = {FOREGROUND: 8, PARK: 8, HISTORY: 4, BACKGROUND: 12}
ELEMENT_BITS = {FOREGROUND: 16, PARK: 16, HISTORY: 16, BACKGROUND: 24}

# -----------------------------------------------------------------------------
# Registers
# -----------------------------------------------------------------------------
ECC_SCRUB = 0x00088
ECC_CLEAR = 0x0008C
INJECT_ADDR = 0x00090
INJECT_BITS = 0x00094
INJECT_CTRL = 0x00098
ECC_COUNT = 0x000A0
ECC_CAPTURE = 0x000B0

SCRUB_RESET = 32
SCRUB_MAX = 1023
INJECT_START = 1
INJECT_FIRST_EN = 1 << 15
INJECT_SECOND_EN = 1 << 31
IRQ_ECC_CORRECTED = 12
IRQ_ECC_UNCORRECT = 13

STATE_CLASS_MASK = 3
CLASS_URGENT = 2

# Phases of STATUS and seq_phase
PHASE_IDLE = 0
PHASE_BOUNDARY = 3

# A scrub visit takes at most 8 cycles. The slack covers the injection, the
# 32 cycles of the specification and an RB_DATA read that meets the visits.
VISIT_CYCLES = 8
VISIT_SLACK = 96

# Fast transfers: one interval of 64 samples and relaxed conditions
QUICK = dict(msel=0, theta=240, gamma=128, qualify=1, nlp=False)


# -----------------------------------------------------------------------------
# Stored bit positions
# -----------------------------------------------------------------------------
def stored_bit(data_bit):
    """Stored position of a data bit of the word."""
    return CODE_BITS * (data_bit // DATA_BITS) + data_bit % DATA_BITS


def check_bit(codeword, bit):
    return CODE_BITS * codeword + DATA_BITS + bit


def element_bit(memory, element, bit):
    """Stored position of bit `bit` of a tap or sample, numbered inside its word."""
    return stored_bit(ELEMENT_BITS[memory] * element + bit)


def codeword_of(position):
    return position // CODE_BITS


def inject_addr(memory, index, word):
    return (memory << 30) | ((index & 0x1FF) << 16) | (word & 0xFF)


def inject_bits(first, second=None):
    value = (first & 0x1FF) | INJECT_FIRST_EN
    if second is not None:
        value |= ((second & 0x1FF) << 16) | INJECT_SECOND_EN
    return value


def model_upset(model, memory, index, word, bits):
    raise NotImplementedError


# -----------------------------------------------------------------------------
# Environment
# -----------------------------------------------------------------------------
class EccEnv(AdaptEnv):
    """AdaptEnv whose quiet part also waits for the scrub visits of its IDLE,
    so that the error log is read after every read that IDLE makes."""

    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.scrub_register = SCRUB_RESET
        self.visit_words = SCRUB_RESET
        self.idle_start = None
        self.idles = 0
        self.scrub_next = 0
        self.addresses = self.num_channels * self.num_taps // TAPS_PER_WORD
        self.boundary_hooks = []
        self.draw_ready = None
        cocotb.start_soon(self._watch_phase())

    async def _watch_phase(self):
        phase = self.phase_signal
        while True:
            await phase.value_change
            value = int(phase.value)
            if value == PHASE_IDLE and int(self.dut.rst_n.value):
                self.idle_start = self.cycle
                self.visit_words = self.scrub_register
                self.scrub_next = (self.scrub_next + self.visit_words) % self.addresses
                self.idles += 1
            elif value == PHASE_BOUNDARY and self.boundary_hooks:
                await FallingEdge(self.dut.clk)
                hooks, self.boundary_hooks = self.boundary_hooks, []
                for hook in hooks:
                    hook()

    async def reset(self, cycles=6, on_release=None):
        self.scrub_register = self.visit_words = SCRUB_RESET
        self.scrub_next = 0
        self.idle_start = None
        self.boundary_hooks = []
        await super().reset(cycles, on_release)

    # -------------------------------------------------------------------------
    # Quiet part after the scrub visits
    # -------------------------------------------------------------------------
    async def _stay_quiet(self):
        await super()._stay_quiet()
        if self.idle_start is None or self.monitor.hold:
            return
        end = self.idle_start + VISIT_CYCLES * self.visit_words + VISIT_SLACK
        tick = self.monitor.ticks[-1] + self.monitor.period_length
        if end > tick - 64:
            raise AssertionError(f"cycle {self.cycle}: the scrub visits of {self.visit_words} "
                                 f"words can outlast the IDLE that starts at {self.idle_start}")
        await self.until(end)

    # -------------------------------------------------------------------------
    # Registers
    # -------------------------------------------------------------------------
    async def write_scrub(self, words):
        await self.apb.write(ECC_SCRUB, words)
        self.scrub_register = words & SCRUB_MAX

    def idles_until(self, address):
        """IDLE phases from now, the next one being 1, until the scrubber
        visits address with the present SCRUB_WORDS, or None."""
        words = self.scrub_register
        if not words:
            return None
        distance = (address - self.scrub_next) % self.addresses
        return distance // words + 1

    def scrub_address(self, channel, word):
        return channel * self.num_taps // TAPS_PER_WORD + word

    async def inject(self, memory, index, word, first, second=None):
        """Start an injection and return the model's view of it."""
        async with self.quiet_part():
            await self.apb.write(INJECT_ADDR, inject_addr(memory, index, word))
            await self.apb.write(INJECT_BITS, inject_bits(first, second))
            await self.apb.write(INJECT_CTRL, INJECT_START)
            await self.apb.read(INJECT_CTRL)

    async def check_log(self, memories=MEMORIES):
        """Counts, captures, BUSY, IRQ_STATUS and the irq pin against the model."""
        async with self.quiet_part():
            for memory in memories:
                await self.apb.read(ECC_COUNT + 4 * memory)
                await self.apb.read(ECC_CAPTURE + 4 * memory)
            await self.apb.read(INJECT_CTRL)
            await self.apb.read(rm.IRQ_STATUS)
            if bool(int(self.dut.irq.value)) != self.model.irq:
                raise AssertionError(f"cycle {self.cycle}: irq pin {int(self.dut.irq.value)}, "
                                     f"expected {int(self.model.irq)}")

    async def clear_log(self, mask=0xF):
        async with self.quiet_part():
            await self.apb.write(ECC_CLEAR, mask)

    async def read_state(self, channel):
        async with self.quiet_part():
            return await self.apb.read(rm.stat_addr(channel, rm.ST_STATE))

    # -------------------------------------------------------------------------
    # Periods
    # -------------------------------------------------------------------------
    async def run_ecc(self, count, between=None, check_every=1, channels=()):
        """Echo traffic for count periods. In the quiet part of every
        check_every-th period the frame registers, the error log and the
        statistics of the listed channels are compared with the model."""
        async def check():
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
        returns true, at most limit periods. Returns its value."""
        result = []

        async def between(index, tick):
            if not result:
                value = await step()
                if value:
                    result.append(value)
        for _ in range(limit):
            await self.run_ecc(1, between=between, channels=channels)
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
    # RAM arrays
    # -------------------------------------------------------------------------
    def ram_arrays(self, width):
        """Behavioural arrays of slec_mem of one stored width, by path."""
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
        """The one array element of slec_mem that holds a stored word."""
        width = CODE_BITS * CODEWORDS[memory]
        places = [(array, address) for array in self.ram_arrays(width)
                  for address in range(len(array))
                  if array[address].value.is_resolvable
                  and array[address].value.to_unsigned() == stored]
        if len(places) != 1:
            raise AssertionError(f"{len(places)} {NAMES[memory]} RAM words hold the "
                                 f"stored word 0x{stored:x}")
        return places[0]

    def upset_after_process(self, slot, word, bits):
        """Flip stored bits of a background word in the RAM model in the
        first cycle of the next BOUNDARY, after sweep 7 and before the copy,
        and place the same upset in the block model's next period."""
        model = self.model
        first = TAPS_PER_WORD * word
        model_upset(model, BACKGROUND, slot, word, bits)

        def flip():
            taps = model.adapt.memory.background[slot][first:first + TAPS_PER_WORD]
            stored = ecc.encode(ecc.pack(BACKGROUND, taps), CODEWORDS[BACKGROUND])
            array, address = self.find_word(BACKGROUND, stored)
            for bit in bits:
                stored ^= 1 << bit
            array[address].value = LogicArray.from_unsigned(stored, len(array[address].value))
            self.dut._log.info(f"upset of background slot {slot} word {word} at cycle "
                               f"{self.cycle} in {array._path}[{address}]")
        self.boundary_hooks.append(flip)


async def open_env(dut, quiet=300):
    env = EccEnv(dut, cocotb.RANDOM_SEED)
    await env.start()
    await env.until(env.monitor.ticks[-1] + quiet)
    return env
