# =============================================================================
# xfer.py
# Frame-level model of the transfer control
# =============================================================================

from dataclasses import dataclass, field

STAT_ERL, STAT_ERLE, STAT_XFER_COUNT = 1, 2, 4
CLS_XFER = 0
EV_TRANSFER = 6
STREAM_RIN = 0

FRAME_MOD = 64
DB_PER_OCTAVE = 1541
LOG_TABLE = (3, 9, 14, 17, 20, 21, 22, 22, 21, 20, 18, 16, 13, 10, 6, 2)

# Reset values of the transfer fields
DEFAULT_CFG = {
    "enable": 0, "inhibit": 0, "tail": 1, "theta": 224, "gamma": 32,
    "msel": 1, "d": 3, "hang": 128, "erle": 8,
}


def log2_fixed(value):
    """256 log2(value) by leading one, eight fraction bits and the table."""
    value = max(value, 1)
    exponent = value.bit_length() - 1
    if exponent <= 15:
        mantissa = value << (15 - exponent)
    else:
        mantissa = value >> (exponent - 15)
    fraction = (mantissa >> 7) & 255
    return 256 * exponent + fraction + LOG_TABLE[fraction >> 4]


def sat16(value):
    return max(-32768, min(32767, value))


def level_db(numerator, denominator):
    """20 log10(numerator / denominator) in Q8.8."""
    diff = log2_fixed(numerator) - log2_fixed(denominator)
    return sat16((DB_PER_OCTAVE * diff + 128) >> 8)


@dataclass
class Channel:
    cfg: dict = field(default_factory=dict)
    tail_change: int = 0
    new_call: int = 0
    fx: int = 0
    fz: int = 0
    fef: int = 0
    feb: int = 0
    hold: int = 0
    slot: int = 0
    changed: int = 0
    lx: int = 0
    lz: int = 0
    lef: int = 0
    leb: int = 0
    spoiled: int = 1
    first: int = 0
    msel_run: int = 0
    count: int = 0
    hang: int = 0


@dataclass
class Record:
    channel: int
    slot: int
    tail: int
    xfer: int
    urgent: int
    active: int
    erl: int
    erle: int


class XferModel:
    def __init__(self, num_channels):
        self.num_channels = num_channels
        self.init()

    def init(self):
        self.frame = 0
        self.channels = [Channel(cfg={k: 0 for k in DEFAULT_CFG})
                         for _ in range(self.num_channels)]

    # -------------------------------------------------------------------------
    # Inputs between boundaries
    # -------------------------------------------------------------------------
    def apply(self, channel, cfg, new_call=0, tail_change=0):
        entry = self.channels[channel]
        entry.cfg = dict(cfg)
        entry.tail_change = tail_change
        if new_call:
            entry.new_call = 1

    def strobe_xz(self, channel, x_level, z_level):
        self.channels[channel].fx = x_level
        self.channels[channel].fz = z_level

    def strobe_ef(self, channel, level):
        self.channels[channel].fef = level

    def strobe_eb(self, channel, level):
        self.channels[channel].feb = level

    def grant(self, channel, slot):
        entry = self.channels[channel]
        entry.hold, entry.slot, entry.changed = 1, slot, 1

    def release(self, channel, slot):
        entry = self.channels[channel]
        entry.hold, entry.slot, entry.changed = 0, slot, 1

    # -------------------------------------------------------------------------
    # Evaluation pass
    # -------------------------------------------------------------------------
    def boundary(self, frame_lost=0):
        records = []
        for c, entry in enumerate(self.channels):
            record = self._evaluate(c, entry, frame_lost)
            if record is not None:
                records.append(record)
        self.frame = (self.frame + 1) % FRAME_MOD
        return records

    def _evaluate(self, c, s, lost):
        cfg = s.cfg
        msel = cfg["msel"]
        end = (self.frame + c) % (8 << msel) == 0
        if s.new_call:
            s.lx = s.lz = s.lef = s.leb = 0
            s.hang = 0
        lx, lz = s.lx + s.fx, s.lz + s.fz
        lef, leb = s.lef + s.fef, s.leb + s.feb
        bad = (s.spoiled or s.new_call or s.tail_change or lost
               or not cfg["enable"] or cfg["inhibit"] or msel != s.msel_run
               or not s.hold or (s.changed and not s.first))
        c1 = 256 * leb < cfg["theta"] * lef
        c2 = 256 * leb < cfg["gamma"] * lz
        c3raw = lz < lx
        qualify = not bad and c1 and c2 and c3raw and s.hang == 0
        hang_down = max(s.hang - 1, 0)
        record = None
        if end:
            xfer = qualify and s.count + 1 >= cfg["d"]
            s.count = s.count + 1 if (qualify and not xfer) else 0
            s.hang = cfg["hang"] if (cfg["enable"] and not c3raw) else hang_down
            if cfg["enable"]:
                active = lx >= (1 << (12 + msel))
                record = Record(
                    channel=c, slot=s.slot, tail=cfg["tail"], xfer=int(xfer),
                    urgent=int(active and lz < cfg["erle"] * lef),
                    active=int(active),
                    erl=level_db(lx, lz), erle=level_db(lz, lef))
            s.lx = s.lz = s.lef = s.leb = 0
            s.spoiled, s.first = 0, 1
        else:
            s.hang = hang_down
            s.lx, s.lz, s.lef, s.leb = lx, lz, lef, leb
            s.spoiled, s.first = int(bool(bad)), 0
        s.msel_run = msel
        s.fx = s.fz = s.fef = s.feb = 0
        s.new_call = 0
        s.changed = 0
        return record


def port_streams(records):
    """Split boundary records into the expected beats of each output port."""
    stats, classes, requests, events = [], [], [], []
    for r in records:
        stats.append((r.channel, STAT_ERL, r.erl & 0xFFFFFFFF))
        stats.append((r.channel, STAT_ERLE, r.erle & 0xFFFFFFFF))
        if r.xfer:
            stats.append((r.channel, STAT_XFER_COUNT, 1))
            requests.append((r.channel, r.slot, r.tail))
            events.append((r.channel, STREAM_RIN, EV_TRANSFER))
        classes.append((r.channel, CLS_XFER, r.urgent, r.active))
    return {"stat": stats, "cls": classes, "req": requests, "ev": events}
