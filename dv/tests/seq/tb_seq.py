# =============================================================================
# tb_seq.py
# slec_sched_seq cocotb tests
# =============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from seq_model import FRAME, LOST, SILENT, SILENT_MAX, SeqModel

PASSES = ("rx", "apply", "hist", "process", "boundary")
START_OF = {
    "seq_rx_start": "rx",
    "seq_apply_start": "apply",
    "seq_hist_start": "hist",
    "seq_process_start": "process",
    "seq_boundary_start": "boundary",
}


# -----------------------------------------------------------------------------
# Scoreboard of period labels
# -----------------------------------------------------------------------------
class Scoreboard:
    """Follows which period each bank holds and checks that the history
    stays aligned with time and that every processed period is the one
    just committed."""

    def __init__(self):
        self.rin_label = [-1, -1, -1]
        self.sin_label = [-1, -1, -1]
        self.period = -1
        self.expected_next = -1
        self.history = []
        self.processed = []
        self.lost_pulses = 0
        self.last_frame = None
        self.silent_run = 0
        self.saturated = False

    def tick(self):
        self.period += 1

    def rx(self, rin_bank, sin_bank):
        self.rin_label[rin_bank] = self.period
        self.sin_label[sin_bank] = self.period

    def hist(self, kind, bank):
        if kind == SILENT:
            self.history.append("S")
            self.expected_next += 1
            self.silent_run += 1
            if self.silent_run >= SILENT_MAX:
                self.saturated = True
            return
        label = self.rin_label[bank]
        if self.silent_run < SILENT_MAX:
            assert label == self.expected_next, \
                f"history: period {label} written, {self.expected_next} due"
        else:
            assert label >= self.expected_next, \
                f"history: period {label} after {self.expected_next}"
        self.history.append(label)
        self.expected_next = label + 1
        self.silent_run = 0
        if kind == FRAME:
            self.last_frame = label

    def process(self, sin_bank):
        label = self.sin_label[sin_bank]
        assert label == self.last_frame, \
            f"PROCESS reads period {label}, COMMIT wrote {self.last_frame}"
        if self.processed:
            assert label > self.processed[-1], "period processed twice"
        self.processed.append(label)

    def settled_check(self):
        """Every lost period shows up as a kept or silent history write."""
        kept_or_silent = sum(1 for h in self.history
                             if h == "S" or h not in self.processed)
        # The pre-reset period before the first tick is neither lost nor sent
        kept_or_silent -= sum(1 for h in self.history if h == -1) - \
            sum(1 for p in self.processed if p == -1)
        if not self.saturated:
            assert kept_or_silent == self.lost_pulses, \
                f"{self.lost_pulses} lost pulses, {kept_or_silent} lost " \
                f"periods in the history"


# -----------------------------------------------------------------------------
# Boundary completion of the slec_sched wrapper
# -----------------------------------------------------------------------------
class BoundaryJoin:
    """The wrapper's own allocation finishes one cycle after BOUNDARY
    starts, and BOUNDARY ends once both it and the external done came."""

    def __init__(self):
        self.alloc_at = None
        self.alloc_seen = False
        self.unit_seen = False

    def step(self, in_boundary, boundary_start, external):
        alloc = self.alloc_at == 0
        self.alloc_at = 0 if boundary_start else None
        alloc_seen = self.alloc_seen or (alloc and in_boundary)
        unit_seen = self.unit_seen or (external and in_boundary)
        done = in_boundary and alloc_seen and unit_seen
        self.alloc_seen = alloc_seen and not done
        self.unit_seen = unit_seen and not done
        return int(done)


