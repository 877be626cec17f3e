# =============================================================================
# tb_sched.py
# Slot allocation cocotb tests against the transaction model
# =============================================================================

import copy
import os
import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from slecmodel.adapt import scheduler as model_lib  # noqa: E402

CFG_ENABLE = 0
CFG_BYPASS = 3
CFG_INHIBIT = 10
CFG_GROUP = 11
CFG_TAIL = 14
TIMEOUT = 200000
CLS_PORTS = ((model_lib.CLS_XFER, "xfer_cls"), (model_lib.CLS_DTD, "dtd_cls"),
             (model_lib.CLS_TONE, "tone_cls"))


# -----------------------------------------------------------------------------
# Environment
# -----------------------------------------------------------------------------
class Env:
    def __init__(self, dut, seed, ready_rate=0.7):
        self.dut = dut
        self.rng = random.Random(seed)
        self.channels = int(os.environ["SCHED_CHANNELS"])
        self.slots = self.channels // 2
        self.groups = int(os.environ["SCHED_GROUPS"])
        self.model = model_lib.SlotScheduler(self.channels, self.slots, self.groups)
        self.ready_rate = ready_rate
        self.stat_rate = ready_rate
        self.check_stats_at_done = False
        self.cfg = [dict(enable=0, bypass=0, inhibit=0, group=0, tail=1)
                    for _ in range(self.channels)]
        self.applied_enable = [0] * self.channels
        self.applied_tail = [0] * self.channels
        self.applied_group = [0] * self.channels
        self.layout_changed = False
        self.disabled = False
        self.protect = False
        self.seen_reserve = [0] * self.groups
        self.new_call = set()
        self.reserve = [0] * self.groups
        self.frame = 0
        self.quantum = 2
        self.streak = [0] * self.channels
        self.worst_streak = 0
        self.holdings_log = []
        self.check_bound = True
        self.reset_state()

    def reset_state(self):
        self.pulse = {}
        self.apply_queue = []
        self.cls_queue = []
        self.xfer_queue = []
        self.xfer_done_due = False
        self.copy_wait = []
        self.copy_timer = 0
        self.log = dict(grants=[], releases=[], copies=[], stats=[], clr=[], park=[], stream=[])
        self.park_expected = []
        self.alloc_done = False
        self.stats_at_done = False
        self.stream_done = False

    # -------------------------------------------------------------------------
    # One clock cycle
    # -------------------------------------------------------------------------
    async def cycle(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        rng = self.rng

        # Outputs of this cycle
        if int(dut.grant_valid.value):
            self.log["grants"].append((int(dut.grant_channel.value), int(dut.grant_slot.value)))
        if int(dut.release_valid.value):
            self.log["releases"].append((int(dut.release_channel.value),
                                         int(dut.release_slot.value)))
        if int(dut.bgv_clr_valid.value):
            self.log["clr"].append(int(dut.bgv_clr_slot.value))
        if int(dut.parkv_clr_valid.value):
            self.log["park"].append(int(dut.parkv_clr_channel.value))
        slot_valid = int(dut.slot_valid.value)
        copy_valid = int(dut.copy_cmd_valid.value)
        stat_valid = int(dut.stat_valid.value)
        if int(dut.alloc_done.value):
            self.alloc_done = True
            self.stats_at_done = bool(stat_valid)
        # The transfer port's ready does not depend on any valid
        cls_ready = int(dut.xfer_cls_ready.value)
        xfer_ready = int(dut.xfer_req_ready.value)

        # Inputs of this cycle
        for name in ("seq_process_start", "seq_boundary_start", "xfer_done_in", "copy_done"):
            getattr(dut, name).value = self.pulse.get(name, 0)
        self.pulse = {}

        if self.apply_queue:
            channel, cfg, new_call, tail_change = self.apply_queue.pop(0)
            dut.apply_valid.value = 1
            dut.apply_channel.value = channel
            dut.apply_cfg.value = cfg
            dut.apply_new_call.value = new_call
            dut.apply_tail_change.value = tail_change
        else:
            dut.apply_valid.value = 0
            dut.apply_new_call.value = 0
            dut.apply_tail_change.value = 0

        # Each source port shows the oldest update of its own, and the
        # highest one with an update is taken (transfer, detector, tone)
        taken = False
        for source, port in CLS_PORTS:
            head = next((u for u in self.cls_queue if u[1] == source), None)
            getattr(dut, f"{port}_valid").value = int(head is not None)
            if head is None:
                continue
            channel, _, urgent, active = head
            getattr(dut, f"{port}_channel").value = channel
            getattr(dut, f"{port}_urgent").value = urgent
            getattr(dut, f"{port}_active").value = active
            if cls_ready and not taken:
                taken = True
                self.cls_queue.remove(head)
                self.model.class_update(channel, source, urgent, active)

        if self.xfer_queue:
            channel, slot, tail = self.xfer_queue[0]
            dut.xfer_req_valid.value = 1
            dut.xfer_req_channel.value = channel
            dut.xfer_req_slot.value = slot
            dut.xfer_req_tail.value = tail
            if xfer_ready:
                self.xfer_queue.pop(0)
                if not self.xfer_queue:
                    self.pulse["xfer_done_in"] = 1
        else:
            dut.xfer_req_valid.value = 0
            if self.xfer_done_due:
                self.pulse["xfer_done_in"] = 1
                self.xfer_done_due = False

        slot_ready = int(rng.random() < self.ready_rate)
        copy_ready = int(rng.random() < self.ready_rate)
        stat_ready = int(rng.random() < self.stat_rate)
        dut.slot_ready.value = slot_ready
        dut.copy_cmd_ready.value = copy_ready
        dut.stat_ready.value = stat_ready

        # Transfers at the next edge
        if slot_valid and slot_ready:
            entry = (int(dut.slot_index.value), int(dut.slot_occupied.value),
                     int(dut.slot_channel.value), int(dut.slot_reset.value),
                     int(dut.slot_warm.value), int(dut.slot_last.value))
            self.log["stream"].append(entry)
            if entry[5]:
                self.stream_done = True
        if copy_valid and copy_ready:
            self.log["copies"].append((int(dut.copy_cmd_kind.value),
                                       int(dut.copy_cmd_channel.value),
                                       int(dut.copy_cmd_slot.value),
                                       int(dut.copy_cmd_tail.value)))
            self.copy_wait.append(rng.randint(1, 4))
        if stat_valid and stat_ready:
            self.log["stats"].append((int(dut.stat_channel.value), int(dut.stat_id.value),
                                      int(dut.stat_value.value)))

        # Copy engine, one command after another
        if self.copy_wait:
            self.copy_wait[0] -= 1
            if self.copy_wait[0] <= 0:
                self.copy_wait.pop(0)
                self.pulse["copy_done"] = 1

    async def cycles(self, count):
        for _ in range(count):
            await self.cycle()

    async def until(self, condition, what):
        for _ in range(TIMEOUT):
            if condition():
                return
            await self.cycle()
        raise AssertionError(f"time-out waiting for {what}")

    # -------------------------------------------------------------------------
    # Reset and initialization stream
    # -------------------------------------------------------------------------
    async def reset(self):
        dut = self.dut
        for name in ("init_valid", "apply_valid", "apply_new_call", "apply_tail_change",
                     "seq_process_start", "seq_boundary_start", "seq_quantum_end",
                     "seq_frame_lost", "xfer_cls_valid", "dtd_cls_valid", "tone_cls_valid",
                     "slot_ready", "xfer_req_valid",
                     "xfer_done_in", "copy_cmd_ready", "copy_done", "stat_ready"):
            getattr(dut, name).value = 0
        dut.init_index.value = 0
        dut.apply_channel.value = 0
        dut.apply_cfg.value = 0
        dut.group_reserve.value = 0
        dut.rst_n.value = 0
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        for index in range(self.channels):
            await FallingEdge(dut.clk)
            dut.init_valid.value = 1
            dut.init_index.value = index
        await FallingEdge(dut.clk)
        dut.init_valid.value = 0
        self.model.reset()
        self.reset_state()
        self.applied_enable = [0] * self.channels
        self.applied_tail = [0] * self.channels
        self.applied_group = [0] * self.channels
        self.layout_changed = False
        self.disabled = False
        self.protect = False
        self.seen_reserve = [0] * self.groups
        self.frame = 0
        self.streak = [0] * self.channels

    # -------------------------------------------------------------------------
    # One frame period
    # -------------------------------------------------------------------------
    def cfg_word(self, cfg):
        return ((cfg["enable"] << CFG_ENABLE) | (cfg["bypass"] << CFG_BYPASS)
                | (cfg["inhibit"] << CFG_INHIBIT) | (cfg["group"] << CFG_GROUP)
                | (cfg["tail"] << CFG_TAIL))

    async def commit(self):
        beats = []
        expected = []
        park_expected = []
        for c in range(self.channels):
            cfg = self.cfg[c]
            new_call = int(cfg["enable"] and (not self.applied_enable[c] or c in self.new_call))
            tail_change = int(not new_call and cfg["tail"] != self.applied_tail[c])
            if self.applied_enable[c] and not cfg["enable"]:
                self.disabled = True
            if self.applied_group[c] != cfg["group"]:
                self.layout_changed = True
            self.applied_enable[c] = cfg["enable"]
            self.applied_tail[c] = cfg["tail"]
            self.applied_group[c] = cfg["group"]
            beats.append((c, self.cfg_word(cfg), new_call, tail_change))

            # A pending path change drops the park region, slot or no slot
            if self.model.entries[c].path_reset:
                park_expected.append(c)
            slot = self.model.apply(c, cfg["enable"], cfg["bypass"], cfg["inhibit"],
                                    cfg["group"], cfg["tail"], new_call, tail_change)
            if slot is not None:
                expected.append(slot)
        self.new_call.clear()
        self.log["clr"] = []
        self.log["park"] = []
        self.apply_queue = beats
        await self.until(lambda: not self.apply_queue, "apply pass")
        await self.cycles(6)
        assert self.log["clr"] == expected, f"bgv_clr {self.log['clr']} expected {expected}"
        assert self.log["park"] == park_expected, (
            f"parkv_clr {self.log['park']} expected {park_expected}")
        self.park_expected = park_expected
        return expected

    async def process(self, cls_updates=(), frame_lost=False):
        self.dut.seq_frame_lost.value = int(frame_lost)
        expected = self.model.stream_entries(frame_lost)
        self.log["stream"] = []
        self.stream_done = False
        self.pulse["seq_process_start"] = 1
        await self.cycle()
        self.cls_queue = list(cls_updates)
        await self.until(lambda: self.stream_done and not self.cls_queue, "slot stream")
        assert self.log["stream"] == expected, (
            f"slot stream {self.log['stream']} expected {expected}")
        self.dut.seq_frame_lost.value = 0

    async def boundary(self, quantum_end, transfers=(), late_updates=()):
        dut = self.dut
        for key in ("grants", "releases", "copies", "stats"):
            self.log[key] = []
        self.alloc_done = False
        self.frame += 1
        value = 0
        for g, r in enumerate(self.reserve):
            value |= r << (9 * g)
        dut.group_reserve.value = value
        dut.seq_quantum_end.value = int(quantum_end)
        self.pulse["seq_boundary_start"] = 1
        await self.cycle()
        self.xfer_queue = list(transfers)
        self.xfer_done_due = not transfers
        self.cls_queue = list(late_updates)
        await self.until(lambda: self.alloc_done, "alloc_done")
        if self.check_stats_at_done:
            assert not self.stats_at_done, (
                f"frame {self.frame}: a statistics update is still queued at alloc_done, "
                f"after {self.log['stats']}")
        assert not self.cls_queue, f"class updates left at alloc_done: {self.cls_queue}"
        dut.seq_quantum_end.value = 0
        result = self.model.boundary(quantum_end, transfers, self.reserve)
        for key in ("grants", "releases", "copies", "stats"):
            got = self.log[key]
            want = getattr(result, key)
            assert got == want, f"frame {self.frame} {key}: got {got} expected {want}"
        if quantum_end:
            self.measure(result.info["quantum"])
        return result

    async def period(self, quantum_end=None, cls_updates=(), transfers=(), frame_lost=False):
        if quantum_end is None:
            quantum_end = (self.frame % self.quantum) == self.quantum - 1
        await self.commit()
        await self.process(cls_updates, frame_lost)
        result = await self.boundary(quantum_end, transfers)
        await self.cycles(3)
        return result

    # -------------------------------------------------------------------------
    # Sharing measurements
    # -------------------------------------------------------------------------
    def measure(self, info):
        holdings = self.model.holdings()
        self.holdings_log.append(holdings)
        for g in range(self.groups):
            need = min(self.reserve[g], info["demand"][g])
            assert holdings[g] >= need, (
                f"group {g} holds {holdings[g]} after a quantum end, owed {need}")
        # A loss counts only when the reservations and every group stayed and
        # no channel was disabled since the quantum end before it, and it is
        # checked only when the reservations and every group stay until the
        # next one
        kept = not self.layout_changed and self.reserve == self.seen_reserve
        checked = kept and self.protect
        self.protect = kept and not self.disabled
        self.layout_changed = False
        self.disabled = False
        self.seen_reserve = list(self.reserve)

        # A holder evicted here has had its slot for the whole quantum, so
        # only waiting losers count, with a holder granted between quantum
        # ends taken as waiting
        for c in range(self.channels):
            waited = c in info["urgent"] and c not in info["full"]
            if waited and not self.model.entries[c].hold:
                self.streak[c] = self.streak[c] + 1 if checked else 1
            else:
                self.streak[c] = 0
        self.worst_streak = max(self.worst_streak, max(self.streak))
        if self.check_bound:
            assert max(self.streak) <= 1, f"urgent channel lost two quantum ends: {self.streak}"

    def rule_holds(self):
        enabled = [0] * self.groups
        for cfg in self.cfg:
            if cfg["enable"]:
                enabled[cfg["group"]] += 1
        return sum(max(2 * self.reserve[g], enabled[g]) for g in range(self.groups)) \
            <= 2 * self.slots

    def report(self, name):
        self.dut._log.info("%s: worst urgent wait %d lost quantum ends in a row (bound 1)",
                           name, self.worst_streak)
        for index, holdings in enumerate(self.holdings_log):
            self.dut._log.info("%s: quantum %d holdings per group %s", name, index, holdings)


async def start(dut, seed, ready_rate=0.7):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    env = Env(dut, seed, ready_rate)
    await env.reset()
    return env


def transfers_for(env, count):
    holders = [c for c in range(env.channels) if env.model.entries[c].hold]
    env.rng.shuffle(holders)
    return [(c, env.model.entries[c].slot, env.model.entries[c].tail)
            for c in holders[:count]]


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def all_urgent(dut):
    """Every channel turns urgent at once and stays urgent."""
    env = await start(dut, 11, ready_rate=1.0)
    env.quantum = 3
    per_group = env.channels // env.groups
    env.reserve = [per_group // 4] * env.groups
    for c in range(env.channels):
        env.cfg[c].update(enable=1, group=c % env.groups, tail=1 + c % 4)
    assert env.rule_holds()
    urgent = [(c, model_lib.CLS_XFER, 1, 1) for c in range(env.channels)]
    for _ in range(4 * env.quantum):
        await env.period(cls_updates=urgent)
    env.report("all_urgent")
    assert len(env.holdings_log) >= 3


@cocotb.test()
async def class_updates_at_boundary(dut):
    """Updates on all three ports, still valid at BOUNDARY start, reach its passes."""
    env = await start(dut, 17)
    env.quantum = 2
    for c in range(env.channels):
        env.cfg[c].update(enable=1)
    granted = set()
    for frame in range(8):
        quantum_end = (env.frame % env.quantum) == env.quantum - 1
        late = [(c, model_lib.CLS_XFER, int(c == frame % env.channels), 1)
                for c in range(frame % 2, env.channels, 2)]
        late += [(c, model_lib.CLS_DTD, 1, 0) for c in (1, 6)]
        late += [(c, model_lib.CLS_TONE, 0, int(frame % 3 != 0)) for c in (0, 5)]
        env.rng.shuffle(late)
        await env.commit()
        await env.process()
        result = await env.boundary(quantum_end, late_updates=late)
        granted.update(c for c, _ in result.grants)
        await env.cycles(3)
    assert len(granted) >= env.slots, granted


@cocotb.test()
async def release_before_grant(dut):
    """Channels 4 to 7 hold every slot and channels 0 to 3 turn urgent."""
    env = await start(dut, 12)
    env.quantum = 2
    env.check_bound = False
    active = [(c, model_lib.CLS_XFER, 0, 1) for c in range(env.channels)]
    for c in range(4, 8):
        env.cfg[c].update(enable=1)
    for _ in range(6):
        await env.period(cls_updates=active)
    assert all(env.model.entries[c].hold for c in range(4, 8))
    for c in range(4):
        env.cfg[c].update(enable=1)
    await env.period(quantum_end=False, cls_updates=active)
    result = await env.period(quantum_end=True, cls_updates=active)
    assert sorted(c for c, _ in result.grants) == [0, 1, 2, 3], result.grants
    assert sorted(c for c, _ in result.releases) == [4, 5, 6, 7], result.releases
    env.report("release_before_grant")


@cocotb.test()
async def review_groups(dut):
    """Groups of 8, 4 and 4 channels reserving 4, 2 and 0 slots, all urgent."""
    env = await start(dut, 13, ready_rate=0.8)
    env.quantum = 2
    env.reserve = [4, 2, 0] + [0] * (env.groups - 3)
    for c in range(env.channels):
        env.cfg[c].update(enable=1, group=0 if c < 8 else (1 if c < 12 else 2))
    assert env.rule_holds()
    urgent = [(c, model_lib.CLS_XFER, 1, 1) for c in range(env.channels)]
    for _ in range(8 * env.quantum):
        await env.period(cls_updates=urgent)
    env.report("review_groups")


@cocotb.test()
async def caps_case(dut):
    """A layout where the channels of one group lose two quantum ends without caps."""
    env = await start(dut, 17, ready_rate=0.8)
    env.quantum = 1
    env.reserve = [1, 2, 0]
    layout = [1, 1, 0, 0, 0, 0, 1, 1, 2, 2, 0, 0, 2, 2, 2, 2]
    for c in range(env.channels):
        env.cfg[c].update(enable=int(c != 6), group=layout[c])
    assert env.rule_holds()
    for period in range(20):
        urgent = int(period >= 3)
        await env.period(cls_updates=[(c, model_lib.CLS_XFER, urgent, 1)
                                      for c in range(env.channels)])
    env.report("caps_case")


@cocotb.test()
async def changes_while_holding(dut):
    """Group, tail, new call, bypass and disable while a slot is held."""
    env = await start(dut, 14)
    env.quantum = 3
    env.check_bound = False
    active = [(c, model_lib.CLS_XFER, 0, 1) for c in range(env.channels)]
    for c in range(env.channels):
        env.cfg[c].update(enable=1, group=c % env.groups)
    for _ in range(3):
        await env.period(cls_updates=active)
    env.cfg[0]["group"] = (env.cfg[0]["group"] + 1) % env.groups
    env.cfg[1]["tail"] = 3
    env.new_call.add(2)
    env.cfg[3]["bypass"] = 1
    for _ in range(2):
        await env.period(cls_updates=active, frame_lost=True)
    env.cfg[0]["enable"] = 0
    env.cfg[3]["bypass"] = 0
    env.cfg[1]["inhibit"] = 1
    for _ in range(2):
        await env.period(cls_updates=active)
    tone = [(4, model_lib.CLS_TONE, 0, 0), (5, model_lib.CLS_DTD, 1, 0)]
    for _ in range(4):
        await env.period(cls_updates=active + tone, transfers=transfers_for(env, 2))
    env.report("changes_while_holding")


@cocotb.test()
async def free_slot_latency(dut):
    """A new call is granted at the BOUNDARY of its first period while a slot is free."""
    env = await start(dut, 15)
    env.quantum = 16
    worst = 0
    for c in range(env.slots):
        env.cfg[c].update(enable=1, group=c % env.groups)
        await env.commit()
        await env.process()
        await env.boundary(False)
        latency = 0 if env.model.entries[c].hold else 1
        worst = max(worst, latency)
        assert env.model.entries[c].hold, f"channel {c} not granted a free slot"
    dut._log.info("free_slot_latency: worst grant latency %d periods", worst)


@cocotb.test()
async def boundary_cycles(dut):
    """BOUNDARY length without copies or stalls, against the specified counts."""
    env = await start(dut, 18, ready_rate=1.0)
    n = env.channels
    limits = {False: 2 * (n + 5) + 36 + 8, True: 5 * (n + 5) + 2 * 36 + 8}
    for quantum_end in (False, True, False, True):
        await env.commit()
        await env.process()
        cycles = 0
        env.pulse["seq_boundary_start"] = 1
        env.dut.seq_quantum_end.value = int(quantum_end)
        env.alloc_done = False
        env.xfer_done_due = True
        while not env.alloc_done:
            await env.cycle()
            cycles += 1
            assert cycles < 10 * limits[quantum_end], "time-out waiting for alloc_done"
        env.dut.seq_quantum_end.value = 0
        env.model.boundary(quantum_end, reserve=env.reserve)
        dut._log.info("boundary_cycles: %s boundary took %d cycles (limit %d)",
                      "quantum-end" if quantum_end else "frame", cycles, limits[quantum_end])
        assert cycles <= limits[quantum_end]


@cocotb.test()
async def random_groups(dut):
    """Random configuration, classes, reservations and transfers."""
    seed = int(os.environ.get("SCHED_SEED", "21"))
    env = await start(dut, seed)
    rng = env.rng
    env.quantum = rng.randint(2, 4)
    for c in range(env.channels):
        env.cfg[c].update(enable=int(rng.random() < 0.8), group=rng.randrange(env.groups),
                          tail=rng.randint(1, 4))
    for period in range(48):
        if period % 6 == 0:
            for _ in range(20):
                candidate = [rng.randint(0, 3) for _ in range(env.groups)]
                saved = env.reserve
                env.reserve = candidate
                if sum(candidate) <= env.slots and env.rule_holds():
                    break
                env.reserve = saved
        if rng.random() < 0.3:
            c = rng.randrange(env.channels)
            change = rng.choice(("group", "tail", "new_call", "bypass", "enable"))
            saved = dict(env.cfg[c])
            if change == "group":
                env.cfg[c]["group"] = rng.randrange(env.groups)
            elif change == "tail":
                env.cfg[c]["tail"] = rng.randint(1, 4)
            elif change == "new_call":
                env.new_call.add(c)
            elif change == "bypass":
                env.cfg[c]["bypass"] ^= 1
            else:
                env.cfg[c]["enable"] ^= 1
            if not env.rule_holds():
                env.cfg[c] = saved
        # One group at a time flips between all urgent and all quiet
        hot = (period // 4) % env.groups
        updates = []
        for c in range(env.channels):
            if env.cfg[c]["group"] == hot:
                updates.append((c, model_lib.CLS_XFER, int(period % 8 < 4), 1))
            elif rng.random() < 0.5:
                updates.append((c, model_lib.CLS_XFER, int(rng.random() < 0.3),
                                int(rng.random() < 0.9)))
        if rng.random() < 0.2:
            updates.append((rng.randrange(env.channels), model_lib.CLS_DTD, 1, 0))
        if rng.random() < 0.2:
            updates.append((rng.randrange(env.channels), model_lib.CLS_TONE, 0,
                            int(rng.random() < 0.5)))
        rng.shuffle(updates)
        await env.period(cls_updates=updates, transfers=transfers_for(env, rng.randint(0, 2)),
                         frame_lost=rng.random() < 0.05)
    env.report("random_groups")


@cocotb.test()
async def reset_in_boundary(dut):
    """Reset during a quantum-end BOUNDARY, then a clean restart."""
    env = await start(dut, 16)
    env.quantum = 2
    active = [(c, model_lib.CLS_XFER, 1, 1) for c in range(env.channels)]
    for c in range(env.channels):
        env.cfg[c].update(enable=1)
    for _ in range(3):
        await env.period(cls_updates=active)
    await env.commit()
    await env.process(active)
    env.dut.seq_quantum_end.value = 1
    env.pulse["seq_boundary_start"] = 1
    env.xfer_done_due = True
    await env.cycles(env.channels + 10)
    await env.reset()
    env.cfg = [dict(enable=0, bypass=0, inhibit=0, group=0, tail=1)
               for _ in range(env.channels)]
    for c in range(0, env.channels, 2):
        env.cfg[c].update(enable=1)
    env.frame = 0
    for _ in range(4):
        await env.period(cls_updates=active)
    env.report("reset_in_boundary")


@cocotb.test()
async def regroup_before_quantum_end(dut):
    """Two channels disabled and two evicted whole holders moved to another
    group in the period before a quantum end. Every write keeps the
    reservation rule of slec_csr, and channels 4 and 5, which lost the first
    quantum end while waiting, must win the second ahead of the evicted
    holders 2 and 3, which come first in walk order."""
    env = await start(dut, 19, ready_rate=1.0)
    assert env.channels == 8 and env.groups == 2
    env.reserve = [2, 0]
    layout = [1, 1, 0, 0, 1, 1, 0, 0]
    for c in range(env.channels):
        env.cfg[c]["group"] = layout[c]

    def classes(urgent):
        return [(c, model_lib.CLS_XFER, int(c in urgent), 1) for c in range(env.channels)]

    # Group 0 (channels 2, 3, 6 and 7) takes every slot at a quantum end
    for c in (2, 3, 6, 7):
        env.cfg[c]["enable"] = 1
    await env.period(quantum_end=True, cls_updates=classes({6, 7}))
    assert holding(env) == [2, 3, 6, 7]
    assert all(env.model.entries[c].held_full for c in (2, 3, 6, 7))

    # New calls in group 1 wait, then the first quantum end keeps the urgent
    # holders 6 and 7 by reservation and gives the general picks to 0 and 1
    for c in (0, 1, 4, 5):
        env.cfg[c]["enable"] = 1
    assert env.rule_holds()
    await env.period(quantum_end=False, cls_updates=classes({6, 7}))
    result = await env.period(quantum_end=True, cls_updates=classes({6, 7}))
    assert holding(env) == [0, 1, 6, 7], f"holders after the first quantum end {holding(env)}"
    assert {2, 3} <= result.info["quantum"]["full"]
    assert [env.model.entries[c].age for c in (2, 3, 4, 5)] == [0, 0, 1, 1]
    assert env.model.pointer == 2

    # Writes in the order slec_csr accepts them, then the second quantum end
    # with the evicted holders urgent again
    for c in (0, 1):
        env.cfg[c]["enable"] = 0
        assert env.rule_holds()
    for c in (2, 3):
        env.cfg[c]["group"] = 1
        assert env.rule_holds()
    await env.period(quantum_end=True, cls_updates=classes({2, 3, 6, 7}))
    assert holding(env) == [4, 5, 6, 7], f"holders after the second quantum end {holding(env)}"
    env.report("regroup_before_quantum_end")


@cocotb.test()
async def reserve_change_before_quantum_end(dut):
    """A reservation written between two quantum ends restarts the urgent
    bound. Channel 7 loses both, and the checker must stay quiet."""
    env = await start(dut, 23, ready_rate=1.0)
    assert env.channels == 8 and env.groups == 2
    active = [(c, model_lib.CLS_XFER, 0, 1) for c in range(env.channels)]

    # Every channel starts a new call while every slot is free
    for c in range(env.channels):
        env.cfg[c].update(enable=1, group=0 if c < 6 else 1)
    assert env.rule_holds()
    await env.period(quantum_end=True, cls_updates=active)
    holders = sorted(c for c in range(env.channels) if env.model.entries[c].hold)
    assert holders == [0, 1, 2, 3], f"holders after the first quantum end {holders}"

    # Group 0 reserves 3 slots before the second quantum end
    env.reserve = [3, 0]
    assert env.rule_holds()
    await env.period(quantum_end=True, cls_updates=active)
    holders = sorted(c for c in range(env.channels) if env.model.entries[c].hold)
    assert holders == [0, 4, 5, 6], f"holders after the second quantum end {holders}"
    assert not env.model.entries[7].hold and env.model.entries[7].age == 2
    env.report("reserve_change_before_quantum_end")


def paused_classes(env, paused):
    """Every channel active and not urgent by ERLE, the paused ones with the
    tone disabler's detection set so that they do not request."""
    updates = [(c, model_lib.CLS_XFER, 0, 1) for c in range(env.channels)]
    updates += [(c, model_lib.CLS_TONE, 0, int(c not in paused)) for c in range(env.channels)]
    return updates


def holding(env):
    return sorted(c for c in range(env.channels) if env.model.entries[c].hold)


@cocotb.test()
async def overdue_push(dut):
    """Overdue channels of group 1 take the general picks ahead of the
    waiting urgent channels of group 0 at one quantum end, and the two that
    lose there must win the next one."""
    env = await start(dut, 29, ready_rate=1.0)
    assert env.channels == 8 and env.groups == 2
    env.reserve = [0, 2]
    for c in range(env.channels):
        env.cfg[c].update(enable=1, group=0 if c < 3 else 1)
    assert env.rule_holds()

    # Every slot free, channel 2 held back, so 3 and 4 win by reservation,
    # 0 and 1 take the general picks and 5 to 7 lose
    await env.period(quantum_end=True, cls_updates=paused_classes(env, {2}))
    assert holding(env) == [0, 1, 3, 4], f"holders after the first quantum end {holding(env)}"

    # 0 and 1 pause and are released, and the losers pause so that nobody
    # takes the free slots
    await env.period(quantum_end=False, cls_updates=paused_classes(env, {0, 1, 2, 5, 6, 7}))
    assert holding(env) == [3, 4]
    assert [env.model.entries[c].age for c in (5, 6, 7)] == [1, 1, 1]

    # Overdue 5 and 6 take the reservation, overdue 7 the first general pick
    # and 2 the second, so urgent 0 and 1 lose
    await env.period(quantum_end=True, cls_updates=paused_classes(env, set()))
    assert holding(env) == [2, 5, 6, 7], f"holders after the second quantum end {holding(env)}"
    assert [env.model.entries[c].age for c in (0, 1)] == [1, 1]

    # 3 and 4 win the reservation back and 0 and 1 the general picks
    await env.period(quantum_end=True, cls_updates=paused_classes(env, set()))
    assert holding(env) == [0, 1, 3, 4], f"holders after the third quantum end {holding(env)}"
    assert env.worst_streak == 1
    env.report("overdue_push")


@cocotb.test()
async def reserve_change_push(dut):
    """A reservation written before a quantum end lets four overdue channels
    of group 1 push out the three urgent channels of group 0. Nothing changes
    before the next quantum end, where group 1 keeps its reservation and only
    two general picks are left for the three. The write restarts the bound
    for the losers of the first quantum end after it, so channel 2 loses both
    and the checker must stay quiet."""
    env = await start(dut, 31, ready_rate=1.0)
    assert env.channels == 8 and env.groups == 2
    for c in range(env.channels):
        env.cfg[c].update(enable=1, group=0 if c < 3 else 1)
    assert env.rule_holds()

    # No reservations, so 0 to 3 win in walk order and 4 to 7 lose
    await env.period(quantum_end=True, cls_updates=paused_classes(env, set()))
    assert holding(env) == [0, 1, 2, 3], f"holders after the first quantum end {holding(env)}"

    # 0 to 2 are released while the losers pause, then group 1 reserves two
    await env.period(quantum_end=False, cls_updates=paused_classes(env, {0, 1, 2, 4, 5, 6, 7}))
    assert holding(env) == [3]
    env.reserve = [0, 2]
    assert env.rule_holds()

    # Overdue 4 to 7 win every slot
    await env.period(quantum_end=True, cls_updates=paused_classes(env, set()))
    assert holding(env) == [4, 5, 6, 7], f"holders after the second quantum end {holding(env)}"

    # Only two general picks are left for 0, 1 and 2
    await env.period(quantum_end=True, cls_updates=paused_classes(env, set()))
    assert holding(env) == [0, 1, 3, 4], f"holders after the third quantum end {holding(env)}"
    assert env.model.entries[2].age == 2
    env.report("reserve_change_push")


@cocotb.test()
async def enable_change_push(dut):
    """Three groups and only ENABLE writes. Group 1 loses three channels, one
    of its holders is disabled and channel 1 enabled, and its overdue channels
    then push group 0 out. With the reservations of groups 1 and 2 held at the
    next quantum end, one general pick is left for the two overdue channels of
    group 0. The disable restarts the bound for the losers of the first
    quantum end after it, so channel 1 loses both and the checker must stay
    quiet."""
    env = await start(dut, 37, ready_rate=1.0)
    assert env.channels == 8 and env.groups == 3
    env.reserve = [0, 2, 1]
    layout = [0, 0, 1, 1, 1, 1, 1, 2]
    for c in range(env.channels):
        env.cfg[c].update(enable=int(c != 1), group=layout[c])
    assert env.rule_holds()

    # 2 and 3 win by reservation for group 1, 7 for group 2, 0 the general pick
    await env.period(quantum_end=True, cls_updates=paused_classes(env, set()))
    assert holding(env) == [0, 2, 3, 7], f"holders after the first quantum end {holding(env)}"

    # 0 is released and the losers 4 to 6 pause, 2 is disabled and 1 enabled
    env.cfg[2]["enable"] = 0
    assert env.rule_holds()
    env.cfg[1]["enable"] = 1
    assert env.rule_holds()
    await env.period(quantum_end=False, cls_updates=paused_classes(env, {0, 1, 4, 5, 6}))
    assert holding(env) == [3, 7]

    # Overdue 4 to 6 take the reservation and the general pick of the group
    await env.period(quantum_end=True, cls_updates=paused_classes(env, set()))
    assert holding(env) == [4, 5, 6, 7], f"holders after the second quantum end {holding(env)}"

    # One general pick is left for 0 and 1
    await env.period(quantum_end=True, cls_updates=paused_classes(env, set()))
    assert holding(env) == [0, 3, 4, 7], f"holders after the third quantum end {holding(env)}"
    assert env.model.entries[1].age == 2
    env.report("enable_change_push")


async def apply_only_clears(env, cls_updates, quantum_end):
    """One period in which bgv_clr may pulse only in the apply pass."""
    expected = await env.commit()
    await env.process(cls_updates)
    result = await env.boundary(quantum_end)
    await env.cycles(3)
    assert env.log["clr"] == expected, (
        f"bgv_clr {env.log['clr']} in the period, {expected} in its apply pass")
    assert env.log["park"] == env.park_expected, (
        f"parkv_clr {env.log['park']} in the period, {env.park_expected} in its apply pass")
    return expected, result


async def three_holders(dut, seed):
    """Channels 2, 3 and 4 hold slots in a two-group layout with
    reservations 2 and 1, and have lost their new-call urgency."""
    env = await start(dut, seed)
    assert env.channels == 8 and env.groups == 2
    env.reserve = [2, 1]
    layout = [0, 0, 0, 1, 1, 0, 1, 1]
    for c in range(env.channels):
        env.cfg[c]["group"] = layout[c]
    active = [(c, model_lib.CLS_XFER, 0, 1) for c in range(env.channels)]

    for c in (2, 3, 4):
        env.cfg[c]["enable"] = 1
    assert env.rule_holds()
    for _ in range(2):
        await apply_only_clears(env, active, True)
    assert holding(env) == [2, 3, 4]
    return env, active


async def path_reset_of_channel_2(env, active, new_slot):
    """The apply beat that takes the path change of channel 2 resets its new
    slot without a warm read and clears its park-valid."""
    cleared, _ = await apply_only_clears(env, active, False)
    assert cleared == [new_slot], cleared
    assert env.park_expected == [2], env.park_expected
    entries = {entry[0]: entry for entry in env.log["stream"]}
    assert entries[new_slot][1:5] == (1, 2, 1, 0), entries[new_slot]
    return entries


@cocotb.test()
async def path_change_regrant(dut):
    """A holder with a path change pending loses its slot at a quantum end
    and is granted another by the frame-boundary allocation of the same
    BOUNDARY. The next apply beat must clear the new slot's pending warm
    read, so its stream entry is a reset without slot_warm."""
    env, active = await three_holders(dut, 41)
    assert all(env.model.channel_class(c) == model_lib.TRACKING for c in (2, 3, 4))

    # Three more quantum ends move the tie pointer past channel 4, so that 2
    # releases its slot ahead of 4 and is granted another
    for _ in range(3):
        await apply_only_clears(env, active, True)
    assert env.model.pointer == 5

    # The path change ranks 2 as waiting with AGE 0 behind the new calls on
    # 0 and 1, which take the reservation of group 0, and the caps leave one
    # slot for the frame-boundary pass
    for c in (0, 1):
        env.cfg[c]["enable"] = 1
    assert env.rule_holds()
    old_slot = env.model.entries[2].slot
    path_change = active + [(2, model_lib.CLS_DTD, 1, 0)]
    _, result = await apply_only_clears(env, path_change, True)
    assert result.info["quantum"]["caps"]
    assert 2 not in result.info["quantum"]["full"]
    assert 2 not in result.info["quantum"]["winners"]
    assert (2, old_slot) in result.releases, result.releases
    new_slot = env.model.entries[2].slot
    assert new_slot != old_slot and (2, new_slot) in result.grants, result.grants
    assert env.model.entries[2].path_reset

    # The apply beat resets the new slot and clears its warm read, while the
    # slots granted to the new calls keep theirs
    entries = await path_reset_of_channel_2(env, active, new_slot)
    for c in (0, 1):
        slot = env.model.entries[c].slot
        assert entries[slot][1:5] == (1, c, 1, 1), entries[slot]

    # Nothing is pending afterwards
    cleared, _ = await apply_only_clears(env, active, False)
    assert cleared == [] and env.park_expected == []
    assert not any(entry[3] or entry[4] for entry in env.log["stream"])
    env.report("path_change_regrant")


@cocotb.test()
async def path_change_regrant_later(dut):
    """A holder with a path change pending loses its slot at a quantum end
    and gets none in the same BOUNDARY. The next apply beat clears
    park-valid of the channel although it resets no slot, so the grant of a
    later quantum end warm-loads zeros and not the old path."""
    env = await start(dut, 47)
    assert env.channels == 8 and env.groups == 2
    active = [(c, model_lib.CLS_XFER, 0, 1) for c in range(env.channels)]
    for c in range(4):
        env.cfg[c]["enable"] = 1
    assert env.rule_holds()
    for quantum_end in (True, False, False):
        await apply_only_clears(env, active, quantum_end)
    assert holding(env) == [0, 1, 2, 3]

    # New calls on 4 to 7 outrank the whole holders 0, 2 and 3, and come
    # before 1 in walk order, at the quantum end of the period in which the
    # path change of 1 is declared
    for c in range(4, 8):
        env.cfg[c]["enable"] = 1
    assert env.rule_holds()
    old_slot = env.model.entries[1].slot
    _, result = await apply_only_clears(env, active + [(1, model_lib.CLS_DTD, 1, 0)], True)
    assert result.info["quantum"]["full"] == {0, 2, 3}
    assert (1, old_slot) in result.releases, result.releases
    assert not env.model.entries[1].hold and env.model.entries[1].path_reset

    # The apply beat clears park-valid of 1 and resets no slot
    cleared, result = await apply_only_clears(env, active, False)
    assert cleared == [] and env.park_expected == [1], (cleared, env.park_expected)
    assert not env.model.entries[1].hold and not env.model.entries[1].path_reset
    assert not any(channel == 1 for channel, _ in result.grants), result.grants

    # A later quantum end grants 1 again, as a warm reset slot, and no
    # further park clear follows
    for _ in range(3):
        cleared, result = await apply_only_clears(env, active, True)
        assert env.park_expected == [], env.park_expected
        if env.model.entries[1].hold:
            break
    assert env.model.entries[1].hold, "channel 1 was never granted again"
    new_slot = env.model.entries[1].slot
    assert (1, new_slot) in result.grants, result.grants
    await apply_only_clears(env, active, False)
    assert env.park_expected == []
    entries = {entry[0]: entry for entry in env.log["stream"]}
    assert entries[new_slot][1:5] == (1, 1, 1, 1), entries[new_slot]
    env.report("path_change_regrant_later")


@cocotb.test()
async def path_change_after_regrant(dut):
    """The detector update of a deferred path change arrives one PROCESS
    after its channel lost a slot at a quantum end and was granted another
    in the same BOUNDARY. The new slot first warm-loads the park region, and
    the apply beat after the update resets it and clears park-valid, as for
    a slot that was kept."""
    env, active = await three_holders(dut, 53)

    # New calls on 0 and 1 and a poor ERLE on 2, with no detector update yet
    for c in (0, 1):
        env.cfg[c]["enable"] = 1
    assert env.rule_holds()
    old_slot = env.model.entries[2].slot
    poor = [(c, model_lib.CLS_XFER, int(c == 2), 1) for c in range(env.channels)]
    _, result = await apply_only_clears(env, poor, True)
    assert (2, old_slot) in result.releases, result.releases
    new_slot = env.model.entries[2].slot
    assert new_slot != old_slot and (2, new_slot) in result.grants, result.grants
    assert not env.model.entries[2].path_reset

    # The new slot warm-loads while the detector update is taken
    cleared, _ = await apply_only_clears(env, poor + [(2, model_lib.CLS_DTD, 1, 0)], False)
    assert cleared == [] and env.park_expected == [], (cleared, env.park_expected)
    entries = {entry[0]: entry for entry in env.log["stream"]}
    assert entries[new_slot][1:5] == (1, 2, 1, 1), entries[new_slot]
    assert env.model.entries[2].path_reset

    # The next apply beat resets the new slot without a warm read
    await path_reset_of_channel_2(env, active, new_slot)
    env.report("path_change_after_regrant")


@cocotb.test()
async def path_change_reset(dut):
    """A path change on a holder, with no new call, tail change, grant or
    lost frame, resets its slot once without a warm read. A detector update
    with the urgent bit clear and one for a channel without a slot reset
    nothing."""
    env = await start(dut, 43)
    assert env.channels == 8 and env.groups == 2
    active = [(c, model_lib.CLS_XFER, 0, 1) for c in range(env.channels)]
    for c in range(4):
        env.cfg[c]["enable"] = 1

    # Grants, then one period with no reset pending
    for _ in range(3):
        await apply_only_clears(env, active, False)
    assert holding(env) == [0, 1, 2, 3]
    assert not any(entry[3] or entry[4] for entry in env.log["stream"])

    # Path change on 1, an update without urgency on 2 and one on idle 5
    updates = active + [(1, model_lib.CLS_DTD, 1, 0), (2, model_lib.CLS_DTD, 0, 0),
                        (5, model_lib.CLS_DTD, 1, 0)]
    cleared, result = await apply_only_clears(env, updates, False)
    assert cleared == [] and not result.grants and not result.releases
    assert env.model.channel_class(1) == model_lib.URGENT

    # The next apply pass resets only the slot of 1, without a warm read
    slot = env.model.entries[1].slot
    cleared, _ = await apply_only_clears(env, active, False)
    assert cleared == [slot], cleared
    for entry in env.log["stream"]:
        want = (1, 0) if entry[0] == slot else (0, 0)
        assert entry[3:5] == want, entry

    # The apply beat cleared the flag, so the reset is not repeated
    cleared, _ = await apply_only_clears(env, active, False)
    assert cleared == []
    assert not any(entry[3] or entry[4] for entry in env.log["stream"])
    assert holding(env) == [0, 1, 2, 3]
    env.report("path_change_reset")


@cocotb.test()
async def stats_before_alloc_done(dut):
    """BOUNDARY ends with alloc_done, so every SLOT_TIME and STATE update of
    its passes must have left by then. Grants with a slow statistics port
    and a fast copy engine."""
    env = await start(dut, 41, ready_rate=1.0)
    env.stat_rate = 0.1
    env.check_stats_at_done = True
    env.quantum = 2
    for c in range(env.channels):
        env.cfg[c].update(enable=1)
    urgent = [(c, model_lib.CLS_XFER, 1, 1) for c in range(env.channels)]
    for _ in range(3 * env.quantum):
        await env.period(cls_updates=urgent)


# -----------------------------------------------------------------------------
# Slots granted between quantum ends
# -----------------------------------------------------------------------------
def paused_urgent(env, paused):
    """Every channel active and urgent by ERLE, the paused ones with the tone
    disabler's detection set."""
    updates = [(c, model_lib.CLS_XFER, 1, 1) for c in range(env.channels)]
    updates += [(c, model_lib.CLS_TONE, 0, int(c not in paused)) for c in range(env.channels)]
    return updates


async def probed_quantum_end(env, cls_updates, channel, **fields):
    """A quantum-end period, and whether channel would also win it if its
    entry held the given fields, taken from a copy of the model."""
    await env.commit()
    await env.process(cls_updates)
    probe = copy.deepcopy(env.model)
    for name, value in fields.items():
        setattr(probe.entries[channel], name, value)
    won = channel in probe.boundary(True, reserve=env.reserve).info["quantum"]["winners"]
    result = await env.boundary(True)
    await env.cycles(3)
    return result, won


def split_groups(env, reserve):
    """Channels 0 to 3 in group 0 and 4 to 7 in group 1."""
    assert env.channels == 8 and env.groups == 2
    env.reserve = reserve
    for c in range(env.channels):
        env.cfg[c]["group"] = 0 if c < 4 else 1


async def capped_waiter(dut, seed):
    """Channels 0, 2, 5 and 7 hold every slot after a quantum end whose cap
    of group 0 left channel 3 waiting with AGE 1."""
    env = await start(dut, seed, ready_rate=1.0)
    split_groups(env, [2, 0])
    for c in (0, 2, 3, 5, 7):
        env.cfg[c]["enable"] = 1
    assert env.rule_holds()
    await env.period(quantum_end=True, cls_updates=paused_urgent(env, set()))
    assert holding(env) == [0, 2, 5, 7], holding(env)
    assert env.model.entries[3].age == 1
    return env


@cocotb.test()
async def mid_quantum_grant_keeps(dut):
    """A channel that lost a quantum end while waiting is granted a freed
    slot in mid-quantum. At the next quantum end it ranks at its waiting
    level with AGE 1, takes a reserved pick ahead of a new call that comes
    earlier in walk order with AGE 0, and keeps the slot with no CLEAR and
    no release."""
    env = await capped_waiter(dut, 61)

    # 0 pauses for a period and its slot goes to 3
    result = await env.period(quantum_end=False, cls_updates=paused_urgent(env, {0}))
    entry = env.model.entries[3]
    assert result.grants == [(3, entry.slot)], result.grants
    assert not entry.held_full and entry.age == 1
    slot = entry.slot

    # New calls on 1, 4 and 6, then 3 outranks 0 and 1 at the quantum end
    for c in (1, 4, 6):
        env.cfg[c]["enable"] = 1
    assert env.rule_holds()
    assert env.model.pointer == 0
    result, won_at_age_zero = await probed_quantum_end(env, paused_urgent(env, set()), 3, age=0)
    info = result.info["quantum"]
    assert 3 in info["winners"] and 3 not in info["full"] and 1 not in info["winners"]
    assert not won_at_age_zero, "channel 3 wins without its AGE"
    assert entry.hold and entry.slot == slot and entry.held_full and entry.age == 0
    assert not any(channel == 3 for channel, _ in result.releases + result.grants)
    assert not any(command[1] == 3 for command in result.copies), result.copies
    env.report("mid_quantum_grant_keeps")


@cocotb.test()
async def mid_quantum_grant_loses_then_wins(dut):
    """A channel granted a slot in mid-quantum with AGE 0 ranks at level 3
    at the next quantum end and loses the reservation of its group to an
    urgent waiter earlier in walk order. It leaves with AGE 1 and must win
    the quantum end after, ahead of new calls earlier in walk order, and
    hold the slot for the whole quantum."""
    env = await start(dut, 67, ready_rate=1.0)
    split_groups(env, [2, 1])

    # 1, 2, 3 and 7 take every slot at a frame boundary, and 4 waits
    for c in (1, 2, 3, 7):
        env.cfg[c]["enable"] = 1
    await env.period(quantum_end=False, cls_updates=paused_urgent(env, set()))
    env.cfg[4]["enable"] = 1
    assert env.rule_holds()
    await env.period(quantum_end=False, cls_updates=paused_urgent(env, set()))
    assert holding(env) == [1, 2, 3, 7], holding(env)
    assert not any(env.model.entries[c].held_full for c in (1, 2, 3, 7))
    assert env.model.entries[7].age == 0
    slot = env.model.entries[7].slot

    # 4 takes the reservation of group 1 and the cap leaves no general pick
    result = await env.period(quantum_end=True, cls_updates=paused_urgent(env, set()))
    info = result.info["quantum"]
    assert 7 in info["urgent"] and 7 not in info["full"]
    assert 4 in info["winners"] and 7 not in info["winners"]
    assert (7, slot) in result.releases, result.releases
    entry = env.model.entries[7]
    assert not entry.hold and entry.age == 1

    # New calls on 0, 5 and 6 wait, then 7 takes the reservation of group 1
    for c in (0, 5, 6):
        env.cfg[c]["enable"] = 1
    assert env.rule_holds()
    await env.period(quantum_end=False, cls_updates=paused_urgent(env, set()))
    assert not entry.hold
    assert env.model.walk().index(5) < env.model.walk().index(7)
    result, won_at_age_zero = await probed_quantum_end(env, paused_urgent(env, set()), 7, age=0)
    assert 7 in result.info["quantum"]["winners"], result.info["quantum"]
    assert not won_at_age_zero, "channel 7 wins without its AGE"
    assert entry.hold and entry.held_full and (7, entry.slot) in result.grants
    env.report("mid_quantum_grant_loses_then_wins")


@cocotb.test()
async def release_timing_attack(dut):
    """Every channel is urgent and no group reserves a slot. After each
    quantum end the three channels other than 7 that hold no slot set
    BYPASS, a holder other than 7 then sets BYPASS so that its slot goes to
    7 at the next BOUNDARY, and all four clear BYPASS for the quantum end.
    Each mid-quantum grant of 7 must be followed by a whole holding within
    two quantum ends."""
    env = await start(dut, 71, ready_rate=1.0)
    assert env.channels == 8
    quanta = 6
    urgent = paused_urgent(env, set())

    # Quantum ends without requesters move the tie pointer to 4
    for _ in range(4):
        await env.period(quantum_end=True)
    assert env.model.pointer == 4

    # New calls on 0 to 6 at a quantum end leave 1, 2 and 3 waiting, and 7
    # starts its call after it
    for c in range(7):
        env.cfg[c]["enable"] = 1
    await env.period(quantum_end=True, cls_updates=urgent)
    assert holding(env) == [0, 4, 5, 6], holding(env)
    env.cfg[7]["enable"] = 1

    ends = 0
    grants = []
    whole = []
    part_losses = 0
    for _ in range(quanta):
        entry = env.model.entries[7]

        # Channels left without a slot step aside
        waiting = [c for c in env.model.walk() if c != 7 and not env.model.entries[c].hold]
        for c in waiting[:3]:
            env.cfg[c]["bypass"] = 1
        await env.period(quantum_end=False, cls_updates=urgent)

        # A holder steps aside so that 7 takes its slot
        if not entry.hold:
            holder = next(c for c in env.model.walk() if c != 7 and env.model.entries[c].hold)
            env.cfg[holder]["bypass"] = 1
            result = await env.period(quantum_end=False, cls_updates=urgent)
            assert result.grants == [(7, entry.slot)], result.grants
            assert not entry.held_full
            grants.append(ends)
        else:
            await env.period(quantum_end=False, cls_updates=urgent)

        # Every channel requests at the quantum end
        for c in range(env.channels):
            env.cfg[c]["bypass"] = 0
        part = entry.hold and not entry.held_full
        await env.period(quantum_end=True, cls_updates=urgent)
        ends += 1
        if entry.hold and entry.held_full:
            whole.append(ends)
        elif part:
            part_losses += 1

    for granted in grants:
        assert any(granted < end <= granted + 2 for end in whole), (
            f"channel 7 granted in mid-quantum after quantum end {granted}, "
            f"whole holdings from quantum ends {whole}")
    assert len(grants) >= 2 and part_losses >= 1, (grants, part_losses)
    dut._log.info("release_timing_attack: mid-quantum grants of 7 after quantum ends %s, "
                  "whole holdings from %s", grants, whole)
    env.report("release_timing_attack")


@cocotb.test()
async def scan_release_keeps_age(dut):
    """A channel with AGE 1 is granted a slot in mid-quantum and then stops
    requesting, so the scan pass releases it. It requests again before the
    quantum end and is overdue there, taking a reserved pick ahead of a new
    call earlier in walk order."""
    env = await capped_waiter(dut, 73)
    entry = env.model.entries[3]

    # 0 pauses and its slot goes to 3
    await env.period(quantum_end=False, cls_updates=paused_urgent(env, {0}))
    assert entry.hold and not entry.held_full and entry.age == 1
    slot = entry.slot

    # 3 pauses, the scan pass releases it, and 0 takes the slot back
    result = await env.period(quantum_end=False, cls_updates=paused_urgent(env, {3}))
    assert (3, slot) in result.releases and result.grants == [(0, slot)], result
    assert not entry.hold and not entry.held_full and entry.age == 1

    # 3 requests again among new calls on 1, 4 and 6
    for c in (1, 4, 6):
        env.cfg[c]["enable"] = 1
    assert env.rule_holds()
    assert env.model.pointer == 0
    result, won_at_age_zero = await probed_quantum_end(env, paused_urgent(env, set()), 3, age=0)
    info = result.info["quantum"]
    assert 3 in info["winners"] and 1 not in info["winners"], info
    assert not won_at_age_zero, "channel 3 wins without its AGE"
    assert entry.hold and entry.held_full and (3, entry.slot) in result.grants
    env.report("scan_release_keeps_age")


# -----------------------------------------------------------------------------
# Holders without HELD_FULL at a quantum end
# -----------------------------------------------------------------------------
class CheckerProbe:
    """Free-slot FIFO strobes and the antecedent of a_urgent_two_quanta, read
    from the bound checker at every falling edge."""

    def __init__(self, dut):
        self.dut = dut
        self.checker = dut.u_slec_sched_alloc_checker
        self.pops = 0
        self.pushes = 0
        self.armed = {}
        self.task = cocotb.start_soon(self.run())

    def clear(self):
        self.pops = 0
        self.pushes = 0
        self.armed = {}

    async def run(self):
        checker = self.checker
        while True:
            await FallingEdge(self.dut.clk)
            if not int(self.dut.rst_n.value):
                continue
            self.pops += int(checker.free_pop.value)
            self.pushes += int(checker.free_push.value)
            if not int(checker.release_step.value):
                continue
            channel = int(checker.release_channel_step.value)
            armed = (int(checker.bound_ok_reg.value) and int(checker.bound_prev_reg.value)
                     and int(checker.layout_kept_reg.value)
                     and int(checker.lost_urgent_reg[channel].value)
                     and int(checker.release_class.value) == model_lib.URGENT
                     and not int(checker.release_full.value))
            if armed:
                self.armed[channel] = bool(int(checker.release_pick.value))


@cocotb.test()
async def partial_winner_keeps_one_slot(dut):
    """Channels 0 to 3 take every slot at a frame boundary that is not a
    quantum end, so they hold without HELD_FULL. At the next quantum end all
    eight channels are urgent at level 3 and 0 to 3 win in walk order. Each
    must keep its own slot with no grant, CLEAR, release or FIFO access."""
    env = await start(dut, 79, ready_rate=1.0)
    assert env.channels == 8 and env.reserve == [0, 0]
    probe = CheckerProbe(dut)
    active = [(c, model_lib.CLS_XFER, 0, 1) for c in range(env.channels)]

    # New calls on every channel, granted in walk order
    for c in range(env.channels):
        env.cfg[c]["enable"] = 1
    result = await env.period(quantum_end=False, cls_updates=active)
    assert result.grants == [(c, c) for c in range(4)], result.grants
    assert probe.pops == 4, probe.pops
    slots = {c: env.model.entries[c].slot for c in range(4)}
    for c in range(env.channels):
        entry = env.model.entries[c]
        assert entry.sticky and entry.age == 0 and not entry.held_full, (c, entry)

    # Quantum end with every channel urgent and waiting
    probe.clear()
    result = await env.period(quantum_end=True, cls_updates=active)
    info = result.info["quantum"]
    assert info["urgent"] == set(range(env.channels)), info
    assert info["caps"] and info["full"] == set(), info
    assert (info["winners"] & info["holders"]) - info["full"] == {0, 1, 2, 3}, info
    assert not result.grants and not result.releases and not result.copies, result
    assert not env.log["grants"] and not env.log["releases"] and not env.log["copies"]
    assert probe.pops == 0 and probe.pushes == 0, (probe.pops, probe.pushes)

    # Winners now hold whole quanta, losers wait with AGE 1
    for c in range(env.channels):
        entry = env.model.entries[c]
        if c < 4:
            assert entry.hold and entry.slot == slots[c] and entry.held_full, (c, entry)
            assert entry.age == 0, (c, entry)
        else:
            assert not entry.hold and entry.age == 1, (c, entry)
    assert not env.model.free and env.model.pointer == 4
    probe.task.cancel()
    env.report("partial_winner_keeps_one_slot")


@cocotb.test()
async def path_change_after_quantum_grant(dut):
    """Channel 6 loses a capped quantum end and is granted the last slot by
    the frame-boundary pass of the same BOUNDARY. A path change in the next
    quantum clears its HELD_FULL, it loses the next quantum end with AGE 0,
    gets no slot in that BOUNDARY, and must win the quantum end after it."""
    env = await start(dut, 83, ready_rate=1.0)
    assert env.channels == 8 and env.groups == 2
    probe = CheckerProbe(dut)
    env.reserve = [2, 0]
    for c in range(env.channels):
        env.cfg[c]["enable"] = 1
    assert env.rule_holds()

    # Quantum end 1, with 0 to 2 held back by the tone disabler
    result = await env.period(quantum_end=True, cls_updates=paused_classes(env, {0, 1, 2}))
    info = result.info["quantum"]
    assert info["demand"][0] == 5 and info["quota"][0] == 2 and info["caps"], info
    assert info["winners"] == {3, 4, 5}, info
    entry = env.model.entries[6]
    assert entry.hold and entry.held_full and entry.age == 0
    assert (6, entry.slot) in result.grants, result.grants
    assert not env.model.entries[7].hold and env.model.entries[7].age == 1
    assert env.model.pointer == 1

    # Path change on 6, BYPASS on 3 and 4, new calls on 1 and 2
    for c in (3, 4):
        env.cfg[c]["bypass"] = 1
    env.new_call.update((1, 2))
    slot = entry.slot
    updates = paused_classes(env, {0}) + [(6, model_lib.CLS_DTD, 1, 0)]
    result = await env.period(quantum_end=False, cls_updates=updates)
    assert entry.hold and entry.slot == slot and not entry.held_full and entry.age == 0
    assert env.model.channel_class(6, True) == model_lib.URGENT
    assert sorted(c for c, _ in result.releases) == [3, 4], result.releases
    assert sorted(c for c, _ in result.grants) == [1, 7], result.grants

    # Quantum end 2. 3 and 4 request again so that the winners take every
    # slot, because the cap would leave one for the frame-boundary pass,
    # which would grant it back to 6 and serve its bound.
    for c in (3, 4):
        env.cfg[c]["bypass"] = 0
    probe.clear()
    result = await env.period(quantum_end=True, cls_updates=paused_classes(env, {0}))
    info = result.info["quantum"]
    assert 6 in info["urgent"] and 6 in info["holders"] and 6 not in info["full"], info
    assert info["winners"] == {1, 2, 3, 7}, info
    assert (6, slot) in result.releases, result.releases
    assert not any(c == 6 for c, _ in result.grants), result.grants
    assert not entry.hold and entry.age == 1
    assert env.model.pointer == 4 and not env.model.free

    # A period without change, then quantum end 3
    await env.period(quantum_end=False, cls_updates=paused_classes(env, {0}))
    assert not entry.hold
    probe.clear()
    result = await env.period(quantum_end=True, cls_updates=paused_classes(env, {0}))
    info = result.info["quantum"]
    assert 6 in info["urgent"] and 6 not in info["holders"] and 6 in info["winners"], info
    assert entry.hold and entry.held_full and (6, entry.slot) in result.grants
    assert probe.armed.get(6) is True, f"a_urgent_two_quanta not armed for 6: {probe.armed}"
    assert env.worst_streak == 1
    probe.task.cancel()
    env.report("path_change_after_quantum_grant")
