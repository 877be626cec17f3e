# =============================================================================
# ecc.py
# Error injection and error log access
# =============================================================================

from slecmodel import ecc
from slecmodel import regmap as rm

# Periods that an injection may wait for its IDLE
INJECT_PERIODS = 4

# Cycles of an IDLE beyond the scrub visits before the log is read
SCRUB_MARGIN = 16


def scrub_cycles(scrub_words):
    """Longest time the scrub visits of one IDLE take (interface
    specification, section 11.5), with a margin for the log to settle."""
    return 8 * scrub_words + 32 + SCRUB_MARGIN


class EccHelper:
    """Register access of the error correction, every access checked
    against the model."""

    def __init__(self, env):
        self.env = env

    @property
    def apb(self):
        return self.env.apb

    async def arm(self, memory, index, word, first=None, second=None):
        """Write INJECT_ADDR and INJECT_BITS and START. word is the lag for
        history, first and second the stored bit positions. Returns the
        PSLVERR of the START write."""
        async with self.env.quiet_part():
            await self.apb.write(rm.INJECT_ADDR, rm.inject_addr(memory, index, word))
            await self.apb.write(rm.INJECT_BITS, rm.inject_bits(first, second))
            return await self.apb.write(rm.INJECT_CTRL, rm.INJECT_START)

    async def wait_injection(self, periods=INJECT_PERIODS):
        """Wait for the quiet part of the period in which BUSY reads clear,
        reading INJECT_CTRL once in every quiet part."""
        for _ in range(periods):
            async with self.env.quiet_part():
                if not await self.apb.read(rm.INJECT_CTRL) & rm.INJECT_BUSY:
                    return
            await self.env.wait_tick()
        raise AssertionError(f"cycle {self.env.cycle}: injection still busy after "
                             f"{periods} periods")

    async def inject(self, memory, index, word, first=None, second=None):
        """Arm an injection and wait until it has landed."""
        error = await self.arm(memory, index, word, first, second)
        if error:
            raise AssertionError(f"injection into {ecc.MEMORY_NAMES[memory]} {index} "
                                 f"word {word} refused")
        await self.wait_injection()

    async def read_log(self, memories=ecc.MEMORIES):
        """Read ECC_COUNT and ECC_CAPTURE of each memory. Returns
        {memory: (count, capture)} as read."""
        log = {}
        async with self.env.quiet_part():
            for memory in memories:
                count = await self.apb.read(rm.ecc_count_addr(memory))
                capture = await self.apb.read(rm.ecc_capture_addr(memory))
                log[memory] = (count, capture)
        return log

    async def clear_log(self, memories=ecc.MEMORIES):
        mask = 0
        for memory in memories:
            mask |= 1 << memory
        async with self.env.quiet_part():
            await self.apb.write(rm.ECC_CLEAR, mask)

    async def set_scrub(self, words):
        async with self.env.quiet_part():
            await self.apb.write(rm.ECC_SCRUB, words)
