# =============================================================================
# block.py
# Frame-level model of the whole block
# =============================================================================

import copy
from collections import deque, namedtuple
from dataclasses import dataclass, field

from . import ecc
from . import regmap as rm
from .canceller import HISTORY_FRAMES, ChannelCanceller
from .codec import (FRAME_BEATS, FRAME_SAMPLES, LINEAR, decode_words,
                    encode_samples, silence_words, sign_extend)
from .detector import NearEndDetector
from .filter import DcBlocker
from .nlp import Suppressor
from .stored import StoredErrors
from .tone import (FIFO_DEPTH, STATE_TONE_DISABLED, STATE_TONE_MASK, TONE_FREQ_MASK,
                   TONE_FREQ_RESET, TONE_RELEASE_MASK, TONE_RELEASE_RESET, ToneConfig,
                   ToneDisabler, sample_levels)

RxTags = namedtuple("RxTags", "enable law hpf new_call group")
ShadowWrite = namedtuple("ShadowWrite", "cycle channel offset old new")
Expected = namedtuple("Expected", "period channel law words last send_in")
Event = namedtuple("Event", "stream code channel")

COUNT16 = 0xFFFF
COUNT32 = 0xFFFFFFFF
UNIT_STATE_MASK = (rm.STATE_NEAR_END | rm.STATE_PATH_CHANGE | rm.STATE_SUPPRESS
                   | STATE_TONE_MASK)
STATE_OWNERS = {
    "detect_state": rm.STATE_NEAR_END | rm.STATE_PATH_CHANGE,
    "nlp_state":    rm.STATE_SUPPRESS,
    "tone_state":   STATE_TONE_MASK,
}

# State bits that raise an event on a rise, in code order
STATE_EVENTS = (
    (rm.STATE_PATH_CHANGE,  rm.EV_PATH_CHANGE),
    (STATE_TONE_DISABLED,   rm.EV_TONE),
    (rm.STATE_NEAR_END,     rm.EV_NEAR_END),
)
TAKEN, HELD, LOST, EMPTY = "taken", "held", "lost", "empty"

# Views kept apart before a run stops instead of slowing down
VIEW_LIMIT = 256
OFFER_KINDS = ("disable", "release", "other")


@dataclass
class EventWindow:
    """Events of one COMMIT whose order against the frame events that follow
    is free. base is the FIFO level when the COMMIT began, kept counts its
    events that entered the FIFO, and dropped is set once a later frame
    event was dropped."""
    base: int
    kept: int = 0
    sealed: bool = False
    dropped: bool = False

    def key(self):
        return (self.base, self.kept, self.sealed, self.dropped)


@dataclass
class CsrView:
    """What csr holds after one outcome of every open tone state offer so
    far: the event FIFO, IRQ_STATUS, the unit bits of ST_STATE and the tone
    state that slec_tone saw taken last for each channel. dropped counts the
    open offers that this outcome dropped, by kind."""
    unit_state: list
    reported: list
    irq_status: int = 0
    event_overflow: bool = False
    events: list = field(default_factory=list)
    offers: int = 0
    taken: list = field(default_factory=list)
    dropped: dict = field(default_factory=lambda: dict.fromkeys(OFFER_KINDS, 0))
    window: EventWindow = None

    def key(self):
        window = self.window.key() if self.window is not None else None
        return (tuple(self.unit_state), tuple(self.reported), self.irq_status,
                self.event_overflow, tuple(self.events), window)

    def push(self, stream, code, channel):
        """Returns False when the FIFO was full and the event was dropped."""
        self.irq_status |= 1 << rm.EVENT_IRQ[code]
        if len(self.events) >= rm.EVENT_FIFO_DEPTH:
            self.event_overflow = True
            self.irq_status |= 1 << rm.IRQ_EVENT_OVERFLOW
            return False
        self.events.append(Event(stream, code, channel))
        return True

    def overtaking(self, stream, code, channel):
        """A frame event of the open window that met a full FIFO. Returns
        the view in which it entered ahead of the last event of the COMMIT
        that was kept, or None where no such order is left."""
        window = self.window
        if window is None or not window.sealed or window.dropped or window.kept == 0 \
                or len(self.events) < rm.EVENT_FIFO_DEPTH:
            return None
        ahead = copy.deepcopy(self)
        del ahead.events[window.base + window.kept - 1]
        ahead.window.kept -= 1
        ahead.event_overflow = True
        ahead.irq_status |= 1 << rm.IRQ_EVENT_OVERFLOW
        ahead.push(stream, code, channel)
        return ahead


def _view_field(name):
    return property(lambda self: getattr(self.view, name),
                    lambda self, value: setattr(self.view, name, value))


class Period:
    def __init__(self, index, tags, reserve=None):
        self.index = index
        self.tags = tags
        self.reserve = list(reserve) if reserve is not None else [0] * 8
        self.frames = [{}, {}]


class Assembly:
    def __init__(self, channel):
        self.channel = channel
        self.words = []
        self.dropping = False


class ChannelStats:
    def __init__(self):
        self.clear()

    def clear(self):
        self.late = 0
        self.missing = 0
        self.malformed = 0
        self.overflow = 0
        self.near_frames = 0
        self.near_clipped = 0


