# =============================================================================
# test_quantum.py
# Quantum ends around QUANTUM writes
# =============================================================================

import pytest

from slecmodel.adapt import AdaptSystem

CHANNELS = 8
SLOTS = 4
START = 8

# Far-end speech on every channel keeps all eight requesting
FAR_END = [3000, -2000, 1000, -3000, 2000, -1000, 3000, -2000]
NEAR_END = [0] * 8


def run(writes, periods):
    """Periods whose BOUNDARY ends a quantum, and those that release a slot.
    writes maps a period index to the QUANTUM value written before it."""
    system = AdaptSystem(num_channels=CHANNELS, num_taps=64, num_slots=SLOTS, quantum=START)
    for channel in range(CHANNELS):
        system.configure(channel, enable=True, tail=1)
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
    ({}, [7, 15, 23, 31]),
    ({3: 13}, [7, 20, 33]),
    ({3: 3}, [7, 10, 13, 16]),
    ({6: 2}, [7, 9, 11, 13]),
    ({6: 6}, [7, 13, 19, 25]),
    ({2: 12, 5: 3}, [7, 10, 13, 16]),
    ({10: 1}, [7, 15, 16, 17, 18]),
], ids=["none", "longer", "shorter", "below_counted", "equal_to_counted",
        "last_write_counts", "one_frame"])
def test_running_quantum_keeps_length(writes, expected):
    ends, _ = run(writes, expected[-1] + 1)
    assert ends == expected


# -----------------------------------------------------------------------------
# Writes between a quantum end and the next BOUNDARY
# -----------------------------------------------------------------------------
def test_write_after_quantum_end_sets_next_quantum():
    ends, _ = run({8: 3}, 15)
    assert ends == [7, 10, 13]


def test_write_before_first_boundary_after_reset():
    ends, _ = run({0: 5}, 15)
    assert ends == [4, 9, 14]


# -----------------------------------------------------------------------------
# Slot holding follows the quantum ends
# -----------------------------------------------------------------------------
def test_slots_change_hands_only_at_quantum_ends():
    ends, releases = run({3: 13, 12: 4}, 34)
    assert ends == [7, 20, 24, 28, 32]
    assert set(releases) <= set(ends)
    assert releases[:3] == ends[:3]
