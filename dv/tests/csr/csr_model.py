# =============================================================================
# csr_model.py
# Register-level reference model of slec_csr
# =============================================================================

import re
from collections import deque
from pathlib import Path

# -----------------------------------------------------------------------------
# Register map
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
GROUP_RESERVE = 0x00040
RB_ADDR = 0x00080
RB_DATA = 0x00084
ECC_SCRUB = 0x00088
ECC_CLEAR = 0x0008C
INJECT_ADDR = 0x00090
INJECT_BITS = 0x00094
INJECT_CTRL = 0x00098
ECC_COUNT = 0x000A0
ECC_CAPTURE = 0x000B0

CFG_BASE = 0x10000
STAT_BASE = 0x20000
STAT2_BASE = 0x30000
STRIDE = 32

CH_CTRL, CH_ADAPT, CH_XFER, CH_TIME, CH_CMD = 0x00, 0x04, 0x08, 0x0C, 0x10
CH_DETECT, CH_NLP, CH_TONE = 0x14, 0x18, 0x1C
ST_STATE, ST_ERL, ST_ERLE, ST_SLOT_TIME, ST_XFER_COUNT = 0x00, 0x04, 0x08, 0x0C, 0x10
ST_FRAMES, ST_ERRORS = 0x14, 0x18
ST_NOISE, ST_NEAR_FRAMES, ST_NEAR_CLIPPED = 0x00, 0x04, 0x08

ID_VALUE = 0x534C4543
FRAME_MIN = 2048

CTRL_MASK = 0x001F77FF
ADAPT_MASK = 0xFFFF0FFF
XFER_MASK = 0x00F3FFFF
TIME_MASK = 0x00FF03FF
DETECT_MASK = 0x03FFFFFF
NLP_MASK = 0x00FF0FFF
TONE_MASK = 0xFF01FFFF
STATE_MASK = 0x0007FFFF


def reset_defines():
    """Provisional reset values, kept in one place in the shared definitions."""
    text = (Path(__file__).resolve().parents[3] / "rtl" / "include" /
            "slec_defs.vh").read_text()
    values = {}
    for name in ("CH_DETECT", "CH_NLP", "CH_TONE", "TONE_FREQ", "TONE_RELEASE"):
        found = re.search(rf"`define\s+SLEC_{name}_RESET\s+32'h([0-9A-Fa-f_]+)", text)
        assert found, f"SLEC_{name}_RESET missing from the shared definitions"
        values[name] = int(found.group(1).replace("_", ""), 16)
    return values


RESET = reset_defines()

# Event codes and interrupt bits
EV_LATE, EV_MISSING, EV_MALFORMED, EV_OVERFLOW = 1, 2, 3, 4
EV_RANGE, EV_TRANSFER, EV_PATH_CHANGE, EV_TONE, EV_NEAR_END = 5, 6, 7, 8, 9
IRQ_OVERRUN, IRQ_FRAME_LOST, IRQ_EVENT_OVERFLOW, IRQ_RANGE = 0, 1, 7, 6
IRQ_OF_CODE = {1: 2, 2: 3, 3: 4, 4: 5, 5: 6, 6: 8, 7: 9, 8: 10, 9: 11}
IRQ_ECC_CORRECTED, IRQ_ECC_UNCORRECT = 12, 13
IRQ_BITS = 14
FIFO_DEPTH = 32

# Statistics stream identifiers
(STAT_STATE, STAT_ERL, STAT_ERLE, STAT_SLOT_TIME, STAT_XFER_COUNT,
 STAT_NOISE, STAT_NEAR_FRAMES, STAT_NEAR_CLIPPED) = range(8)

# Statistics ports and the ST_STATE bits each one owns
PORTS = ("stat", "xfer_stat", "mem_stat", "dtd_stat", "nlp_stat", "tone_stat")
STATE_OWNER = {"stat": 0x0000FF07, "xfer_stat": 0x00000020, "mem_stat": 0x00000018,
               "dtd_stat": 0x000000C0, "nlp_stat": 0x00010000, "tone_stat": 0x00060000}

# ST_STATE bits whose rise raises an event, in code order
STATE_EVENTS = ((7, EV_PATH_CHANGE), (18, EV_TONE), (6, EV_NEAR_END))

RB_FG, RB_BG, RB_HIST, RB_PARK = range(4)