# -----------------------------------------------------------------------------
# Harness
# -----------------------------------------------------------------------------
class Harness:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = SeqModel()
        self.board = Scoreboard()
        self.cycle = 0
        self.due = {p: set() for p in PASSES}
        self.delay = {p: (lambda rng: 3) for p in PASSES}
        self.frame_cycles = 300
        self.quantum_frames = 4
        self.init_busy = 1
        self.counts = {"tick": 0, "overrun": 0, "lost": 0, "quantum": 0,
                       "held": 0, "stale": 0, "boundary": 0}
        self.phase_at_tick = []
        self.aim = None
        self.trace = []
        self.join = BoundaryJoin() if dut._name == "slec_sched" else None

    async def start(self, init_cycles=12):
        dut = self.dut
        dut.rst_n.value = 0
        self.drive_inputs({p: 0 for p in PASSES})
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start(start_high=False))
        for _ in range(3):
            await FallingEdge(dut.clk)
        self.model.reset()
        dut.rst_n.value = 1
        self.init_left = init_cycles
        await self.run(1)

    def drive_inputs(self, done):
        dut = self.dut
        dut.init_busy.value = self.init_busy
        dut.frame_cycles.value = self.frame_cycles
        dut.quantum_frames.value = self.quantum_frames
        dut.rx_done.value = done["rx"]
        dut.apply_done.value = done["apply"]
        dut.hist_done.value = done["hist"]
        dut.process_done.value = done["process"]
        dut.boundary_done.value = done["boundary"]

    def compare(self):
        dut = self.dut
        want = self.model.outputs()
        want.update(self.model.start_details())
        for name, value in want.items():
            got = int(getattr(dut, name).value)
            assert got == value, \
                f"cycle {self.cycle}: {name} = {got}, model {value}"

    def observe(self):
        """Schedule done pulses and follow the period labels."""
        dut = self.dut
        out = self.model.outputs()
        b = self.board
        m = self.model
        events = [k for k in ("seq_tick", "seq_rx_start", "seq_apply_start",
                              "seq_hist_start", "seq_process_start",
                              "seq_boundary_start", "seq_overrun", "seq_lost")
                  if out[k]]
        if events or m.last_kind:
            self.trace.append(
                f"{self.cycle} {events} kind={m.last_kind} ph={out['seq_phase']} "
                f"pend={m.pending} rin={m.rin} sin={m.sin} acc={m.acc} "
                f"post={m.post_silent} cm={m.cm} rxreq={m.rx_req} "
                f"rxbusy={m.rx_busy} per={b.period} rl={b.rin_label} "
                f"sl={b.sin_label} hk={int(dut.seq_hist_kind.value)} "
                f"hb={int(dut.seq_hist_rin_bank.value)}")
            del self.trace[:-80]
        if out["seq_tick"]:
            b.tick()
            self.counts["tick"] += 1
            self.phase_at_tick.append(out["seq_phase"])
        if out["seq_rx_start"]:
            b.rx(out["seq_rx_rin_bank"], out["seq_rx_sin_bank"])
        if out["seq_hist_start"]:
            b.hist(int(dut.seq_hist_kind.value), int(dut.seq_hist_rin_bank.value))
        if out["seq_process_start"]:
            b.process(out["seq_process_sin_bank"])
        if out["seq_boundary_start"]:
            self.counts["boundary"] += 1
            self.counts["quantum"] += out["seq_quantum_end"]
        if out["seq_overrun"]:
            self.counts["overrun"] += 1
        if out["seq_lost"]:
            self.counts["lost"] += 1
            b.lost_pulses += 1
        if self.model.last_kind == "stale":
            # The fill bank has received nothing yet and now stands for the
            # period that this tick opened
            self.counts["stale"] += 1
            if m.rx_busy:
                b.rx(m.rin["fill"], m.sin["fill"])
        for signal, name in START_OF.items():
            if out[signal]:
                delay = self.aim(name) if self.aim else None
                if delay is None:
                    delay = self.delay[name](self.rng)
                self.due[name].add(self.cycle + max(1, delay))

    async def run(self, cycles):
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
            self.compare()
            try:
                self.observe()
            except AssertionError:
                print("\n".join(self.trace))
                raise
            if self.init_left > 0:
                self.init_left -= 1
                self.init_busy = int(self.init_left > 0)
            done = {p: int(self.cycle in self.due[p]) for p in PASSES}
            for p in PASSES:
                self.due[p].discard(self.cycle)
            self.drive_inputs(done)
            if self.join:
                out = self.model.outputs()
                done = dict(done)
                done["boundary"] = self.join.step(
                    out["seq_phase"] == 3, out["seq_boundary_start"],
                    done["boundary"])
            self.model.step(self.init_busy, self.frame_cycles,
                            self.quantum_frames, done)
            self.cycle += 1

    async def settle(self):
        """Fast passes until the sequencer is idle with nothing held."""
        for p in PASSES:
            self.delay[p] = lambda rng: rng.randint(1, 4)
        self.aim = None
        for _ in range(max(self.frame_cycles * 8, 5000)):
            await self.run(1)
            m = self.model
            if m.phase == 0 and not m.pending and not m.rx_req and \
                    not m.rx_busy and self.counts["tick"] > 2:
                break
        else:
            raise AssertionError("sequencer did not settle")
        self.board.settled_check()
        self.dut._log.info(f"counts {self.counts}, "
                           f"{len(self.board.processed)} periods processed")

    def next_tick_in(self):
        m = self.model
        return m.count + 1 if m.running else 1


def quick(rng):
    return rng.randint(1, 6)


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def steady_periods(dut):
    """Ticks all taken in IDLE, quantum ends, period and quantum changes."""
    h = Harness(dut, cocotb.RANDOM_SEED)
    for p in PASSES:
        h.delay[p] = quick
    h.frame_cycles = 120
    h.quantum_frames = 3
    await h.start()
    await h.run(120 * 10)
    assert h.counts["quantum"] >= 3, "no quantum end"
    h.quantum_frames = 5
    await h.run(120 * 12)
    h.frame_cycles = 77
    await h.run(77 * 10)
    h.frame_cycles = 2048
    await h.run(2048 * 2)
    assert h.counts["overrun"] == 0 and h.counts["lost"] == 0
    await h.settle()


