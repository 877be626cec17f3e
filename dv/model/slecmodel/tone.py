# =============================================================================
# tone.py
# Tone disabler, block detection and frame release
# =============================================================================

import math
from dataclasses import dataclass, field

FRAME_SAMPLES = 8
PHASE_MASK = 0xFFFF
BLOCK_FRAMES = 4
FIFO_DEPTH = 4

# Reset values
TONE_FREQ_RESET = 17203
TONE_RELEASE_RESET = 1800 | (250 << 16)
CH_TONE_RESET = 90 | (128 << 8) | (1 << 16) | (75 << 24)

# Register fields
TONE_FREQ_MASK = 0x0000FFFF
TONE_RELEASE_MASK = 0x03FFFFFF
CH_TONE_MASK = 0xFF01FFFF

# Reports
STAT_STATE = 0
STATE_TONE_PRESENT = 1 << 17
STATE_TONE_DISABLED = 1 << 18
STATE_TONE_MASK = STATE_TONE_PRESENT | STATE_TONE_DISABLED

MISS_LIMIT = 2
DURATION_MAX = 255
REVERSAL_HOLD = 3

# Reference table, round(127 cos(2 pi i / 256))
COSINE = tuple(int(round(127 * math.cos(2 * math.pi * i / 256))) for i in range(256))


def magnitude(a, b):
    a, b = abs(a), abs(b)
    return max(a, b) + (min(a, b) >> 1)


def sample_levels(samples):
    return sum(abs(int(v)) for v in samples)


@dataclass
class ToneConfig:
    enable: bool = True
    level: int = 90
    purity: int = 128
    reversal: bool = True
    min_time: int = 75

    @classmethod
    def from_registers(cls, ch_tone, tone_bit=True):
        return cls(enable=bool(tone_bit),
                   level=ch_tone & 0xFF,
                   purity=(ch_tone >> 8) & 0xFF,
                   reversal=bool((ch_tone >> 16) & 1),
                   min_time=(ch_tone >> 24) & 0xFF)


@dataclass
class StreamState:
    block_i: int = 0
    block_q: int = 0
    block_level: int = 0
    last_i: int = 0
    last_q: int = 0
    last_level: int = 0
    older_i: int = 0
    older_q: int = 0
    present: bool = False
    miss: int = 0
    duration: int = 0
    seen: bool = False
    hold: int = 0
    steady1: bool = False
    steady2: bool = False


@dataclass
class ChannelState:
    streams: list = field(default_factory=lambda: [StreamState(), StreamState()])
    disabled: bool = False
    quiet: int = 0


@dataclass
class Reported:
    """What slec_sched and slec_csr hold of a channel. csr can hold any of
    several state images while an offer of open outcome is unresolved."""
    disabled_class: bool = False
    images: frozenset = frozenset({0})


@dataclass
class ToneFrame:
    """Outcome of one beat: the state sent with the frame and the offers."""
    disabled: bool
    present: bool
    class_offer: tuple = None
    class_accepted: bool = False
    state_offer: tuple = None
    state_accepted: bool = False
    state_open: bool = False
    event_open: bool = False
    state_value: int = None
    inband: tuple = (False, False)
    reversal: tuple = (False, False)


class UpdateFifo:
    """Four-entry queue that refuses an offer while full."""

    def __init__(self, depth=FIFO_DEPTH):
        self.depth = depth
        self.entries = []

    def offer(self, entry):
        if len(self.entries) >= self.depth:
            return False
        self.entries.append(entry)
        return True

    def drain(self):
        entries, self.entries = self.entries, []
        return entries


class StateFifo:
    """State updates to slec_csr. csr drains them during the pass at a rate
    that the specification leaves open, so only an offer with fewer than
    four possible offers ahead of it in the pass is certain to be taken.
    Later offers may be taken or dropped."""

    def __init__(self, depth=FIFO_DEPTH):
        self.depth = depth
        self.entries = []
        self.offers = 0

    def offer(self, entry):
        """Returns True when the offer is certainly taken and None when its
        outcome is open. Only certain offers are queued."""
        certain = self.offers < self.depth
        self.offers += 1
        if certain:
            self.entries.append(entry)
            return True
        return None

    def drain(self):
        entries, self.entries = self.entries, []
        self.offers = 0
        return entries