# Error correction: memories in readback kind order, stored bits of a word
MEM_FG, MEM_BG, MEM_HIST, MEM_PARK = range(4)
MEMS = 4
STORED_BITS = {MEM_FG: 312, MEM_BG: 468, MEM_HIST: 156, MEM_PARK: 312}
SCRUB_RESET = 32
SCRUB_MASK = 0x000003FF
INJECT_ADDR_MASK = 0xC1FF00FF
INJECT_BITS_MASK = 0x81FF81FF

U32 = 0xFFFFFFFF


def field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def transfer_span(xfer):
    """Transfer span H = (D + 1) x M / 8 frames of a CH_XFER value, M = 64 x 2^MSEL
    (interface specification, section 7.2)."""
    m = 64 << field(xfer, 16, 2)
    return (field(xfer, 20, 4) + 1) * m // 8


class Channel:
    def __init__(self, nt):
        self.ctrl = (nt << 16) | (1 << 5) | (1 << 6) | (1 << 7) | (1 << 8)
        self.adapt = 128 | (16 << 16)
        self.xfer = 224 | (32 << 8) | (1 << 16) | (3 << 20)
        self.time = 128 | (8 << 16)
        self.detect = RESET["CH_DETECT"] & DETECT_MASK
        self.nlp = RESET["CH_NLP"] & NLP_MASK
        self.tone = RESET["CH_TONE"] & TONE_MASK
        self.new_call = False
        self.last_enable = False
        self.applied_tail = nt
        self.state = 0
        self.erl = 0
        self.erle = 0
        self.slot_time = 0
        self.xfer_count = 0
        self.noise = 0
        self.near_frames = 0
        self.near_clipped = 0
        self.late = 0
        self.missing = 0
        self.malformed = 0
        self.overflow = 0

    def cfg_word(self, enable, law, group):
        """Configuration in the apply broadcast layout."""
        ctrl = (self.ctrl & 0x7F8) | enable | (law << 1)
        cfg = ctrl
        cfg |= group << 11
        cfg |= field(self.ctrl, 16, 5) << 14
        cfg |= field(self.adapt, 0, 8) << 19
        cfg |= field(self.adapt, 8, 4) << 27
        cfg |= field(self.adapt, 16, 16) << 31
        cfg |= field(self.xfer, 0, 8) << 47
        cfg |= field(self.xfer, 8, 8) << 55
        cfg |= field(self.xfer, 16, 2) << 63
        cfg |= field(self.xfer, 20, 4) << 65
        cfg |= field(self.time, 0, 10) << 69
        cfg |= field(self.time, 16, 8) << 79
        cfg |= field(self.detect, 0, 8) << 87
        cfg |= field(self.detect, 8, 8) << 95
        cfg |= field(self.detect, 16, 8) << 103
        cfg |= field(self.detect, 24, 1) << 111
        cfg |= field(self.detect, 25, 1) << 157
        cfg |= field(self.nlp, 0, 8) << 112
        cfg |= field(self.nlp, 8, 4) << 120
        cfg |= field(self.nlp, 16, 8) << 124
        cfg |= field(self.tone, 0, 8) << 132
        cfg |= field(self.tone, 8, 8) << 140
        cfg |= field(self.tone, 16, 1) << 148
        cfg |= field(self.tone, 24, 8) << 149
        return cfg


