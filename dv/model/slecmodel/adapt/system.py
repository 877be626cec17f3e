# =============================================================================
# system.py
# Frame-level adaptation model of a block of channels
# =============================================================================

from dataclasses import dataclass, field, replace

import numpy as np

from .background import AdaptConfig, SlotState, run_slot
from .fixed import replica, sat16
from .memory import TRANSFER, ModelMemory
from .scheduler import CLS_XFER, SlotScheduler
from .transfer import TransferConfig, TransferControl

FRAME_SAMPLES = 8


@dataclass
class ChannelConfig:
    enable: bool = False
    bypass: bool = False
    inhibit: bool = False
    ipnlms: bool = False
    group: int = 0
    tail: int = 16
    mu: int = 128
    proportion: int = 0
    floor: int = 16
    theta: int = 224
    gamma: int = 32
    msel: int = 1
    qualify_count: int = 3
    hangover: int = 128
    erle_threshold: int = 8
    near_gate: bool = False
    path_hang: bool = False

    @classmethod
    def from_registers(cls, ctrl, adapt, xfer, timing, enable=None, group=None, detect=0):
        proportion = (adapt >> 8) & 0xF
        return cls(
            enable=bool(ctrl & 1) if enable is None else enable,
            bypass=bool(ctrl >> 3 & 1),
            inhibit=bool(ctrl >> 10 & 1),
            ipnlms=bool(ctrl >> 9 & 1),
            group=(ctrl >> 12) & 7 if group is None else group,
            tail=(ctrl >> 16) & 0x1F,
            mu=adapt & 0xFF,
            proportion=proportion - 16 if proportion & 8 else proportion,
            floor=(adapt >> 16) & 0xFFFF,
            theta=xfer & 0xFF,
            gamma=(xfer >> 8) & 0xFF,
            msel=(xfer >> 16) & 3,
            qualify_count=(xfer >> 20) & 0xF,
            hangover=timing & 0x3FF,
            erle_threshold=(timing >> 16) & 0xFF,
            near_gate=bool(detect >> 24 & 1), path_hang=bool(detect >> 25 & 1))


@dataclass
class FrameOutput:
    send_out: dict = field(default_factory=dict)
    transfers: list = field(default_factory=list)
    records: list = field(default_factory=list)
    grants: list = field(default_factory=list)
    releases: list = field(default_factory=list)
    copies: list = field(default_factory=list)
    stats: list = field(default_factory=list)
    slots: list = field(default_factory=list)
    quantum_end: bool = False


