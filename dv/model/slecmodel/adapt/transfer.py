# =============================================================================
# transfer.py
# Transfer control, interval sums and the three conditions
# =============================================================================

from dataclasses import dataclass, field, replace

from .fixed import level_ratio_db_q88

HISTORY_BOUNDARIES = 64

# Background ERLE in quarter octaves (1.5 dB)
ERLE_DROP = 8
ERLE_LAST_FLOOR = -128
DROP_FLOOR = 2048

# Output codes
STAT_ERL = 1
STAT_ERLE = 2
STAT_XFER_COUNT = 4
CLS_XFER = 0
EV_TRANSFER = 6
STREAM_RIN = 0


@dataclass
class TransferConfig:
    enable: bool = False
    inhibit: bool = False
    tail: int = 16
    theta: int = 224
    gamma: int = 32
    msel: int = 1
    qualify_count: int = 3
    hangover: int = 128
    erle_threshold: int = 8
    near_gate: bool = False
    path_hang: bool = False
    tail_change: bool = False


# The initialization stream writes every field to zero
CLEARED_CONFIG = TransferConfig(tail=0, theta=0, gamma=0, msel=0, qualify_count=0,
                                hangover=0, erle_threshold=0)


@dataclass
class IntervalRecord:
    channel: int
    erl: int
    erle: int
    active: bool
    urgent: bool
    transfer: bool
    slot: int
    tail: int
    qualified: bool
    sums: tuple


@dataclass
class ChannelTransfer:
    config: TransferConfig = field(default_factory=lambda: replace(CLEARED_CONFIG))
    frame_x: int = 0
    frame_z: int = 0
    frame_ef: int = 0
    frame_eb: int = 0
    frame_tone: bool = False
    frame_near: bool = False
    frame_path: bool = False
    frame_error: bool = False
    path_last: bool = False
    new_call: bool = False
    hold: bool = False
    slot: int = 0
    changed: bool = False
    sum_x: int = 0
    sum_z: int = 0
    sum_ef: int = 0
    sum_eb: int = 0
    spoiled: bool = True
    first: bool = False
    running_msel: int = 0
    count: int = 0
    hang: int = 0
    erle_last: int = ERLE_LAST_FLOOR
    dropped: bool = False


def quarter_log2(value):
    """4 floor(log2(value)) plus the two bits below the leading one."""
    value = max(value, 1)
    exponent = value.bit_length() - 1
    return 4 * exponent + (((value << 2) >> exponent) & 3)


