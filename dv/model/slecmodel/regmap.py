# =============================================================================
# regmap.py
# Register addresses, fields and reset values
# =============================================================================

from .tone import CH_TONE_MASK, CH_TONE_RESET

# -----------------------------------------------------------------------------
# Global registers
# -----------------------------------------------------------------------------
ID = 0x00000
BUILD = 0x00004
SLOTS = 0x00008
FRAME_CYCLES = 0x0000C
QUANTUM = 0x00010
STATUS = 0x00014
IRQ_STATUS = 0x00018
IRQ_ENABLE = 0x0001C
EVENT = 0x00020
EVENT_STATUS = 0x00024
OVERRUN_COUNT = 0x00028
LOST_COUNT = 0x0002C
RANGE_COUNT = 0x00030
TONE_FREQ = 0x00034
TONE_RELEASE = 0x00038
GROUP_BASE = 0x00040
RB_ADDR = 0x00080
RB_DATA = 0x00084
ECC_SCRUB = 0x00088
ECC_CLEAR = 0x0008C
INJECT_ADDR = 0x00090
INJECT_BITS = 0x00094
INJECT_CTRL = 0x00098
ECC_COUNT_BASE = 0x000A0
ECC_CAPTURE_BASE = 0x000B0

ID_VALUE = 0x534C4543
FRAME_CYCLES_MIN = 2048
EVENT_FIFO_DEPTH = 32

# -----------------------------------------------------------------------------
# Per-channel blocks
# -----------------------------------------------------------------------------
CH_CFG_BASE = 0x10000
CH_STAT_BASE = 0x20000
CH_STRIDE = 32

CH_CTRL = 0x00
CH_ADAPT = 0x04
CH_XFER = 0x08
CH_TIME = 0x0C
CH_CMD = 0x10
CH_DETECT = 0x14
CH_NLP = 0x18
CH_TONE = 0x1C

ST_STATE = 0x00
ST_ERL = 0x04
ST_ERLE = 0x08
ST_SLOT_TIME = 0x0C
ST_XFER_COUNT = 0x10
ST_FRAMES = 0x14
ST_ERRORS = 0x18

CH_STAT2_BASE = 0x30000
ST_NOISE = 0x00
ST_NEAR_FRAMES = 0x04
ST_NEAR_CLIPPED = 0x08

# Writable bits of each configuration register
CFG_MASK = {
    CH_CTRL:   0x001F77FF,
    CH_ADAPT:  0xFFFF0FFF,
    CH_XFER:   0x00F3FFFF,
    CH_TIME:   0x00FF03FF,
    CH_DETECT: 0x03FFFFFF,
    CH_NLP:    0x00FF0FFF,
    CH_TONE:   CH_TONE_MASK,
}

# -----------------------------------------------------------------------------
# CH_CTRL fields
# -----------------------------------------------------------------------------
CTRL_ENABLE = 1 << 0
CTRL_LAW_LSB = 1
CTRL_BYPASS = 1 << 3
CTRL_MUTE = 1 << 4
CTRL_HPF = 1 << 5
CTRL_NLP = 1 << 6
CTRL_CNG = 1 << 7
CTRL_TONE = 1 << 8
CTRL_IPNLMS = 1 << 9
CTRL_INHIBIT = 1 << 10
CTRL_GROUP_LSB = 12
CTRL_TAIL_LSB = 16

CMD_NEW_CALL = 1 << 0
CMD_CLR_STATS = 1 << 1

STATE_FG_VALID = 1 << 3
STATE_PARK_VALID = 1 << 4
STATE_NEAR_END = 1 << 6
STATE_PATH_CHANGE = 1 << 7
STATE_SUPPRESS = 1 << 16

# -----------------------------------------------------------------------------
# CH_XFER fields
# -----------------------------------------------------------------------------
XFER_THETA_LSB = 0
XFER_GAMMA_LSB = 8
XFER_MSEL_LSB = 16
XFER_D_LSB = 20

# -----------------------------------------------------------------------------
# CH_DETECT and CH_NLP fields
# -----------------------------------------------------------------------------
DETECT_NEAR_MARGIN_LSB = 0
DETECT_NEAR_HOLD_LSB = 8
DETECT_PATH_MARGIN_LSB = 16
DETECT_NEAR_GATE = 1 << 24
DETECT_PATH_HANG = 1 << 25

