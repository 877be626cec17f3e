# =============================================================================
# detector.py
# Near-end and echo-path-change detector of every channel
# =============================================================================

from dataclasses import dataclass, field

from .adapt.fixed import log2_q8

# -----------------------------------------------------------------------------
# Constants
# -----------------------------------------------------------------------------
ERL_FLOOR = 256
ERL_MAX = 2560
ECHO_ERLE = 512
BLOCK_FRAMES = 32
BLOCKS = 4
FAR_ACTIVE = 512
NEAR_FLOOR = 512
ERROR_FLOOR = 32
MARGIN_STEP = 2721
PATH_COUNT = 3
PATH_HOLD = 64
NEAR_COUNT_MAX = 255
CLASS_FIFO = 4

STATE_NEAR_SHIFT = 6


def lg(value):
    return log2_q8(max(value, 1))


@dataclass
class DetectConfig:
    near_margin: int = 0
    near_hold: int = 0
    path_margin: int = 0
    near_gate: bool = False

    @classmethod
    def from_register(cls, value):
        return cls(near_margin=value & 0xFF, near_hold=(value >> 8) & 0xFF,
                   path_margin=(value >> 16) & 0xFF, near_gate=bool(value >> 24 & 1))


@dataclass
class DetectState:
    far_count: int = 0
    far_block: int = 0
    far_blocks: list = field(default_factory=lambda: [0] * BLOCKS)
    erl_count: int = 0
    erl_block: int = ERL_MAX
    erl_blocks: list = field(default_factory=lambda: [ERL_FLOOR] * BLOCKS)
    hold: int = 0
    near_previous: bool = False
    processed: bool = False
    send_level_previous: int = 0
    candidate_previous: bool = False
    receive_previous: bool = False
    loss_previous: int = 0
    foreground_erle: int = 0
    background_erle: int = 0
    best_erle: int = 0
    path_count: int = 0
    path_hold: int = 0
    class_pending: bool = False


@dataclass
class ReportState:
    delivered: int = 0
    bits: int = 0
    state_update: bool = False
    near_frames: int = 0
    pending: bool = False


@dataclass
class Beat:
    """One dtd_fst beat: the forwarded levels and the frame's decisions."""
    channel: int
    x_level: int
    z_level: int
    tone_disabled: bool
    far_level: int
    near_end: bool
    path_change: bool


@dataclass
class StatUpdate:
    channel: int
    kind: str
    value: int


