# =============================================================================
# scheduler.py
# Slot allocation at quantum ends and frame boundaries
# =============================================================================

from collections import deque
from dataclasses import dataclass

from .memory import PARK, TRANSFER, WARM

IDLE, TRACKING, URGENT = 0, 1, 2
SOURCE_XFER, SOURCE_DTD, SOURCE_TONE = 0, 1, 2
OVERDUE_LEVELS = 3


@dataclass
class ChannelEntry:
    enable: bool = False
    bypass: bool = False
    inhibit: bool = False
    group: int = 0
    tail: int = 0
    sticky: bool = False
    erle_urgent: bool = False
    tone_off: bool = False
    act_cur: bool = False
    act_prev: bool = False
    hold: bool = False
    slot: int = 0
    grant_group: int = 0
    age: int = 0
    held_full: bool = False
    win: bool = False


@dataclass
class BoundaryResult:
    copies: list
    grants: list
    releases: list


class SlotScheduler:
    def __init__(self, num_channels, num_slots, num_groups=8):
        self.num_channels = num_channels
        self.num_slots = num_slots
        self.num_groups = num_groups
        self.table = [ChannelEntry() for _ in range(num_channels)]
        self.owner = [None] * num_slots
        self.free = deque(range(num_slots))
        self.pending_reset = [False] * num_slots
        self.reserve = [0] * num_groups
        self.pointer = 0

    # -------------------------------------------------------------------------
    # Table updates
    # -------------------------------------------------------------------------
    def apply(self, channel, enable, bypass, inhibit, group, tail, new_call,
              tail_change):
        """One apply beat; returns the slot whose BG-valid bit is cleared."""
        entry = self.table[channel]
        entry.enable, entry.bypass, entry.inhibit = enable, bypass, inhibit
        entry.group, entry.tail = group, tail
        if new_call:
            entry.sticky = True
            entry.act_cur = True
            entry.erle_urgent = False
            entry.tone_off = False
            entry.held_full = False
        if entry.hold and (new_call or tail_change):
            self.pending_reset[entry.slot] = True
            return entry.slot
        return None

    def class_update(self, channel, source, urgent, active):
        entry = self.table[channel]
        if source == SOURCE_XFER:
            entry.erle_urgent = bool(urgent)
            if active:
                entry.act_cur = True
        elif source == SOURCE_DTD:
            if urgent:
                entry.sticky = True
                entry.held_full = False
        elif source == SOURCE_TONE:
            entry.tone_off = not active

    # -------------------------------------------------------------------------
    # Classes and ranks
    # -------------------------------------------------------------------------
    def requesting(self, entry, quantum_pass=False):
        if not entry.enable or entry.bypass or entry.inhibit or entry.tone_off:
            return False
        return entry.act_cur or (entry.act_prev and not quantum_pass)

    def channel_class(self, channel, quantum_pass=False):
        entry = self.table[channel]
        if not self.requesting(entry, quantum_pass):
            return IDLE
        return URGENT if entry.sticky or entry.erle_urgent else TRACKING

    def level(self, channel):
        entry = self.table[channel]
        urgent = entry.sticky or entry.erle_urgent
        if entry.hold:
            return 4 if urgent else 9
        return (3 if urgent else 8) - entry.age

    def _select(self, candidates, quota, general, caps_on, cap, exempt):
        ordered = sorted(candidates, key=lambda c: (
            self.level(c), (c - self.pointer) % self.num_channels))
        picks = [0] * self.num_groups
        winners = set()
        for group in range(self.num_groups):
            members = [c for c in ordered if self.table[c].group == group]
            for channel in members[:quota[group]]:
                winners.add(channel)
                picks[group] += 1
        general_picks = []
        for channel in ordered:
            if len(general_picks) >= general:
                break
            if channel in winners:
                continue
            group = self.table[channel].group
            if (not caps_on or (exempt and self.level(channel) < OVERDUE_LEVELS)
                    or picks[group] < cap[group]):
                winners.add(channel)
                picks[group] += 1
                general_picks.append(channel)
        return winners, general_picks

    # -------------------------------------------------------------------------
    # BOUNDARY
    # -------------------------------------------------------------------------
    def boundary(self, quantum_end, transfers):
        """transfers are (channel, slot, tail) requests of this BOUNDARY."""
        result = BoundaryResult([(TRANSFER, c, s, t) for c, s, t in transfers], [], [])
        if quantum_end:
            self._quantum_end(result)
        self._frame_boundary(result, quantum_end)
        self._check()
        return result

    def _release(self, channel, result):
        entry = self.table[channel]
        entry.hold = False
        self.owner[entry.slot] = None
        self.free.append(entry.slot)
        result.releases.append((channel, entry.slot))
        result.copies.append((PARK, channel, entry.slot, entry.tail))

    def _grant(self, channel, result):
        entry = self.table[channel]
        slot = self.free.popleft()
        entry.hold, entry.slot, entry.grant_group = True, slot, entry.group
        self.owner[slot] = channel
        self.pending_reset[slot] = True
        result.grants.append((channel, slot))
        result.copies.append((WARM, channel, slot, entry.tail))

    def _quantum_end(self, result):
        for entry in self.table:
            if entry.hold and entry.held_full:
                entry.sticky = False
        requesters = [c for c, e in enumerate(self.table) if self.requesting(e, True)]
        demand = [0] * self.num_groups
        for channel in requesters:
            demand[self.table[channel].group] += 1
        quota = [min(self.reserve[g], demand[g]) for g in range(self.num_groups)]
        general = self.num_slots - sum(quota)
        urgent_waiting = any(not self.table[c].hold and self.channel_class(c, True) == URGENT
                             for c in requesters)
        caps_on = urgent_waiting and sum(demand) > self.num_slots
        cap = [max(quota[g], demand[g] - self.reserve[g]) for g in range(self.num_groups)]
        winners, general_picks = self._select(requesters, quota, general, caps_on, cap, True)

        requesting = set(requesters)
        for channel, entry in enumerate(self.table):
            won = channel in winners
            if entry.hold and not won:
                self._release(channel, result)
            elif entry.hold:
                entry.grant_group = entry.group
            elif won:
                entry.win = True
            entry.age = min(entry.age + 1, 3) if channel in requesting and not won else 0
            entry.held_full = won
            entry.act_prev, entry.act_cur = entry.act_cur, False
        for channel, entry in enumerate(self.table):
            if entry.win:
                entry.win = False
                self._grant(channel, result)

        if general > 0 and len(general_picks) == general:
            self.pointer = (general_picks[-1] + 1) % self.num_channels
        else:
            self.pointer = (self.pointer + 1) % self.num_channels

    def _frame_boundary(self, result, quantum_end):
        demand = [0] * self.num_groups
        waiting = [0] * self.num_groups
        candidates = []
        for channel, entry in enumerate(self.table):
            requests = self.requesting(entry)
            if entry.hold and not requests:
                self._release(channel, result)
            if requests:
                demand[entry.group] += 1
                if not entry.hold:
                    waiting[entry.group] += 1
                    candidates.append(channel)
        held = [0] * self.num_groups
        for entry in self.table:
            if entry.hold:
                held[entry.grant_group] += 1
        owed = [min(max(0, min(self.reserve[g], demand[g]) - held[g]), waiting[g])
                for g in range(self.num_groups)]
        free = len(self.free)
        if free >= sum(owed):
            winners, _ = self._select(candidates, owed, free - sum(owed), False,
                                      [0] * self.num_groups, False)
        else:
            winners, _ = self._select(candidates, [0] * self.num_groups, free, True,
                                      owed, False)
        for channel in sorted(winners):
            entry = self.table[channel]
            self._grant(channel, result)
            entry.held_full = quantum_end
            entry.age = 0

    # -------------------------------------------------------------------------
    # Slot stream and checks
    # -------------------------------------------------------------------------
    def slot_stream(self, frame_lost=False):
        """(slot, channel, reset) for every occupied slot, in slot order."""
        entries = []
        for slot, channel in enumerate(self.owner):
            if channel is not None:
                entries.append((slot, channel, self.pending_reset[slot] or frame_lost))
            self.pending_reset[slot] = False
        return entries

    def _check(self):
        holders = {}
        for channel, entry in enumerate(self.table):
            if entry.hold:
                assert entry.slot not in holders, f"slot {entry.slot} held twice"
                assert self.owner[entry.slot] == channel
                holders[entry.slot] = channel
        assert len(holders) + len(self.free) == self.num_slots
        assert not set(holders) & set(self.free)