class ToneDisabler:
    """With report_state clear the unit leaves its state offers to the
    caller, which sees the value of every frame in state_value."""

    def __init__(self, num_channels, built=True, report_state=True):
        self.num_channels = num_channels
        self.built = built
        self.report_state = report_state
        self.reset()

    def reset(self):
        self.phase = 0
        self.step = 0
        self.position = BLOCK_FRAMES - 1
        self.release_level = 0
        self.release_time = 0
        self.opening_due = True
        self.coefficients = self._coefficients()
        self.channels = [ChannelState() for _ in range(self.num_channels)]
        self.reported = [Reported() for _ in range(self.num_channels)]
        self.reset_pending = [False] * self.num_channels
        self.class_fifo = UpdateFifo()
        self.state_fifo = StateFifo()

    # -------------------------------------------------------------------------
    # Apply broadcast
    # -------------------------------------------------------------------------
    def apply_pass(self, tone_frequency, tone_release):
        """Start of an apply pass. A pass opens at the first one after reset
        and at the first one after any beat."""
        if not self.built or not self.opening_due:
            return False
        self.phase = (self.phase + 8 * self.step) & PHASE_MASK
        self.step = tone_frequency & PHASE_MASK
        self.position = (self.position + 1) % BLOCK_FRAMES
        self.release_level = tone_release & 0xFFFF
        self.release_time = (tone_release >> 16) & 0x3FF
        self.coefficients = self._coefficients()
        self.opening_due = False
        return True

    def restart(self, channel):
        """Apply beat with a new call or a tail change."""
        self.reset_pending[channel] = True

    def lost(self):
        """seq_lost pulse. A lost period has no beat but one frame of time,
        so the reference advances by one frame at the step held now."""
        if self.built:
            self.phase = (self.phase + FRAME_SAMPLES * self.step) & PHASE_MASK

    def _coefficients(self):
        pairs = []
        for k in range(FRAME_SAMPLES):
            index = ((self.phase + k * self.step) & PHASE_MASK) >> 8
            pairs.append((COSINE[index], COSINE[(index + 192) % 256]))
        return pairs

    # -------------------------------------------------------------------------
    # Frame beat
    # -------------------------------------------------------------------------
    def frame(self, channel, x, z, config):
        """One ingress_fst beat of the FRAME pass, in channel order."""
        self.opening_due = True
        if not self.built:
            return ToneFrame(False, False)

        if self.reset_pending[channel] or not config.enable:
            self.channels[channel] = ChannelState()
            self.reset_pending[channel] = False
        state = self.channels[channel]
        disabled_out = state.disabled
        inband = [False, False]
        reversal = [False, False]

        if config.enable:
            levels = (sample_levels(x), sample_levels(z))

            # Release
            if state.disabled:
                if levels[0] < self.release_level and levels[1] < self.release_level:
                    state.quiet += 1
                    if state.quiet >= self.release_time:
                        state.disabled = False
                        state.quiet = 0
                else:
                    state.quiet = 0

            # Correlation
            for stream, samples in enumerate((x, z)):
                self._correlate(state.streams[stream], samples, levels[stream])

            # Block tests and detection
            if self.position == BLOCK_FRAMES - 1:
                qualified = False
                for stream in range(2):
                    result = self._block_end(state.streams[stream], config)
                    inband[stream], reversal[stream], stream_qualifies = result
                    qualified = qualified or stream_qualifies
                if not state.disabled and qualified:
                    state.disabled = True
                    state.quiet = 0

        present = state.streams[0].present or state.streams[1].present
        outcome = ToneFrame(disabled_out, present, inband=tuple(inband),
                            reversal=tuple(reversal))
        self._offer(channel, state, present, outcome)
        return outcome

    def _correlate(self, stream, samples, level):
        total_i = 0
        total_q = 0
        for value, (cosine, sine) in zip(samples, self.coefficients):
            total_i += int(value) * cosine
            total_q += int(value) * sine
        stream.block_i += (total_i + 1024) >> 11
        stream.block_q += (total_q + 1024) >> 11
        stream.block_level += level

    def _block_end(self, stream, config):
        size = magnitude(stream.block_i + stream.last_i, stream.block_q + stream.last_q)
        total = stream.block_level + stream.last_level
        inband = size >= 8 * config.level and 4096 * size >= config.purity * total
        turned = (magnitude(stream.block_i + stream.older_i, stream.block_q + stream.older_q)
                  < magnitude(stream.block_i - stream.older_i, stream.block_q - stream.older_q))
        reversal = (turned
                    and magnitude(stream.block_i, stream.block_q) >= 4 * config.level
                    and magnitude(stream.older_i, stream.older_q) >= 4 * config.level)
        steady = size > 4 * magnitude(stream.block_i - stream.last_i,
                                      stream.block_q - stream.last_q)

        stream.older_i, stream.older_q = stream.last_i, stream.last_q
        stream.last_i, stream.last_q = stream.block_i, stream.block_q
        stream.last_level = stream.block_level
        stream.block_i = stream.block_q = stream.block_level = 0

        # Presence and duration
        was = stream.present
        if inband:
            stream.present, stream.miss = True, 0
        elif stream.present and stream.miss < MISS_LIMIT:
            stream.miss += 1
        else:
            stream.present, stream.miss = False, 0
        if not stream.present:
            stream.duration = 0
        elif not was:
            stream.duration = 1
        else:
            stream.duration = min(stream.duration + 1, DURATION_MAX)

        # Reversals, counted only after a steady pair of blocks
        if stream.present and reversal and stream.steady2 and stream.hold == 0:
            stream.seen, stream.hold = True, REVERSAL_HOLD
        elif stream.hold > 0:
            stream.hold -= 1
        if not stream.present:
            stream.seen, stream.hold = False, 0
        stream.steady2, stream.steady1 = stream.steady1, steady

        qualifies = (stream.present and stream.duration >= config.min_time
                     and (stream.seen or not config.reversal))
        return inband, reversal, qualifies

    # -------------------------------------------------------------------------
    # Class and state updates
    # -------------------------------------------------------------------------
    def _offer(self, channel, state, present, outcome):
        # slec_sched takes class updates only from PROCESS on, so the class
        # FIFO does not drain during the pass and holds exactly four offers.
        reported = self.reported[channel]
        if state.disabled != reported.disabled_class:
            outcome.class_offer = (channel, 0, int(not state.disabled))
            outcome.class_accepted = self.class_fifo.offer(outcome.class_offer)
            if outcome.class_accepted:
                reported.disabled_class = state.disabled

        # An image that csr may already hold is still offered where csr may
        # hold another, so the offer counts against the certain four.
        value = ((STATE_TONE_PRESENT if present else 0)
                 | (STATE_TONE_DISABLED if state.disabled else 0))
        outcome.state_value = value
        images = reported.images
        if not self.report_state or images == {value}:
            return
        outcome.state_offer = (channel, STAT_STATE, value)
        accepted = self.state_fifo.offer(outcome.state_offer)
        rises = {bool(value & ~image & STATE_TONE_DISABLED) for image in images}
        outcome.event_open = len(rises) > 1 or (not accepted and True in rises)
        if accepted:
            outcome.state_accepted = True
            reported.images = frozenset({value})
        else:
            outcome.state_open = True
            reported.images = images | {value}

    def open_bits(self, channel):
        """ST_STATE bits of the channel that csr may hold either way."""
        images = self.reported[channel].images
        return STATE_TONE_MASK if len(images) > 1 else 0
