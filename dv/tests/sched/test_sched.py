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
         "path_change_regrant_later", "path_change_after_regrant", "path_change_reset"]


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


def sharing_scenario(lib, seed, caps, channels=16, groups=3, periods=48):
    """Worst run of quantum ends lost in a row by an urgent channel."""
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
    streak = [0] * channels
    worst = 0
    for frame in range(periods):
        for c in range(channels):
            model.apply(c, enable[c], 0, 0, group[c], 1, int(frame == 0 and enable[c]), 0)
        for c in range(channels):
            if pattern == 0:
                urgent = int(rng.random() < 0.5)
            elif pattern == 1:
                urgent = int((frame // quantum + group[c]) % 2 == 0)
            else:
                urgent = int(frame >= 3 * quantum)
            model.class_update(c, lib.CLS_XFER, urgent, 1)
        model.slot_stream(False)
        quantum_end = frame % quantum == quantum - 1
        result = model.boundary(quantum_end, reserve=reserve)
        for c in range(channels):
            if model.entries[c].hold:
                streak[c] = 0
            elif quantum_end and c in result.info["quantum"]["urgent"]:
                streak[c] += 1
            elif quantum_end:
                streak[c] = 0
        worst = max(worst, max(streak))
    return worst


def test_sched_sharing_rule():
    lib = load_model()
    with_caps = [sharing_scenario(lib, seed, True) for seed in range(400)]
    without_caps = [sharing_scenario(lib, seed, False) for seed in range(400)]
    broken = sum(1 for worst in without_caps if worst > 1)
    print(f"sharing rule: worst run with caps {max(with_caps)}, "
          f"{broken} of 400 scenarios break the bound without caps")
    assert max(with_caps) <= 1
    assert broken > 0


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
    first quantum end leaves no urgent channel waiting."""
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
        return None
    enabled = [c for c in range(channels) if enable[c]]
    holders = rng.sample(enabled, min(slots, len(enabled)))
    holders = holders[:rng.randint(max(0, len(holders) - 1), len(holders))]
    for c, entry in enumerate(model.entries):
        entry.enable, entry.group, entry.tail = bool(enable[c]), group[c], 1
        entry.act_cur, entry.sticky = True, rng.random() < 0.5
        if c in holders:
            slot = model.free.popleft()
            entry.hold, entry.slot = True, slot
            entry.grant_group = rng.choice([group[c], rng.randrange(groups)])
            entry.held_full = rng.random() < 0.5
            model.owner[slot] = c
        elif entry.enable:
            entry.age = rng.randint(0, 3)
    model.pointer = rng.randrange(channels)
    urgent = [rng.random() < 0.8 for _ in range(channels)]
    new_calls = set()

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
        waiting = {c for c in range(channels)
                   if views[c][2] == lib.URGENT and not model.entries[c].hold}
        demand = model.requesters(True)
        quota = [min(reserve[g], demand[g]) for g in range(groups)]
        bound = sum(max(2 * quota[g], demand[g]) for g in range(groups)) <= 2 * slots
        result = model.boundary(quantum_end, reserve=reserve)
        lost = set()
        if quantum_end:
            lost = waiting - result.info["quantum"]["winners"]
        return lost - {c for c, _ in result.grants}, bound

    # Two quantum ends with ENABLE writes and class changes between
    first, first_bound = period(True)
    if not first:
        return None
    for _ in range(rng.randint(0, 1)):
        write(rng.randint(0, 10))
        period(False)
        first = {c for c in first if not model.entries[c].hold}
    write(rng.randint(0, 10))
    for c in range(channels):
        if rng.random() < 0.3:
            urgent[c] = rng.random() < 0.8
    second, second_bound = period(True)
    return first & second if first_bound and second_bound else set()


@pytest.mark.parametrize("channels, groups", [(8, 2), (12, 3)])
def test_sched_enable_changes(channels, groups):
    lib = load_model()
    outcomes = [enable_scenario(lib, seed, channels, groups) for seed in range(4000)]
    reached = [lost for lost in outcomes if lost is not None]
    failed = [(seed, sorted(lost)) for seed, lost in enumerate(outcomes) if lost]
    print(f"enable changes at {channels} channels: {len(reached)} of 4000 scenarios leave an "
          f"urgent channel waiting at the first quantum end, {len(failed)} lose both")
    assert len(reached) > 100
    assert not failed, f"urgent channels lose two quantum ends in a row: {failed[:5]}"


# -----------------------------------------------------------------------------
# Overdue exemption with a spare channel on the model alone
# -----------------------------------------------------------------------------
def spare_channel_losses(lib, channels):
    """Quantum ends lost in a row by channel 2 when group 1 (channels 3 and
    up, reserving 2 of 4 slots) first loses three or more channels and then
    pushes group 0 (channels 0 to 2) out through its overdue exemption."""
    model = lib.SlotScheduler(channels, 4, 2)
    reserve = [0, 2]
    group = [0 if c < 3 else 1 for c in range(channels)]
    streak = 0

    def period(quantum_end, enabled, requesting, urgent):
        nonlocal streak
        assert rule_holds([int(c in enabled) for c in range(channels)], group, reserve, 4)
        for c in range(channels):
            model.apply(c, int(c in enabled), 0, 0, group[c], 1, 0, 0)
            model.class_update(c, lib.CLS_TONE, 0, int(c in requesting))
            model.class_update(c, lib.CLS_XFER, int(c in urgent), 1)
        model.slot_stream(False)
        waiting = model.channel_class(2, True) == lib.URGENT and not model.entries[2].hold
        model.boundary(quantum_end, reserve=reserve)
        if quantum_end:
            streak = streak + 1 if waiting and not model.entries[2].hold else 0

    # Group 1 loses all but its two reserved channels to 0 and 1
    first = {0, 1} | set(range(3, channels))
    period(True, first, first, {0, 1})
    evicted = min(c for c in range(3, channels) if model.entries[c].hold)

    # 0 and 1 are released, the losers pause, and a holder of group 1 is
    # disabled so that channel 2 can be enabled
    kept = {c for c in range(3, channels) if model.entries[c].hold} - {evicted}
    second = (first - {evicted}) | {2}
    period(False, second, kept, set())
    period(True, second, second, second - {evicted})
    period(True, second, second, second - {evicted})
    return streak


def test_sched_spare_channel():
    lib = load_model()
    # The same writes at the specified 8 channels leave a run of at most one
    assert spare_channel_losses(lib, 8) <= 1
    assert spare_channel_losses(lib, 9) == 2
    print("spare channel: with 9 channels and 4 slots channel 2 loses two quantum ends in a row")
