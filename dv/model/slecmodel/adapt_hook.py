# =============================================================================
# adapt_hook.py
# Block model with the adaptation units attached
# =============================================================================

from . import ecc
from . import regmap as rm
from .adapt import CLS_DTD, CLS_TONE, AdaptSystem, ChannelConfig
from .adapt.scheduler import STAT_SLOT_TIME
from .block import UNIT_STATE_MASK, SlecModel
from .codec import FRAME_SAMPLES

COUNT32 = 0xFFFFFFFF
STATE_HOLD = 1 << 2
STATE_SLOT_MASK = 0xFF00
LEVEL_MASK = 0xFFFF


class AdaptiveSlecModel(SlecModel):
    """The cancel-path model with the background engine, transfer control,
    slot scheduler and copy engine running in every taken period."""

    def __init__(self, **options):
        super().__init__(**options)
        self.adapt = AdaptSystem(num_channels=self.num_channels, num_taps=self.num_taps,
                                 num_slots=self.num_slots, num_groups=self.num_groups,
                                 quantum=self.quantum,
                                 ipnlms_en=bool(options.get("ipnlms_en", 1)))
        self.outputs = []
        self.periods = []
        self.xfer_counts = [0] * self.num_channels
        self.slot_time = [0] * self.num_channels
        self.last_record = [None] * self.num_channels
        self.errors = {}
        self.boundary_pending = None
        self.state_mask = (rm.STATE_FG_VALID | rm.STATE_PARK_VALID | STATE_HOLD
                           | UNIT_STATE_MASK)
        self.lagging_state = rm.STATE_FG_VALID | rm.STATE_PARK_VALID
        self.changes_before = self._flag_changes()
        self.adapt.ecc = self.ecc
        self.ecc_exact = True

    # -------------------------------------------------------------------------
    # Period
    # -------------------------------------------------------------------------
    def _take(self, period):
        # A kept lost period needs seq_frame_lost, which these tests never raise.
        if self.lost_kept is not None or self.lost_silent:
            raise AssertionError("lost periods are not modelled with adaptation")
        super()._take(period)

    def _process(self, period):
        output = self._adapt_period(period)
        self.errors = output.send_out
        super()._process(period)
        for _, channel, _, errors in output.slots:
            self.detector.background_level(channel, sum(abs(int(e)) for e in errors))
        if self.timed:
            self.boundary_pending = output
        else:
            self._finish_boundary(output)

    def boundary_start(self):
        """First cycle of BOUNDARY, where the first BOUNDARY of a quantum
        reads QUANTUM."""
        output = self.boundary_pending
        if output is None:
            raise AssertionError("BOUNDARY with no processed period")
        self.boundary_pending = None
        self.adapt.quantum = self.quantum
        self.adapt.boundary(False, output)
        self._finish_boundary(output)

    def _finish_boundary(self, output):
        for channel, kind, value in output.stats:
            if kind == STAT_SLOT_TIME:
                self.slot_time[channel] = min(self.slot_time[channel] + value, COUNT32)
        for record in output.records:
            self.last_record[record.channel] = record

        # Transfers of BOUNDARY follow the PROCESS events of the detector
        for channel in output.transfers:
            self.xfer_counts[channel] = min(self.xfer_counts[channel] + 1, COUNT32)
            self._event(rm.STREAM_RIN, rm.EV_TRANSFER, channel)

    def _cancel(self, channel, send_in):
        return self.errors[channel]

    def _flag_changes(self):
        memory = self.adapt.memory
        return list(memory.fg_changes), list(memory.park_changes)

    def _adapt_period(self, period):
        self.changes_before = self._flag_changes()
        adapt = self.adapt
        adapt.quantum = self.quantum
        adapt.sched.reserve = list(period.reserve[:self.num_groups])

        frames = {}
        silence = [0] * FRAME_SAMPLES
        for channel in range(self.num_channels):
            registers = self.shadow[channel]
            tags = period.tags[channel]
            adapt.shadow[channel] = ChannelConfig.from_registers(
                registers[rm.CH_CTRL], registers[rm.CH_ADAPT], registers[rm.CH_XFER],
                registers[rm.CH_TIME], enable=tags.enable, group=tags.group,
                detect=registers[rm.CH_DETECT])
            adapt.new_call_pending[channel] = tags.new_call
            if tags.enable:
                x = period.frames[rm.STREAM_RIN].get(channel)
                z = period.frames[rm.STREAM_SIN].get(channel)
                frames[channel] = (x[1] if x else silence, z[1] if z else silence)

        # Class updates of the COMMIT chain reach slec_sched before BOUNDARY
        updates = [(channel, CLS_TONE, urgent, active)
                   for channel, urgent, active in self.tone_classes]
        updates += [(channel, CLS_DTD, True, True) for channel in self.detector_classes]
        flags = {channel: (beat.tone_disabled, beat.near_end, beat.path_change)
                 for channel, beat in self.beats.items()}
        output = adapt.period(frames, class_updates=updates, flags=flags,
                              boundary=not self.timed)
        enabled = sum(1 for tags in period.tags if tags.enable)
        self.outputs.append(output)
        self.periods.append((period.index, enabled, len(output.slots)))
        return output

    # -------------------------------------------------------------------------
    # Registers
    # -------------------------------------------------------------------------
    def write(self, addr, data, strb=0xF, cycle=None):
        error = super().write(addr, data, strb, cycle=cycle)
        is_command = (addr >= rm.CH_CFG_BASE and addr < rm.CH_STAT_BASE
                      and addr % rm.CH_STRIDE == rm.CH_CMD)
        if not error and is_command and data & rm.CMD_CLR_STATS:
            channel = (addr - rm.CH_CFG_BASE) // rm.CH_STRIDE
            self.xfer_counts[channel] = 0
            self.slot_time[channel] = 0
        return error

    def _read_stats(self, addr):
        value, mask, error = super()._read_stats(addr)
        channel = (addr - rm.CH_STAT_BASE) // rm.CH_STRIDE
        offset = addr % rm.CH_STRIDE
        if error or channel >= self.num_channels:
            return value, mask, error
        record = self.last_record[channel]

        if offset == rm.ST_XFER_COUNT:
            return self.xfer_counts[channel], COUNT32, False
        if offset == rm.ST_SLOT_TIME:
            return self.slot_time[channel], COUNT32, False
        if offset == rm.ST_STATE:
            entry = self.adapt.sched.entries[channel]
            memory = self.adapt.memory
            value = rm.STATE_FG_VALID if memory.fg_valid[channel] else 0
            value |= rm.STATE_PARK_VALID if memory.park_valid[channel] else 0
            value |= self.unit_state[channel]
            mask = self.state_mask

            # A flag changed in this period is left out, because the memory scan can
            # report it after the period ends.
            fg_before, park_before = self.changes_before
            if memory.fg_changes[channel] != fg_before[channel]:
                mask &= ~(self.lagging_state & rm.STATE_FG_VALID)
            if memory.park_changes[channel] != park_before[channel]:
                mask &= ~(self.lagging_state & rm.STATE_PARK_VALID)
            if entry.hold:
                value |= STATE_HOLD | (entry.slot << 8)
                mask |= STATE_SLOT_MASK
            return value, mask, False
        # The level fields are 16 bits wide and the bits above them are
        # not specified
        if offset in (rm.ST_ERL, rm.ST_ERLE) and record is not None:
            level = record.erl if offset == rm.ST_ERL else record.erle
            return level & LEVEL_MASK, LEVEL_MASK, False
        return value, mask, error

    # -------------------------------------------------------------------------
    # Error correction
    # -------------------------------------------------------------------------
    def _history_fill(self, channel):
        return self.adapt.history_frames[channel]

    def _word_valid(self, memory, index, word):
        flags = self.adapt.memory
        if memory == ecc.FOREGROUND:
            return flags.fg_valid[index] and word < 4 * self.active_tail[index]
        if memory == ecc.PARK:
            return flags.park_valid[index] and word < 4 * self.active_tail[index]
        if memory == ecc.BACKGROUND:
            return flags.bg_valid[index] and word < 4 * flags.bg_tail[index]
        return super()._word_valid(memory, index, word)

    def _region(self, memory):
        regions = self.adapt.memory
        return {ecc.FOREGROUND: regions.foreground, ecc.PARK: regions.park,
                ecc.BACKGROUND: regions.background}[memory]

    def _scrub_write(self, memory, index, word, delta):
        self.ecc.write(memory, index, word)
        if delta:
            region = self._region(memory)[index]
            span = slice(16 * word, 16 * word + 16)
            corrected = ecc.Effect(ecc.CORRECTED, 0, 0, delta)
            region[span] = ecc.apply(memory, [int(v) for v in region[span]], corrected)

    def _readback_element(self, kind, index, element, log):
        if kind == rm.RB_HIST:
            return super()._readback_element(kind, index, element, log)
        memory = {rm.RB_FG: ecc.FOREGROUND, rm.RB_PARK: ecc.PARK,
                  rm.RB_BG: ecc.BACKGROUND}[kind]
        word, position = divmod(element, 16)
        if not self._word_valid(memory, index, word):
            return 0, COUNT32, None
        region = self._region(memory)[index]
        read = self._ecc_read(memory, index, word, log)
        values = ecc.apply(memory, [int(v) for v in region[16 * word:16 * word + 16]], read)
        return values[position], COUNT32, read


__all__ = ["AdaptiveSlecModel"]
