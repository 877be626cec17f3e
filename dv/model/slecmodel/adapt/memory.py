# =============================================================================
# memory.py
# Model memories, validity flags and the copy engine
# =============================================================================

import numpy as np

from .fixed import rnd16_array

# Copy command kinds
TRANSFER, CLEAR = 0, 1


class ModelMemory:
    """Foreground, park and background models with their validity flags.

    A region whose flag is clear is kept as zeros, which reads the same as
    the flag gating every read inside the channel's tail.
    """

    def __init__(self, num_channels, num_taps, num_slots):
        self.num_taps = num_taps
        self.foreground = np.zeros((num_channels, num_taps), dtype=np.int64)
        self.park = np.zeros((num_channels, num_taps), dtype=np.int64)
        self.background = np.zeros((num_slots, num_taps), dtype=np.int64)
        self.fg_valid = [False] * num_channels
        self.park_valid = [False] * num_channels
        self.bg_valid = [False] * num_slots

        # TAIL of the channel with which each slot's BG-valid was set
        self.bg_tail = [0] * num_slots
        self.copies = []

        # Changes of each channel flag, counted for the ST_STATE compare
        self.fg_changes = [0] * num_channels
        self.park_changes = [0] * num_channels

    def _set_fg_valid(self, channel, value):
        if self.fg_valid[channel] != value:
            self.fg_valid[channel] = value
            self.fg_changes[channel] += 1

    def _set_park_valid(self, channel, value):
        if self.park_valid[channel] != value:
            self.park_valid[channel] = value
            self.park_changes[channel] += 1

    def reset_channel(self, channel):
        self._set_fg_valid(channel, False)
        self._set_park_valid(channel, False)
        self.foreground[channel] = 0
        self.park[channel] = 0

    def clear_park(self, channel):
        self._set_park_valid(channel, False)
        self.park[channel] = 0

    def clear_slot(self, slot):
        self.bg_valid[slot] = False
        self.background[slot] = 0

    def set_slot(self, slot, tail_blocks=None):
        self.bg_valid[slot] = True
        if tail_blocks is not None:
            self.bg_tail[slot] = tail_blocks

    # -------------------------------------------------------------------------
    # Engine park path
    # -------------------------------------------------------------------------
    def warm_load(self, channel, slot, tail_blocks, park=None):
        """Sweep 0 of a warm slot reads the park region in place of the
        slot. park replaces the region as read, where a read differs from
        the stored model."""
        taps = tail_blocks * 64
        self.background[slot] = 0
        if self.park_valid[channel]:
            region = self.park[channel] if park is None else park
            self.background[slot, :taps] = region[:taps] << 8

    def park_write(self, channel, slot, tail_blocks):
        """Sweep 7 writes the slot's model, rounded, to the channel's park region."""
        taps = tail_blocks * 64
        self.park[channel, :taps] = rnd16_array(self.background[slot, :taps])
        self._set_park_valid(channel, True)

    # -------------------------------------------------------------------------
    # Copy engine
    # -------------------------------------------------------------------------
    def copy(self, kind, channel, slot, tail_blocks, source=None):
        """source replaces the background model as the transfer read it."""
        taps = tail_blocks * 64
        self.copies.append((kind, channel, slot, tail_blocks))
        if kind == TRANSFER:
            model = self.background[slot] if source is None else source
            self.foreground[channel, :taps] = rnd16_array(model[:taps])
            self._set_fg_valid(channel, True)
        elif kind == CLEAR:
            self.clear_slot(slot)
        else:
            raise ValueError(f"unknown copy kind {kind}")
