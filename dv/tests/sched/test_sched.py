# =============================================================================
# test_sched.py
# Slot allocation unit test entry points
# =============================================================================

import random
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(ROOT / "dv" / "common"))

import runner  # noqa: E402

SOURCES = (runner.read_filelist(ROOT / "rtl" / "common" / "common.f")
           + runner.read_filelist(ROOT / "rtl" / "slec_sched" / "slec_sched_alloc.f")
           + [ROOT / "dv" / "checkers" / "slec_sched_alloc_checker.sv"])

SMALL = ["release_before_grant", "changes_while_holding", "free_slot_latency",
         "reset_in_boundary", "boundary_cycles", "class_updates_at_boundary",
         "reserve_change_before_quantum_end", "overdue_push", "path_change_regrant",
         "path_change_regrant_later", "path_change_after_regrant", "path_change_reset",
         "mid_quantum_grant_keeps", "mid_quantum_grant_loses_then_wins", "release_timing_attack",
         "scan_release_keeps_age", "partial_winner_keeps_one_slot",
         "path_change_after_quantum_grant"]


def run(name, channels, groups, testcase, seed=1):
    runner.run(
        f"sched_{name}",
        "slec_sched_alloc",
        SOURCES,
        "tb_sched",
        parameters={"NUM_CHANNELS": channels, "NUM_GROUPS": groups},
        defines={"SLEC_SCHED_FREE_LAYOUT": 1},
        seed=seed,
        test_dir=HERE,
        extra_env={"SCHED_CHANNELS": str(channels), "SCHED_GROUPS": str(groups),
                   "SCHED_SEED": str(seed)},
        testcase=testcase,
    )


@pytest.mark.parametrize("testcase", SMALL)
def test_sched_directed(testcase):
    run(f"directed_{testcase}", 8, 2, testcase)


def test_sched_regroup():
    run("regroup", 8, 2, "regroup_before_quantum_end")


def test_sched_reserve_change_push():
    run("reserve_change_push", 8, 2, "reserve_change_push")


def test_sched_enable_change_push():
    run("enable_change_push", 8, 3, "enable_change_push")


def test_sched_stats_before_alloc_done():
    run("stats_before_alloc_done", 8, 2, "stats_before_alloc_done")


@pytest.mark.parametrize("testcase", ["review_groups", "caps_case"])
def test_sched_groups(testcase):
    run(testcase, 16, 3, testcase)


@pytest.mark.parametrize("seed", [21, 22, 23])
def test_sched_random(seed):
    run(f"random_{seed}", 16, 4, "random_groups", seed)


@pytest.mark.parametrize("testcase", ["all_urgent", "boundary_cycles"])
def test_sched_full_size(testcase):
    run(f"full_{testcase}", 512, 8, testcase)


# -----------------------------------------------------------------------------
# Sharing rule on the model alone
# -----------------------------------------------------------------------------
def load_model():
    sys.path.insert(0, str(ROOT / "dv" / "model"))
    from slecmodel.adapt import scheduler
    return scheduler


def random_table(model, rng, enable, group, reserve):
    """Table state with up to one free slot, meeting the ownership
    invariants. A holder granted between quantum ends has HELD_FULL clear
    and any AGE, and a whole holding has AGE 0."""
    slots = model.num_slots
    enabled = [c for c in range(model.num_channels) if enable[c]]
    holders = rng.sample(enabled, min(slots, len(enabled)))
    holders = holders[:rng.randint(max(0, len(holders) - 1), len(holders))]
    for c, entry in enumerate(model.entries):
        entry.enable, entry.group, entry.tail = bool(enable[c]), group[c], 1
        entry.act_cur, entry.sticky = True, rng.random() < 0.5
        if c in holders:
            slot = model.free.popleft()
            entry.hold, entry.slot = True, slot
            entry.grant_group = rng.choice([group[c], rng.randrange(model.num_groups)])
            entry.held_full = rng.random() < 0.5
            model.owner[slot] = c
        if entry.enable and not entry.held_full:
            entry.age = rng.randint(0, 3)

    # Every overdue channel lost the last quantum end while waiting, which
    # leaves at most E(g) - R(g) of them in group g
    for g in range(model.num_groups):
        members = [c for c in range(model.num_channels) if enable[c] and group[c] == g]
        overdue = [c for c in members if model.entries[c].age]
        rng.shuffle(overdue)
        for c in overdue[max(0, len(members) - reserve[g]):]:
            model.entries[c].age = 0
    model.pointer = rng.randrange(model.num_channels)
    model.check()