class NearEndDetector:
    def __init__(self, num_channels):
        self.num_channels = num_channels
        self.config = [DetectConfig() for _ in range(num_channels)]
        self.state = [DetectState() for _ in range(num_channels)]
        self.report = [ReportState() for _ in range(num_channels)]
        self.marked = [False] * num_channels
        self.error_fg = [0] * num_channels
        self.error_bg = [0] * num_channels
        self.bg_valid = [False] * num_channels
        self.class_room = CLASS_FIFO

    # -------------------------------------------------------------------------
    # COMMIT
    # -------------------------------------------------------------------------
    def apply(self, channel, register, new_call, tail_change):
        self.config[channel] = DetectConfig.from_register(register)
        if new_call or tail_change:
            self.marked[channel] = True

    def start_pass(self):
        """The FRAME pass of a COMMIT begins; the class FIFO is empty."""
        self.class_room = CLASS_FIFO

    def beat(self, channel, x_level, z_level, tone_disabled=False):
        """One frame-state beat. Returns the Beat and whether a class update
        was pushed for the channel."""
        config = self.config[channel]
        if self.marked[channel]:
            self.state[channel] = DetectState()
            self.marked[channel] = False
        state = self.state[channel]
        bg_valid = self.bg_valid[channel]
        self.bg_valid[channel] = False

        # Far-end reference and ERL estimate over the tail window
        far_level = max(x_level, state.far_block, *state.far_blocks)
        erl = min(state.erl_block, *state.erl_blocks)
        level_far = lg(far_level)
        level_send = lg(z_level)
        loss = level_far - level_send
        near_margin = (config.near_margin * MARGIN_STEP + 128) >> 8
        path_margin = (config.path_margin * MARGIN_STEP + 128) >> 8

        # Far-end blocks
        if state.far_count == BLOCK_FRAMES - 1:
            state.far_blocks = [max(state.far_block, x_level)] + state.far_blocks[:-1]
            state.far_block, state.far_count = 0, 0
        else:
            state.far_block = max(state.far_block, x_level)
            state.far_count += 1

        # ERLE of the previous frame against each model
        erle_fg = state.send_level_previous - lg(max(self.error_fg[channel], ERROR_FLOOR))
        erle_bg = state.send_level_previous - lg(max(self.error_bg[channel], ERROR_FLOOR))

        # A louder echo that the background has learnt is not near-end speech
        louder = (state.processed and bg_valid and erle_bg >= ECHO_ERLE
                  and erle_bg > erle_fg + 2 * path_margin)

        # Near-end speech, with half the margin while the hold runs
        margin = near_margin >> 1 if state.hold > 0 else near_margin
        raw = z_level >= NEAR_FLOOR and loss < erl - margin and not louder
        near = raw or state.hold > 0
        hold = config.near_hold if raw else max(state.hold - 1, 0)

        count, best = state.path_count, state.best_erle
        smooth_fg, smooth_bg = state.foreground_erle, state.background_erle
        hit = change = False
        if state.processed:

            # ERL blocks, trained by frames that a model cancelled as echo
            explained = erle_fg >= ECHO_ERLE or (bg_valid and erle_bg >= ECHO_ERLE)
            if state.candidate_previous and explained:
                if state.erl_count == BLOCK_FRAMES - 1:
                    state.erl_blocks = ([min(state.erl_block, state.loss_previous)]
                                        + state.erl_blocks[:-1])
                    state.erl_block, state.erl_count = ERL_MAX, 0
                else:
                    state.erl_block = min(state.erl_block, state.loss_previous)
                    state.erl_count += 1

            # Path change
            quiet = not near and not state.near_previous
            evaluated = state.candidate_previous and state.receive_previous and quiet
            if evaluated:
                smooth_fg = state.foreground_erle + ((erle_fg - state.foreground_erle) >> 2)
                if bg_valid:
                    smooth_bg = state.background_erle + ((erle_bg - state.background_erle) >> 2)
                hit = (bg_valid and state.path_hold == 0 and smooth_fg < ECHO_ERLE
                       and smooth_fg + 2 * path_margin < best
                       and smooth_bg > smooth_fg + 2 * path_margin)
                change = hit and count == PATH_COUNT
            if not quiet or change:
                count = 0
            elif hit:
                count += 1
            elif evaluated and bg_valid and count > 0:
                count -= 1
            if change:
                best = smooth_fg
            elif evaluated:
                best = max(smooth_fg, best - 1)

        state.hold = hold
        state.near_previous = near
        state.processed = True
        state.send_level_previous = level_send
        state.candidate_previous = far_level >= FAR_ACTIVE and z_level >= NEAR_FLOOR
        state.receive_previous = x_level >= FAR_ACTIVE
        state.loss_previous = min(max(loss, ERL_FLOOR), ERL_MAX)
        state.foreground_erle = smooth_fg
        state.background_erle = smooth_bg
        state.best_erle = best
        state.path_count = count
        state.path_hold = PATH_HOLD if change else max(state.path_hold - 1, 0)

        # Class update with retry
        pushed = False
        if change or state.class_pending:
            if self.class_room > 0:
                self.class_room -= 1
                state.class_pending = False
                pushed = True
            else:
                state.class_pending = True

        # Record for the statistics
        report = self.report[channel]
        bits = (int(state.path_hold > 0) << 1) | int(near)
        if not report.pending and report.state_update:
            report.delivered = report.bits
        carried = report.near_frames if report.pending else 0
        report.bits = bits
        report.state_update = bits != report.delivered
        report.near_frames = min(carried + int(near), NEAR_COUNT_MAX)
        report.pending = True

        beat = Beat(channel, x_level, z_level, tone_disabled, far_level, near, change)
        return beat, pushed

    # -------------------------------------------------------------------------
    # PROCESS
    # -------------------------------------------------------------------------
    def foreground_level(self, channel, level):
        """fg_fst strobe. Returns the statistics updates the record sends.

        The record is taken as delivered at once, which holds while csr keeps
        stat_ready high and the strobes of two channels are two cycles apart.
        """
        self.error_fg[channel] = level
        report = self.report[channel]
        if not report.pending:
            return []
        updates = []
        if report.state_update:
            value = report.bits << STATE_NEAR_SHIFT
            updates.append(StatUpdate(channel, "detect_state", value))
        if report.near_frames:
            updates.append(StatUpdate(channel, "near_frames", report.near_frames))
        report.pending = False
        return updates

    def background_level(self, channel, level):
        self.error_bg[channel] = level
        self.bg_valid[channel] = True

