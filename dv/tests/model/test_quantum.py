# =============================================================================
# test_quantum.py
# Quantum ends around QUANTUM writes
# =============================================================================

import pytest

from slecmodel.adapt import AdaptSystem

CHANNELS = 8
SLOTS = 4
START = 24

# Intervals of 64 samples and D = 1 give a transfer span of 16 frames, the
# shortest QUANTUM that the transfer rule accepts with a channel enabled
SHORT_SPAN = dict(msel=0, qualify_count=1)

# Far-end speech on every channel keeps all eight requesting
FAR_END = [3000, -2000, 1000, -3000, 2000, -1000, 3000, -2000]
NEAR_END = [0] * 8


def run(writes, periods, enabled=CHANNELS):
    """Periods whose BOUNDARY ends a quantum, and those that release a slot.
    writes maps a period index to the QUANTUM value written before it."""
    system = AdaptSystem(num_channels=CHANNELS, num_taps=64, num_slots=SLOTS, quantum=START)
    for channel in range(enabled):
        system.configure(channel, enable=True, tail=1, **SHORT_SPAN)
    ends, releases = [], []
    for index in range(periods):
        if index in writes:
            system.quantum = writes[index]
        output = system.period({c: (FAR_END, NEAR_END) for c in range(CHANNELS)})
        if output.quantum_end:
            ends.append(index)
        if output.releases:
            releases.append(index)
    return ends, releases


# -----------------------------------------------------------------------------
# Writes in mid-quantum
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("writes, expected", [
    ({}, [23, 47, 71, 95]),
    ({3: 29}, [23, 52, 81]),
    ({3: 17}, [23, 40, 57, 74]),
    ({20: 16}, [23, 39, 55, 71]),
    ({20: 20}, [23, 43, 63, 83]),
    ({2: 30, 5: 17}, [23, 40, 57, 74]),
], ids=["none", "longer", "shorter", "below_counted", "equal_to_counted",
        "last_write_counts"])
def test_running_quantum_keeps_length(writes, expected):
    ends, _ = run(writes, expected[-1] + 1)
    assert ends == expected


# A QUANTUM of 1 is legal only while every channel is disabled
def test_one_frame_quantum():
    ends, _ = run({10: 1}, 28, enabled=0)
    assert ends == [23, 24, 25, 26, 27]


# -----------------------------------------------------------------------------
# Writes between a quantum end and the next BOUNDARY
# -----------------------------------------------------------------------------
def test_write_after_quantum_end_sets_next_quantum():
    ends, _ = run({24: 17}, 58)
    assert ends == [23, 40, 57]


def test_write_before_first_boundary_after_reset():
    ends, _ = run({0: 19}, 57)
    assert ends == [18, 37, 56]


# -----------------------------------------------------------------------------
# Slot holding follows the quantum ends
# -----------------------------------------------------------------------------
def test_slots_change_hands_only_at_quantum_ends():
    ends, releases = run({3: 29, 28: 16}, 101)
    assert ends == [23, 52, 68, 84, 100]
    assert set(releases) <= set(ends)

    # The first BOUNDARY grants 0 to 3 between quantum ends, so they rank as
    # waiting at the first quantum end and keep their slots, being first in
    # walk order
    assert releases == ends[1:]