@cocotb.test()
async def one_held_tick(dut):
    """A PROCESS longer than the period holds one tick and loses nothing."""
    h = Harness(dut, cocotb.RANDOM_SEED + 1)
    for p in PASSES:
        h.delay[p] = quick
    h.frame_cycles = 200
    await h.start()
    await h.run(600)
    h.delay["process"] = lambda rng: 260
    await h.run(200)
    h.delay["process"] = quick
    await h.run(800)
    assert h.counts["overrun"] == 1, f"{h.counts['overrun']} overruns"
    assert h.counts["lost"] == 0
    await h.settle()


@cocotb.test()
async def lost_ticks(dut):
    """Two and three lost periods in one overrun, and silent saturation."""
    h = Harness(dut, cocotb.RANDOM_SEED + 2)
    for p in PASSES:
        h.delay[p] = quick
    h.frame_cycles = 150
    await h.start()
    await h.run(450)
    for extra, stall in ((2, 150 * 3 + 70), (3, 150 * 4 + 70)):
        before = h.counts["lost"]
        h.delay["process"] = lambda rng, s=stall: s
        await h.run(150)
        h.delay["process"] = quick
        await h.run(150 * 8)
        assert h.counts["lost"] - before == extra, \
            f"{h.counts['lost'] - before} lost, expected {extra}"
    await h.settle()

    # More than 129 lost periods in one overrun
    h.frame_cycles = 40
    h.delay["process"] = lambda rng: 40 * 140
    await h.run(60)
    h.delay["process"] = quick
    await h.run(40 * 150)
    await h.settle()
    silent = [x for x in h.board.history if x == "S"]
    assert len(silent) >= SILENT_MAX, f"{len(silent)} silent passes"
    assert h.board.saturated, "silent count never reached its limit"


@cocotb.test()
async def ticks_at_phase_edges(dut):
    """Each done pulse placed one cycle before, on and after a tick."""
    h = Harness(dut, cocotb.RANDOM_SEED + 3)
    for p in PASSES:
        h.delay[p] = quick
    h.frame_cycles = 160
    await h.start()
    await h.run(320)
    for target in ("rx", "apply", "hist", "process", "boundary"):
        for offset in (-1, 0, 1):
            def aim(name, target=target, offset=offset):
                if name != target:
                    return None
                return h.next_tick_in() + offset
            h.aim = aim
            await h.run(160 * 3)
            h.aim = None
            await h.run(160 * 3)
    held = h.counts["overrun"]
    assert held > 0, "no tick met a running phase"
    await h.settle()


@cocotb.test()
async def random_delays(dut):
    """Random pass lengths around the period, with changes of period."""
    h = Harness(dut, cocotb.RANDOM_SEED + 4)
    h.frame_cycles = 100

    def spread(rng):
        return rng.choice([1, 2, 3, rng.randint(1, 40), rng.randint(1, 160)])
    for p in PASSES:
        h.delay[p] = spread
    h.delay["process"] = lambda rng: rng.choice([5, 30, 90, 150, 260, 420])
    await h.start()
    for frame_cycles in (100, 130, 90, 200):
        h.frame_cycles = frame_cycles
        h.quantum_frames = h.rng.randint(1, 6)
        await h.run(frame_cycles * 40)
    assert h.counts["overrun"] > 0 and h.counts["lost"] > 0
    await h.settle()


@cocotb.test()
async def stale_reception(dut):
    """Ticks that meet a reception pass still waiting for its bank."""
    h = Harness(dut, cocotb.RANDOM_SEED + 5)
    for p in PASSES:
        h.delay[p] = quick
    h.frame_cycles = 100
    await h.start()
    await h.run(300)
    # Lose periods so that a kept bank and silent passes exist, then stretch
    # the silent history passes well past the period
    h.delay["process"] = lambda rng: 100 * 4
    await h.run(100)
    h.delay["process"] = quick
    h.delay["hist"] = lambda rng: 150
    await h.run(100 * 6)
    h.delay["hist"] = quick
    await h.run(100 * 6)
    assert h.counts["lost"] > 0
    await h.settle()


@cocotb.test()
async def reset_mid_period(dut):
    """Reset in each phase, then normal periods from a fresh timer."""
    h = Harness(dut, cocotb.RANDOM_SEED + 6)
    for p in PASSES:
        h.delay[p] = lambda rng: rng.randint(1, 60)
    h.frame_cycles = 90
    await h.start()
    for cut in (95, 133, 170, 211):
        await h.run(cut)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        for _ in range(3):
            await FallingEdge(dut.clk)
            assert int(dut.frame_tick.value) == 0, "tick in reset"
            assert int(dut.seq_phase.value) == 0, "phase in reset"
        h.model.reset()
        h.board = Scoreboard()
        if h.join:
            h.join = BoundaryJoin()
        h.due = {p: set() for p in PASSES}
        h.init_busy = 1
        h.init_left = 7
        dut.rst_n.value = 1
        h.drive_inputs({p: 0 for p in PASSES})
        await h.run(90 * 4)
    await h.settle()