NLP_MARGIN_LSB = 0
NLP_ATTACK_LSB = 8
NLP_RELEASE_LSB = 16

# -----------------------------------------------------------------------------
# Interrupt bits and event codes
# -----------------------------------------------------------------------------
IRQ_OVERRUN = 0
IRQ_FRAME_LOST = 1
IRQ_LATE = 2
IRQ_MISSING = 3
IRQ_MALFORMED = 4
IRQ_OVERFLOW = 5
IRQ_RANGE = 6
IRQ_EVENT_OVERFLOW = 7
IRQ_TRANSFER = 8
IRQ_PATH_CHANGE = 9
IRQ_TONE = 10
IRQ_NEAR_END = 11
IRQ_ECC_CORRECTED = 12
IRQ_ECC_UNCORRECT = 13
IRQ_MASK = 0x3FFF

EV_LATE = 1
EV_MISSING = 2
EV_MALFORMED = 3
EV_OVERFLOW = 4
EV_TRANSFER = 6
EV_PATH_CHANGE = 7
EV_TONE = 8
EV_NEAR_END = 9

# Events raised by csr from statistics updates rather than by ingress
STAT_EVENTS = (EV_TRANSFER, EV_PATH_CHANGE, EV_TONE, EV_NEAR_END)

EVENT_IRQ = {
    EV_LATE: IRQ_LATE,
    EV_MISSING: IRQ_MISSING,
    EV_MALFORMED: IRQ_MALFORMED,
    EV_OVERFLOW: IRQ_OVERFLOW,
    EV_TRANSFER: IRQ_TRANSFER,
    EV_PATH_CHANGE: IRQ_PATH_CHANGE,
    EV_TONE: IRQ_TONE,
    EV_NEAR_END: IRQ_NEAR_END,
}

STREAM_RIN = 0
STREAM_SIN = 1

# -----------------------------------------------------------------------------
# Readback kinds
# -----------------------------------------------------------------------------
RB_FG = 0
RB_BG = 1
RB_HIST = 2
RB_PARK = 3


# -----------------------------------------------------------------------------
# Error correction registers
# -----------------------------------------------------------------------------
ECC_MEMORIES = 4
ECC_SCRUB_MASK = 0x3FF
ECC_SCRUB_RESET = 0x20
ECC_CLEAR_MASK = 0xF

INJECT_ADDR_MASK = 0xC1FF00FF
INJECT_MEMORY_LSB = 30
INJECT_INDEX_LSB = 16
INJECT_WORD_MASK = 0xFF

INJECT_BITS_MASK = 0x81FF81FF
INJECT_FIRST_EN = 1 << 15
INJECT_SECOND_LSB = 16
INJECT_SECOND_EN = 1 << 31
INJECT_POSITION_MASK = 0x1FF

INJECT_START = 1 << 0
INJECT_BUSY = 1 << 0

COUNT_CORRECTED_MASK = 0xFFFF
COUNT_UNCORRECT_LSB = 16

CAPTURE_VALID = 1 << 31
CAPTURE_UNCORRECT = 1 << 30
CAPTURE_INDEX_LSB = 20
CAPTURE_WORD_LSB = 12
CAPTURE_CODEWORD_LSB = 8


def ecc_count_addr(memory):
    return ECC_COUNT_BASE + 4 * memory


def ecc_capture_addr(memory):
    return ECC_CAPTURE_BASE + 4 * memory


def inject_addr(memory, index, word):
    """INJECT_ADDR value; word is the history lag for history."""
    return ((memory << INJECT_MEMORY_LSB) | ((index & 0x1FF) << INJECT_INDEX_LSB)
            | (word & INJECT_WORD_MASK))


def inject_bits(first=None, second=None):
    """INJECT_BITS value naming up to two stored bit positions."""
    value = 0
    if first is not None:
        value |= (first & INJECT_POSITION_MASK) | INJECT_FIRST_EN
    if second is not None:
        value |= ((second & INJECT_POSITION_MASK) << INJECT_SECOND_LSB) | INJECT_SECOND_EN
    return value