class TransferControl:
    def __init__(self, num_channels):
        self.num_channels = num_channels
        self.reset()

    def reset(self):
        self.channels = [ChannelTransfer() for _ in range(self.num_channels)]
        self.boundaries = 0

    # -------------------------------------------------------------------------
    # Inputs between passes
    # -------------------------------------------------------------------------
    def apply(self, channel, config, new_call):
        state = self.channels[channel]
        state.config = config
        if new_call:
            state.new_call = True

    def levels(self, channel, x=None, z=None, ef=None, eb=None, tone=False, near=False,
               path=False, error=False):
        """A strobe. The frame-state beat carries x and z with the three
        flags of the frame, and the e_b strobe the flag of an uncorrectable
        read of the slot-frame."""
        state = self.channels[channel]
        if x is not None:
            state.frame_x, state.frame_z = x, z
            state.frame_tone, state.frame_near, state.frame_path = tone, near, path
        if ef is not None:
            state.frame_ef = ef
        if eb is not None:
            state.frame_eb = eb
            state.frame_error = error

    def grant(self, channel, slot):
        state = self.channels[channel]
        state.hold, state.slot, state.changed = True, slot, True

    def release(self, channel):
        state = self.channels[channel]
        state.hold, state.changed = False, True

    # -------------------------------------------------------------------------
    # Evaluation pass
    # -------------------------------------------------------------------------
    def evaluate(self, lost=False):
        """One BOUNDARY pass over every channel; returns the interval records."""
        frame = self.boundaries % HISTORY_BOUNDARIES
        records = []
        for channel, state in enumerate(self.channels):
            record = self._evaluate_channel(channel, state, frame, lost)
            if record is not None:
                records.append(record)
        self.boundaries += 1
        return records

    def _evaluate_channel(self, channel, state, frame, lost):
        config = state.config
        length = 8 << config.msel
        end = (frame + channel) % length == 0
        if state.new_call:
            sums = (0, 0, 0, 0)
        else:
            sums = (state.sum_x, state.sum_z, state.sum_ef, state.sum_eb)
        hang = 0 if state.new_call or (state.frame_path and config.path_hang) else state.hang
        lx = sums[0] + state.frame_x
        lz = sums[1] + state.frame_z
        lef = sums[2] + state.frame_ef
        leb = sums[3] + state.frame_eb

        bad = (state.spoiled or state.new_call or config.tail_change or lost
               or not config.enable or config.inhibit
               or config.msel != state.running_msel or not state.hold
               or (state.changed and not state.first)
               or state.frame_tone or (state.frame_near and config.near_gate)
               or state.path_last or state.frame_error)
        below_f = 256 * leb < config.theta * lef
        below_z = 256 * leb < config.gamma * lz
        loss = lz < lx

        # A frame whose background ERLE falls abruptly marks near-end speech onset
        erle_last = ERLE_LAST_FLOOR if state.new_call else state.erle_last
        frame_step = quarter_log2(state.frame_z) - quarter_log2(state.frame_eb)
        dropped = (not state.new_call and state.dropped) or (
            config.near_gate and state.frame_z >= DROP_FLOOR
            and frame_step + ERLE_DROP < erle_last)
        active = lx >= 1 << (12 + config.msel)

        qualified = not bad and not dropped and below_f and below_z and loss and hang == 0

        record = None
        if end:
            transfer = qualified and state.count + 1 >= config.qualify_count
            state.count = state.count + 1 if qualified and not transfer else 0
            if config.enable and not loss:
                state.hang = config.hangover
            else:
                state.hang = max(hang - 1, 0)
            state.sum_x = state.sum_z = state.sum_ef = state.sum_eb = 0
            state.spoiled = False
            state.first = True
            erle_step = quarter_log2(lz) - quarter_log2(leb)
            state.erle_last = erle_step if config.enable and active and not bad else erle_last
            state.dropped = False
            if config.enable:
                record = IntervalRecord(
                    channel=channel,
                    erl=level_ratio_db_q88(lx, lz),
                    erle=level_ratio_db_q88(lz, lef),
                    active=active,
                    urgent=active and lz < config.erle_threshold * lef,
                    transfer=transfer,
                    slot=state.slot,
                    tail=config.tail,
                    qualified=qualified,
                    sums=(lx, lz, lef, leb))
        else:
            state.hang = max(hang - 1, 0)
            state.erle_last = erle_last
            state.dropped = dropped
            state.sum_x, state.sum_z, state.sum_ef, state.sum_eb = lx, lz, lef, leb
            state.spoiled = bad
            state.first = False
        state.running_msel = config.msel
        state.path_last = state.frame_path

        state.frame_x = state.frame_z = state.frame_ef = state.frame_eb = 0
        state.frame_tone = state.frame_near = state.frame_path = False
        state.frame_error = False
        state.new_call = False
        state.changed = False
        return record


# -----------------------------------------------------------------------------
# Port beats
# -----------------------------------------------------------------------------
def port_streams(records):
    """Split the records of one pass into the expected beats of each port."""
    stats, classes, requests, events = [], [], [], []
    for record in records:
        channel = record.channel
        stats.append((channel, STAT_ERL, record.erl & 0xFFFFFFFF))
        stats.append((channel, STAT_ERLE, record.erle & 0xFFFFFFFF))
        if record.transfer:
            stats.append((channel, STAT_XFER_COUNT, 1))
            requests.append((channel, record.slot, record.tail))
            events.append((channel, STREAM_RIN, EV_TRANSFER))
        classes.append((channel, CLS_XFER, int(record.urgent), int(record.active)))
    return {"stat": stats, "cls": classes, "req": requests, "ev": events}