class CsrModel:
    def __init__(self, channels, taps, slots, groups, tone, cng, ipnlms,
                 frame_init, quantum_init):
        self.channels = channels
        self.taps = taps
        self.slots = slots
        self.groups = groups
        self.nt = taps // 64
        self.build = (channels | (self.nt << 16) | (tone << 24) |
                      (cng << 25) | (ipnlms << 26))
        self.slots_value = slots | (groups << 16)
        self.frame_init = frame_init
        self.quantum_init = quantum_init
        # The testbench turns the transfer rule off only to classify a refusal
        self.transfer_rule = True
        self.reset()

    def reset(self):
        self.frame = self.frame_init
        self.quantum = self.quantum_init
        self.tone_frequency = RESET["TONE_FREQ"]
        self.tone_release = RESET["TONE_RELEASE"]
        self.irq_status = 0
        self.irq_enable = 0
        self.reserve = [0] * 8
        self.rb_kind = 0
        self.rb_index = 0
        self.rb_element = 0
        self.fifo = deque()
        self.fifo_overflow = False
        self.overrun_count = 0
        self.lost_count = 0
        self.range_count = 0
        self.phase = 0
        self.pending = False
        self.ch = [Channel(self.nt) for _ in range(self.channels)]
        self.scrub_words = SCRUB_RESET
        self.inject_addr = 0
        self.inject_bits = 0
        self.inject_busy = False
        self.inject_copy = None
        self.ecc_count = [0] * MEMS
        self.ecc_capture = [0] * MEMS
        self.clear_pulse = None
        self.tags = [[(0, 0, 0, 0)] * self.channels for _ in range(3)]
        self.reserve_banks = [[0] * 8 for _ in range(3)]
        self.reserve_applied = [0] * 8

    # -------------------------------------------------------------------------
    # Address decode
    # -------------------------------------------------------------------------
    def decode(self, addr):
        """Return (region, channel, offset) or None for an unmapped address."""
        if addr & 3:
            return None
        region = addr >> 16
        if region == 0:
            return ("global", None, addr)
        channel = (addr & 0xFFFF) // STRIDE
        offset = addr & (STRIDE - 1)
        name, limit = {1: ("cfg", CH_TONE), 2: ("stat", ST_ERRORS),
                       3: ("stat2", ST_NEAR_CLIPPED)}[region]
        if offset > limit:
            return None
        return (name, channel, offset)

    # -------------------------------------------------------------------------
    # Group sharing rule
    # -------------------------------------------------------------------------
    def enabled_counts(self, channel=None, ctrl=None):
        """Enabled channels per group, optionally with one CH_CTRL replaced."""
        counts = [0] * self.groups
        for index, ch in enumerate(self.ch):
            value = ctrl if index == channel else ch.ctrl
            if value & 1:
                counts[field(value, 12, 3)] += 1
        return counts

    def sharing_sum(self, reserve=None, counts=None):
        reserve = self.reserve if reserve is None else reserve
        counts = self.enabled_counts() if counts is None else counts
        return sum(max(2 * reserve[g], counts[g]) for g in range(self.groups))

    def sharing_ok(self, reserve, counts):
        return self.sharing_sum(reserve, counts) <= 2 * self.slots

    # -------------------------------------------------------------------------
    # Transfer rule
    # -------------------------------------------------------------------------
    def enabled_spans(self):
        """Transfer spans of the shadow-enabled channels, as a count per span."""
        spans = {}
        for ch in self.ch:
            if ch.ctrl & 1:
                span = transfer_span(ch.xfer)
                spans[span] = spans.get(span, 0) + 1
        return spans

    def largest_span(self):
        """Largest transfer span of the shadow-enabled channels, 0 with none."""
        return max(self.enabled_spans(), default=0)

    def transfer_ok(self):
        """The transfer rule holds for the shadow and QUANTUM."""
        return self.largest_span() <= self.quantum

    def inject_target(self):
        """INJECT_ADDR and INJECT_BITS as (mem, index, word, first, first_en,
        second, second_en)."""
        return (field(self.inject_addr, 30, 2), field(self.inject_addr, 16, 9),
                field(self.inject_addr, 0, 8), field(self.inject_bits, 0, 9),
                field(self.inject_bits, 15, 1), field(self.inject_bits, 16, 9),
                field(self.inject_bits, 31, 1))

    def inject_target_ok(self):
        mem, index, word, first, first_en, second, second_en = self.inject_target()
        index_limit = self.slots if mem == MEM_BG else self.channels
        word_limit = self.taps // 8 + 1 if mem == MEM_HIST else self.taps // 16
        width = STORED_BITS[mem]
        return (index < index_limit and word < word_limit and
                not (first_en and first >= width) and not (second_en and second >= width))

    def readback_ok(self):
        index_limit = self.slots if self.rb_kind == RB_BG else self.channels
        element_limit = self.taps + 8 if self.rb_kind == RB_HIST else self.taps
        return self.rb_index < index_limit and self.rb_element < element_limit

    # -------------------------------------------------------------------------
    # Writes
    # -------------------------------------------------------------------------
    def write_error(self, addr, data, strb=0xF, busy=None):
        """PSLVERR of a write, without applying it.

        busy replaces BUSY for a START write whose injection is about to end.
        """
        if strb != 0xF:
            return True
        where = self.decode(addr)
        if where is None:
            return True
        region, channel, offset = where
        if region in ("stat", "stat2"):
            return True
        if region == "cfg":
            if channel >= self.channels:
                return True
            if offset == CH_CTRL:
                law = field(data, 1, 2)
                group = field(data, 12, 3)
                tail = field(data, 16, 5)
                if law == 3 or tail == 0 or tail > self.nt or group >= self.groups:
                    return True
                counts = self.enabled_counts(channel, data)
                if not self.sharing_ok(self.reserve, counts):
                    return True
                # Transfer rule: a write that sets ENABLE needs the channel's span
                # within QUANTUM
                ch = self.ch[channel]
                sets_enable = bool(data & 1) and not ch.ctrl & 1
                return (self.transfer_rule and sets_enable and
                        transfer_span(ch.xfer) > self.quantum)
            if offset == CH_XFER:
                if field(data, 20, 4) == 0:
                    return True
                # Transfer rule: an enabled channel keeps its span within QUANTUM
                return (self.transfer_rule and bool(self.ch[channel].ctrl & 1) and
                        transfer_span(data) > self.quantum)
            return False
        if GROUP_RESERVE <= addr < GROUP_RESERVE + 32:
            group = (addr - GROUP_RESERVE) // 4
            if group >= self.groups:
                return True
            reserve = list(self.reserve)
            reserve[group] = data & 0x1FF
            if sum(reserve) > self.slots:
                return True
            return not self.sharing_ok(reserve, self.enabled_counts())
        if addr == FRAME_CYCLES:
            return (data & 0xFFFFF) < FRAME_MIN
        if addr == QUANTUM:
            # Transfer rule: QUANTUM at or above the span of every enabled channel
            value = data & 0xFFFF
            return value == 0 or (self.transfer_rule and value < self.largest_span())
        if addr == INJECT_CTRL:
            busy = self.inject_busy if busy is None else busy
            return bool(data & 1) and (busy or not self.inject_target_ok())
        return addr not in (IRQ_STATUS, IRQ_ENABLE, RB_ADDR, TONE_FREQ, TONE_RELEASE,
                            ECC_SCRUB, ECC_CLEAR, INJECT_ADDR, INJECT_BITS)

    def write(self, addr, data, strb=0xF):
        """Apply a completed write and return its PSLVERR."""
        if self.write_error(addr, data, strb):
            return True
        region, channel, offset = self.decode(addr)
        if region == "cfg":
            ch = self.ch[channel]
            if offset == CH_CTRL:
                ch.ctrl = data & CTRL_MASK
            elif offset == CH_ADAPT:
                ch.adapt = data & ADAPT_MASK
            elif offset == CH_XFER:
                ch.xfer = data & XFER_MASK
            elif offset == CH_TIME:
                ch.time = data & TIME_MASK
            elif offset == CH_DETECT:
                ch.detect = data & DETECT_MASK
            elif offset == CH_NLP:
                ch.nlp = data & NLP_MASK
            elif offset == CH_TONE:
                ch.tone = data & TONE_MASK
            else:
                if data & 1:
                    ch.new_call = True
                if data & 2:
                    self.clear_stats(channel)
            return False
        if GROUP_RESERVE <= addr < GROUP_RESERVE + 32:
            self.reserve[(addr - GROUP_RESERVE) // 4] = data & 0x1FF
        elif addr == FRAME_CYCLES:
            self.frame = data & 0xFFFFF
        elif addr == QUANTUM:
            self.quantum = data & 0xFFFF
        elif addr == TONE_FREQ:
            self.tone_frequency = data
        elif addr == TONE_RELEASE:
            self.tone_release = data
        elif addr == IRQ_STATUS:
            self.irq_status &= ~data
        elif addr == IRQ_ENABLE:
            self.irq_enable = data & ((1 << IRQ_BITS) - 1)
        elif addr == RB_ADDR:
            self.rb_kind = field(data, 30, 2)
            self.rb_index = field(data, 16, 9)
            self.rb_element = field(data, 0, 11)
        elif addr == ECC_SCRUB:
            self.scrub_words = data & SCRUB_MASK
        elif addr == ECC_CLEAR:
            self.clear_pulse = data & ((1 << MEMS) - 1)
        elif addr == INJECT_ADDR:
            self.inject_addr = data & INJECT_ADDR_MASK
        elif addr == INJECT_BITS:
            self.inject_bits = data & INJECT_BITS_MASK
        elif addr == INJECT_CTRL and data & 1:
            self.inject_busy = True
            self.inject_copy = self.inject_target()
        return False

    # -------------------------------------------------------------------------
    # Reads
    # -------------------------------------------------------------------------
    def read_error(self, addr):
        where = self.decode(addr)
        if where is None:
            return True
        region, channel, offset = where
        if region in ("cfg", "stat", "stat2"):
            return channel >= self.channels
        if GROUP_RESERVE <= addr < GROUP_RESERVE + 32:
            return False
        if addr == RB_DATA:
            return not self.readback_ok()
        return addr not in self.global_values()

    def global_values(self):
        return {
            ID: ID_VALUE,
            BUILD: self.build,
            SLOTS: self.slots_value,
            FRAME_CYCLES: self.frame,
            QUANTUM: self.quantum,
            STATUS: self.phase | (self.pending << 2),
            IRQ_STATUS: self.irq_status,
            IRQ_ENABLE: self.irq_enable,
            EVENT: 0,
            EVENT_STATUS: len(self.fifo) | (self.fifo_overflow << 16),
            OVERRUN_COUNT: self.overrun_count,
            LOST_COUNT: self.lost_count,
            RANGE_COUNT: self.range_count,
            TONE_FREQ: self.tone_frequency,
            TONE_RELEASE: self.tone_release,
            RB_ADDR: (self.rb_kind << 30) | (self.rb_index << 16) | self.rb_element,
            RB_DATA: 0,
            ECC_SCRUB: self.scrub_words,
            ECC_CLEAR: 0,
            INJECT_ADDR: self.inject_addr,
            INJECT_BITS: self.inject_bits,
            INJECT_CTRL: int(self.inject_busy),
            **{ECC_COUNT + 4 * mem: self.ecc_count[mem] for mem in range(MEMS)},
            **{ECC_CAPTURE + 4 * mem: self.ecc_capture[mem] for mem in range(MEMS)},
        }

    def read(self, addr, rb_value=None, rb_error=False):
        """Expected (data, PSLVERR) of a completed read, with its side effects.

        EVENT returns None for the data: the caller matches it with pop_event.
        rb_error is the memory's flag of an uncorrectable word.
        """
        if self.read_error(addr):
            return 0, True
        region, channel, offset = self.decode(addr)
        if region == "cfg":
            ch = self.ch[channel]
            return {CH_CTRL: ch.ctrl, CH_ADAPT: ch.adapt, CH_XFER: ch.xfer,
                    CH_TIME: ch.time, CH_CMD: 0, CH_DETECT: ch.detect, CH_NLP: ch.nlp,
                    CH_TONE: ch.tone}[offset], False
        if region == "stat2":
            ch = self.ch[channel]
            return {ST_NOISE: ch.noise, ST_NEAR_FRAMES: ch.near_frames,
                    ST_NEAR_CLIPPED: ch.near_clipped}[offset], False
        if region == "stat":
            ch = self.ch[channel]
            return {
                ST_STATE: ch.state & STATE_MASK,
                ST_ERL: ch.erl,
                ST_ERLE: ch.erle,
                ST_SLOT_TIME: ch.slot_time,
                ST_XFER_COUNT: ch.xfer_count,
                ST_FRAMES: ch.late | (ch.missing << 16),
                ST_ERRORS: ch.malformed | (ch.overflow << 16),
            }[offset], False
        if GROUP_RESERVE <= addr < GROUP_RESERVE + 32:
            group = (addr - GROUP_RESERVE) // 4
            return (self.reserve[group] if group < self.groups else 0), False
        if addr == EVENT:
            return None, False
        if addr == EVENT_STATUS:
            value = self.global_values()[EVENT_STATUS]
            self.fifo_overflow = False
            return value, False
        if addr == RB_DATA:
            self.rb_element = (self.rb_element + 1) & 0x7FF
            if rb_error:
                return 0, True
            value = rb_value & 0xFFFFFF
            if value & 0x800000:
                value |= 0xFF000000
            return value, False
        return self.global_values()[addr], False

    # -------------------------------------------------------------------------
    # Event FIFO
    # -------------------------------------------------------------------------
    def push_event(self, channel, stream, code, origin=None):
        """Push an event; origin is the frame stream or "update"."""
        if len(self.fifo) == FIFO_DEPTH:
            self.fifo_overflow = True
            self.irq_status |= 1 << IRQ_EVENT_OVERFLOW
        else:
            value = (1 << 31) | (stream << 28) | (code << 24) | channel
            self.fifo.append((stream if origin is None else origin, value))

    def pop_event(self, value):
        """Check a value read from EVENT against the model FIFO.

        Each origin keeps its own order, and the origins may pass each other.
        """
        if not self.fifo:
            assert value == 0, f"EVENT read 0x{value:08x} from an empty FIFO"
            return
        heads = {}
        for position, (origin, entry) in enumerate(self.fifo):
            heads.setdefault(origin, (position, entry))
        for position, entry in heads.values():
            if entry == value:
                del self.fifo[position]
                return
        expected = ", ".join(f"0x{entry:08x}" for _, entry in heads.values())
        raise AssertionError(f"EVENT 0x{value:08x}, expected one of {expected}")

    # -------------------------------------------------------------------------
    # Inputs from the other units
    # -------------------------------------------------------------------------
    def frame_event(self, channel, stream, code):
        if code in IRQ_OF_CODE:
            self.irq_status |= 1 << IRQ_OF_CODE[code]
        if code == EV_RANGE:
            self.range_count = min(self.range_count + 1, U32)
            return
        if code not in IRQ_OF_CODE:
            return
        if EV_LATE <= code <= EV_OVERFLOW:
            ch = self.ch[channel]
            name = {EV_LATE: "late", EV_MISSING: "missing",
                    EV_MALFORMED: "malformed", EV_OVERFLOW: "overflow"}[code]
            setattr(ch, name, min(getattr(ch, name) + 1, 0xFFFF))
        self.push_event(channel, stream, code)

    def statistic(self, channel, ident, value, port="stat"):
        ch = self.ch[channel]
        if ident == STAT_STATE:
            mask = STATE_OWNER[port]
            old = ch.state
            ch.state = (old & ~mask) | (value & mask)
            for bit, code in STATE_EVENTS:
                if (ch.state >> bit) & 1 and not (old >> bit) & 1:
                    self.irq_status |= 1 << IRQ_OF_CODE[code]
                    self.push_event(channel, 0, code, "update")
        elif ident == STAT_NOISE:
            ch.noise = value
        elif ident == STAT_NEAR_FRAMES:
            ch.near_frames = min(ch.near_frames + value, U32)
        elif ident == STAT_NEAR_CLIPPED:
            ch.near_clipped = min(ch.near_clipped + value, U32)
        elif ident == STAT_ERL:
            ch.erl = value & 0xFFFF
        elif ident == STAT_ERLE:
            ch.erle = value & 0xFFFF
        elif ident == STAT_SLOT_TIME:
            ch.slot_time = min(ch.slot_time + value, U32)
        elif ident == STAT_XFER_COUNT:
            ch.xfer_count = min(ch.xfer_count + value, U32)
            if value:
                self.irq_status |= 1 << IRQ_OF_CODE[EV_TRANSFER]
                self.push_event(channel, 0, EV_TRANSFER, "update")

    def clear_stats(self, channel):
        ch = self.ch[channel]
        ch.slot_time = ch.xfer_count = 0
        ch.near_frames = ch.near_clipped = 0
        ch.late = ch.missing = ch.malformed = ch.overflow = 0

    def ecc_logged(self, corrected, uncorrectable):
        if corrected:
            self.irq_status |= 1 << IRQ_ECC_CORRECTED
        if uncorrectable:
            self.irq_status |= 1 << IRQ_ECC_UNCORRECT

    def inject_done(self):
        self.inject_busy = False

    def overrun(self):
        self.irq_status |= 1 << IRQ_OVERRUN
        self.overrun_count = min(self.overrun_count + 1, U32)

    def lost(self):
        self.irq_status |= 1 << IRQ_FRAME_LOST
        self.lost_count = min(self.lost_count + 1, U32)

    def irq(self):
        return bool(self.irq_status & self.irq_enable)

    # -------------------------------------------------------------------------
    # Configuration passes
    # -------------------------------------------------------------------------
    def reception(self, channel, bank):
        """Expected (enable, law, hpf, new_call) of one reception pass entry."""
        ch = self.ch[channel]
        enable = ch.ctrl & 1
        law = field(ch.ctrl, 1, 2)
        new_call = int(bool(enable) and (not ch.last_enable or ch.new_call))
        ch.new_call = False
        ch.last_enable = bool(enable)
        self.tags[bank][channel] = (enable, law, new_call, field(ch.ctrl, 12, 3))
        if channel == 0:
            self.reserve_banks[bank] = list(self.reserve)
        return enable, law, field(ch.ctrl, 5, 1), new_call

    def apply(self, channel, bank):
        """Expected (cfg, new_call, tail_change) of one apply pass entry."""
        ch = self.ch[channel]
        enable, law, new_call, group = self.tags[bank][channel]
        if channel == 0:
            self.reserve_applied = list(self.reserve_banks[bank])
        tail = field(ch.ctrl, 16, 5)
        tail_change = int(not new_call and tail != ch.applied_tail)
        ch.applied_tail = tail
        return ch.cfg_word(enable, law, group), int(bool(enable and new_call)), tail_change
