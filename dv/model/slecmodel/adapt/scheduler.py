# =============================================================================
# scheduler.py
# Slot allocation at quantum ends and frame boundaries
# =============================================================================

from collections import deque
from dataclasses import dataclass, field

from .memory import CLEAR, TRANSFER

IDLE, TRACKING, URGENT = 0, 1, 2
CLS_XFER, CLS_DTD, CLS_TONE = 0, 1, 2
STAT_STATE, STAT_SLOT_TIME = 0, 3
OVERDUE_LAST = 2
STAMP_MASK = 0xFFFF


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
    path_reset: bool = False
    win: bool = False
    stamp: int = 0
    rep_class: int = IDLE


@dataclass
class BoundaryResult:
    copies: list = field(default_factory=list)
    grants: list = field(default_factory=list)
    releases: list = field(default_factory=list)
    stats: list = field(default_factory=list)
    info: dict = field(default_factory=dict)


class SlotScheduler:
    def __init__(self, num_channels, num_slots, num_groups=8):
        self.num_channels = num_channels
        self.num_slots = num_slots
        self.num_groups = num_groups
        self.reset()

    def reset(self):
        self.entries = [ChannelEntry() for _ in range(self.num_channels)]
        self.owner = [None] * self.num_slots
        self.free = deque(range(self.num_slots))
        self.pending_reset = set()
        self.pending_warm = set()
        self.reserve = [0] * self.num_groups
        self.pointer = 0
        self.frame = 0

    # -------------------------------------------------------------------------
    # Table updates
    # -------------------------------------------------------------------------
    def apply(self, channel, enable, bypass, inhibit, group, tail, new_call,
              tail_change):
        """One apply beat; returns the slot whose BG-valid bit is cleared."""
        entry = self.entries[channel]
        entry.enable, entry.bypass, entry.inhibit = bool(enable), bool(bypass), bool(inhibit)
        entry.group, entry.tail = group, tail
        if new_call:
            entry.sticky = True
            entry.act_cur = True
            entry.erle_urgent = False
            entry.tone_off = False
            entry.held_full = False
        path_reset, entry.path_reset = entry.path_reset, False
        if entry.hold and (new_call or tail_change or path_reset):
            self.pending_reset.add(entry.slot)
            self.pending_warm.discard(entry.slot)
            return entry.slot
        return None

    def class_update(self, channel, source, urgent, active):
        entry = self.entries[channel]
        if source == CLS_XFER:
            entry.erle_urgent = bool(urgent)
            if active:
                entry.act_cur = True
        elif source == CLS_DTD:
            if urgent:
                entry.sticky = True
                entry.held_full = False
                entry.path_reset = True
        elif source == CLS_TONE:
            entry.tone_off = not active

    # -------------------------------------------------------------------------
    # Classes and ranks
    # -------------------------------------------------------------------------
    def view(self, entry, quantum_pass):
        """(requesting, sticky, class, level) as a pass sees the entry."""
        active = entry.act_cur or (entry.act_prev and not quantum_pass)
        sticky = entry.sticky and not (quantum_pass and entry.hold and entry.held_full)
        requesting = (entry.enable and not entry.bypass and not entry.inhibit
                      and not entry.tone_off and active)
        urgent = sticky or entry.erle_urgent
        waiting = not (entry.hold and entry.held_full)
        if not requesting:
            kind = IDLE
        else:
            kind = URGENT if urgent else TRACKING
        if urgent:
            level = 3 - entry.age if waiting else 4
        else:
            level = 8 - entry.age if waiting else 9
        return bool(requesting), bool(sticky), kind, level

    def channel_class(self, channel, quantum_pass=False):
        return self.view(self.entries[channel], quantum_pass)[2]

    def walk(self):
        return [(self.pointer + i) % self.num_channels for i in range(self.num_channels)]

    # -------------------------------------------------------------------------
    # Selection rule
    # -------------------------------------------------------------------------
    def select(self, candidates, levels, quota, caps_on, cap, exempt, general):
        """Winners, and the channel of the last general pick when G were made."""
        place = {c: i for i, c in enumerate(self.walk())}
        ranked = sorted(candidates, key=lambda c: (levels[c], place[c]))
        picks = [0] * self.num_groups
        winners = set()
        for channel in ranked:
            group = self.entries[channel].group
            if picks[group] < quota[group]:
                picks[group] += 1
                winners.add(channel)

        made = 0
        last = None
        for channel in ranked:
            if channel in winners or made >= general:
                continue
            group = self.entries[channel].group
            allowed = (not caps_on or (exempt and levels[channel] <= OVERDUE_LAST)
                       or picks[group] < cap[group])
            if allowed:
                picks[group] += 1
                made += 1
                winners.add(channel)
                if made == general:
                    last = channel
        return winners, last

    # -------------------------------------------------------------------------
    # Slot stream
    # -------------------------------------------------------------------------
    def stream_entries(self, frame_lost=False):
        """(slot, occupied, channel, reset, warm, last) for every slot in slot order."""
        beats = []
        for slot, channel in enumerate(self.owner):
            occupied = channel is not None
            reset = slot in self.pending_reset or bool(frame_lost)
            warm = slot in self.pending_warm
            beats.append((slot, occupied, channel if occupied else 0, reset, warm,
                          slot == self.num_slots - 1))
        self.pending_reset.clear()
        self.pending_warm.clear()
        return beats

    def slot_stream(self, frame_lost=False):
        """(slot, occupied, channel, reset, last) for every slot in slot order."""
        return [(slot, occupied, channel, reset, last)
                for slot, occupied, channel, reset, _, last in self.stream_entries(frame_lost)]

    # -------------------------------------------------------------------------
    # Releases and grants
    # -------------------------------------------------------------------------
    def state_value(self, entry, kind):
        return (entry.slot << 8) | (int(entry.hold) << 2) | kind

    def _release(self, channel, kind, result):
        entry = self.entries[channel]
        result.releases.append((channel, entry.slot))
        result.stats.append((channel, STAT_SLOT_TIME, (self.frame - entry.stamp) & STAMP_MASK))
        self.free.append(entry.slot)
        self.owner[entry.slot] = None
        entry.hold, entry.slot = False, 0
        result.stats.append((channel, STAT_STATE, self.state_value(entry, kind)))
        entry.rep_class = kind

    def _grant(self, channel, held_full, result):
        entry = self.entries[channel]
        kind = self.view(entry, False)[2]
        slot = self.free.popleft()
        entry.hold, entry.slot, entry.grant_group = True, slot, entry.group
        entry.stamp, entry.held_full = self.frame, bool(held_full)
        if held_full:
            entry.age = 0
        self.owner[slot] = channel
        self.pending_reset.add(slot)
        self.pending_warm.add(slot)
        result.grants.append((channel, slot))
        result.copies.append((CLEAR, channel, slot, entry.tail))
        result.stats.append((channel, STAT_STATE, self.state_value(entry, kind)))
        entry.rep_class = kind

    # -------------------------------------------------------------------------
    # BOUNDARY
    # -------------------------------------------------------------------------
    def boundary(self, quantum_end, transfers=(), reserve=None):
        """transfers are the (channel, slot, tail) requests of this BOUNDARY."""
        if reserve is not None:
            self.reserve = list(reserve)
        self.frame = (self.frame + 1) & STAMP_MASK
        result = BoundaryResult()
        result.copies.extend((TRANSFER, c, s, t) for c, s, t in transfers)
        if quantum_end:
            self._quantum_end(result)
        self._frame_boundary(quantum_end, result)
        self.check()
        return result

    def _quantum_end(self, result):
        views = [self.view(entry, True) for entry in self.entries]
        candidates = {c for c in range(self.num_channels) if views[c][0]}
        levels = {c: views[c][3] for c in candidates}
        demand = [0] * self.num_groups
        for channel in candidates:
            demand[self.entries[channel].group] += 1
        quota = [min(self.reserve[g], demand[g]) for g in range(self.num_groups)]
        cap = [max(quota[g], demand[g] - self.reserve[g]) for g in range(self.num_groups)]
        urgent_waiting = any(levels[c] <= 3 for c in candidates)
        caps_on = urgent_waiting and len(candidates) > self.num_slots
        general = max(0, self.num_slots - sum(quota))
        winners, last = self.select(candidates, levels, quota, caps_on, cap, True, general)
        result.info["quantum"] = dict(
            demand=demand, quota=quota, caps=caps_on, winners=set(winners),
            urgent={c for c in candidates if views[c][2] == URGENT},
            holders={c for c, entry in enumerate(self.entries) if entry.hold},
            full={c for c, entry in enumerate(self.entries) if entry.hold and entry.held_full})

        # Release pass
        for channel in self.walk():
            entry = self.entries[channel]
            requesting, sticky, kind, _ = views[channel]
            won = channel in winners
            entry.sticky = sticky
            waiting_loser = requesting and not won and not (entry.hold and entry.held_full)
            entry.age = min(entry.age + 1, 3) if waiting_loser else 0
            entry.held_full = won
            entry.act_prev, entry.act_cur = entry.act_cur, False
            if entry.hold and not won:
                self._release(channel, kind, result)
            elif entry.hold:
                entry.grant_group = entry.group
                result.stats.append((channel, STAT_SLOT_TIME,
                                     (self.frame - entry.stamp) & STAMP_MASK))
                entry.stamp = self.frame
            elif won:
                entry.win = True

        # Tie pointer moves before the grant pass
        if last is not None:
            self.pointer = (last + 1) % self.num_channels
        else:
            self.pointer = (self.pointer + 1) % self.num_channels

        # Grant pass
        for channel in self.walk():
            entry = self.entries[channel]
            if entry.win:
                entry.win = False
                if self.free:
                    self._grant(channel, True, result)

    def _frame_boundary(self, quantum_end, result):
        # Scan pass
        demand = [0] * self.num_groups
        held = [0] * self.num_groups
        waiting = [0] * self.num_groups
        candidates = set()
        levels = {}
        for channel in self.walk():
            entry = self.entries[channel]
            requesting, _, kind, level = self.view(entry, False)
            if entry.hold and not requesting:
                entry.held_full = False
                self._release(channel, kind, result)
                continue
            if kind != entry.rep_class:
                result.stats.append((channel, STAT_STATE, self.state_value(entry, kind)))
                entry.rep_class = kind
            if requesting:
                demand[entry.group] += 1
                if entry.hold:
                    held[entry.grant_group] += 1
                else:
                    waiting[entry.group] += 1
                    candidates.add(channel)
                    levels[channel] = level

        # Selection
        owed = [max(0, min(self.reserve[g], demand[g]) - held[g])
                for g in range(self.num_groups)]
        want = [min(owed[g], waiting[g]) for g in range(self.num_groups)]
        free = len(self.free)
        if free >= sum(want):
            winners, _ = self.select(candidates, levels, want, False, want, False,
                                     free - sum(want))
        else:
            winners, _ = self.select(candidates, levels, [0] * self.num_groups, True,
                                     want, False, free)

        # Grant pass
        for channel in self.walk():
            if channel in winners and self.free:
                self._grant(channel, quantum_end, result)

    # -------------------------------------------------------------------------
    # Observations and checks
    # -------------------------------------------------------------------------
    def holdings(self):
        counts = [0] * self.num_groups
        for entry in self.entries:
            if entry.hold:
                counts[entry.grant_group] += 1
        return counts

    def requesters(self, quantum_pass):
        counts = [0] * self.num_groups
        for entry in self.entries:
            if self.view(entry, quantum_pass)[0]:
                counts[entry.group] += 1
        return counts

    def check(self):
        holders = {}
        for channel, entry in enumerate(self.entries):
            if entry.hold:
                assert entry.slot not in holders, f"slot {entry.slot} held twice"
                assert self.owner[entry.slot] == channel
                assert entry.age == 0 or not entry.held_full, f"whole holding of {channel} aged"
                holders[entry.slot] = channel
        assert len(holders) + len(self.free) == self.num_slots
        assert not set(holders) & set(self.free)