class SlecModel:
    """Bit-exact model at frame level, driven by accepted beats and ticks.

    The caller feeds beats, ticks and APB accesses in the order they happen,
    reports the end of each processed period's send-out with
    boundary_done() and the start of each IDLE with idle(); expected
    send-out frames collect in self.expected.

    With timed set, a taken period waits for apply_pass(), and every
    configuration write carries the edge that completed it.

    The event FIFO, IRQ_STATUS and the unit bits of ST_STATE are kept in
    one view per outcome of the open tone state offers and of the event
    order of a COMMIT with a full FIFO. Reads of them drop
    the views that the block contradicts, and the fields below are those
    of the first view left.
    """
    irq_status = _view_field("irq_status")
    event_overflow = _view_field("event_overflow")
    events = _view_field("events")
    unit_state = _view_field("unit_state")

    def __init__(self, num_channels=8, num_taps=64, num_slots=None,
                 num_groups=8, tone_en=1, cng_en=1, ipnlms_en=1,
                 frame_init=450000, quantum_init=256):
        self.num_channels = num_channels
        self.num_taps = num_taps
        self.num_slots = num_slots if num_slots is not None else num_channels // 2
        self.num_groups = num_groups
        self.build_value = (num_channels | ((num_taps // 64) << 16)
                            | (tone_en << 24) | (cng_en << 25) | (ipnlms_en << 26))
        self.slots_value = self.num_slots | (num_groups << 16)
        self.tail_blocks = num_taps // 64

        # Outcomes of the open tone state offers
        self.views = [CsrView([0] * num_channels, [0] * num_channels)]
        self.view = self.views[0]
        self.open_offers = dict.fromkeys(OFFER_KINDS + ("full",), 0)

        # Registers
        self.frame_cycles = frame_init
        self.quantum = quantum_init
        self.irq_enable = 0
        self.overrun_count = 0
        self.lost_count = 0
        self.range_count = 0
        self.group_reserve = [0] * 8
        self.rb_addr = 0

        # Error correction
        self.ecc = StoredErrors(num_channels, num_taps, self.num_slots)
        self.ecc.on_error = self._ecc_irq
        self.ecc_exact = False
        self.ecc_touched = False
        self.scrub_words = rm.ECC_SCRUB_RESET
        self.scrub_pointer = 0
        self.inject_addr = 0
        self.inject_bits = 0
        self.injection = None
        self.idles = 0

        # Channels
        reset_cfg = dict(rm.CFG_RESET_FIXED)
        reset_cfg[rm.CH_CTRL] = rm.ctrl_reset(num_taps)
        self.shadow = [dict(reset_cfg) for _ in range(num_channels)]
        self.new_call_pending = [False] * num_channels
        self.ever_enabled = [False] * num_channels
        self.active_bypass = [False] * num_channels
        self.active_mute = [False] * num_channels
        self.active_tail = [self.tail_blocks] * num_channels
        self.history_known = [False] * num_channels
        self.stats = [ChannelStats() for _ in range(num_channels)]
        self.filters = [[DcBlocker() for _ in range(num_channels)] for _ in range(2)]
        self.cancellers = [ChannelCanceller(num_taps) for _ in range(num_channels)]

        # Frame-state chain with what csr holds of its reports
        self.tone_frequency = TONE_FREQ_RESET
        self.tone_release = TONE_RELEASE_RESET
        self.tone = ToneDisabler(num_channels, built=bool(tone_en), report_state=False)
        self.detector = NearEndDetector(num_channels)
        self.nlp = Suppressor(num_channels, cng_en=bool(cng_en))
        self.noise_level = [0] * num_channels
        self.beats = {}
        self.decisions = [[] for _ in range(num_channels)]
        self.tone_disabled = [False] * num_channels
        self.tone_classes = []
        self.detector_classes = []

        # Periods
        idle_tags = [RxTags(False, LINEAR, True, False, 0)] * num_channels
        self.fill = Period(-1, idle_tags)
        self.assembly = [None, None]
        self.busy = False
        self.pending = None
        self.pending_absent = []
        self.kept_absent = []
        self.lost_kept = None
        self.lost_silent = 0
        self.trail_silent = 0
        self.applied_tags = idle_tags
        self.ticks = 0
        self.period_cycles = frame_init
        self.expected = deque()

        # Apply timing
        self.timed = False
        self.commits = deque()
        self.write_log = []

    # -------------------------------------------------------------------------
    # Events and interrupts
    # -------------------------------------------------------------------------
    def _set_irq(self, bit):
        for view in self.views:
            view.irq_status |= 1 << bit

    def _event(self, stream, code, channel):
        views = []
        for view in self.views:
            ahead = view.overtaking(stream, code, channel)
            if not view.push(stream, code, channel) and view.window is not None \
                    and view.window.sealed:
                view.window.dropped = True
            views.append(view)
            if ahead is not None:
                views.append(ahead)
        if len(views) > len(self.views):
            self._keep_views(views)

    # The block pushes the LATE and MISSING events of a COMMIT during its
    # history pass, while frames that end in the pass push theirs, so with a
    # full FIFO either may be dropped. The model raises the events of the
    # COMMIT at once and keeps a view for each frame event that could have
    # entered ahead of them, until the COMMIT ends.
    def _open_window(self, absent):
        if absent:
            for view in self.views:
                view.window = EventWindow(len(view.events))

    def _seal_window(self):
        for view in self.views:
            window = view.window
            if window is not None and not window.sealed:
                window.kept = len(view.events) - window.base
                window.sealed = True

    def close_event_window(self):
        """The COMMIT pass has ended, so later frame events follow its
        events."""
        if any(view.window is not None for view in self.views):
            for view in self.views:
                view.window = None
            self._keep_views(self.views)

    @property
    def irq(self):
        return bool(self.irq_status & self.irq_enable)

    # -------------------------------------------------------------------------
    # Error correction
    # -------------------------------------------------------------------------
    def _ecc_irq(self, outcome):
        corrected = outcome == ecc.CORRECTED
        self._set_irq(rm.IRQ_ECC_CORRECTED if corrected else rm.IRQ_ECC_UNCORRECT)

    def inject_target(self, addr=None, bits=None):
        """(memory, index, word, mask) that a START would inject with the
        given INJECT_ADDR and INJECT_BITS (the registers by default), or
        None when any of them lies outside the memory."""
        addr = self.inject_addr if addr is None else addr
        bits = self.inject_bits if bits is None else bits
        memory = addr >> rm.INJECT_MEMORY_LSB
        index = (addr >> rm.INJECT_INDEX_LSB) & 0x1FF
        word = addr & rm.INJECT_WORD_MASK
        mask = 0
        if bits & rm.INJECT_FIRST_EN:
            mask |= 1 << (bits & rm.INJECT_POSITION_MASK)
        if bits & rm.INJECT_SECOND_EN:
            mask |= 1 << ((bits >> rm.INJECT_SECOND_LSB) & rm.INJECT_POSITION_MASK)
        if not self.ecc.in_range(memory, index, word, mask):
            return None
        return memory, index, word, mask

    @property
    def inject_busy(self):
        return self.injection is not None

    def idle(self, visits=None):
        """The block entered IDLE after BOUNDARY. A pending injection
        lands, then the scrubber visits SCRUB_WORDS addresses of the
        foreground and park memories from its pointer. With visits given,
        only that many are made, as when an early tick ends the IDLE. A
        period whose BOUNDARY runs straight into the COMMIT of a held tick
        has no IDLE and must not call this."""
        self.idles += 1

        # Without the engines nothing reads between BOUNDARY and IDLE
        if not self.ecc_exact:
            self.ecc.apply_boundary_upsets()
        if self.injection is not None:
            self.ecc.flip(*self.injection)
            self.injection = None

        words = self.num_taps // 16
        count = self.scrub_words if visits is None else min(visits, self.scrub_words)
        for _ in range(count):
            channel, word = divmod(self.scrub_pointer, words)
            for memory in (ecc.FOREGROUND, ecc.PARK):
                if not self._word_valid(memory, channel, word):
                    continue
                read = self.ecc.read(memory, channel, word)
                if read is not None and read.outcome == ecc.CORRECTED:
                    self._scrub_write(memory, channel, word, read.delta)
            self.scrub_pointer = (self.scrub_pointer + 1) % (self.num_channels * words)

    def upset(self, memory, index, word, mask):
        """Stored bits of a word inverted at once, check bits untouched, as a
        testbench write into the RAM model does. word is the lag for
        history."""
        self.ecc_touched = True
        self.ecc.flip(memory, index, word, mask)

    def upset_before_boundary(self, memory, index, word, mask):
        """An upset that the testbench writes into the RAM model after the
        next PROCESS and before its BOUNDARY, such as a background word
        between sweep 7 and the transfer copy. It is given before the
        model processes that period (before its tick, or before
        boundary_start() in a timed model)."""
        if not self.ecc.in_range(memory, index, word, mask):
            raise ValueError(f"upset of {ecc.MEMORY_NAMES[memory]} {index} word {word} "
                             "outside the memory")
        self.ecc_touched = True
        self.ecc.boundary_upsets.append((memory, index, word, mask))

    def ecc_captures(self, memory):
        """Every ECC_CAPTURE value of a memory that the order of reads
        allows."""
        return self.ecc.captures(memory)

    def ecc_count(self, memory):
        return self.ecc.count(memory)

    @property
    def ecc_known(self):
        """Whether the model follows the error log. The cancel-path model
        does not know the park and background memories, so it gives the
        log up once an error has been made."""
        return self.ecc_exact or not self.ecc_touched

    def _history_fill(self, channel):
        return min(len(self.cancellers[channel].history) // FRAME_SAMPLES,
                   self.ecc.history_words)

    def _word_valid(self, memory, index, word):
        """Whether a read of the word is decoded (Stint-LEC Interface
        Specification, section 11.2). word is the lag for history."""
        if memory == ecc.HISTORY:
            return self.history_known[index] and word < self._history_fill(index)
        if memory == ecc.FOREGROUND:
            return self.cancellers[index].fg_valid and word < 4 * self.active_tail[index]
        return False

    def _scrub_write(self, memory, index, word, delta):
        self.ecc.write(memory, index, word)
        if delta and memory == ecc.FOREGROUND:
            coefs = self.cancellers[index].fg_coefs
            taps = slice(16 * word, 16 * word + 16)
            coefs[taps] = ecc.apply(memory, coefs[taps], ecc.Effect(ecc.CORRECTED, 0, 0, delta))

    @staticmethod
    def _inc16(value):
        return min(value + 1, COUNT16)

    # -------------------------------------------------------------------------
    # Reception
    # -------------------------------------------------------------------------
    def beat(self, stream, data, channel, last):
        """One beat accepted on receive-in (stream 0) or send-in (stream 1)."""
        # A TUSER change inside the dropped tail of a long frame starts a new
        # frame without a second event.
        current = self.assembly[stream]
        if current is not None and channel != current.channel:
            if not current.dropping:
                self._malformed(stream, current.channel)
            current = None
        # An out-of-range frame is counted at its first beat.
        if current is None:
            current = Assembly(channel)
            if channel >= self.num_channels:
                self.range_count = min(self.range_count + 1, COUNT32)
                self._set_irq(rm.IRQ_RANGE)
        current.words.append(data)
        self.assembly[stream] = None if last else current

        if channel >= self.num_channels or current.dropping:
            return
        # A late frame is checked and decoded with the reception fields of the
        # period it ends in, the one it belongs to.
        tags = self.fill.tags[channel]
        if not tags.enable:
            current.dropping = True
            return
        beats = FRAME_BEATS[tags.law]
        if len(current.words) > beats:
            self._malformed(stream, channel)
            current.dropping = True
        elif last and len(current.words) < beats:
            self._malformed(stream, channel)
        elif last:
            self._complete(stream, channel, current.words, tags)

    def _malformed(self, stream, channel):
        if channel >= self.num_channels or not self.fill.tags[channel].enable:
            return
        stats = self.stats[channel]
        stats.malformed = self._inc16(stats.malformed)
        self._event(stream, rm.EV_MALFORMED, channel)

    def _complete(self, stream, channel, words, tags):
        frames = self.fill.frames[stream]
        if channel in frames:
            stats = self.stats[channel]
            stats.overflow = self._inc16(stats.overflow)
            self._event(stream, rm.EV_OVERFLOW, channel)
            return
        samples = decode_words(tags.law, words)
        filtered = self.filters[stream][channel].frame(samples, tags.hpf)
        frames[channel] = (list(words), filtered)

    def _absent_frames(self, period):
        """The LATE and MISSING events of a closing period, in channel order,
        as (stream, code, channel)."""
        absent = []
        for channel in range(self.num_channels):
            if not period.tags[channel].enable:
                continue
            for stream in (rm.STREAM_RIN, rm.STREAM_SIN):
                if channel in period.frames[stream]:
                    continue
                current = self.assembly[stream]
                if current is not None and current.channel == channel and not current.dropping:
                    absent.append((stream, rm.EV_LATE, channel))
                else:
                    absent.append((stream, rm.EV_MISSING, channel))
        return absent

    def _flag_absent(self, absent):
        for stream, code, channel in absent:
            stats = self.stats[channel]
            if code == rm.EV_LATE:
                stats.late = self._inc16(stats.late)
            else:
                stats.missing = self._inc16(stats.missing)
            self._event(stream, code, channel)

    # -------------------------------------------------------------------------
    # Ticks and periods
    # -------------------------------------------------------------------------
    def tick(self, reception_ended=True):
        """A frame_tick. Returns whether it was taken, held or lost a period.
        reception_ended says whether the reception pass of the previous tick
        had ended, which the ports show as TREADY high since that tick."""
        self.close_event_window()
        if not reception_ended:
            return self._empty_tick()
        closing = self.fill
        absent = self._absent_frames(closing)

        # The LATE and MISSING events of a period that waits are raised by the
        # COMMIT that takes it, after the frame events of the wait.

        if not self.busy:
            outcome = TAKEN
            self._open_window(absent)
            self._flag_absent(absent)
            self._take(closing)
            self._seal_window()
        elif self.pending is None:
            outcome = HELD
            self.pending = closing
            self.pending_absent = absent
            self.overrun_count = min(self.overrun_count + 1, COUNT32)
            self._set_irq(rm.IRQ_OVERRUN)
        else:
            # The second tick counts as a lost period only, not as a held tick.
            outcome = LOST
            # Only the receive-in of the kept period is written, so its
            # send-in flags are discarded with the send-in frames.
            if self.lost_kept is None and not self.lost_silent:
                self.lost_kept = self.pending
                self.kept_absent = [flag for flag in self.pending_absent
                                    if flag[0] == rm.STREAM_RIN]
            else:
                # The waiting period is written as silence, and its frames
                # raise no LATE or MISSING event. It is silenced too when
                # silence is already owed, because a kept frame is written
                # ahead of every silent one.
                self.lost_silent = min(self.lost_silent + 1, HISTORY_FRAMES)

            # Empty periods that followed the waiting one come after it
            self.lost_silent = min(self.lost_silent + self.trail_silent, HISTORY_FRAMES)
            self.trail_silent = 0
            self.pending = closing
            self.pending_absent = absent
            self.lost_count = min(self.lost_count + 1, COUNT32)
            self._set_irq(rm.IRQ_FRAME_LOST)
            self.tone.lost()

        self._reception_pass(closing)
        self.period_cycles = self.frame_cycles
        self.ticks += 1
        return outcome

    def _empty_tick(self):
        """A tick that met the reception pass of the previous one, so that
        its period accepted no frame. It is lost and written as silence, the
        waiting periods are kept and the fill period stays open."""
        if self.pending is None:
            self.lost_silent = min(self.lost_silent + 1, HISTORY_FRAMES)
        else:
            self.trail_silent = min(self.trail_silent + 1, HISTORY_FRAMES)
        self.lost_count = min(self.lost_count + 1, COUNT32)
        self._set_irq(rm.IRQ_FRAME_LOST)
        self.tone.lost()
        self.period_cycles = self.frame_cycles
        self.ticks += 1
        return EMPTY

    def _reception_pass(self, closing):
        tags = []
        for channel in range(self.num_channels):
            ctrl = self.shadow[channel][rm.CH_CTRL]
            enable = bool(ctrl & rm.CTRL_ENABLE)
            law = (ctrl >> rm.CTRL_LAW_LSB) & 3
            hpf = bool(ctrl & rm.CTRL_HPF)
            group = (ctrl >> rm.CTRL_GROUP_LSB) & 7
            new_call = enable and (self.new_call_pending[channel]
                                   or not closing.tags[channel].enable)
            self.new_call_pending[channel] = False
            if new_call:
                self.ever_enabled[channel] = True
                for stream in (rm.STREAM_RIN, rm.STREAM_SIN):
                    self.filters[stream][channel].reset()
            tags.append(RxTags(enable, law, hpf, new_call, group))

        # The group layout of the period is taken with the reception fields
        self.fill = Period(closing.index + 1, tags, self.group_reserve)

    def boundary_done(self):
        """The processed period's send-out is complete, so BOUNDARY ends.

        This takes the foreground engine as the last to finish and an egress
        FIFO smaller than one period of frames, so that a stalled port holds
        PROCESS."""
        self.busy = False
        if self.pending is not None:
            self.close_event_window()
            absent = self.kept_absent + self.pending_absent
            self._open_window(absent)
            period = self.pending
            self.pending = None
            self._flag_absent(absent)
            self.kept_absent = []
            self.pending_absent = []
            self._take(period)
            self._seal_window()
            self.lost_silent = self.trail_silent
            self.trail_silent = 0

    def _take(self, period):
        if self.timed:
            if self.lost_kept is not None or self.lost_silent or self.trail_silent:
                raise AssertionError("lost periods are not modelled with the apply timing")
            self.commits.append(period)
            return
        self._commit(period)

    def _commit(self, period):
        if self.lost_kept is not None:
            self._apply(self.lost_kept.tags)
            self._commit_history(self.lost_kept)
            self.lost_kept = None
        for _ in range(self.lost_silent):
            self._commit_silence(self.applied_tags)
        self.lost_silent = 0
        self._apply(period.tags)
        self._commit_history(period)
        self.beats = self._frame_state(period)
        self._process(period)

    # -------------------------------------------------------------------------
    # Apply pass
    # -------------------------------------------------------------------------
    def open_writes(self, start, first_beat):
        """Shadow writes whose pass is left open: completed from the edge that
        samples seq_apply_start up to the edge that samples the channel's
        apply beat."""
        return [write for write in self.write_log
                if start <= write.cycle <= first_beat + write.channel]

    def apply_pass(self, start, first_beat, take_open=True):
        """The COMMIT apply pass that starts at edge start and broadcasts
        channel c at edge first_beat + c. It runs the commit of the oldest
        taken period with the shadow as the pass read it. take_open says
        whether the writes of open_writes() are in this pass or the next."""
        if not self.commits:
            raise AssertionError(f"apply pass at edge {start} with no taken period")
        self.close_event_window()
        period = self.commits.popleft()

        # Writes after the channel's read, and open writes left out, are
        # undone in reverse order for this pass only.
        view = [dict(registers) for registers in self.shadow]
        for write in reversed(self.write_log):
            late = write.cycle > first_beat + write.channel
            open_write = start <= write.cycle and not late
            if late or (open_write and not take_open):
                view[write.channel][write.offset] = write.old
        self.write_log = []

        current = self.shadow
        self.shadow = view
        try:
            self._commit(period)
        finally:
            self.shadow = current

    def boundary_start(self):
        """First cycle of BOUNDARY. The cancel path has nothing to do in it."""

    def _apply(self, tags):
        self.applied_tags = tags
        self.tone.apply_pass(self.tone_frequency, self.tone_release)
        for channel in range(self.num_channels):
            ctrl = self.shadow[channel][rm.CH_CTRL]
            tail = (ctrl >> rm.CTRL_TAIL_LSB) & 0x1F
            new_call = tags[channel].new_call
            tail_change = tail != self.active_tail[channel]
            if new_call or tail_change:
                self.cancellers[channel].new_call()
                self.tone.restart(channel)
            if new_call:
                self.decisions[channel] = []
            self.active_tail[channel] = tail
            self.active_bypass[channel] = bool(ctrl & rm.CTRL_BYPASS)
            self.active_mute[channel] = bool(ctrl & rm.CTRL_MUTE)
            self.detector.apply(channel, self.shadow[channel][rm.CH_DETECT], new_call,
                                tail_change)
            self.nlp.apply(channel, bool(ctrl & rm.CTRL_NLP), bool(ctrl & rm.CTRL_CNG),
                           self.shadow[channel][rm.CH_NLP], new_call, tail_change, tail)

    def _commit_history(self, period):
        self.ecc.commit()
        for channel in range(self.num_channels):
            enabled = period.tags[channel].enable
            self.history_known[channel] = enabled
            if enabled:
                frame = period.frames[rm.STREAM_RIN].get(channel)
                samples = frame[1] if frame else [0] * FRAME_SAMPLES
                self.cancellers[channel].commit(samples)

    def _unit_update(self, channel, kind, value):
        """A statistics update of the detector or the NLP as csr applies
        it."""
        stats = self.stats[channel]
        if kind in STATE_OWNERS:
            for view in self.views:
                self._state_update(view, channel, STATE_OWNERS[kind], value)
        elif kind == "near_frames":
            stats.near_frames = min(stats.near_frames + value, COUNT32)
        elif kind == "near_clipped":
            stats.near_clipped = min(stats.near_clipped + value, COUNT32)
        else:
            self.noise_level[channel] = value

    @staticmethod
    def _state_update(view, channel, mask, value):
        """Returns False when an event that the update raises is dropped."""
        old = view.unit_state[channel]
        new = (old & ~mask) | (value & mask)
        view.unit_state[channel] = new
        kept = True
        for bit, code in STATE_EVENTS:
            if new & ~old & bit:
                kept = view.push(rm.STREAM_RIN, code, channel) and kept
        return kept

    def _commit_silence(self, tags):
        self.ecc.commit()
        for channel in range(self.num_channels):
            if tags[channel].enable:
                self.cancellers[channel].commit([0] * FRAME_SAMPLES)

    def _tone_config(self, channel):
        registers = self.shadow[channel]
        return ToneConfig.from_registers(registers[rm.CH_TONE],
                                         registers[rm.CH_CTRL] & rm.CTRL_TONE)

    def _frame_state(self, period):
        """FRAME pass beats through the tone disabler and then the detector,
        in channel order. The queued tone updates reach slec_sched and
        slec_csr before PROCESS."""
        silence = [0] * FRAME_SAMPLES
        offers = []
        self.detector.start_pass()
        self.detector_classes = []
        beats = {}
        for channel in range(self.num_channels):
            self.tone_disabled[channel] = False
            if not period.tags[channel].enable:
                continue
            x = period.frames[rm.STREAM_RIN].get(channel)
            z = period.frames[rm.STREAM_SIN].get(channel)
            x = x[1] if x else silence
            z = z[1] if z else silence

            # Tone disabler
            outcome = self.tone.frame(channel, x, z, self._tone_config(channel))
            self.tone_disabled[channel] = outcome.disabled
            if outcome.state_value is not None:
                offers.append((channel, outcome.state_value))

            # Detector, then the snapshot of the NLP
            beat, pushed = self.detector.beat(channel, sample_levels(x), sample_levels(z),
                                              outcome.disabled)
            self.nlp.beat(beat)
            self.decisions[channel].append((beat.near_end, beat.path_change, pushed))
            # slec_sched takes these only from PROCESS on, so a fifth update
            # of one pass waits for the channel's next beat
            if pushed:
                self.detector_classes.append(channel)
            beats[channel] = beat

        self.tone_classes = self.tone.class_fifo.drain()
        self._report_tone(offers)
        return beats

    # -------------------------------------------------------------------------
    # Tone state offers
    # -------------------------------------------------------------------------
    def _report_tone(self, offers):
        """The tone state offers of one pass, in channel order, in every
        view. csr drains the four-entry queue at a rate that the
        specification leaves open, so an offer with four others ahead of it
        in its pass may be taken or dropped, and its view splits in two."""
        views = []
        kinds = {}
        for view in self.views:
            branches = [view]
            for channel, value in offers:
                branches = [result for branch in branches
                            for result in self._offer_tone(branch, channel, value, kinds)]
            views += branches

        # An open TONE event that fills or overflows the FIFO in some view
        full = set()
        for view in views:
            for channel, value, open_offer in view.taken:
                kept = self._state_update(view, channel, STATE_TONE_MASK, value)
                if open_offer and kinds[channel] == "disable" \
                        and (not kept or len(view.events) == rm.EVENT_FIFO_DEPTH):
                    full.add(channel)
            view.taken = []
            view.offers = 0
        for kind in kinds.values():
            self.open_offers[kind] += 1
        self.open_offers["full"] += len(full)
        self._keep_views(views)

    @staticmethod
    def _offer_tone(view, channel, value, kinds):
        reported = view.reported[channel]
        if reported == value:
            return [view]
        certain = view.offers < FIFO_DEPTH
        view.offers += 1
        if certain:
            view.reported[channel] = value
            view.taken.append((channel, value, False))
            return [view]

        if value & ~reported & STATE_TONE_DISABLED:
            kind = "disable"
        elif reported & ~value & STATE_TONE_DISABLED:
            kind = "release"
        else:
            kind = "other"
        if OFFER_KINDS.index(kind) < OFFER_KINDS.index(kinds.get(channel, "other")):
            kinds[channel] = kind
        kinds.setdefault(channel, kind)
        dropped = copy.deepcopy(view)
        dropped.dropped[kind] += 1
        view.reported[channel] = value
        view.taken.append((channel, value, True))
        return [view, dropped]

    def _keep_views(self, views):
        """Views that have come together again, such as two event orders
        after both were read out, are merged."""
        merged = {}
        for view in views:
            merged.setdefault(view.key(), view)
        views = list(merged.values())
        if len(views) > VIEW_LIMIT:
            raise AssertionError(f"{len(views)} outcomes of open tone state offers and "
                                 "event orders are left undecided by the registers")
        self.views = views
        self.view = views[0]

    @property
    def tone_state(self):
        return [value & STATE_TONE_MASK for value in self.unit_state]

    def _cancel(self, channel, send_in):
        """e_f of the channel's frame in the period being processed."""
        return self.cancellers[channel].cancel(send_in, self.active_tail[channel] * 64)

    def _process(self, period):
        out = []
        for channel in range(self.num_channels):
            tags = period.tags[channel]
            if not tags.enable:
                continue
            frame = period.frames[rm.STREAM_SIN].get(channel)
            send_in = frame[1] if frame else [0] * FRAME_SAMPLES
            error = self._cancel(channel, send_in)

            # Foreground level to the detector, then the frame through the NLP
            for update in self.detector.foreground_level(channel, sum(abs(v) for v in error)):
                self._unit_update(update.channel, update.kind, update.value)
            result = self.nlp.frame(channel, error, self.active_bypass[channel],
                                    self.active_mute[channel])
            for kind, value in result.updates:
                self._unit_update(channel, kind, value)

            if self.active_mute[channel]:
                words = silence_words(tags.law)
            elif self.active_bypass[channel] or result.bypass:
                words = list(frame[0]) if frame else silence_words(tags.law)
            else:
                words = encode_samples(tags.law, result.samples)
            out.append(Expected(period.index, channel, tags.law, words, False,
                                frame[0] if frame else None))
        if out:
            out[-1] = out[-1]._replace(last=True)
            self.expected.extend(out)
            self.busy = True

    # -------------------------------------------------------------------------
    # Register writes
    # -------------------------------------------------------------------------
    def write_error(self, addr, data, strb=0xF):
        """PSLVERR that a write would see, without changing any state."""
        data &= 0xFFFFFFFF
        if strb != 0xF or addr >= rm.CH_STAT_BASE or addr % 4:
            return True
        if addr >= rm.CH_CFG_BASE:
            channel = (addr - rm.CH_CFG_BASE) // rm.CH_STRIDE
            offset = addr % rm.CH_STRIDE
            if channel >= self.num_channels:
                return True
            if offset == rm.CH_CMD:
                return False
            if offset not in rm.CFG_MASK:
                return True
            value = data & rm.CFG_MASK[offset]
            if offset == rm.CH_CTRL:
                law = (value >> rm.CTRL_LAW_LSB) & 3
                group = (value >> rm.CTRL_GROUP_LSB) & 7
                tail = (value >> rm.CTRL_TAIL_LSB) & 0x1F
                if law == 3 or group >= self.num_groups or not 1 <= tail <= self.tail_blocks:
                    return True
                old = self.shadow[channel][rm.CH_CTRL]
                moved = (old ^ value) & (rm.CTRL_ENABLE | (7 << rm.CTRL_GROUP_LSB))
                if moved and not self._sharing_holds(channel=channel, ctrl=value):
                    return True
                return (bool(value & rm.CTRL_ENABLE)
                        and rm.transfer_span(self.shadow[channel][rm.CH_XFER]) > self.quantum)
            if offset == rm.CH_XFER:
                if (value >> rm.XFER_D_LSB) & 0xF == 0:
                    return True
                return (bool(self.shadow[channel][rm.CH_CTRL] & rm.CTRL_ENABLE)
                        and rm.transfer_span(value) > self.quantum)
            return False
        if addr == rm.FRAME_CYCLES:
            return data & 0xFFFFF < rm.FRAME_CYCLES_MIN
        if addr == rm.QUANTUM:
            return data & 0xFFFF == 0 or data & 0xFFFF < self.largest_span()
        if rm.GROUP_BASE <= addr < rm.GROUP_BASE + 32:
            group = (addr - rm.GROUP_BASE) // 4
            if group >= self.num_groups:
                return True
            others = sum(self.group_reserve) - self.group_reserve[group]
            if others + (data & 0x1FF) > self.num_slots:
                return True
            return not self._sharing_holds(group=group, reserve=data & 0x1FF)
        if addr == rm.INJECT_CTRL:
            return bool(data & rm.INJECT_START) and (self.inject_busy
                                                     or self.inject_target() is None)
        return addr not in (rm.IRQ_STATUS, rm.IRQ_ENABLE, rm.RB_ADDR, rm.TONE_FREQ,
                            rm.TONE_RELEASE, rm.ECC_SCRUB, rm.ECC_CLEAR, rm.INJECT_ADDR,
                            rm.INJECT_BITS)

    def largest_span(self):
        """Largest transfer span of the channels enabled in the shadow, 0
        with none enabled."""
        return max((rm.transfer_span(cfg[rm.CH_XFER]) for cfg in self.shadow
                    if cfg[rm.CH_CTRL] & rm.CTRL_ENABLE), default=0)

    def _sharing_holds(self, channel=None, ctrl=None, group=None, reserve=None):
        """Sum over groups of max(2 R(g), E(g)) within 2 NUM_SLOTS, with one
        CH_CTRL or one GROUP_RESERVE value replaced."""
        reserves = list(self.group_reserve)
        if group is not None:
            reserves[group] = reserve
        enabled = [0] * 8
        for index in range(self.num_channels):
            value = ctrl if index == channel else self.shadow[index][rm.CH_CTRL]
            if value & rm.CTRL_ENABLE:
                enabled[(value >> rm.CTRL_GROUP_LSB) & 7] += 1
        total = sum(max(2 * r, e) for r, e in zip(reserves, enabled))
        return total <= 2 * self.num_slots

    def write(self, addr, data, strb=0xF, cycle=None):
        """APB write completed at edge cycle. Returns the PSLVERR it should
        see."""
        data &= 0xFFFFFFFF
        if self.write_error(addr, data, strb):
            return True
        if addr >= rm.CH_CFG_BASE:
            channel = (addr - rm.CH_CFG_BASE) // rm.CH_STRIDE
            offset = addr % rm.CH_STRIDE
            if offset == rm.CH_CMD:
                if data & rm.CMD_NEW_CALL:
                    self.new_call_pending[channel] = True
                if data & rm.CMD_CLR_STATS:
                    self.stats[channel].clear()
            else:
                old = self.shadow[channel][offset]
                self.shadow[channel][offset] = data & rm.CFG_MASK[offset]
                if self.timed:
                    if cycle is None:
                        raise AssertionError("a timed model needs the edge of every write")
                    self.write_log.append(ShadowWrite(cycle, channel, offset, old,
                                                      self.shadow[channel][offset]))
        elif addr == rm.FRAME_CYCLES:
            self.frame_cycles = data & 0xFFFFF
        elif addr == rm.QUANTUM:
            self.quantum = data & 0xFFFF
        elif addr == rm.IRQ_STATUS:
            for view in self.views:
                view.irq_status &= ~data & rm.IRQ_MASK
        elif addr == rm.IRQ_ENABLE:
            self.irq_enable = data & rm.IRQ_MASK
        elif addr == rm.RB_ADDR:
            self.rb_addr = data & 0xC1FF07FF
        elif addr == rm.TONE_FREQ:
            self.tone_frequency = data
        elif addr == rm.TONE_RELEASE:
            self.tone_release = data
        elif addr == rm.ECC_SCRUB:
            self.scrub_words = data & rm.ECC_SCRUB_MASK
        elif addr == rm.ECC_CLEAR:
            for memory in ecc.MEMORIES:
                if data >> memory & 1:
                    self.ecc.clear_log(memory)
        elif addr == rm.INJECT_ADDR:
            self.inject_addr = data & rm.INJECT_ADDR_MASK
        elif addr == rm.INJECT_BITS:
            self.inject_bits = data & rm.INJECT_BITS_MASK
        elif addr == rm.INJECT_CTRL:
            if data & rm.INJECT_START:
                self.injection = self.inject_target()
                self.ecc_touched = True
        else:
            self.group_reserve[(addr - rm.GROUP_BASE) // 4] = data & 0x1FF
        return False

    # -------------------------------------------------------------------------
    # Register reads
    # -------------------------------------------------------------------------
    def read(self, addr, observed=None):
        """APB read. Returns (value, mask, pslverr), where a clear mask bit
        marks what the model cannot predict.

        observed is the value the block returned. It selects the stream of
        an EVENT pop, because the order across streams is free, and it
        drops the views that a read of IRQ_STATUS, EVENT, EVENT_STATUS or
        ST_STATE contradicts. Without it, the bits in which the views differ
        are left out of the mask.
        """
        if addr == rm.EVENT:
            self.close_event_window()
        if len(self.views) == 1 or not self._reads_view(addr):
            return self._read(addr, observed)
        results = []
        for view in self.views:
            self.view = view
            results.append(self._read(addr, observed))
        self.view = self.views[0]

        if observed is None:
            value, mask, error = results[0]
            for other, other_mask, _ in results[1:]:
                mask &= other_mask & ~(value ^ other)
            return value, mask, error
        matching = [index for index, (value, mask, _) in enumerate(results)
                    if not (observed ^ value) & mask]
        if not matching:
            return results[0]
        self._keep_views([self.views[index] for index in matching])
        return results[matching[0]]

    @staticmethod
    def _reads_view(addr):
        if addr in (rm.IRQ_STATUS, rm.EVENT, rm.EVENT_STATUS):
            return True
        return rm.CH_STAT_BASE <= addr < rm.CH_STAT2_BASE and addr % rm.CH_STRIDE == rm.ST_STATE

    def _read(self, addr, observed):
        if addr >= rm.CH_STAT2_BASE + rm.CH_STRIDE * 2048:
            return 0, COUNT32, True
        if addr >= rm.CH_STAT2_BASE:
            return self._read_stats2(addr)
        if addr >= rm.CH_STAT_BASE:
            return self._read_stats(addr)
        if addr >= rm.CH_CFG_BASE:
            channel = (addr - rm.CH_CFG_BASE) // rm.CH_STRIDE
            offset = addr % rm.CH_STRIDE
            if channel >= self.num_channels or addr % 4:
                return 0, COUNT32, True
            if offset == rm.CH_CMD:
                return 0, COUNT32, False
            if offset not in rm.CFG_MASK:
                return 0, COUNT32, True
            return self.shadow[channel][offset], COUNT32, False

        simple = {
            rm.ID: rm.ID_VALUE,
            rm.BUILD: self.build_value,
            rm.SLOTS: self.slots_value,
            rm.FRAME_CYCLES: self.frame_cycles,
            rm.QUANTUM: self.quantum,
            rm.IRQ_STATUS: self.irq_status,
            rm.IRQ_ENABLE: self.irq_enable,
            rm.OVERRUN_COUNT: self.overrun_count,
            rm.LOST_COUNT: self.lost_count,
            rm.RANGE_COUNT: self.range_count,
            rm.RB_ADDR: self.rb_addr,
            rm.ECC_SCRUB: self.scrub_words,
            rm.ECC_CLEAR: 0,
            rm.INJECT_ADDR: self.inject_addr,
            rm.INJECT_BITS: self.inject_bits,
            rm.INJECT_CTRL: rm.INJECT_BUSY if self.inject_busy else 0,
        }
        if addr == rm.IRQ_STATUS and not self.ecc_known:
            unknown = (1 << rm.IRQ_ECC_CORRECTED) | (1 << rm.IRQ_ECC_UNCORRECT)
            return self.irq_status, COUNT32 & ~unknown, False
        if addr in simple:
            return simple[addr], COUNT32, False
        if rm.ECC_COUNT_BASE <= addr < rm.ECC_CAPTURE_BASE + 4 * rm.ECC_MEMORIES \
                and addr % 4 == 0:
            return self._read_ecc_log(addr, observed)

        # Bits above the tone fields are reserved, and whether they read back
        # as written is not specified.
        if addr == rm.TONE_FREQ:
            return self.tone_frequency, TONE_FREQ_MASK, False
        if addr == rm.TONE_RELEASE:
            return self.tone_release, TONE_RELEASE_MASK, False
        if addr == rm.STATUS:
            # The phase depends on how long the background engine runs.
            pending = 4 if self.pending is not None else 0
            return pending, ~3 & COUNT32, False
        if addr == rm.EVENT:
            return self._pop_event(observed), COUNT32, False
        if addr == rm.EVENT_STATUS:
            value = len(self.events) | (int(self.event_overflow) << 16)
            self.event_overflow = False
            return value, COUNT32, False
        if rm.GROUP_BASE <= addr < rm.GROUP_BASE + 32 and addr % 4 == 0:
            group = (addr - rm.GROUP_BASE) // 4
            if group >= self.num_groups:
                return 0, COUNT32, False
            return self.group_reserve[group], COUNT32, False
        if addr == rm.RB_DATA:
            return self._read_readback()
        return 0, COUNT32, True

    def read_error(self, addr):
        """PSLVERR that a read would see, without changing any state."""
        if addr % 4 or addr >= rm.CH_STAT2_BASE + rm.CH_STRIDE * 2048:
            return True
        if addr >= rm.CH_STAT2_BASE:
            channel = (addr - rm.CH_STAT2_BASE) // rm.CH_STRIDE
            return channel >= self.num_channels or addr % rm.CH_STRIDE > rm.ST_NEAR_CLIPPED
        if addr >= rm.CH_CFG_BASE:
            base = rm.CH_STAT_BASE if addr >= rm.CH_STAT_BASE else rm.CH_CFG_BASE
            channel = (addr - base) // rm.CH_STRIDE
            offset = addr % rm.CH_STRIDE
            if channel >= self.num_channels:
                return True
            if base == rm.CH_STAT_BASE:
                return offset > rm.ST_ERRORS
            return offset not in rm.CFG_MASK and offset != rm.CH_CMD
        if rm.GROUP_BASE <= addr < rm.GROUP_BASE + 32:
            return False
        if addr == rm.RB_DATA:
            return self._readback_error()
        if rm.ECC_COUNT_BASE <= addr < rm.ECC_CAPTURE_BASE + 4 * rm.ECC_MEMORIES:
            return False
        return addr not in (rm.ID, rm.BUILD, rm.SLOTS, rm.FRAME_CYCLES, rm.QUANTUM,
                            rm.STATUS, rm.IRQ_STATUS, rm.IRQ_ENABLE, rm.EVENT,
                            rm.EVENT_STATUS, rm.OVERRUN_COUNT, rm.LOST_COUNT,
                            rm.RANGE_COUNT, rm.RB_ADDR, rm.TONE_FREQ, rm.TONE_RELEASE,
                            rm.ECC_SCRUB, rm.ECC_CLEAR, rm.INJECT_ADDR, rm.INJECT_BITS,
                            rm.INJECT_CTRL)

    @staticmethod
    def _event_queue(code):
        if code in rm.STAT_EVENTS:
            return 0
        return 1 if code in (rm.EV_LATE, rm.EV_MISSING) else 2

    def _pop_event(self, observed):
        # Events raised from statistics, the tick's LATE and MISSING events and
        # the other frame events each keep their own order, and the order
        # between those queues is free, so the observed event picks the queue.
        stream = queue = None
        if observed is not None and observed >> 31:
            stream = (observed >> 28) & 1
            queue = self._event_queue((observed >> 24) & 0xF)
        for position, event in enumerate(self.events):
            if stream is None or (event.stream == stream
                                  and self._event_queue(event.code) == queue):
                del self.events[position]
                return (1 << 31) | (event.stream << 28) | (event.code << 24) | event.channel
        return 0

    def _read_stats(self, addr):
        channel = (addr - rm.CH_STAT_BASE) // rm.CH_STRIDE
        offset = addr % rm.CH_STRIDE
        if channel >= self.num_channels or addr % 4 or offset > rm.ST_ERRORS:
            return 0, COUNT32, True
        stats = self.stats[channel]
        fresh = not self.ever_enabled[channel]
        if offset == rm.ST_FRAMES:
            return stats.late | (stats.missing << 16), COUNT32, False
        if offset == rm.ST_ERRORS:
            return stats.malformed | (stats.overflow << 16), COUNT32, False
        if offset == rm.ST_STATE:
            value = rm.STATE_FG_VALID if self.cancellers[channel].fg_valid else 0
            value |= self.unit_state[channel]
            mask = COUNT32 if fresh else rm.STATE_FG_VALID | UNIT_STATE_MASK
            return value, mask, False
        if offset == rm.ST_XFER_COUNT:
            return 0, COUNT32, False
        return 0, COUNT32 if fresh else 0, False

    def _read_stats2(self, addr):
        channel = (addr - rm.CH_STAT2_BASE) // rm.CH_STRIDE
        offset = addr % rm.CH_STRIDE
        if channel >= self.num_channels or addr % 4 or offset > rm.ST_NEAR_CLIPPED:
            return 0, COUNT32, True
        stats = self.stats[channel]
        values = {
            rm.ST_NOISE:        self.noise_level[channel],
            rm.ST_NEAR_FRAMES:  stats.near_frames,
            rm.ST_NEAR_CLIPPED: stats.near_clipped,
        }
        return values[offset], COUNT32, False

    def _readback_target(self):
        kind = self.rb_addr >> 30
        index = (self.rb_addr >> 16) & 0x1FF
        element = self.rb_addr & 0x7FF
        limit = self.num_taps + FRAME_SAMPLES if kind == rm.RB_HIST else self.num_taps
        count = self.num_slots if kind == rm.RB_BG else self.num_channels
        return kind, index, element, index >= count or element >= limit

    def _read_readback(self):
        kind, index, element, outside = self._readback_target()
        if outside:
            return 0, COUNT32, True
        self.rb_addr = (self.rb_addr & ~0x7FF) | ((element + 1) & 0x7FF)
        value, mask, read = self._readback_element(kind, index, element, True)
        if read is not None and read.outcome == ecc.UNCORRECTABLE:
            return 0, mask, True
        return value & COUNT32, mask, False

    def _readback_error(self):
        kind, index, element, outside = self._readback_target()
        if outside:
            return True
        read = self._readback_element(kind, index, element, False)[2]
        return read is not None and read.outcome == ecc.UNCORRECTABLE

    def _ecc_read(self, memory, index, word, log):
        if log:
            return self.ecc.read(memory, index, word)
        return self.ecc.peek(memory, index, word)

    def _readback_element(self, kind, index, element, log):
        """(value, mask, read) of one readback element, where read is the
        ecc.Effect of its word (None for a clean or invalid word). With log
        set the read is counted."""
        if kind in (rm.RB_FG, rm.RB_PARK) and element >= self.active_tail[index] * 64:
            return 0, COUNT32, None
        if kind == rm.RB_FG:
            canceller = self.cancellers[index]
            if not canceller.fg_valid:
                return 0, COUNT32, None
            word, tap = divmod(element, 16)
            read = self._ecc_read(ecc.FOREGROUND, index, word, log)
            values = ecc.apply(ecc.FOREGROUND, canceller.fg_coefs[16 * word:16 * word + 16], read)
            return values[tap], COUNT32, read
        if kind == rm.RB_HIST:
            if not self.history_known[index]:
                return 0, 0, None
            lag, position = divmod(element, FRAME_SAMPLES)
            if lag >= self._history_fill(index):
                return 0, COUNT32, None
            canceller = self.cancellers[index]
            samples = [canceller.lag(FRAME_SAMPLES * lag + 7 - i) for i in range(FRAME_SAMPLES)]
            read = self._ecc_read(ecc.HISTORY, index, lag, log)
            values = ecc.apply(ecc.HISTORY, samples, read)
            return sign_extend(values[7 - position], 16), COUNT32, read
        return 0, 0, None

    def _read_ecc_log(self, addr, observed):
        memory = (addr - rm.ECC_COUNT_BASE) // 4 % rm.ECC_MEMORIES
        if not self.ecc_known:
            return 0, 0, False
        if addr < rm.ECC_CAPTURE_BASE:
            return self.ecc.count(memory), COUNT32, False
        captures = self.ecc.captures(memory)
        if observed in captures:
            self.ecc.observe_capture(memory, observed)
            return observed, COUNT32, False
        mask = COUNT32
        if observed is None:
            for other in captures[1:]:
                mask &= ~(captures[0] ^ other)
        return captures[0], mask, False

    # -------------------------------------------------------------------------
    # Test hooks
    # -------------------------------------------------------------------------
    def next_frame(self, channel, words):
        """The expected frame that the next send-out frame is compared with."""
        return self.expected.popleft()

    def reception_tags(self):
        """Tags of the period being filled, as the stimulus needs them."""
        return self.fill.tags