class AdaptSystem:
    """Channels with their foregrounds, the slots and the BOUNDARY work.

    Each call of period() is one COMMIT, PROCESS and BOUNDARY. x and z are the
    filtered receive-in and send-in samples after the ingress.
    """

    def __init__(self, num_channels=8, num_taps=1024, num_slots=None,
                 num_groups=8, quantum=256, ipnlms_en=True):
        self.num_channels = num_channels
        self.num_taps = num_taps
        self.num_slots = num_slots if num_slots is not None else num_channels // 2
        self.quantum = quantum
        self.quantum_length = quantum
        self.quantum_frames = 0
        self.ipnlms_en = ipnlms_en
        self.memory = ModelMemory(num_channels, num_taps, self.num_slots)
        self.xfer = TransferControl(num_channels)
        self.sched = SlotScheduler(num_channels, self.num_slots, num_groups)
        self.slots = [SlotState() for _ in range(self.num_slots)]
        self.history = np.zeros((num_channels, num_taps + FRAME_SAMPLES), dtype=np.int64)
        self.history_frames = [0] * num_channels

        reset = ChannelConfig(tail=num_taps // 64)
        self.shadow = [replace(reset) for _ in range(num_channels)]
        self.active = [replace(reset) for _ in range(num_channels)]
        self.new_call_pending = [False] * num_channels
        self.boundaries = 0
        self.transfer_count = [0] * num_channels

    # -------------------------------------------------------------------------
    # Configuration
    # -------------------------------------------------------------------------
    def configure(self, channel, **changes):
        """Shadow write; takes effect in the next period() of the channel."""
        enabling = changes.get("enable") and not self.shadow[channel].enable
        self.shadow[channel] = replace(self.shadow[channel], **changes)
        if enabling:
            self.new_call_pending[channel] = True

    def new_call(self, channel):
        self.new_call_pending[channel] = True

    def _apply(self, channel):
        config = replace(self.shadow[channel])
        new_call = config.enable and self.new_call_pending[channel]
        self.new_call_pending[channel] = False
        tail_change = config.tail != self.active[channel].tail
        self.active[channel] = config
        self.apply_beat(channel, config, new_call, tail_change)

    def apply_beat(self, channel, config, new_call, tail_change):
        self.active[channel] = config
        path_reset = self.sched.entries[channel].path_reset
        if new_call or tail_change:
            self.memory.reset_channel(channel)
            self.history[channel] = 0
            self.history_frames[channel] = 0
        elif path_reset:
            # Cleared also after the channel has lost its slot, so that a
            # later grant does not warm-load the model of the old path.
            self.memory.clear_park(channel)

        self.xfer.apply(channel, TransferConfig(
            enable=config.enable, inhibit=config.inhibit, tail=config.tail,
            theta=config.theta, gamma=config.gamma, msel=config.msel,
            qualify_count=config.qualify_count, hangover=config.hangover,
            erle_threshold=config.erle_threshold, near_gate=config.near_gate,
            path_hang=config.path_hang,
            tail_change=tail_change),
            new_call)
        cleared = self.sched.apply(channel, config.enable, config.bypass,
                                   config.inhibit, config.group, config.tail,
                                   new_call, tail_change)
        if cleared is not None:
            self.memory.clear_slot(cleared)

    # -------------------------------------------------------------------------
    # Period steps
    # -------------------------------------------------------------------------
    def commit(self, channel, x):
        row = self.history[channel]
        row[:-FRAME_SAMPLES] = row[FRAME_SAMPLES:]
        row[-FRAME_SAMPLES:] = x
        self.history_frames[channel] = min(self.history_frames[channel] + 1,
                                           len(row) // FRAME_SAMPLES)

    def commit_disabled(self, channel):
        # Ingress writes a zero frame without counting it, so a slot that the
        # channel still holds sees the oldest counted frame drop out.
        row = self.history[channel]
        row[:-FRAME_SAMPLES] = row[FRAME_SAMPLES:]
        row[-FRAME_SAMPLES:] = 0
        row[:len(row) - self.history_frames[channel] * FRAME_SAMPLES] = 0

    def foreground_replica(self, channel):
        if not self.memory.fg_valid[channel]:
            return [0] * FRAME_SAMPLES
        taps = self.active[channel].tail * 64
        window = self.history[channel, -(taps + FRAME_SAMPLES):]
        return replica(self.memory.foreground[channel], window, taps)

    def process_background(self, send_in, frame_lost, output):
        for slot, occupied, channel, reset, warm, _ in self.sched.stream_entries(frame_lost):
            if not occupied:
                continue
            config = self.active[channel]
            taps = config.tail * 64
            if warm:
                self.memory.warm_load(channel, slot, config.tail)
            window = self.history[channel, -(taps + FRAME_SAMPLES):]
            result = run_slot(self.slots[slot], self.memory.background[slot], window,
                              send_in.get(channel, [0] * FRAME_SAMPLES),
                              AdaptConfig(mu=config.mu, proportion=config.proportion,
                                          floor=config.floor, tail=config.tail,
                                          ipnlms=config.ipnlms and self.ipnlms_en),
                              reset)
            if reset:
                self.memory.set_slot(slot)
            self.memory.park_write(channel, slot, config.tail)
            self.xfer.levels(channel, eb=result.level)
            output.slots.append((slot, channel, reset, result.errors))

    def boundary(self, frame_lost, output):
        # QUANTUM is sampled at the first BOUNDARY of a quantum only, so a
        # write in mid-quantum leaves the running quantum at its length.
        if self.quantum_frames == 0:
            self.quantum_length = self.quantum
        self.quantum_frames += 1
        quantum_end = self.quantum_frames == self.quantum_length
        if quantum_end:
            self.quantum_frames = 0
        records = self.xfer.evaluate(frame_lost)
        requests = []
        for record in records:
            self.sched.class_update(record.channel, CLS_XFER, record.urgent,
                                    record.active)
            if record.transfer:
                requests.append((record.channel, record.slot, record.tail))
        result = self.sched.boundary(quantum_end, requests)
        for kind, channel, slot, tail in result.copies:
            self.memory.copy(kind, channel, slot, tail)
            if kind == TRANSFER:
                self.transfer_count[channel] += 1
        for channel, slot in result.releases:
            self.xfer.release(channel)
        for channel, slot in result.grants:
            self.xfer.grant(channel, slot)
        output.records = records
        output.transfers = [r.channel for r in records if r.transfer]
        output.grants, output.releases = result.grants, result.releases
        output.copies = result.copies
        output.stats = result.stats
        output.quantum_end = quantum_end
        self.boundaries += 1

    def period(self, frames, frame_lost=False, class_updates=(), flags=None, boundary=True):
        """frames maps an enabled channel to (x, z); missing frames are silence.
        class_updates are (channel, source, urgent, active) updates that reach
        slec_sched after the apply pass and before BOUNDARY. flags maps a
        channel to the (tone, near, path) flags of its frame-state beat, all
        clear when left out. With boundary clear the caller runs boundary()
        on the output later.

        Returns a FrameOutput whose send_out holds e for every enabled channel.
        """
        flags = flags or {}
        output = FrameOutput()
        for channel in range(self.num_channels):
            self._apply(channel)
        for update in class_updates:
            self.sched.class_update(*update)

        send_in = {}
        for channel in range(self.num_channels):
            if not self.active[channel].enable:
                self.commit_disabled(channel)
                continue
            x, z = frames.get(channel, ([0] * FRAME_SAMPLES, [0] * FRAME_SAMPLES))
            x = [int(v) for v in x]
            z = [int(v) for v in z]
            self.commit(channel, x)
            tone, near, path = flags.get(channel, (False, False, False))
            self.xfer.levels(channel, x=sum(abs(v) for v in x), z=sum(abs(v) for v in z),
                             tone=tone, near=near, path=path)
            send_in[channel] = z

        for channel, z in send_in.items():
            y = self.foreground_replica(channel)
            e = [sat16(a - b) for a, b in zip(z, y)]
            self.xfer.levels(channel, ef=sum(abs(v) for v in e))
            output.send_out[channel] = e

        self.process_background(send_in, frame_lost, output)
        if boundary:
            self.boundary(frame_lost, output)
        return output


__all__ = ["AdaptSystem", "ChannelConfig", "FrameOutput"]
