# =============================================================================
# tb_xfer.py
# Transfer control cocotb tests against the frame-level model
# =============================================================================

import os
import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from slecmodel.adapt import transfer as model_lib  # noqa: E402

# Apply word fields
CFG_W = 158
CFG_FIELDS = {
    "enable": (0, 1),
    "inhibit": (10, 1),
    "tail": (14, 5),
    "theta": (47, 8),
    "gamma": (55, 8),
    "msel": (63, 2),
    "d": (65, 4),
    "hang": (69, 10),
    "erle": (79, 8),
    "near_gate": (111, 1),
    "path_hang": (157, 1),
}

# Reset values of the transfer fields
RESET_CFG = {
    "enable": 0, "inhibit": 0, "tail": 1, "theta": 224, "gamma": 32,
    "msel": 1, "d": 3, "hang": 128, "erle": 8,
}

LEVEL_MAX = (1 << 19) - 1
DONE_TIMEOUT = 20000
PORTS = ("req", "cls", "stat")
STAT_STATE = 0
STATE_HANGOVER = 1 << 5
NO_FLAGS = (0, 0, 0)

# Per-frame rate of each flag in random traffic. At the highest rate about
# half of the 8-frame intervals still carry no flag.
FLAG_RATES = (0.0, 0.002, 0.01, 0.03)


def encode_cfg(cfg, rng):
    """Apply word with the transfer fields set and random bits elsewhere."""
    word = rng.getrandbits(CFG_W)
    for name, (lsb, width) in CFG_FIELDS.items():
        mask = ((1 << width) - 1) << lsb
        word = (word & ~mask) | ((cfg[name] << lsb) & mask)
    return word


def transfer_config(cfg, tail_change):
    return model_lib.TransferConfig(
        enable=bool(cfg["enable"]), inhibit=bool(cfg["inhibit"]), tail=cfg["tail"],
        theta=cfg["theta"], gamma=cfg["gamma"], msel=cfg["msel"], qualify_count=cfg["d"],
        hangover=cfg["hang"], erle_threshold=cfg["erle"], tail_change=bool(tail_change),
        near_gate=bool(cfg["near_gate"]), path_hang=bool(cfg["path_hang"]))


# -----------------------------------------------------------------------------
# Frame levels by regime
# -----------------------------------------------------------------------------
def levels(regime, rng):
    if isinstance(regime, tuple):
        return regime
    r = rng.randint
    if regime == "good":
        return r(20000, 40000), r(8000, 15000), r(3000, 6000), r(100, 400)
    if regime == "fail1":
        return r(20000, 40000), r(8000, 15000), r(200, 300), r(400, 600)
    if regime == "fail2":
        return r(20000, 40000), r(8000, 12000), r(5000, 8000), r(1500, 2500)
    if regime == "fail3":
        return r(8000, 12000), r(12000, 16000), r(3000, 6000), r(100, 400)
    if regime == "path":
        return r(20000, 40000), r(8000, 15000), r(6000, 9000), r(100, 400)
    if regime == "deep":
        return r(20000, 40000), r(8000, 15000), r(100, 200), r(10, 50)
    if regime == "onset":
        return r(20000, 40000), r(8000, 15000), r(2000, 3000), r(300, 600)
    if regime == "silence":
        return r(0, 50), r(0, 20), r(0, 20), r(0, 20)
    if regime == "quiet":
        return r(100, 600), r(0, 200), r(0, 200), r(0, 30)
    if regime == "extreme":
        pick = (0, 1, LEVEL_MAX, (1 << 18))
        return tuple(rng.choice(pick) for _ in range(4))
    return tuple(r(0, LEVEL_MAX) for _ in range(4))


REGIMES = ("good", "fail1", "fail2", "fail3", "path", "silence", "quiet", "extreme", "random")


