# =============================================================================
# system.py
# Frame-level adaptation model of a block of channels
# =============================================================================

from dataclasses import dataclass, field, replace

import numpy as np

from .. import ecc
from ..stored import ENGINE_BG, ENGINE_FG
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

        # Stored errors of the memories, attached by the block model
        self.ecc = None
        self.power_sweep = set()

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

    # -------------------------------------------------------------------------
    # Reads through the decoder
    # -------------------------------------------------------------------------
    def _read_words(self, memory, index, values, words):
        """Coefficients of a region as a reader sees words 0 to words - 1,
        all valid, and whether any of them was uncorrectable."""
        errors = self.ecc.region(memory, index, words)
        if not errors:
            return values, False
        values = np.array(values, copy=True)
        lost = False
        for word, _ in errors:
            read = self.ecc.read(memory, index, word)
            span = slice(16 * word, 16 * word + 16)
            values[span] = ecc.apply(memory, [int(v) for v in values[span]], read)
            lost |= read.outcome == ecc.UNCORRECTABLE
        return values, lost

    def _read_history(self, channel, window, taps, reader):
        """The window x(8p - L) to x(8p + 7) as one engine reads lags 0 to
        L / 8, and whether any word was uncorrectable."""
        lags = min(taps // FRAME_SAMPLES + 1, self.history_frames[channel])
        errors = self.ecc.region(ecc.HISTORY, channel, lags)
        if not errors:
            return window, False
        window = np.array(window, copy=True)
        lost = False
        for lag, _ in errors:
            read = self.ecc.read(ecc.HISTORY, channel, lag, reader)
            span = slice(taps - FRAME_SAMPLES * lag, taps - FRAME_SAMPLES * lag + FRAME_SAMPLES)
            window[span] = ecc.apply(ecc.HISTORY, [int(v) for v in window[span]], read)
            lost |= read.outcome == ecc.UNCORRECTABLE
        return window, lost

    def foreground_replica(self, channel):
        if not self.memory.fg_valid[channel]:
            return [0] * FRAME_SAMPLES
        taps = self.active[channel].tail * 64
        coefficients = self.memory.foreground[channel]
        window = self.history[channel, -(taps + FRAME_SAMPLES):]
        if self.ecc is not None:
            coefficients, _ = self._read_words(ecc.FOREGROUND, channel, coefficients, taps // 16)
            window, _ = self._read_history(channel, window, taps, ENGINE_FG)
        return replica(coefficients, window, taps)

    def process_background(self, send_in, frame_lost, output):
        for slot, occupied, channel, reset, warm, _ in self.sched.stream_entries(frame_lost):
            if not occupied:
                continue
            config = self.active[channel]
            taps = config.tail * 64
            words = taps // 16
            memory = self.memory
            window = self.history[channel, -(taps + FRAME_SAMPLES):]

            # A slot that read an uncorrectable history word in its last
            # frame recomputes its input power in this one.
            power_sweep = slot in self.power_sweep
            self.power_sweep.discard(slot)
            lost = False
            if self.ecc is not None:
                window, lost = self._read_history(channel, window, taps, ENGINE_BG)
                if lost:
                    self.power_sweep.add(slot)

            # Sweep 0 reads the park region of a warm slot, else the slot
            if warm:
                park = None
                if self.ecc is not None and memory.park_valid[channel]:
                    park, park_lost = self._read_words(ecc.PARK, channel, memory.park[channel],
                                                       words)
                    lost |= park_lost
                memory.warm_load(channel, slot, config.tail, park)
            elif self.ecc is not None and memory.bg_valid[slot]:
                valid = min(words, 4 * memory.bg_tail[slot])
                model, model_lost = self._read_words(ecc.BACKGROUND, slot,
                                                     memory.background[slot], valid)
                memory.background[slot] = model
                lost |= model_lost

            result = run_slot(self.slots[slot], memory.background[slot], window,
                              send_in.get(channel, [0] * FRAME_SAMPLES),
                              AdaptConfig(mu=config.mu, proportion=config.proportion,
                                          floor=config.floor, tail=config.tail,
                                          ipnlms=config.ipnlms and self.ipnlms_en),
                              reset, power_sweep=power_sweep)
            if reset:
                memory.set_slot(slot, config.tail)
            memory.park_write(channel, slot, config.tail)
            if self.ecc is not None:
                self.ecc.write_region(ecc.BACKGROUND, slot, words)
                self.ecc.write_region(ecc.PARK, channel, words)
            self.xfer.levels(channel, eb=result.level, error=lost)
            output.slots.append((slot, channel, reset, result.errors))

    def boundary(self, frame_lost, output):
        if self.ecc is not None:
            self.ecc.apply_boundary_upsets()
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
            source = None
            if kind == TRANSFER and self.ecc is not None and self.memory.bg_valid[slot]:
                valid = min(4 * tail, 4 * self.memory.bg_tail[slot])
                source, _ = self._read_words(ecc.BACKGROUND, slot,
                                             self.memory.background[slot], valid)
            self.memory.copy(kind, channel, slot, tail, source)
            if kind == TRANSFER:
                self.transfer_count[channel] += 1
                if self.ecc is not None:
                    self.ecc.write_region(ecc.FOREGROUND, channel, 4 * tail)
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

        if self.ecc is not None:
            self.ecc.open_process()
        for channel, z in send_in.items():
            y = self.foreground_replica(channel)
            e = [sat16(a - b) for a, b in zip(z, y)]
            self.xfer.levels(channel, ef=sum(abs(v) for v in e))
            output.send_out[channel] = e

        self.process_background(send_in, frame_lost, output)
        if self.ecc is not None:
            self.ecc.close_process()
        if boundary:
            self.boundary(frame_lost, output)
        return output


__all__ = ["AdaptSystem", "ChannelConfig", "FrameOutput"]
