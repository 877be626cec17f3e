# =============================================================================
# ecc.py
# Hsiao (39,32) code of the model and history memories
# =============================================================================

from collections import namedtuple
from itertools import combinations

DATA_BITS = 32
CHECK_BITS = 7
CODE_BITS = 39
DATA_MASK = (1 << DATA_BITS) - 1
CHECK_MASK = (1 << CHECK_BITS) - 1
CODE_MASK = (1 << CODE_BITS) - 1

# Memories in readback kind order, as INJECT_ADDR, ECC_COUNT and ECC_CAPTURE
# number them
FOREGROUND = 0
BACKGROUND = 1
HISTORY = 2
PARK = 3
MEMORIES = (FOREGROUND, BACKGROUND, HISTORY, PARK)
MEMORY_NAMES = {FOREGROUND: "foreground", BACKGROUND: "background",
                HISTORY: "history", PARK: "park"}

CODES = {FOREGROUND: 8, BACKGROUND: 12, HISTORY: 4, PARK: 8}
STORED_BITS = {memory: codes * CODE_BITS for memory, codes in CODES.items()}

# Word outcomes, in order of severity
CLEAN = 0
CORRECTED = 1
UNCORRECTABLE = 2
OUTCOME_NAMES = {CLEAN: "clean", CORRECTED: "corrected", UNCORRECTABLE: "uncorrectable"}

# The 7-bit values of weight three in ascending order, less the three largest
COLUMNS = tuple(sum(1 << bit for bit in bits)
                for bits in sorted(combinations(range(CHECK_BITS), 3),
                                   key=lambda bits: sum(1 << bit for bit in bits)))[:DATA_BITS]
DATA_BIT_OF = {column: bit for bit, column in enumerate(COLUMNS)}

Decoded = namedtuple("Decoded", "data outcome codeword syndrome")
Decoded.__doc__ = """A decoded word. data is the corrected data, or zero when
the word is uncorrectable. outcome is that of the word. codeword and
syndrome are those of the lowest codeword with the outcome of the word
(both zero for a clean word)."""

Effect = namedtuple("Effect", "outcome codeword syndrome delta")
Effect.__doc__ = """What an error mask does to a read. delta is the XOR that
the decoder leaves on the data of a word that is not uncorrectable (zero
unless three or more bits of one codeword are flipped)."""


# -----------------------------------------------------------------------------
# One codeword
# -----------------------------------------------------------------------------
def check_bits(group):
    """Check bits c6 to c0 of a 32-bit data group."""
    check = 0
    for bit, column in enumerate(COLUMNS):
        if group >> bit & 1:
            check ^= column
    return check


def encode_codeword(group):
    group &= DATA_MASK
    return group | (check_bits(group) << DATA_BITS)


def syndrome(mask):
    """Syndrome of a codeword whose stored bits are flipped by mask (39 bits)."""
    value = check_bits(mask & DATA_MASK)
    return value ^ ((mask >> DATA_BITS) & CHECK_MASK)


def classify(value):
    """(outcome, data bit to invert or None) of one syndrome."""
    if value == 0:
        return CLEAN, None
    if value in DATA_BIT_OF:
        return CORRECTED, DATA_BIT_OF[value]
    if value & (value - 1) == 0:
        return CORRECTED, None
    return UNCORRECTABLE, None


def decode_codeword(stored):
    """(data, outcome, syndrome) of one stored codeword."""
    data = stored & DATA_MASK
    value = check_bits(data) ^ ((stored >> DATA_BITS) & CHECK_MASK)
    outcome, bit = classify(value)
    if bit is not None:
        data ^= 1 << bit
    return data, outcome, value


# -----------------------------------------------------------------------------
# Stored words
# -----------------------------------------------------------------------------
def encode(data, codes):
    """Stored word of codes codewords: data group g in stored bits
    39g+31:39g and its check bits in 39g+38:39g+32."""
    stored = 0
    for group in range(codes):
        stored |= encode_codeword(data >> (DATA_BITS * group)) << (CODE_BITS * group)
    return stored


def _word_outcome(outcomes, syndromes):
    outcome = max(outcomes)
    if outcome == CLEAN:
        return CLEAN, 0, 0
    codeword = outcomes.index(outcome)
    return outcome, codeword, syndromes[codeword]


def decode(stored, codes):
    """Decoded word of a stored word of codes codewords."""
    data = 0
    outcomes, values = [], []
    for group in range(codes):
        part, outcome, value = decode_codeword(stored >> (CODE_BITS * group))
        data |= part << (DATA_BITS * group)
        outcomes.append(outcome)
        values.append(value)
    outcome, codeword, value = _word_outcome(outcomes, values)
    return Decoded(0 if outcome == UNCORRECTABLE else data, outcome, codeword, value)


def syndromes(mask, codes):
    """Syndrome of every codeword of a stored-bit error mask."""
    return [syndrome(mask >> (CODE_BITS * group)) for group in range(codes)]


def effect(mask, codes):
    """Outcome of a read of any word whose stored bits differ from its
    encoding by mask. The code is linear, so the data does not matter."""
    delta = 0
    outcomes, values = [], []
    for group in range(codes):
        flipped = (mask >> (CODE_BITS * group)) & CODE_MASK
        value = syndrome(flipped)
        outcome, bit = classify(value)
        residue = flipped & DATA_MASK
        if bit is not None:
            residue ^= 1 << bit
        delta |= residue << (DATA_BITS * group)
        outcomes.append(outcome)
        values.append(value)
    outcome, codeword, value = _word_outcome(outcomes, values)
    return Effect(outcome, codeword, value, 0 if outcome == UNCORRECTABLE else delta)


# -----------------------------------------------------------------------------
# Data layout of the words
# -----------------------------------------------------------------------------
# Foreground and park words hold 16 Q1.15 taps, history words eight samples
# (oldest in bits 15:0) and background words 16 Q1.23 taps, element j in
# bits (j+1)w-1:jw.
ELEMENT_BITS = {FOREGROUND: 16, PARK: 16, HISTORY: 16, BACKGROUND: 24}
ELEMENTS = {FOREGROUND: 16, PARK: 16, HISTORY: 8, BACKGROUND: 16}


def pack(memory, values):
    """Data bits of a word from its signed elements."""
    width = ELEMENT_BITS[memory]
    word = 0
    for index, value in enumerate(values):
        word |= (int(value) & ((1 << width) - 1)) << (width * index)
    return word


def unpack(memory, word):
    """Signed elements of the data bits of a word."""
    width = ELEMENT_BITS[memory]
    values = []
    for index in range(ELEMENTS[memory]):
        value = (word >> (width * index)) & ((1 << width) - 1)
        values.append(value - (1 << width) if value >> (width - 1) else value)
    return values


def apply(memory, values, read):
    """The elements that a reader sees for a word read with Effect read."""
    if read is not None and read.outcome == UNCORRECTABLE:
        return [0] * ELEMENTS[memory]
    if read is None or not read.delta:
        return list(values)
    return unpack(memory, pack(memory, values) ^ read.delta)