# -----------------------------------------------------------------------------
# Environment
# -----------------------------------------------------------------------------
class Env:
    def __init__(self, dut, seed, ready_rate=1.0, gap_rate=0.0):
        self.dut = dut
        self.rng = random.Random(seed)
        self.channels = int(os.environ["XFER_CHANNELS"])
        self.slots = self.channels // 2
        self.model = model_lib.TransferControl(self.channels)
        self.ready_rate = {port: ready_rate for port in PORTS}
        self.gap_rate = gap_rate
        self.cfg = [dict(RESET_CFG, near_gate=0, path_hang=0) for _ in range(self.channels)]
        self.flags = {}
        self.eb_errors = set()
        self.eb_error_rate = 0.0
        self.eb_errors_sent = 0
        # Own generator, so that error draws leave the stimulus of a seed as it was
        self.error_rng = random.Random(seed + 7919)
        self.requests_seen = []
        self.states_seen = []
        self.regime = ["silence"] * self.channels
        self.owner = [None] * self.slots
        self.slot_of = [None] * self.channels
        self.frame = 0
        self.cycles = 0
        self.latencies = []
        self.transfers = []
        self.records = []
        self.clear_queues()

    def clear_queues(self):
        self.queue = {"apply": [], "xz": [], "ef": [], "eb": [], "slot": []}
        self.seen = {port: [] for port in PORTS}
        self.boundary_pulse = 0
        self.lost = 0
        self.done_seen = 0

    # -------------------------------------------------------------------------
    # One clock cycle
    # -------------------------------------------------------------------------
    async def cycle(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycles += 1
        rng = self.rng

        # Outputs and readies
        if int(dut.xfer_done.value):
            self.done_seen += 1
        ports = {
            "req": (dut.xfer_req_valid, dut.xfer_req_ready,
                    (dut.xfer_req_channel, dut.xfer_req_slot, dut.xfer_req_tail)),
            "cls": (dut.cls_valid, dut.cls_ready,
                    (dut.cls_channel, dut.cls_urgent, dut.cls_active)),
            "stat": (dut.stat_valid, dut.stat_ready,
                     (dut.stat_channel, dut.stat_id, dut.stat_value)),
        }
        for name, (valid, ready, payload) in ports.items():
            take = int(rng.random() < self.ready_rate[name])
            ready.value = take
            if take and int(valid.value):
                self.seen[name].append(tuple(int(p.value) for p in payload))

        # Sequencer
        dut.seq_boundary_start.value = self.boundary_pulse
        dut.seq_frame_lost.value = self.lost
        self.boundary_pulse = 0

        # Apply broadcast
        if self.queue["apply"]:
            channel, word, new_call, tail_change = self.queue["apply"].pop(0)
            dut.apply_valid.value = 1
            dut.apply_channel.value = channel
            dut.apply_cfg.value = word
            dut.apply_new_call.value = new_call
            dut.apply_tail_change.value = tail_change
        else:
            dut.apply_valid.value = 0
            dut.apply_new_call.value = 0
            dut.apply_tail_change.value = 0

        # Strobes
        self._strobe("xz", dut.dtd_fst_valid, dut.dtd_fst_channel,
                     (dut.dtd_fst_x_level, dut.dtd_fst_z_level, dut.dtd_fst_tone_disabled,
                      dut.dtd_fst_near_end, dut.dtd_fst_path_change))
        self._strobe("ef", dut.fg_fst_valid, dut.fg_fst_channel, (dut.fg_fst_level,))
        # The error flag means nothing without the strobe, so it toggles freely
        if not self._strobe("eb", dut.bg_fst_valid, dut.bg_fst_channel,
                            (dut.bg_fst_level, dut.bg_fst_error)):
            dut.bg_fst_error.value = self.error_rng.getrandbits(1)

        # Grant and release events
        dut.grant_valid.value = 0
        dut.release_valid.value = 0
        if self.queue["slot"]:
            kind, channel, slot, other = self.queue["slot"].pop(0)
            if kind in ("release", "both"):
                dut.release_valid.value = 1
                dut.release_channel.value = channel
                dut.release_slot.value = slot
            if kind in ("grant", "both"):
                dut.grant_valid.value = 1
                dut.grant_channel.value = channel
                dut.grant_slot.value = slot if kind == "grant" else other

    def _strobe(self, name, valid, channel, fields):
        queue = self.queue[name]
        if queue and self.rng.random() >= self.gap_rate:
            entry = queue.pop(0)
            valid.value = 1
            channel.value = entry[0]
            for port, value in zip(fields, entry[1:]):
                port.value = value
            return True
        valid.value = 0
        return False

    async def drain(self, names):
        limit = self.cycles + 100000
        while any(self.queue[n] for n in names):
            await self.cycle()
            assert self.cycles < limit, f"queues {names} stuck"

    async def idle(self, count):
        for _ in range(count):
            await self.cycle()

    # -------------------------------------------------------------------------
    # Reset and initialization stream
    # -------------------------------------------------------------------------
    async def reset(self, start_clock=True):
        dut = self.dut
        if start_clock:
            cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        for name in ("init_valid", "apply_valid", "apply_new_call", "apply_tail_change",
                     "seq_boundary_start", "seq_frame_lost", "dtd_fst_valid",
                     "dtd_fst_tone_disabled", "dtd_fst_near_end", "dtd_fst_path_change",
                     "fg_fst_valid", "bg_fst_valid", "bg_fst_error", "grant_valid",
                     "release_valid",
                     "xfer_req_ready", "cls_ready", "stat_ready"):
            getattr(dut, name).value = 0
        dut.init_index.value = 0
        dut.rst_n.value = 0
        await self.idle(4)
        dut.rst_n.value = 1
        await self.init_stream()

    async def init_stream(self):
        dut = self.dut
        for index in range(self.channels):
            await FallingEdge(dut.clk)
            dut.init_valid.value = 1
            dut.init_index.value = index
        await FallingEdge(dut.clk)
        dut.init_valid.value = 0
        self.model.reset()
        self.frame = 0
        self.owner = [None] * self.slots
        self.slot_of = [None] * self.channels
        self.clear_queues()

    # -------------------------------------------------------------------------
    # Slot events, applied to the model as they are queued
    # -------------------------------------------------------------------------
    def grant(self, channel, slot):
        assert self.owner[slot] is None and self.slot_of[channel] is None
        self.owner[slot] = channel
        self.slot_of[channel] = slot
        self.queue["slot"].append(("grant", channel, slot, None))
        self.model.grant(channel, slot)

    def release(self, channel):
        slot = self.slot_of[channel]
        assert slot is not None
        self.owner[slot] = None
        self.slot_of[channel] = None
        self.queue["slot"].append(("release", channel, slot, None))
        self.model.release(channel)

    def move(self, channel, new_slot):
        """Release and grant of one channel in the same cycle."""
        old = self.slot_of[channel]
        assert old is not None and self.owner[new_slot] is None
        self.owner[old] = None
        self.owner[new_slot] = channel
        self.slot_of[channel] = new_slot
        self.queue["slot"].append(("both", channel, old, new_slot))
        self.model.release(channel)
        self.model.grant(channel, new_slot)

    def free_slot(self):
        free = [s for s in range(self.slots) if self.owner[s] is None]
        return free[0] if free else None

    # -------------------------------------------------------------------------
    # One period: COMMIT, PROCESS, BOUNDARY and the slot events after it
    # -------------------------------------------------------------------------
    async def frame_step(self, new_calls=(), tail_changes=(), lost=0, after=None,
                         stall_cycles=0):
        rng = self.rng

        # COMMIT
        for c in range(self.channels):
            nc = int(c in new_calls)
            tc = int(c in tail_changes)
            self.queue["apply"].append((c, encode_cfg(self.cfg[c], rng), nc, tc))
            self.model.apply(c, transfer_config(self.cfg[c], tc), nc)
        self.lost = lost
        await self.drain(["apply"])

        frame_levels = {}
        for c in range(self.channels):
            if self.cfg[c]["enable"]:
                frame_levels[c] = levels(self.regime[c], rng)
                x, z, _, _ = frame_levels[c]
                tone, near, path = self.flags.get(c, NO_FLAGS)
                self.queue["xz"].append((c, x, z, tone, near, path))
                self.model.levels(c, x=x, z=z, tone=bool(tone), near=bool(near),
                                  path=bool(path))
        self.flags = {}
        await self.drain(["xz"])

        # PROCESS
        for c, (_, _, ef, _) in frame_levels.items():
            self.queue["ef"].append((c, ef))
            self.model.levels(c, ef=ef)
        for slot in range(self.slots):
            c = self.owner[slot]
            if c is not None and c in frame_levels:
                eb = frame_levels[c][3]
                error = c in self.eb_errors or self.error_rng.random() < self.eb_error_rate
                self.queue["eb"].append((c, eb, int(error)))
                self.model.levels(c, eb=eb, error=error)
                self.eb_errors_sent += int(error)
        self.eb_errors = set()
        await self.drain(["ef", "eb"])
        await self.idle(rng.randint(0, 2))

        # BOUNDARY
        saved_rates = dict(self.ready_rate)
        if stall_cycles:
            self.ready_rate = {port: 0.0 for port in PORTS}
        self.boundary_pulse = 1
        start = self.cycles
        self.done_seen = 0
        while not self.done_seen:
            await self.cycle()
            if stall_cycles and self.cycles - start >= stall_cycles:
                self.ready_rate = saved_rates
            assert self.cycles - start < DONE_TIMEOUT, "xfer_done missing"
        self.ready_rate = saved_rates
        self.latencies.append(self.cycles - start)
        self.lost = 0

        self.requests_seen += [(self.frame, c, slot) for c, slot, _ in self.seen["req"]]
        self.states_seen += [(self.frame, c, value) for c, stat_id, value in self.seen["stat"]
                             if stat_id == STAT_STATE]
        hang_before = [entry.hang != 0 for entry in self.model.channels]
        records = self.model.evaluate(lost)
        expected = model_lib.port_streams(records)
        expected["cls"] = [(c, urgent, active) for c, _, urgent, active in expected["cls"]]
        expected["stat"] = self.with_state_beats(expected["stat"], hang_before)
        for port in PORTS:
            assert self.seen[port] == expected[port], (
                f"frame {self.frame} port {port}: got {self.seen[port]} "
                f"expected {expected[port]}")
            self.seen[port] = []
        for r in records:
            self.records.append((self.frame, r))
            if r.transfer:
                self.transfers.append((self.frame, r.channel, r.slot))

        # Slot events after done
        if after:
            after(self)
        await self.drain(["slot"])
        await self.idle(2)
        assert self.done_seen == 1, "extra xfer_done"
        self.frame += 1

    def with_state_beats(self, stats, hang_before):
        """Model statistics with a STATE beat after each channel whose hangover bit moved."""
        by_channel = {}
        for beat in stats:
            by_channel.setdefault(beat[0], []).append(beat)
        for c, entry in enumerate(self.model.channels):
            hang_after = entry.hang != 0
            if hang_after != hang_before[c]:
                value = STATE_HANGOVER if hang_after else 0
                by_channel.setdefault(c, []).append((c, STAT_STATE, value))
        return [beat for c in sorted(by_channel) for beat in by_channel[c]]

    def transfer_frames(self, channel):
        return [f for f, c, _ in self.transfers if c == channel]

    def requested_frames(self, channel):
        return [f for f, c, _ in self.requests_seen if c == channel]


def setup_channels(env, channels, **fields):
    for c in channels:
        env.cfg[c].update(enable=1, **fields)


async def start(dut, seed=1, ready_rate=1.0, gap_rate=0.0):
    env = Env(dut, seed, ready_rate, gap_rate)
    await env.reset()
    return env


async def first_frame(env, channels, grants=()):
    """Frame 0 starts a call on every channel listed and grants after it."""
    def after(e):
        for c in grants:
            e.grant(c, e.free_slot())
    await env.frame_step(new_calls=set(channels), after=after)


# -----------------------------------------------------------------------------
# Directed tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def conditions_alone(dut):
    """Each condition failing alone blocks every transfer of its channel."""
    env = await start(dut, seed=11, ready_rate=0.8)
    setup_channels(env, range(5), msel=0, d=2, hang=0)
    env.regime[:5] = ["good", "fail1", "fail2", "fail3", "good"]
    await first_frame(env, range(5), grants=range(4))
    for _ in range(60):
        await env.frame_step()
    assert env.transfer_frames(0) == [16, 32, 48], env.transfer_frames(0)
    for c in (1, 2, 3, 4):
        assert env.transfer_frames(c) == [], f"channel {c} transferred"


@cocotb.test()
async def hangover_path_change(dut):
    """A failure of (iii) holds transfers for HANG frames across a path change."""
    env = await start(dut, seed=12)
    setup_channels(env, range(4), msel=0, d=1, hang=20)
    for c, hang in ((1, 0), (2, 16), (3, 15)):
        env.cfg[c]["hang"] = hang
    env.regime[0:4] = ["good"] * 4
    await first_frame(env, range(4), grants=range(4))

    # Each channel sees (iii) fail over one whole interval, then a path change
    fail_frames = {0: range(17, 25), 1: range(16, 24), 2: range(15, 23), 3: range(14, 22)}
    for frame in range(1, 64):
        for c, frames in fail_frames.items():
            if frame in frames:
                env.regime[c] = "fail3"
            elif frame > frames[-1]:
                env.regime[c] = "path"
        await env.frame_step()

    # Channel 0 fails at 24, hangover covers 25 to 44
    assert env.transfer_frames(0) == [8, 16, 48, 56], env.transfer_frames(0)
    # Channel 1 ends at 7, 15, 23, 31 and has no hangover
    assert env.transfer_frames(1) == [15, 31, 39, 47, 55, 63], env.transfer_frames(1)
    # Channel 2 fails at 22 and still reads one hangover frame at 38
    assert env.transfer_frames(2) == [14, 46, 54, 62], env.transfer_frames(2)
    # Channel 3 fails at 21 and its hangover has just run out at 37
    assert env.transfer_frames(3) == [13, 37, 45, 53, 61], env.transfer_frames(3)


@cocotb.test()
async def count_resets_after_transfer(dut):
    """D consecutive intervals give a transfer and start the count again."""
    env = await start(dut, seed=13, ready_rate=0.6)
    setup_channels(env, (0, 3), msel=0, d=3, hang=0)
    env.regime[0] = env.regime[3] = "good"
    await first_frame(env, (0, 3), grants=(0, 3))
    for frame in range(1, 90):
        # One failing interval of channel 3 (ends 5, 13, 21, ...) clears its count
        env.regime[3] = "fail2" if 22 <= frame <= 29 else "good"
        await env.frame_step()
    assert env.transfer_frames(0) == [24, 48, 72], env.transfer_frames(0)
    assert env.transfer_frames(3) == [53, 77], env.transfer_frames(3)


@cocotb.test()
async def partial_interval_after_grant(dut):
    """A grant inside an interval spoils it, a grant at its end does not."""
    env = await start(dut, seed=14)
    setup_channels(env, (1, 2), msel=0, d=1, hang=0)
    env.regime[1] = env.regime[2] = "good"
    await first_frame(env, (1, 2))
    for frame in range(1, 40):
        def after(e, frame=frame):
            if frame == 3:
                e.grant(1, 0)
            if frame == 6:
                e.grant(2, 1)
        await env.frame_step(after=after)
    assert env.transfer_frames(1) == [15, 23, 31, 39], env.transfer_frames(1)
    assert env.transfer_frames(2) == [14, 22, 30, 38], env.transfer_frames(2)


@cocotb.test()
async def eviction_mid_interval(dut):
    """A slot taken mid-interval gives no transfer to either channel."""
    env = await start(dut, seed=15, ready_rate=0.7)
    setup_channels(env, (0, 1), msel=0, d=3, hang=0)
    env.regime[0] = env.regime[1] = "good"
    await first_frame(env, (0, 1), grants=(0,))
    for frame in range(1, 64):
        def after(e, frame=frame):
            if frame == 20:
                e.release(0)
                e.grant(1, 0)
        await env.frame_step(after=after)
    assert env.transfer_frames(0) == [], env.transfer_frames(0)
    assert [(f, s) for f, c, s in env.transfers if c == 1] == [(47, 0)], env.transfers


@cocotb.test()
async def transfer_at_eviction(dut):
    """A transfer due in the frame of an eviction is requested from the old slot."""
    env = await start(dut, seed=16)
    setup_channels(env, (0, 3), msel=0, d=3, hang=0)
    env.regime[0] = env.regime[3] = "good"
    await first_frame(env, (0, 3), grants=(0,))
    for frame in range(1, 60):
        def after(e, frame=frame):
            if frame == 24:
                e.release(0)
                e.grant(3, 0)
            if frame == 40:
                e.grant(0, 1)
                e.move(3, 2)
        await env.frame_step(after=after)
    assert [(f, s) for f, c, s in env.transfers if c == 0] == [(24, 0)], env.transfers
    assert env.transfer_frames(3) == [], env.transfers


@cocotb.test()
async def inhibit_blocks(dut):
    """INHIBIT in any frame of an interval stops its qualification."""
    env = await start(dut, seed=17)
    setup_channels(env, (0,), msel=0, d=1, hang=0)
    env.regime[0] = "good"
    await first_frame(env, (0,), grants=(0,))
    for frame in range(1, 50):
        env.cfg[0]["inhibit"] = int(10 <= frame <= 25)
        await env.frame_step()
    assert env.transfer_frames(0) == [8, 40, 48], env.transfer_frames(0)


@cocotb.test()
async def new_call_and_tail_change(dut):
    """A new call or tail change spoils the interval, and a new call ends the hangover."""
    env = await start(dut, seed=18, ready_rate=0.5)
    setup_channels(env, (0, 1, 2), msel=0, d=1, hang=0)
    env.cfg[2]["hang"] = 100
    env.regime[0:3] = ["good", "good", "fail3"]
    await first_frame(env, (0, 1, 2), grants=(0, 1, 2))
    for frame in range(1, 40):
        if frame == 9:
            env.regime[2] = "good"
        new_calls = {0, 2} if frame == 12 else set()
        tail_changes = {1} if frame == 12 else set()
        if frame == 12:
            env.cfg[1]["tail"] = 3
        await env.frame_step(new_calls=new_calls, tail_changes=tail_changes)
    assert env.transfer_frames(0) == [8, 24, 32], env.transfer_frames(0)
    assert env.transfer_frames(1) == [23, 31, 39], env.transfer_frames(1)
    assert env.transfer_frames(2) == [22, 30, 38], env.transfer_frames(2)
    assert all(r.tail == 3 for f, r in env.records if r.channel == 1 and f > 12)


@cocotb.test()
async def lost_period(dut):
    """A lost period spoils the running interval of every channel."""
    env = await start(dut, seed=19)
    setup_channels(env, (0, 5), msel=0, d=1, hang=0)
    env.regime[0] = env.regime[5] = "good"
    await first_frame(env, (0, 5), grants=(0, 5))
    for frame in range(1, 34):
        await env.frame_step(lost=int(frame == 12))
    assert env.transfer_frames(0) == [8, 24, 32], env.transfer_frames(0)
    assert env.transfer_frames(5) == [11, 27], env.transfer_frames(5)


@cocotb.test()
async def every_msel(dut):
    """Interval lengths of 8, 16, 32 and 64 frames, and an MSEL change."""
    env = await start(dut, seed=20, ready_rate=0.9)
    for c in range(4):
        setup_channels(env, (c,), msel=c, d=1, hang=0)
        env.regime[c] = "good"
    await first_frame(env, range(4), grants=range(4))
    for frame in range(1, 140):
        if frame == 70:
            env.cfg[0]["msel"] = 1
        await env.frame_step()
    # Channel 0 runs at K = 8, then the change at 70 spoils the interval to 80
    assert env.transfer_frames(0) == list(range(8, 65, 8)) + [96, 112, 128]
    assert env.transfer_frames(1) == list(range(31, 140, 16))
    assert env.transfer_frames(2) == list(range(62, 140, 32))
    assert env.transfer_frames(3) == [125]


@cocotb.test()
async def output_backpressure(dut):
    """Long stalls on every output port fill the queue and hold the pass."""
    env = await start(dut, seed=21, ready_rate=0.3)
    setup_channels(env, range(env.channels), msel=0, d=1, hang=0)
    for c in range(env.channels):
        env.regime[c] = "good"
    await first_frame(env, range(env.channels), grants=range(env.slots))
    for frame in range(1, 40):
        await env.frame_step(stall_cycles=60 if frame % 3 == 0 else 0)
    assert len(env.transfers) >= 15


@cocotb.test()
async def reset_mid_boundary(dut):
    """A reset inside the pass, then an apply beat in the first cycle after the stream."""
    env = await start(dut, seed=22, ready_rate=0.5)
    setup_channels(env, (0, 1), msel=0, d=1, hang=0)
    env.regime[0] = env.regime[1] = "good"
    await first_frame(env, (0, 1), grants=(0, 1))
    for _ in range(1, 9):
        await env.frame_step()
    assert env.transfer_frames(0) == [8]

    # Reset a few cycles into BOUNDARY
    env.boundary_pulse = 1
    await env.idle(5)
    dut.rst_n.value = 0
    await env.idle(3)
    dut.rst_n.value = 1
    await env.init_stream()
    env.transfers = []
    env.seen = {port: [] for port in PORTS}

    # The first COMMIT starts in the cycle after the stream
    await env.frame_step(new_calls={0, 1}, after=lambda e: (e.grant(0, 0), e.grant(1, 1)))
    for _ in range(1, 26):
        await env.frame_step()
    assert env.transfer_frames(0) == [8, 16, 24], env.transfer_frames(0)


@cocotb.test()
async def boundary_budget(dut):
    """xfer_done within NUM_CHANNELS + 16 cycles when every output is ready."""
    env = await start(dut, seed=23)
    setup_channels(env, range(env.channels), msel=0, d=1, hang=0)
    for c in range(env.channels):
        env.regime[c] = "good"
    await first_frame(env, range(env.channels), grants=range(env.slots))
    for _ in range(1, 20):
        await env.frame_step()
    worst = max(env.latencies)
    dut._log.info("xfer_done latency: worst %d cycles at %d channels", worst, env.channels)
    assert worst <= env.channels + 16, env.latencies


# -----------------------------------------------------------------------------
# Detector and tone flags
# -----------------------------------------------------------------------------
@cocotb.test()
async def near_end_gate(dut):
    """A near-end frame spoils its interval only with NEAR_GATE set."""
    env = await start(dut, seed=24, ready_rate=0.8)
    setup_channels(env, (0, 1), msel=0, d=1, hang=0)
    env.cfg[0]["near_gate"] = 1
    env.regime[0] = env.regime[1] = "good"
    await first_frame(env, (0, 1), grants=(0, 1))
    for frame in range(1, 34):
        if frame == 12:
            env.flags = {0: (0, 1, 0), 1: (0, 1, 0)}
        await env.frame_step()
    # Channel 0 ends at 8, 16, 24, 32 and loses the interval 9 to 16
    assert env.requested_frames(0) == [8, 24, 32], env.requested_frames(0)
    # Channel 1 ends at 15, 23, 31 and keeps the interval 8 to 15
    assert env.requested_frames(1) == [15, 23, 31], env.requested_frames(1)


@cocotb.test()
async def erle_drop_gate(dut):
    """With NEAR_GATE set, a frame whose background ERLE falls more than 12 dB
    below that of the last active interval spoils its interval, and the next
    interval, measured against the fallen level, can qualify."""
    env = await start(dut, seed=27, ready_rate=0.8)
    setup_channels(env, (0, 1), msel=0, d=1, hang=0)
    env.cfg[0]["near_gate"] = 1
    env.regime[0] = env.regime[1] = "deep"
    await first_frame(env, (0, 1), grants=(0, 1))
    for frame in range(1, 34):
        if frame == 17:
            env.regime[0] = env.regime[1] = "onset"
        await env.frame_step()
    # Channel 0 loses the interval 17 to 24 only
    assert env.requested_frames(0) == [8, 16, 32], env.requested_frames(0)
    # Channel 1, without the gate, keeps every interval
    assert env.requested_frames(1) == [15, 23, 31], env.requested_frames(1)


# Fixed levels for the drop rule, as (x, z, e_f, e_b) of one frame. A DEEP
# interval has a background ERLE of 32 quarter octaves. With z at 8,192 a frame
# e_b of 128 to 159 lies exactly 8 steps below it, and 192 to 223 lies 10.
DEEP = (30000, 8192, 150, 32)
EXACT_DROP = (30000, 8192, 150, 140)
BEYOND_DROP = (30000, 8192, 150, 200)
SHALLOW = (30000, 8192, 3000, 512)


@cocotb.test()
async def erle_drop_boundary(dut):
    """A frame exactly 8 steps below ERLE_LAST does not spoil its interval, one
    step more does, and the drop holds to the interval end."""
    env = await start(dut, seed=28, ready_rate=0.8)
    setup_channels(env, (0, 1), msel=0, d=1, hang=0, near_gate=1)
    env.regime[0] = env.regime[1] = DEEP
    await first_frame(env, (0, 1), grants=(0, 1))
    for frame in range(1, 33):
        env.regime[0] = {12: EXACT_DROP, 20: BEYOND_DROP}.get(frame, DEEP)
        await env.frame_step()

    # ERLE_LAST is 32 at frame 8 and 31 at frame 16, and frame 20 falls to 22
    assert env.requested_frames(0) == [8, 16, 32], env.requested_frames(0)
    assert env.requested_frames(1) == [15, 23, 31], env.requested_frames(1)


@cocotb.test()
async def erle_reference_new_call(dut):
    """A new call restarts ERLE_LAST at its floor, so a shallower call does not
    drop against the reference of the call before it."""
    env = await start(dut, seed=29, ready_rate=0.8)
    setup_channels(env, (0, 1), msel=0, d=1, hang=0, near_gate=1)
    env.regime[0] = env.regime[1] = DEEP
    await first_frame(env, (0, 1), grants=(0, 1))
    for frame in range(1, 41):
        if frame == 17:
            env.regime[0] = env.regime[1] = SHALLOW
        await env.frame_step(new_calls={0} if frame == 17 else set())

    # Channel 0 loses only the interval of its new call
    assert env.requested_frames(0) == [8, 16, 32, 40], env.requested_frames(0)
    # Channel 1 keeps its call, so its first shallow interval drops
    assert env.requested_frames(1) == [15, 31, 39], env.requested_frames(1)


@cocotb.test()
async def tone_disabled_blocks(dut):
    """A tone-disabled frame spoils its interval whatever NEAR_GATE holds."""
    env = await start(dut, seed=25, ready_rate=0.8)
    setup_channels(env, (0, 1), msel=0, d=1, hang=0)
    env.cfg[1]["near_gate"] = 1
    env.regime[0] = env.regime[1] = "good"
    await first_frame(env, (0, 1), grants=(0, 1))
    for frame in range(1, 34):
        flags = {}
        if frame == 12:
            flags[0] = (1, 0, 0)
        if 18 <= frame <= 30:
            flags[1] = (1, 0, 0)
        env.flags = flags
        await env.frame_step()
    assert env.requested_frames(0) == [8, 24, 32], env.requested_frames(0)
    # Channel 1 loses the intervals 16 to 23 and 24 to 31
    assert env.requested_frames(1) == [15], env.requested_frames(1)


@cocotb.test()
async def path_change_ends_hangover(dut):
    """With PATH_HANG set, a path change clears a running hangover and its state bit."""
    env = await start(dut, seed=26)
    setup_channels(env, (0, 1), msel=0, d=1, hang=40, path_hang=1)
    env.regime[0] = env.regime[1] = "good"
    await first_frame(env, (0, 1), grants=(0, 1))
    for frame in range(1, 65):
        env.regime[0] = "fail3" if 9 <= frame <= 16 else "good"
        env.regime[1] = "fail3" if 8 <= frame <= 15 else "good"
        if frame == 20:
            env.flags = {0: (0, 0, 1)}
        await env.frame_step()
    # Channel 0 fails (iii) at 16, and the path change at 20 ends its hangover.
    # Frame 21 carries the slot reset, so the interval that ends at 24 is spoiled.
    assert env.requested_frames(0) == [8, 32, 40, 48, 56, 64], env.requested_frames(0)
    # Channel 1 fails (iii) at 15 and waits out HANG, so 55 still reads one frame
    assert env.requested_frames(1) == [63], env.requested_frames(1)
    states = [(f, c, v) for f, c, v in env.states_seen if c in (0, 1)]
    assert states == [(15, 1, STATE_HANGOVER), (16, 0, STATE_HANGOVER), (20, 0, 0),
                      (55, 1, 0)], states


@cocotb.test()
async def path_change_keeps_hangover(dut):
    """With PATH_HANG clear (reset), a path change leaves the hangover running."""
    env = await start(dut, seed=27)
    setup_channels(env, (0,), msel=0, d=1, hang=40)
    env.regime[0] = "good"
    await first_frame(env, (0,), grants=(0,))
    for frame in range(1, 65):
        env.regime[0] = "fail3" if 9 <= frame <= 16 else "good"
        if frame == 20:
            env.flags = {0: (0, 0, 1)}
        await env.frame_step()
    # The hangover started at 16 runs its 40 frames, so no request before 56
    assert env.requested_frames(0) == [8, 64], env.requested_frames(0)
    states = [(f, c, v) for f, c, v in env.states_seen if c == 0]
    assert states == [(16, 0, STATE_HANGOVER), (56, 0, 0)], states


# -----------------------------------------------------------------------------
# Uncorrectable reads of the background engine
# -----------------------------------------------------------------------------
@cocotb.test()
async def uncorrectable_read_spoils(dut):
    """An e_b strobe with the error flag spoils its interval and returns the
    count of qualifying intervals to zero, also in the last frame of an
    interval that would transfer."""
    env = await start(dut, seed=30, ready_rate=0.8)
    setup_channels(env, (0, 1, 2), msel=0, d=2, hang=0)
    env.regime[0:3] = ["good"] * 3
    await first_frame(env, (0, 1, 2), grants=(0, 1, 2))
    for frame in range(1, 49):
        env.eb_errors = {12: {0}, 23: {1}, 30: {2}, 31: {2}}.get(frame, set())
        await env.frame_step()
    assert env.eb_errors_sent == 4
    # Channel 0 ends at 8, 16, 24, ... and the error at 12 clears the count of 8
    assert env.requested_frames(0) == [32, 48], env.requested_frames(0)
    # Channel 1 ends at 7, 15, 23, ... and loses the transfer due at 23
    assert env.requested_frames(1) == [39], env.requested_frames(1)
    # Channel 2 ends at 6, 14, 22, 30, 38, 46 and loses the intervals to 30 and to 38
    assert env.requested_frames(2) == [22], env.requested_frames(2)


# -----------------------------------------------------------------------------
# Random traffic
# -----------------------------------------------------------------------------
@cocotb.test()
async def random_traffic(dut):
    """Random levels, configuration, calls, slot churn, losses and backpressure."""
    seeds = [int(s) for s in os.environ.get("XFER_SEEDS", "1").split(",")]
    frames = int(os.environ.get("XFER_FRAMES", "600"))
    for index, seed in enumerate(seeds):
        await random_run(dut, seed, frames, start_clock=(index == 0))


async def random_run(dut, seed, frames, start_clock):
    env = Env(dut, seed, ready_rate=1.0, gap_rate=0.3)
    env.eb_error_rate = 0.01
    await env.reset(start_clock)
    rng = env.rng
    for port in PORTS:
        env.ready_rate[port] = rng.choice((1.0, 0.7, 0.3))

    for c in range(env.channels):
        env.cfg[c].update(enable=int(rng.random() < 0.8), msel=rng.choice((0, 0, 1, 2, 3)),
                          d=rng.randint(1, 3), hang=rng.choice((0, 0, 5, 20)),
                          tail=rng.randint(1, 16))
        env.regime[c] = rng.choice(("good",) * 6 + REGIMES)
    await first_frame(env, [c for c in range(env.channels) if env.cfg[c]["enable"]])

    # Detector and tone flags, each at the channel's own rate
    flag_rate = [rng.choice(FLAG_RATES) for _ in range(env.channels)]
    flagged = [0, 0, 0]
    path_in_hangover = 0

    for _ in range(1, frames):
        new_calls, tail_changes = set(), set()
        env.flags = {}
        for c in range(env.channels):
            cfg = env.cfg[c]
            if rng.random() < 0.03:
                env.regime[c] = rng.choice(("good",) * 6 + REGIMES)
            if rng.random() < 0.01:
                cfg["enable"] ^= 1
                if cfg["enable"]:
                    new_calls.add(c)
            if rng.random() < 0.01 and cfg["enable"]:
                new_calls.add(c)
            if rng.random() < 0.01:
                cfg["tail"] = rng.randint(1, 16)
                tail_changes.add(c)
            if rng.random() < 0.01:
                cfg["msel"] = rng.randint(0, 3)
            if rng.random() < 0.02:
                cfg["inhibit"] = int(rng.random() < 0.3)
            if rng.random() < 0.01:
                cfg["near_gate"] ^= 1
            roll = rng.random()
            if roll < 0.004:
                cfg.update(theta=rng.randint(0, 255), gamma=rng.randint(0, 255),
                           erle=rng.randint(0, 255), d=rng.randint(0, 15),
                           hang=rng.randint(0, 40))
            elif roll < 0.02:
                cfg.update(theta=224, gamma=32, erle=8, d=rng.randint(1, 3))
            if rng.random() < 0.01:
                cfg["path_hang"] ^= 1

            flags = tuple(int(rng.random() < flag_rate[c]) for _ in range(3))
            if any(flags) and cfg["enable"]:
                env.flags[c] = flags
                flagged = [count + flag for count, flag in zip(flagged, flags)]
                if flags[2] and cfg["path_hang"] and env.model.channels[c].hang:
                    path_in_hangover += 1

        def after(e):
            for c in range(e.channels):
                roll = rng.random()
                if e.slot_of[c] is not None:
                    if roll < 0.015:
                        e.release(c)
                    elif roll < 0.025 and e.free_slot() is not None:
                        e.move(c, e.free_slot())
                elif e.cfg[c]["enable"] and roll < 0.2 and e.free_slot() is not None:
                    e.grant(c, e.free_slot())

        await env.frame_step(new_calls=new_calls, tail_changes=tail_changes,
                             lost=int(rng.random() < 0.005), after=after)

    evaluated = len(env.records)
    dut._log.info("random seed %d: %d frames, %d records, %d transfers, %d tone, %d near-end "
                  "and %d path-change frames, %d path changes in a hangover with PATH_HANG, "
                  "%d uncorrectable slot-frames",
                  seed, frames, evaluated, len(env.transfers), *flagged, path_in_hangover,
                  env.eb_errors_sent)
    assert evaluated > frames // 8 and env.transfers, "random run exercised too little"
    assert all(flagged) and path_in_hangover and env.eb_errors_sent, (
        f"flags raised {flagged}, path changes in a hangover {path_in_hangover}, "
        f"uncorrectable slot-frames {env.eb_errors_sent}")
