# =============================================================================
# mem_model.py
# Reference model of the memory unit rules
# =============================================================================

FG_COEF_BITS = 16
BG_COEF_BITS = 24
SAMPLE_BITS = 16
WORD_TAPS = 16
FRAME_SAMPLES = 8

RB_FG, RB_BG, RB_HIST, RB_PARK = 0, 1, 2, 3
COPY_TRANSFER, COPY_CLEAR = 0, 1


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


class MemModel:
    """Memory contents and validity as the interface documents define them.

    History is kept per channel as the list of words written since reset,
    newest first, so lag L is simply entry L; this relies on every history
    pass writing every channel, as ingress does.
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
        self.hist[channel].insert(0, data)
        del self.hist[channel][self.hist_words:]

    def bg_write(self, slot, word, data):
        self.bg[slot][word] = data

    def park_write(self, channel, word, data):
        """Sweep 7 writes the background word, rounded, to the park region too."""
        lanes = [round_to_fg(lane(data, j, BG_COEF_BITS)) for j in range(WORD_TAPS)]
        self.park[channel][word] = pack(lanes, FG_COEF_BITS)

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

    def fg_coef(self, channel, word):
        return self._known(self.fg[channel][word]) if self.fg_word_valid(channel, word) else 0

    def history(self, channel, lag):
        if lag >= self.fill[channel]:
            return 0
        return self._known(self.hist[channel][lag])

    def bg_coef(self, slot, word):
        return self._known(self.bg[slot][word]) if self.bg_word_valid(slot, word) else 0

    def warm_coef(self, channel, word):
        """A warm read returns the park word shifted left by 8, or zero without park-valid."""
        if not self.park_word_valid(channel, word):
            return 0
        word_value = self._known(self.park[channel][word])
        return pack([lane(word_value, j, FG_COEF_BITS) << 8 for j in range(WORD_TAPS)],
                    BG_COEF_BITS)

    def readback(self, kind, index, element):
        if kind in (RB_FG, RB_PARK):
            if index >= self.channels or element >= self.taps:
                return 0
            valid = self.fgv if kind == RB_FG else self.parkv
            memory = self.fg if kind == RB_FG else self.park
            if not valid[index] or element >= self.tail[index] * 64:
                return 0
            word = self._known(memory[index][element // WORD_TAPS])
            return lane(word, element % WORD_TAPS, FG_COEF_BITS)
        if kind == RB_BG:
            if index >= self.slots or element >= self.taps:
                return 0
            if not self.bg_word_valid(index, element // WORD_TAPS):
                return 0
            word = self._known(self.bg[index][element // WORD_TAPS])
            return lane(word, element % WORD_TAPS, BG_COEF_BITS)
        if index >= self.channels or element >= self.hist_words * FRAME_SAMPLES:
            return 0
        lag = element // FRAME_SAMPLES
        if lag >= self.fill[index]:
            return 0
        word = self._known(self.hist[index][lag])
        return lane(word, FRAME_SAMPLES - 1 - element % FRAME_SAMPLES, SAMPLE_BITS)

    # -------------------------------------------------------------------------
    # Copies
    # -------------------------------------------------------------------------
    def copy(self, kind, channel, slot, tail):
        if kind == COPY_CLEAR:
            self.bgv_clear(slot)
            return
        words = min(tail * 64 // WORD_TAPS, self.fg_words)
        for w in range(words):
            if self.bg_word_valid(slot, w):
                source = self._known(self.bg[slot][w])
                lanes = [round_to_fg(lane(source, j, BG_COEF_BITS)) for j in range(WORD_TAPS)]
            else:
                lanes = [0] * WORD_TAPS
            self.fg[channel][w] = pack(lanes, FG_COEF_BITS)
        self.fgv[channel] = True

    def clone(self):
        other = MemModel.__new__(MemModel)
        other.__dict__ = {key: ([list(row) for row in value]
                                if key in ("fg", "park", "bg", "hist") else
                                (list(value) if isinstance(value, list) else value))
                          for key, value in self.__dict__.items()}
        return other

    @staticmethod
    def _known(value):
        if value is None:
            raise AssertionError("model read a word that was never written")
        return value
