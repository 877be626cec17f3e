# =============================================================================
# test_filter.py
# DC blocker and replica against hand-worked values
# =============================================================================

from slecmodel import ChannelCanceller, DcBlocker


def test_step_response():
    blocker = DcBlocker()
    assert [blocker.step(1000, True) for _ in range(3)] == [1000, 996, 992]
    assert blocker.acc == 254004


def test_negative_step():
    blocker = DcBlocker()
    assert [blocker.step(-1000, True) for _ in range(2)] == [-1000, -996]


def test_saturation():
    blocker = DcBlocker()
    assert blocker.step(-32768, True) == -32768
    assert blocker.step(32767, True) == 32767
    assert blocker.acc == 8421120


def test_bypass_keeps_state():
    blocker = DcBlocker()
    assert blocker.step(1000, False) == 1000
    assert blocker.step(1000, True) == 996


def test_dc_decays():
    blocker = DcBlocker()
    out = [blocker.step(5000, True) for _ in range(4000)]
    assert out[0] == 5000
    assert abs(out[-1]) <= 1


def test_replica_zero_without_foreground():
    canceller = ChannelCanceller(64)
    canceller.commit([1000] * 8)
    assert canceller.cancel([7, -7, 0, 0, 0, 0, 0, 32767], 64) == [7, -7, 0, 0, 0, 0, 0, 32767]


def test_replica_taps():
    canceller = ChannelCanceller(64)
    coefs = [0] * 64
    coefs[0] = 16384
    coefs[9] = -32768
    canceller.set_foreground(coefs)
    canceller.commit([100 * (k + 1) for k in range(8)])
    canceller.commit([1000, 1001, 1002, 1003, 1004, 1005, 1006, 1007])
    # y(n) = 0.5 x(n) - x(n - 9), rounded half up
    expected = [500 - 0, 501 - 100, 501 - 200, 502 - 300,
                502 - 400, 503 - 500, 503 - 600, 504 - 700]
    assert canceller.replica(64) == expected
    # a tail of 8 taps leaves out tap 9
    assert canceller.replica(8) == [500, 501, 501, 502, 502, 503, 503, 504]


def test_replica_history_before_call_is_zero():
    canceller = ChannelCanceller(64)
    coefs = [0] * 64
    coefs[20] = 32767
    canceller.set_foreground(coefs)
    canceller.commit([1000] * 8)
    canceller.commit([1000] * 8)
    assert canceller.replica(64) == [0] * 8
    canceller.commit([1000] * 8)
    assert canceller.replica(64) == [0, 0, 0, 0, 1000, 1000, 1000, 1000]


def test_cancel_saturates():
    canceller = ChannelCanceller(64)
    coefs = [0] * 64
    coefs[0] = -32768
    canceller.set_foreground(coefs)
    canceller.commit([32767] * 8)
    assert canceller.replica(64) == [-32767] * 8
    assert canceller.cancel([-32767] * 8, 64) == [0] * 8
    assert canceller.cancel([10] * 8, 64) == [32767] * 8
    # -1.0 times -32768 is 32768, so the replica itself saturates
    canceller.commit([-32768] * 8)
    assert canceller.replica(64) == [32767] * 8
    assert canceller.cancel([-32768] * 8, 64) == [-32768] * 8