def partial_holders(model, quantum_end):
    """Holders without HELD_FULL and with AGE 1 or more that request at a
    quantum end."""
    return sum(1 for entry in model.entries
               if quantum_end and entry.hold and not entry.held_full and entry.age
               and model.view(entry, True)[0])


def sharing_scenario(lib, seed, caps, channels=16, groups=3, periods=48, pauses=False):
    """Worst run of quantum ends lost in a row by an urgent channel, and the
    quantum ends met by holders granted between quantum ends after a loss.
    With pauses the run starts from a random table state, and channels stop
    requesting for single periods, so slots are freed and granted between
    quantum ends."""
    rng = random.Random(seed)
    slots = channels // 2
    model = lib.SlotScheduler(channels, slots, groups)
    if not caps:
        select = model.select
        model.select = lambda c, l, q, on, cap, ex, gen: select(c, l, q, False, cap, ex, gen)
    group = [rng.randrange(groups) for _ in range(channels)]
    enable = [int(rng.random() < 0.9) for _ in range(channels)]
    enabled = [sum(1 for c in range(channels) if enable[c] and group[c] == g)
               for g in range(groups)]
    reserve = [0] * groups
    for _ in range(50):
        trial = [rng.randint(0, 4) for _ in range(groups)]
        if sum(trial) <= slots and \
                sum(max(2 * trial[g], enabled[g]) for g in range(groups)) <= 2 * slots:
            reserve = trial
            break
    quantum = rng.randint(1, 4)
    pattern = rng.randrange(3)
    if pauses:
        random_table(model, rng, enable, group, reserve)
    streak = [0] * channels
    worst = 0
    reached = 0
    for frame in range(periods):
        new_call = frame == 0 and not pauses
        for c in range(channels):
            model.apply(c, enable[c], 0, 0, group[c], 1, int(new_call and enable[c]), 0)
        for c in range(channels):
            if pattern == 0:
                urgent = int(rng.random() < 0.5)
            elif pattern == 1:
                urgent = int((frame // quantum + group[c]) % 2 == 0)
            else:
                urgent = int(frame >= 3 * quantum)
            model.class_update(c, lib.CLS_XFER, urgent, 1)
            if pauses:
                model.class_update(c, lib.CLS_TONE, 0, int(rng.random() > 0.15))
        model.slot_stream(False)
        quantum_end = frame % quantum == quantum - 1
        reached += partial_holders(model, quantum_end)
        result = model.boundary(quantum_end, reserve=reserve)

        # Only a quantum end ends or extends a run. Without pauses every
        # urgent loser counts, evicted whole holders included. With pauses an
        # evicted whole holder can lose the next quantum end to overdue
        # channels, which the bound allows, so only waiting losers count.
        if quantum_end:
            info = result.info["quantum"]
            counted = info["urgent"] - info["full"] if pauses else info["urgent"]
            for c in range(channels):
                lost = c in counted and not model.entries[c].hold
                streak[c] = streak[c] + 1 if lost else 0
        worst = max(worst, max(streak))
    return worst, reached


def test_sched_sharing_rule():
    lib = load_model()
    with_caps = [sharing_scenario(lib, seed, True)[0] for seed in range(400)]
    without_caps = [sharing_scenario(lib, seed, False)[0] for seed in range(400)]
    paused = [sharing_scenario(lib, seed, True, pauses=True) for seed in range(400)]
    broken = sum(1 for worst in without_caps if worst > 1)
    reached = sum(1 for _, count in paused if count)
    print(f"sharing rule: worst run with caps {max(with_caps)}, "
          f"{broken} of 400 scenarios break the bound without caps, "
          f"worst run with pauses {max(worst for worst, _ in paused)}, "
          f"{reached} of 400 reach a partial holding with AGE at a quantum end")
    assert max(with_caps) <= 1
    assert broken > 0
    assert max(worst for worst, _ in paused) <= 1
    assert reached > 100


# -----------------------------------------------------------------------------
# Enable and class changes between quantum ends on the model alone
# -----------------------------------------------------------------------------
def rule_holds(enable, group, reserve, slots):
    groups = len(reserve)
    enabled = [sum(1 for c, on in enumerate(enable) if on and group[c] == g)
               for g in range(groups)]
    return (sum(reserve) <= slots
            and sum(max(2 * reserve[g], enabled[g]) for g in range(groups)) <= 2 * slots)


def enable_scenario(lib, seed, channels, groups):
    """Urgent channels that lose two quantum ends in a row, or None when the
    first quantum end leaves no urgent channel waiting, and the quantum ends
    met by holders granted between quantum ends after a loss."""
    rng = random.Random(seed)
    slots = channels // 2
    model = lib.SlotScheduler(channels, slots, groups)

    # Random table state that meets the ownership invariants and the rule
    for _ in range(100):
        enable = [int(rng.random() < 0.85) for _ in range(channels)]
        group = [rng.randrange(groups) for _ in range(channels)]
        reserve = [rng.randint(0, slots // 2 + 1) for _ in range(groups)]
        if rule_holds(enable, group, reserve, slots):
            break
    else:
        return None, 0
    random_table(model, rng, enable, group, reserve)
    urgent = [rng.random() < 0.8 for _ in range(channels)]
    new_calls = set()
    reached = [0]

    # Group layout and reservations stay, as the bound requires
    def write(count):
        nonlocal enable
        for _ in range(count):
            trial = enable[:]
            trial[rng.randrange(channels)] = int(rng.random() < 0.55)
            if rule_holds(trial, group, reserve, slots):
                new_calls.update(c for c in range(channels) if trial[c] and not enable[c])
                enable = trial

    def period(quantum_end):
        for c in range(channels):
            model.apply(c, enable[c], 0, 0, group[c], 1, int(c in new_calls), 0)
        new_calls.clear()
        for c in range(channels):
            model.class_update(c, lib.CLS_XFER, int(urgent[c]), 1)
        model.slot_stream(False)
        views = [model.view(entry, True) for entry in model.entries]
        waiting = {c for c in range(channels) if views[c][2] == lib.URGENT
                   and not (model.entries[c].hold and model.entries[c].held_full)}
        reached[0] += partial_holders(model, quantum_end)
        demand = model.requesters(True)
        quota = [min(reserve[g], demand[g]) for g in range(groups)]
        bound = sum(max(2 * quota[g], demand[g]) for g in range(groups)) <= 2 * slots
        result = model.boundary(quantum_end, reserve=reserve)
        lost = set()
        if quantum_end:
            lost = waiting - result.info["quantum"]["winners"]
        return lost - {c for c, _ in result.grants}, bound

    # Two quantum ends with ENABLE writes and class changes between. A grant
    # in the period between leaves a loser of the first waiting at the second.
    first, first_bound = period(True)
    if not first:
        return None, reached[0]
    for _ in range(rng.randint(0, 1)):
        write(rng.randint(0, 10))
        period(False)
    write(rng.randint(0, 10))
    for c in range(channels):
        if rng.random() < 0.3:
            urgent[c] = rng.random() < 0.8
    second, second_bound = period(True)
    return first & second if first_bound and second_bound else set(), reached[0]


@pytest.mark.parametrize("channels, groups", [(8, 2), (12, 3)])
def test_sched_enable_changes(channels, groups):
    lib = load_model()
    runs = [enable_scenario(lib, seed, channels, groups) for seed in range(4000)]
    outcomes = [lost for lost, _ in runs]
    reached = [lost for lost in outcomes if lost is not None]
    failed = [(seed, sorted(lost)) for seed, lost in enumerate(outcomes) if lost]
    partial = sum(1 for lost, count in runs if lost is not None and count)
    print(f"enable changes at {channels} channels: {len(reached)} of 4000 scenarios leave an "
          f"urgent channel waiting at the first quantum end, {len(failed)} lose both, "
          f"{partial} of them meet a partial holding with AGE at a quantum end")
    assert len(reached) > 100
    assert partial > 100
    assert not failed, f"urgent channels lose two quantum ends in a row: {failed[:5]}"


# -----------------------------------------------------------------------------
# Overdue exemption with a spare channel on the model alone
# -----------------------------------------------------------------------------
def spare_channel_losses(lib, channels, partial=False):
    """Quantum ends lost in a row by channel 2 when group 1 (channels 3 and
    up, reserving 2 of 4 slots) first loses three or more channels and then
    pushes group 0 (channels 0 to 2) out through its overdue exemption, and
    the holders after the last two quantum ends. With partial set, the
    losers of group 1 take the freed slots between the quantum ends."""
    model = lib.SlotScheduler(channels, 4, 2)
    reserve = [0, 2]
    group = [0 if c < 3 else 1 for c in range(channels)]
    streak = 0
    holders = []

    def period(quantum_end, enabled, requesting, urgent):
        nonlocal streak
        assert rule_holds([int(c in enabled) for c in range(channels)], group, reserve, 4)
        for c in range(channels):
            model.apply(c, int(c in enabled), 0, 0, group[c], 1, 0, 0)
            model.class_update(c, lib.CLS_TONE, 0, int(c in requesting))
            model.class_update(c, lib.CLS_XFER, int(c in urgent), 1)
        model.slot_stream(False)
        entry = model.entries[2]
        waiting = (model.channel_class(2, True) == lib.URGENT
                   and not (entry.hold and entry.held_full))
        model.boundary(quantum_end, reserve=reserve)
        if quantum_end:
            streak = streak + 1 if waiting and not entry.hold else 0

    # Group 1 loses all but its two reserved channels to 0 and 1
    first = {0, 1} | set(range(3, channels))
    period(True, first, first, {0, 1})
    evicted = min(c for c in range(3, channels) if model.entries[c].hold)
    losers = {c for c in range(3, channels) if not model.entries[c].hold}

    # 0 and 1 are released, the losers pause or take the freed slots, and a
    # holder of group 1 is disabled so that channel 2 can be enabled
    kept = {c for c in range(3, channels) if model.entries[c].hold} - {evicted}
    second = (first - {evicted}) | {2}
    period(False, second, kept | losers if partial else kept, set())
    granted = {c for c in losers if model.entries[c].hold}
    assert len(granted) == (3 if partial else 0)
    assert all(model.entries[c].age == 1 and not model.entries[c].held_full for c in granted)
    for _ in range(2):
        period(True, second, second, second - {evicted})
        holders.append({c for c in range(channels) if model.entries[c].hold})
    return streak, holders


def test_sched_spare_channel():
    lib = load_model()
    # The same writes at the specified 8 channels leave a run of at most one.
    # Losers that hold slots granted between quantum ends rank as if they had
    # waited, so the quantum ends pick the same winners.
    streak, holders = spare_channel_losses(lib, 8)
    assert streak <= 1
    assert spare_channel_losses(lib, 8, partial=True) == (streak, holders)
    streak, holders = spare_channel_losses(lib, 9)
    assert streak == 2
    assert spare_channel_losses(lib, 9, partial=True) == (streak, holders)
    print("spare channel: with 9 channels and 4 slots channel 2 loses two quantum ends in a row, "
          "also when the losers of group 1 hold slots granted between quantum ends")
