# =============================================================================
# sched.py
# Transaction model of the slot allocation
# =============================================================================

from collections import deque
from dataclasses import dataclass, field

IDLE, TRACKING, URGENT = 0, 1, 2
COPY_TRANSFER, COPY_PARK, COPY_WARM = 0, 1, 2
STAT_STATE, STAT_SLOT_TIME = 0, 3
CLS_XFER, CLS_DTD, CLS_TONE = 0, 1, 2
OVERDUE_LAST = 2


@dataclass
class Entry:
    enable: int = 0
    bypass: int = 0
    inhibit: int = 0
    group: int = 0
    tail: int = 0
    sticky: int = 0
    erle: int = 0
    tone_off: int = 0
    act_cur: int = 0
    act_prev: int = 0
    hold: int = 0
    held_full: int = 0
    win: int = 0
    age: int = 0
    grant_group: int = 0
    rep_class: int = 0
    stamp: int = 0
    slot: int = 0


@dataclass
class BoundaryResult:
    grants: list = field(default_factory=list)
    releases: list = field(default_factory=list)
    copies: list = field(default_factory=list)
    stats: list = field(default_factory=list)


class SchedModel:
    """Slot allocation as given in the microarchitecture, section 8."""

    def __init__(self, channels, slots, groups):
        self.channels = channels
        self.slots = slots
        self.groups = groups
        self.reset()

    def reset(self):
        self.entries = [Entry() for _ in range(self.channels)]
        self.table = [(0, 0)] * self.slots
        self.free = deque(range(self.slots))
        self.reset_pending = set()
        self.pointer = 0
        self.frame = 0

    # -------------------------------------------------------------------------
    # Classes and levels
    # -------------------------------------------------------------------------
    def view(self, e, quantum):
        active = e.act_cur or (e.act_prev and not quantum)
        sticky = e.sticky and not (quantum and e.hold and e.held_full)
        request = e.enable and not e.bypass and not e.inhibit and not e.tone_off and active
        urgent = sticky or e.erle
        cls = IDLE if not request else (URGENT if urgent else TRACKING)
        if urgent:
            level = 4 if e.hold else 3 - e.age
        else:
            level = 9 if e.hold else 8 - e.age
        return bool(request), int(sticky), cls, level

    def walk(self):
        return [(self.pointer + i) % self.channels for i in range(self.channels)]

    # -------------------------------------------------------------------------
    # Selection rule
    # -------------------------------------------------------------------------
    def select(self, cands, levels, quota, caps_on, cap, exempt, general):
        place = {c: i for i, c in enumerate(self.walk())}
        ranked = sorted(cands, key=lambda c: (levels[c], place[c]))
        picks = [0] * self.groups
        winners = set()
        for c in ranked:
            g = self.entries[c].group
            if picks[g] < quota[g]:
                picks[g] += 1
                winners.add(c)
        made = 0
        last = None
        for c in ranked:
            if c in winners or made >= general:
                continue
            g = self.entries[c].group
            allowed = (not caps_on or (exempt and levels[c] <= OVERDUE_LAST)
                       or picks[g] < cap[g])
            if allowed:
                picks[g] += 1
                made += 1
                winners.add(c)
                if made == general:
                    last = c
        return winners, last

    # -------------------------------------------------------------------------
    # Inputs outside BOUNDARY
    # -------------------------------------------------------------------------
    def apply(self, channel, enable, bypass, inhibit, group, tail, new_call,
              tail_change):
        e = self.entries[channel]
        e.enable, e.bypass, e.inhibit, e.group, e.tail = enable, bypass, inhibit, group, tail
        if new_call:
            e.sticky, e.act_cur, e.erle, e.tone_off, e.held_full = 1, 1, 0, 0, 0
        if (new_call or tail_change) and e.hold:
            self.reset_pending.add(e.slot)
            return e.slot
        return None

    def cls(self, channel, source, urgent, active):
        e = self.entries[channel]
        if source == CLS_XFER:
            e.erle = urgent
            if active:
                e.act_cur = 1
        elif source == CLS_DTD:
            if urgent:
                e.sticky, e.held_full = 1, 0
        elif source == CLS_TONE:
            e.tone_off = 0 if active else 1

    def slot_stream(self, frame_lost):
        out = []
        for s in range(self.slots):
            occupied, channel = self.table[s]
            out.append((s, occupied, channel, int(s in self.reset_pending or frame_lost),
                        int(s == self.slots - 1)))
        self.reset_pending.clear()
        return out

    # -------------------------------------------------------------------------
    # BOUNDARY
    # -------------------------------------------------------------------------
    def state_value(self, e, cls):
        return (e.slot << 8) | (e.hold << 2) | cls

    def release(self, c, e, cls, res):
        res.releases.append((c, e.slot))
        res.copies.append((COPY_PARK, c, e.slot, e.tail))
        res.stats.append((c, STAT_SLOT_TIME, (self.frame - e.stamp) & 0xFFFF))
        self.free.append(e.slot)
        self.table[e.slot] = (0, 0)
        e.hold, e.slot = 0, 0
        res.stats.append((c, STAT_STATE, self.state_value(e, cls)))
        e.rep_class = cls

    def grant(self, c, e, cls, held_full, res):
        slot = self.free.popleft()
        e.hold, e.slot, e.grant_group, e.stamp = 1, slot, e.group, self.frame
        e.age, e.held_full = 0, held_full
        self.table[slot] = (1, c)
        self.reset_pending.add(slot)
        res.grants.append((c, slot))
        res.copies.append((COPY_WARM, c, slot, e.tail))
        res.stats.append((c, STAT_STATE, self.state_value(e, cls)))
        e.rep_class = cls

    def boundary(self, quantum_end, reserve, transfers=()):
        self.frame = (self.frame + 1) & 0xFFFF
        res = BoundaryResult()
        res.copies.extend((COPY_TRANSFER, c, s, t) for c, s, t in transfers)
        res.info = {}
        if quantum_end:
            self.reallocate(reserve, res)
        self.fill(reserve, quantum_end, res)
        return res

    def reallocate(self, reserve, res):
        views = {c: self.view(self.entries[c], True) for c in range(self.channels)}
        cands = {c for c in range(self.channels) if views[c][0]}
        levels = {c: views[c][3] for c in cands}
        demand = [0] * self.groups
        for c in cands:
            demand[self.entries[c].group] += 1
        quota = [min(reserve[g], demand[g]) for g in range(self.groups)]
        cap = [max(quota[g], demand[g] - reserve[g]) for g in range(self.groups)]
        urgent_wait = any(levels[c] <= 3 for c in cands)
        caps_on = urgent_wait and len(cands) > self.slots
        general = max(0, self.slots - sum(quota))
        winners, last = self.select(cands, levels, quota, caps_on, cap, True, general)
        res.info["quantum"] = dict(demand=demand, quota=quota, caps=caps_on,
                                   winners=set(winners),
                                   urgent={c for c in cands if views[c][2] == URGENT},
                                   holders={c for c in range(self.channels)
                                            if self.entries[c].hold})

        # Release pass
        for c in self.walk():
            e = self.entries[c]
            request, sticky, cls, _ = views[c]
            win = c in winners
            e.sticky = sticky
            e.age = min(e.age + 1, 3) if (request and not win) else 0
            e.held_full = int(win)
            e.act_prev, e.act_cur = e.act_cur, 0
            if e.hold and not win:
                self.release(c, e, cls, res)
            elif e.hold:
                e.grant_group = e.group
                res.stats.append((c, STAT_SLOT_TIME, (self.frame - e.stamp) & 0xFFFF))
                e.stamp = self.frame
            elif win:
                e.win = 1
        if last is not None:
            self.pointer = (last + 1) % self.channels
        else:
            self.pointer = (self.pointer + 1) % self.channels

        # Grant pass
        for c in self.walk():
            e = self.entries[c]
            if e.win:
                e.win = 0
                if self.free:
                    self.grant(c, e, self.view(e, False)[2], 1, res)

    def fill(self, reserve, quantum_end, res):
        # Scan pass
        demand = [0] * self.groups
        held = [0] * self.groups
        waiting = [0] * self.groups
        cands = set()
        levels = {}
        for c in self.walk():
            e = self.entries[c]
            request, _, cls, level = self.view(e, False)
            if e.hold and not request:
                e.age, e.held_full = 0, 0
                self.release(c, e, cls, res)
                continue
            if cls != e.rep_class:
                res.stats.append((c, STAT_STATE, self.state_value(e, cls)))
                e.rep_class = cls
            if request:
                demand[e.group] += 1
                if e.hold:
                    held[e.grant_group] += 1
                else:
                    waiting[e.group] += 1
                    cands.add(c)
                    levels[c] = level

        owed = [max(0, min(reserve[g], demand[g]) - held[g]) for g in range(self.groups)]
        want = [min(owed[g], waiting[g]) for g in range(self.groups)]
        free = len(self.free)
        if free >= sum(want):
            winners, _ = self.select(cands, levels, want, False, want, False,
                                     free - sum(want))
        else:
            winners, _ = self.select(cands, levels, [0] * self.groups, True, want,
                                     False, free)

        # Grant pass
        for c in self.walk():
            if c in winners and self.free:
                e = self.entries[c]
                self.grant(c, e, self.view(e, False)[2], int(quantum_end), res)

    # -------------------------------------------------------------------------
    # Observations
    # -------------------------------------------------------------------------
    def holdings(self):
        counts = [0] * self.groups
        for e in self.entries:
            if e.hold:
                counts[e.grant_group] += 1
        return counts

    def requesters(self, quantum):
        counts = [0] * self.groups
        for e in self.entries:
            if self.view(e, quantum)[0]:
                counts[e.group] += 1
        return counts
