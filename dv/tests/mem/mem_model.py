# =============================================================================
# mem_model.py
# Reference model of the memory unit rules
# =============================================================================

import functools

FG_COEF_BITS = 16
BG_COEF_BITS = 24
SAMPLE_BITS = 16
WORD_TAPS = 16
FRAME_SAMPLES = 8

RB_FG, RB_BG, RB_HIST, RB_PARK = 0, 1, 2, 3
COPY_TRANSFER, COPY_CLEAR = 0, 1

# Error log memories, in the order of the readback kinds
MEM_FG, MEM_BG, MEM_HIST, MEM_PARK = 0, 1, 2, 3
MEMORIES = 4
COUNT_MAX = 0xFFFF

DATA_BITS = 32
CHECK_BITS = 7
CODE_BITS = 39
FG_CODES, HIST_CODES, BG_CODES = 8, 4, 12
CODES = {MEM_FG: FG_CODES, MEM_PARK: FG_CODES, MEM_HIST: HIST_CODES, MEM_BG: BG_CODES}

CLEAN, CORRECTED, UNCORRECTABLE = 0, 1, 2


def lane(word, index, bits):
    value = (word >> (index * bits)) & ((1 << bits) - 1)
    return value - (1 << bits) if value >> (bits - 1) else value


def pack(values, bits):
    word = 0
    for i, v in enumerate(values):
        word |= (v & ((1 << bits) - 1)) << (i * bits)
    return word


def round_to_fg(coef):
    """Q1.23 to Q1.15: (b + 128) >> 8, saturated to 16 bits."""
    value = (coef + 128) >> 8
    return max(-32768, min(32767, value))


def round_word(data):
    return pack([round_to_fg(lane(data, j, BG_COEF_BITS)) for j in range(WORD_TAPS)],
                FG_COEF_BITS)


# -----------------------------------------------------------------------------
# Hsiao (39,32) code of the interface specification, section 11.1
# -----------------------------------------------------------------------------
COLUMNS = [value for value in range(128) if bin(value).count("1") == 3][:DATA_BITS]


@functools.lru_cache(maxsize=65536)
def check_of(group):
    check = 0
    for j in range(CHECK_BITS):
        bit = 0
        for i in range(DATA_BITS):
            if COLUMNS[i] >> j & 1:
                bit ^= group >> i & 1
        check |= bit << j
    return check


def encode(data, codes):
    stored = 0
    for g in range(codes):
        group = data >> (DATA_BITS * g) & 0xFFFFFFFF
        stored |= (group | check_of(group) << DATA_BITS) << (CODE_BITS * g)
    return stored


@functools.lru_cache(maxsize=4096)
def decode(stored, codes):
    """Corrected data, outcome of the word, and (outcome, syndrome) per codeword."""
    data = 0
    per_code = []
    for g in range(codes):
        code = stored >> (CODE_BITS * g) & ((1 << CODE_BITS) - 1)
        group = code & 0xFFFFFFFF
        syndrome = (code >> DATA_BITS) ^ check_of(group)
        if syndrome == 0:
            outcome = CLEAN
        elif syndrome in COLUMNS:
            outcome = CORRECTED
            group ^= 1 << COLUMNS.index(syndrome)
        elif bin(syndrome).count("1") == 1:
            outcome = CORRECTED
        else:
            outcome = UNCORRECTABLE
        data |= group << (DATA_BITS * g)
        per_code.append((outcome, syndrome))
    outcome = max(o for o, _ in per_code)
    return data, outcome, per_code