def ecc_capture(uncorrectable, index, word, codeword, syndrome):
    """ECC_CAPTURE value of a captured error."""
    return (CAPTURE_VALID | (CAPTURE_UNCORRECT if uncorrectable else 0)
            | ((index & 0x1FF) << CAPTURE_INDEX_LSB) | ((word & 0xFF) << CAPTURE_WORD_LSB)
            | ((codeword & 0xF) << CAPTURE_CODEWORD_LSB) | (syndrome & 0x7F))


def capture_fields(value):
    """(valid, uncorrectable, index, word, codeword, syndrome) of an
    ECC_CAPTURE value."""
    return (bool(value & CAPTURE_VALID), bool(value & CAPTURE_UNCORRECT),
            (value >> CAPTURE_INDEX_LSB) & 0x1FF, (value >> CAPTURE_WORD_LSB) & 0xFF,
            (value >> CAPTURE_CODEWORD_LSB) & 0xF, value & 0x7F)


def ctrl_reset(num_taps):
    return CTRL_HPF | CTRL_NLP | CTRL_CNG | CTRL_TONE | ((num_taps // 64) << CTRL_TAIL_LSB)


CFG_RESET_FIXED = {
    CH_ADAPT:  128 | (0 << 8) | (16 << 16),
    CH_XFER:   224 | (32 << 8) | (1 << 16) | (3 << 20),
    CH_TIME:   128 | (8 << 16),
    CH_DETECT: 12 | (32 << 8) | (24 << 16) | DETECT_NEAR_GATE,
    CH_NLP:    64 | (2 << 8) | (32 << 16),
    CH_TONE:   CH_TONE_RESET,
}


def ch_ctrl(enable=True, law=0, bypass=False, mute=False, hpf=True, nlp=True,
            cng=True, tone=True, ipnlms=False, inhibit=False, group=0, tail=1):
    """Compose a CH_CTRL value; tail is in blocks of 64 taps."""
    value = (CTRL_ENABLE if enable else 0) | (law << CTRL_LAW_LSB)
    value |= CTRL_BYPASS if bypass else 0
    value |= CTRL_MUTE if mute else 0
    value |= CTRL_HPF if hpf else 0
    value |= CTRL_NLP if nlp else 0
    value |= CTRL_CNG if cng else 0
    value |= CTRL_TONE if tone else 0
    value |= CTRL_IPNLMS if ipnlms else 0
    value |= CTRL_INHIBIT if inhibit else 0
    value |= group << CTRL_GROUP_LSB
    value |= tail << CTRL_TAIL_LSB
    return value


def ch_xfer(theta=224, gamma=32, msel=1, d=3):
    return ((theta << XFER_THETA_LSB) | (gamma << XFER_GAMMA_LSB)
            | (msel << XFER_MSEL_LSB) | (d << XFER_D_LSB))


def transfer_span(xfer):
    """Frames a holding needs for a transfer, (D + 1) x M/8, of a CH_XFER
    value."""
    msel = (xfer >> XFER_MSEL_LSB) & 3
    d = (xfer >> XFER_D_LSB) & 0xF
    return (d + 1) * (8 << msel)


def ch_detect(near_margin, near_hold, path_margin, near_gate=False, path_hang=False):
    return (near_margin | (near_hold << DETECT_NEAR_HOLD_LSB)
            | (path_margin << DETECT_PATH_MARGIN_LSB)
            | (DETECT_NEAR_GATE if near_gate else 0)
            | (DETECT_PATH_HANG if path_hang else 0))


def ch_nlp(margin, attack, release):
    return margin | (attack << NLP_ATTACK_LSB) | (release << NLP_RELEASE_LSB)


def cfg_addr(channel, offset):
    return CH_CFG_BASE + CH_STRIDE * channel + offset


def stat_addr(channel, offset):
    return CH_STAT_BASE + CH_STRIDE * channel + offset


def stat2_addr(channel, offset):
    return CH_STAT2_BASE + CH_STRIDE * channel + offset


def rb_addr(kind, index, element):
    return (kind << 30) | ((index & 0x1FF) << 16) | (element & 0x7FF)
