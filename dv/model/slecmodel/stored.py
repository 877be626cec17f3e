# =============================================================================
# stored.py
# Stored bit errors of the memories and the error log
# =============================================================================

from collections import namedtuple

from . import ecc
from . import regmap as rm
from .ecc import BACKGROUND, FOREGROUND, HISTORY, MEMORIES, PARK

COUNT_MAX = 0xFFFF

# Readers of the history memory in PROCESS
ENGINE_FG = "fg"
ENGINE_BG = "bg"

Logged = namedtuple("Logged", "memory index word outcome codeword syndrome reader")


class ErrorLog:
    """ECC_COUNT and ECC_CAPTURE of one memory. captures holds every value
    that ECC_CAPTURE may show: empty before the first error, one value
    once the order of reads fixes it, and more while it does not."""

    def __init__(self):
        self.clear()

    def clear(self):
        self.corrected = 0
        self.uncorrectable = 0
        self.captures = []

    @property
    def count(self):
        return self.corrected | (self.uncorrectable << rm.COUNT_UNCORRECT_LSB)


class StoredErrors:
    """Stored words that differ from the encoding of the data the model
    holds, as XOR masks of stored bits, with the log of their reads.

    Foreground and park words are keyed by (channel, word), background
    words by (slot, word). A history word is keyed by (channel, commit),
    where commit counts the COMMIT that wrote it, so its lag grows by one
    in every COMMIT and the mask goes once the word's place is written
    again, NUM_TAPS / 8 + 1 COMMITs later.

    A write with fresh check bits drops the mask of its word. A read of a
    valid word returns the ecc.Effect of its mask (None for a clean
    word) and logs it. The caller decides validity, because only it knows
    the flags and tails.
    """

    def __init__(self, num_channels, num_taps, num_slots):
        self.num_channels = num_channels
        self.num_taps = num_taps
        self.num_slots = num_slots
        self.history_words = num_taps // 8 + 1
        self.words = {FOREGROUND: num_taps // 16, PARK: num_taps // 16,
                      BACKGROUND: num_taps // 16, HISTORY: self.history_words}
        self.indexes = {FOREGROUND: num_channels, PARK: num_channels,
                        HISTORY: num_channels, BACKGROUND: num_slots}
        self.masks = {memory: {} for memory in MEMORIES}
        self.logs = {memory: ErrorLog() for memory in MEMORIES}
        self.commits = 0
        self.reads = []
        self.on_error = None
        self.boundary_upsets = []
        self.process_reads = None

    # -------------------------------------------------------------------------
    # Stored words
    # -------------------------------------------------------------------------
    def _key(self, memory, index, word):
        if memory == HISTORY:
            return index, self.commits - word
        return index, word

    def lag(self, commit):
        return self.commits - commit

    def in_range(self, memory, index, word, mask=0):
        return (0 <= index < self.indexes[memory] and 0 <= word < self.words[memory]
                and 0 <= mask < 1 << ecc.STORED_BITS[memory])

    def flip(self, memory, index, word, mask):
        """Invert stored bits of a word with its check bits left as they
        are, as an injection or an upset does. word is the lag for
        history."""
        if not self.in_range(memory, index, word, mask):
            raise ValueError(f"{ecc.MEMORY_NAMES[memory]} {index} word {word} "
                             f"mask 0x{mask:x} outside the memory")
        key = self._key(memory, index, word)
        masks = self.masks[memory]
        value = masks.get(key, 0) ^ mask
        if value:
            masks[key] = value
        else:
            masks.pop(key, None)

    def mask(self, memory, index, word):
        return self.masks[memory].get(self._key(memory, index, word), 0)

    def write(self, memory, index, word):
        """A write with fresh check bits."""
        self.masks[memory].pop(self._key(memory, index, word), None)

    def write_region(self, memory, index, count):
        """Writes of words 0 to count - 1 of a region."""
        masks = self.masks[memory]
        for key in [key for key in masks if key[0] == index and key[1] < count]:
            del masks[key]

    def commit(self):
        """One COMMIT writes the newest history word of every channel."""
        self.commits += 1
        masks = self.masks[HISTORY]
        for key in [key for key in masks if self.commits - key[1] >= self.history_words]:
            del masks[key]

    def apply_boundary_upsets(self):
        upsets, self.boundary_upsets = self.boundary_upsets, []
        for upset in upsets:
            self.flip(*upset)

    def region(self, memory, index, count):
        """(word, mask) of the stored errors in words 0 to count - 1 of a
        region, in word order; for history (lag, mask) in lag order."""
        found = []
        for (owner, place), mask in self.masks[memory].items():
            if owner != index:
                continue
            word = self.lag(place) if memory == HISTORY else place
            if word < count:
                found.append((word, mask))
        return sorted(found)

    @property
    def active(self):
        return any(self.masks[memory] for memory in MEMORIES)

    # -------------------------------------------------------------------------
    # Reads and the log
    # -------------------------------------------------------------------------
    def peek(self, memory, index, word):
        """Effect of a read without logging it, or None for a clean word."""
        mask = self.mask(memory, index, word)
        return ecc.effect(mask, ecc.CODES[memory]) if mask else None

    def read(self, memory, index, word, reader=None):
        """A decoded read of a valid word. reader names the engine of a
        history read made in PROCESS."""
        read = self.peek(memory, index, word)
        if read is not None and read.outcome != ecc.CLEAN:
            self._log(Logged(memory, index, word, read.outcome, read.codeword,
                             read.syndrome, reader))
        return read

    def _log(self, logged):
        self.reads.append(logged)
        log = self.logs[logged.memory]
        if logged.outcome == ecc.CORRECTED:
            log.corrected = min(log.corrected + 1, COUNT_MAX)
        else:
            log.uncorrectable = min(log.uncorrectable + 1, COUNT_MAX)
        if self.on_error is not None:
            self.on_error(logged.outcome)
        if logged.memory == HISTORY and self.process_reads is not None:
            self.process_reads.append(logged)
        elif not log.captures:
            log.captures = [capture_value(logged)]

    def open_process(self):
        """PROCESS begins. History reads of the two engines are held until
        close_process() so that the capture can take either order."""
        self.process_reads = []

    def close_process(self):
        reads, self.process_reads = self.process_reads, None
        log = self.logs[HISTORY]
        if log.captures or not reads:
            return

        # slec_fg prefetches across channels and its order of lags is not
        # specified, so any history error of the first PROCESS that reads
        # one may be captured.
        for read in reads:
            value = capture_value(read)
            if value not in log.captures:
                log.captures.append(value)

    def clear_log(self, memory):
        self.logs[memory].clear()

    def count(self, memory):
        return self.logs[memory].count

    def captures(self, memory):
        """Every ECC_CAPTURE value of the memory that the order of reads
        allows. Zero alone before the first error."""
        return list(self.logs[memory].captures) or [0]

    def observe_capture(self, memory, value):
        """The block showed value, which fixes the capture until a clear."""
        log = self.logs[memory]
        if value in log.captures:
            log.captures = [value]


def capture_value(logged):
    return rm.ecc_capture(logged.outcome == ecc.UNCORRECTABLE, logged.index, logged.word,
                          logged.codeword, logged.syndrome)


__all__ = ["StoredErrors", "ErrorLog", "Logged", "capture_value", "ENGINE_FG", "ENGINE_BG",
           "COUNT_MAX"]