class MemModel:
    """Memory contents, validity and the error log as the interface documents
    define them.

    A stored word is kept as (data, flips): the data last written and the
    stored bits inverted by injection since. History is kept per channel as
    the list of words written since reset, newest first, so lag L is entry L;
    this relies on every history pass writing every channel, as ingress does.
    """

    def __init__(self, channels, taps, slots):
        self.channels = channels
        self.taps = taps
        self.slots = slots
        self.fg_words = taps // WORD_TAPS
        self.hist_words = taps // FRAME_SAMPLES + 1
        self.fg = [[None] * self.fg_words for _ in range(channels)]
        self.park = [[None] * self.fg_words for _ in range(channels)]
        self.bg = [[None] * self.fg_words for _ in range(slots)]
        self.hist = [[] for _ in range(channels)]
        self.scrub_pointer = 0
        self.reset()

    # -------------------------------------------------------------------------
    # Control events
    # -------------------------------------------------------------------------
    def reset(self):
        self.enable = [False] * self.channels
        self.tail = [0] * self.channels
        self.fill = [0] * self.channels
        self.fgv = [False] * self.channels
        self.parkv = [False] * self.channels
        self.bgv = [False] * self.slots
        self.bg_tail = [0] * self.slots
        self.counts = [[0, 0] for _ in range(MEMORIES)]
        self.captures = [0] * MEMORIES
        self.events = [0, 0]
        self.scrub_pointer = 0


    def init(self, index):
        self.enable[index] = False
        self.tail[index] = 0
        self.fill[index] = 0
        self.fgv[index] = False
        self.parkv[index] = False
        if index < self.slots:
            self.bgv[index] = False
            self.bg_tail[index] = 0

    def apply(self, channel, enable, tail, reset):
        self.enable[channel] = enable
        self.tail[channel] = tail
        if reset:
            self.fill[channel] = 0
            self.fgv[channel] = False
            self.parkv[channel] = False

    def hist_write(self, channel, data):
        if self.enable[channel]:
            self.fill[channel] = min(self.fill[channel] + 1, self.hist_words)
        self.hist[channel].insert(0, (data, 0))
        del self.hist[channel][self.hist_words:]

    def bg_write(self, slot, word, data):
        self.bg[slot][word] = (data, 0)

    def park_write(self, channel, word, data):
        """Sweep 7 writes the background word, rounded, to the park region too."""
        self.park[channel][word] = (round_word(data), 0)

    def parkv_set(self, channel):
        self.parkv[channel] = True

    def parkv_clear(self, channel):
        """A path change drops the park region and leaves the foreground valid."""
        self.parkv[channel] = False

    def bgv_set(self, slot, tail):
        """The slot's words below TAIL x 4 become valid."""
        self.bgv[slot] = True
        self.bg_tail[slot] = tail

    def bgv_clear(self, slot):
        self.bgv[slot] = False
        self.bg_tail[slot] = 0

    # -------------------------------------------------------------------------
    # Stored words and the error log
    # -------------------------------------------------------------------------
    def _region(self, memory, index):
        return {MEM_FG: self.fg, MEM_PARK: self.park, MEM_BG: self.bg,
                MEM_HIST: self.hist}[memory][index]

    def _decoded(self, memory, entry):
        data, flips = self._known(entry)
        if not flips:
            return data, CLEAN, None
        codes = CODES[memory]
        decoded, outcome, per_code = decode(encode(data, codes) ^ flips, codes)
        return decoded, outcome, per_code

    def _read(self, memory, index, word, entry, log):
        """Decoded data of a valid read (zero when uncorrectable) and its error."""
        data, outcome, per_code = self._decoded(memory, entry)
        if log and outcome != CLEAN:
            self._log(memory, index, word, outcome, per_code)
        if outcome == UNCORRECTABLE:
            return 0, True
        return data, False

    def _log(self, memory, index, word, outcome, per_code):
        counts = self.counts[memory]
        kind = 0 if outcome == CORRECTED else 1
        counts[kind] = min(COUNT_MAX, counts[kind] + 1)
        self.events[kind] += 1
        if self.captures[memory] >> 31:
            return
        code = next(g for g, (o, _) in enumerate(per_code) if o == outcome)
        self.captures[memory] = (1 << 31 | (outcome == UNCORRECTABLE) << 30 | index << 20
                                 | word << 12 | code << 8 | per_code[code][1])

    def ecc_count(self, memory):
        return self.counts[memory][1] << 16 | self.counts[memory][0]

    def ecc_clear(self, mask):
        for memory in range(MEMORIES):
            if mask >> memory & 1:
                self.counts[memory] = [0, 0]
                self.captures[memory] = 0

    def inject(self, memory, index, word, positions):
        """Invert stored bits of one word. History is named by lag."""
        region = self._region(memory, index)
        mask = 0
        for position in positions:
            mask |= 1 << position
        if word >= len(region) or region[word] is None:
            return
        data, flips = region[word]
        region[word] = (data, flips ^ mask)

    def scrub(self, words):
        """The visits of one IDLE, from the pointer, in address order."""
        for _ in range(words):
            channel, word = divmod(self.scrub_pointer, self.fg_words)
            for memory, valid in ((MEM_FG, self.fg_word_valid(channel, word)),
                                  (MEM_PARK, self.park_word_valid(channel, word))):
                if not valid:
                    continue
                region = self._region(memory, channel)
                data, outcome, _ = self._decoded(memory, region[word])
                self._read(memory, channel, word, region[word], True)
                if outcome == CORRECTED:
                    region[word] = (data, 0)
            self.scrub_pointer = (self.scrub_pointer + 1) % (self.channels * self.fg_words)

    # -------------------------------------------------------------------------
    # Reads
    # -------------------------------------------------------------------------
    def fg_valid(self, channel):
        return int(self.fgv[channel])

    def fg_word_valid(self, channel, word):
        return self.fgv[channel] and word < 4 * self.tail[channel]

    def park_word_valid(self, channel, word):
        return self.parkv[channel] and word < 4 * self.tail[channel]

    def bg_word_valid(self, slot, word):
        return self.bgv[slot] and word < 4 * self.bg_tail[slot]

    def fg_coef(self, channel, word, log=True):
        if not self.fg_word_valid(channel, word):
            return 0
        return self._read(MEM_FG, channel, word, self.fg[channel][word], log)[0]

    def history(self, channel, lag, log=True):
        """Samples of one lag and the uncorrectable flag."""
        if lag >= self.fill[channel]:
            return 0, False
        return self._read(MEM_HIST, channel, lag, self.hist[channel][lag], log)

    def bg_coef(self, slot, word, log=True):
        if not self.bg_word_valid(slot, word):
            return 0, False
        return self._read(MEM_BG, slot, word, self.bg[slot][word], log)

    def warm_coef(self, channel, word, log=True):
        """A warm read returns the park word shifted left by 8, or zero without park-valid."""
        if not self.park_word_valid(channel, word):
            return 0, False
        value, error = self._read(MEM_PARK, channel, word, self.park[channel][word], log)
        return pack([lane(value, j, FG_COEF_BITS) << 8 for j in range(WORD_TAPS)],
                    BG_COEF_BITS), error

    def readback(self, kind, index, element, log=False):
        """Element value and the uncorrectable flag of its word."""
        if kind in (RB_FG, RB_PARK):
            if index >= self.channels or element >= self.taps:
                return 0, False
            word = element // WORD_TAPS
            memory = MEM_FG if kind == RB_FG else MEM_PARK
            valid = self.fg_word_valid if kind == RB_FG else self.park_word_valid
            if not valid(index, word):
                return 0, False
            value, error = self._read(memory, index, word, self._region(memory, index)[word], log)
            return lane(value, element % WORD_TAPS, FG_COEF_BITS), error
        if kind == RB_BG:
            if index >= self.slots or element >= self.taps:
                return 0, False
            word = element // WORD_TAPS
            if not self.bg_word_valid(index, word):
                return 0, False
            value, error = self._read(MEM_BG, index, word, self.bg[index][word], log)
            return lane(value, element % WORD_TAPS, BG_COEF_BITS), error
        if index >= self.channels or element >= self.hist_words * FRAME_SAMPLES:
            return 0, False
        lag = element // FRAME_SAMPLES
        if lag >= self.fill[index]:
            return 0, False
        value, error = self._read(MEM_HIST, index, lag, self.hist[index][lag], log)
        return lane(value, FRAME_SAMPLES - 1 - element % FRAME_SAMPLES, SAMPLE_BITS), error

    # -------------------------------------------------------------------------
    # Copies
    # -------------------------------------------------------------------------
    def copy(self, kind, channel, slot, tail, log=True):
        if kind == COPY_CLEAR:
            self.bgv_clear(slot)
            return
        words = min(tail * 64 // WORD_TAPS, self.fg_words)
        for w in range(words):
            if self.bg_word_valid(slot, w):
                source, _ = self._read(MEM_BG, slot, w, self.bg[slot][w], log)
            else:
                source = 0
            self.fg[channel][w] = (round_word(source), 0)
        self.fgv[channel] = True

    def clone(self):
        other = MemModel.__new__(MemModel)
        other.__dict__ = {key: ([list(row) for row in value]
if key in ("fg", "park", "bg", "hist", "counts") else
                                (list(value) if isinstance(value, list) else value))
                          for key, value in self.__dict__.items()}
        return other

    @staticmethod
    def _known(value):
        if value is None:
            raise AssertionError("model read a word that was never written")
        return value
