# =============================================================================
# test_adapt_corners.py
# Eviction-frame transfer, power floor, clipping, change in hangover
# =============================================================================

import numpy as np
from slecmodel.adapt import CLEAR, TRANSFER, AdaptSystem
from slecmodel.adapt.fixed import INT16_MAX, INT24_MAX
from scenarios import FRAME_SAMPLES, channel_signal, measurement_signal, run_fixed, signals

TAPS = 256
HANG_FRAMES = 128


def feed(model, runs, frames, start=0, observer=None):
    for frame in range(start, start + frames):
        output = model.period({c: (r.receive_in[frame], r.send_in[frame])
                               for c, r in enumerate(runs) if r is not None})
        if observer:
            observer(frame, output)


# -----------------------------------------------------------------------------
# Transfer that qualifies in the frame its slot is evicted
# -----------------------------------------------------------------------------
def test_transfer_in_eviction_frame():
    rng = np.random.default_rng(41)
    path = signals.sparse_echo_path(rng, max_delay=100, max_length=TAPS)
    run = channel_signal(rng, 1200, path)
    other = channel_signal(rng, 1200, signals.sparse_echo_path(rng, max_delay=100,
                                                               max_length=TAPS))

    # Channel 0 alone gives the transfer frames and the expected foreground
    reference = AdaptSystem(num_channels=8, num_taps=TAPS, num_slots=1, quantum=65535)
    reference.configure(0, enable=True, tail=TAPS // 64)
    foregrounds = {}

    def keep(frame, output):
        if output.transfers:
            foregrounds[frame] = reference.memory.foreground[0].copy()
    feed(reference, [run], 1200, observer=keep)
    assert len(foregrounds) >= 2, "reference made fewer than two transfers"
    eviction = sorted(foregrounds)[1]

    # Channel 1 waits urgent and loses a first quantum end to channel 0, which
    # comes first in walk order. It is overdue at the second, placed at that
    # frame, which evicts channel 0.
    first = 64
    model = AdaptSystem(num_channels=8, num_taps=TAPS, num_slots=1, quantum=first)
    model.configure(0, enable=True, tail=TAPS // 64)
    model.configure(1, enable=True, tail=TAPS // 64)
    seen = {}

    def check(frame, output):
        if frame == 0:
            model.quantum = eviction + 1 - first
        if frame == first - 1:
            assert output.quantum_end and not output.releases
            assert model.sched.entries[0].held_full and model.sched.entries[1].age == 1
        if frame == eviction:
            assert output.quantum_end
            seen["copies"] = [(kind, channel, slot) for kind, channel, slot, _ in output.copies]
            seen["releases"] = output.releases
    feed(model, [run, other], eviction + 1, observer=check)

    print(f"\neviction at frame {eviction}, copies {seen['copies']}")
    assert seen["copies"] == [(TRANSFER, 0, 0), (CLEAR, 1, 0)]
    assert seen["releases"] == [(0, 0)]
    assert model.memory.fg_valid[0] and model.memory.park_valid[0]
    assert np.array_equal(model.memory.foreground[0], foregrounds[eviction])
    assert np.array_equal(model.memory.park[0], model.memory.foreground[0])
    assert not model.memory.background[0].any(), "new owner did not start from zero"


# -----------------------------------------------------------------------------
# Near-silent receive-in held at the power floor
# -----------------------------------------------------------------------------
def test_near_silent_receive_in():
    rng = np.random.default_rng(42)
    path = signals.sparse_echo_path(rng, max_delay=100, max_length=TAPS)
    quiet, loud = 600, 2000
    quiet_run = channel_signal(rng, quiet, path, level_dbfs=-84.0)
    loud_run = channel_signal(rng, loud, path)
    run = quiet_run
    run.receive_in = np.concatenate([quiet_run.receive_in, loud_run.receive_in])
    run.send_in = np.concatenate([quiet_run.send_in, loud_run.send_in])

    floor_power = 16 << 16
    peaks = {"power": 0, "coefficient": 0, "transfers": 0}

    def watch(model, frame, output):
        if frame < quiet and output.slots:
            slot = output.slots[0][0]
            peaks["power"] = max(peaks["power"], model.slots[slot].power)
            peaks["coefficient"] = max(peaks["coefficient"],
                                       int(np.abs(model.memory.background[slot]).max()))
            peaks["transfers"] += len(output.transfers)
    model, erle = run_fixed([run], TAPS, quiet + loud, observer=watch,
                            measure=[measurement_signal(rng, path)])
    print(f"\nquiet phase: peak power {peaks['power']} (floor {floor_power}), "
          f"peak |h| {peaks['coefficient']} of {INT24_MAX}, "
          f"{peaks['transfers']} transfers; ERLE after the loud phase {erle[0]:.1f} dB")
    assert 0 < peaks["power"] < floor_power
    assert peaks["coefficient"] < INT24_MAX >> 6
    assert peaks["transfers"] == 0
    assert erle[0] >= 30.0


# -----------------------------------------------------------------------------
# Clipped send-in
# -----------------------------------------------------------------------------
def test_clipped_send_in():
    rng = np.random.default_rng(43)
    path = signals.sparse_echo_path(rng, erl_db=6.0, max_delay=100, max_length=TAPS)
    overload, total = 800, 2800
    run = channel_signal(rng, total, path, level_dbfs=-3.0)

    # Echo 12 dB hotter than the path for a while. An ERL inside 6 to 20 dB
    # cannot clip send-in from a receive-in that is itself within 16 bits.
    hot = path.apply(run.receive_in.reshape(-1)) * 4.0
    run.send_in[:overload] = signals.to_int16(hot).reshape(-1, FRAME_SAMPLES)[:overload]
    clipped = np.mean(np.abs(run.send_in[:overload]) >= INT16_MAX)
    extremes = {"send_out": 0, "coefficient": 0, "last_fail": None}

    def watch(model, frame, output):
        extremes["send_out"] = max(extremes["send_out"],
                                   max(abs(v) for v in output.send_out[0]))
        extremes["coefficient"] = max(extremes["coefficient"],
                                      int(np.abs(model.memory.background).max()))
        for record in output.records:
            if record.sums[1] >= record.sums[0]:
                extremes["last_fail"] = frame
    model, erle = run_fixed([run], TAPS, total, observer=watch,
                            measure=[measurement_signal(rng, path)])
    last_fail = extremes["last_fail"]
    print(f"\n{100 * clipped:.1f}% of send-in clipped, last (iii) failure at {last_fail}, "
          f"transfers {run.transfers[:4]}, ERLE {erle[0]:.1f} dB")
    assert clipped > 0.01, "send-in was not clipped"
    assert extremes["send_out"] <= 32768 and extremes["coefficient"] <= INT24_MAX + 1
    assert last_fail is not None and last_fail < overload + 16
    assert run.transfers and run.transfers[0] > last_fail + HANG_FRAMES
    assert erle[0] >= 30.0


# -----------------------------------------------------------------------------
# Echo path change during a hangover
# -----------------------------------------------------------------------------
def test_path_change_during_hangover():
    rng = np.random.default_rng(44)
    first = signals.sparse_echo_path(rng, max_delay=100, max_length=TAPS)
    second = signals.sparse_echo_path(rng, max_delay=100, max_length=TAPS)
    settle, burst, change, total = 1500, 4, 1520, 4000
    run = channel_signal(rng, total, first)

    # Loud near-end burst fails condition (iii), then the path changes
    echo = second.apply(run.receive_in.reshape(-1))
    late = signals.to_int16(echo).reshape(-1, FRAME_SAMPLES)
    run.send_in[change:] = late[change:]
    noise = signals.band_limited_noise(rng, burst * FRAME_SAMPLES, -6.0)
    run.send_in[settle:settle + burst] = signals.to_int16(
        run.send_in[settle:settle + burst].reshape(-1) + noise).reshape(-1, FRAME_SAMPLES)
    run.path = second

    events = {"fail": None, "urgent": []}

    def watch(model, frame, output):
        for record in output.records:
            lx, lz = record.sums[:2]
            if frame >= settle and events["fail"] is None and lz >= lx:
                events["fail"] = frame
            if record.urgent:
                events["urgent"].append(frame)
    model, erle = run_fixed([run], TAPS, total, observer=watch,
                            measure=[measurement_signal(rng, second)])
    fail = events["fail"]
    assert fail is not None and fail < change, "the burst did not fail condition (iii)"
    before = [f for f in run.transfers if f < settle]
    during = [f for f in run.transfers if fail <= f <= fail + HANG_FRAMES]
    after = [f for f in run.transfers if f > fail + HANG_FRAMES]
    print(f"\n(iii) failed at {fail}, path changed at {change}; transfers before "
          f"{len(before)}, in hangover {during}, after {after[:4]}; urgent from "
          f"{[f for f in events['urgent'] if f > change][:1]}; final ERLE {erle[0]:.1f} dB")
    assert before, "no transfer before the burst"
    assert not during
    assert any(f > change for f in events["urgent"]), "path change did not raise urgency"
    assert after, "no transfer after the hangover"
    assert erle[0] >= 30.0
