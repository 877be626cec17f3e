# =============================================================================
# tb_top_stream_stress.py
# Random mix of input errors, gaps and send-out stalls
# =============================================================================

import copy
import os
import pickle
import random
from collections import Counter, deque

import cocotb
from cocotb.triggers import ClockCycles, First

from slecmodel import SlecModel, codec
from slecmodel import regmap as rm
from slectb import TopEnv, item, model_options, random_words
from slectb.timing import Candidates

LAWS = (codec.LINEAR, codec.ALAW, codec.ULAW)
STREAMS = (rm.STREAM_RIN, rm.STREAM_SIN)
PERIODS = int(os.environ.get("STRESS_PERIODS", "240"))
WARM_PERIODS = 2
QUIET_PERIODS = 4
COUNTS = ("late", "missing", "malformed", "overflow")

# -----------------------------------------------------------------------------
# Frame kinds
# -----------------------------------------------------------------------------
KINDS = {
    "good":        40,
    "missing":     8,
    "late":        6,
    "duplicate":   8,
    "short":       6,
    "long":        6,
    "user_change": 6,
    "wrong_law":   5,
    "bad_good":    6,
}

# Kinds for the periods that a hold covers. They leave every channel a
# complete frame and raise few events, so the event FIFO, which is not read
# during a hold, stays below its depth. The lost-errors run draws every kind
# in these periods instead.
HELD_KINDS = {
    "good":        50,
    "duplicate":   8,
    "bad_good":    8,
}
LOST_ERRORS = os.environ.get("STRESS_LOST_ERRORS") == "1"

# Frame timing, in fractions of the period or in cycles
WINDOW = 0.45
LATE_LEAD = (16, 40)
LATE_PAUSE = 60
RANGE_FRAMES = (0, 0, 1, 2)

# Input gap and send-out ready probabilities, drawn per period
GAPS = (0.0, 0.0, 0.1, 0.3, 0.6)
READY = (1.0, 1.0, 0.8, 0.5, 0.25)

# Held send-out: chance per period, ticks crossed, release after the tick
HOLD_CHANCE = 0.3
HOLD_TICKS = (1, 2, 2, 3, 3)
HOLD_RELEASE = (150, 400)
HOLD_MID_SEND_OUT = (90, 400)
HOLD_TICK_MARGIN = 64

# A hold set during PROCESS lets the frames already past the foreground engine
# drain into the egress FIFO, so the quiet part waits this long after it.
HOLD_SETTLE = 256

# The block can finish a period while its send-out still waits in the NLP and
# the egress FIFO. Their depth is not specified, so the model keeps every
# outcome of up to this many periods finished ahead of their send-out.
EARLY_LIMIT = 2


# -----------------------------------------------------------------------------
# Model candidates for held send-out
# -----------------------------------------------------------------------------
class StallCandidates(Candidates):
    """Block models that differ in how many periods the block finished while
    send-out was held. A period finished early is taken from the model at
    once, and the BOUNDARY end that its last send-out frame would report is
    skipped. The candidates are split at every tick and register read during
    a hold, and send-out, STATUS and the counters drop the wrong ones."""

    def __init__(self, model, monitor):
        model.early_ends = 0
        model.deepest = 0
        super().__init__(model)
        self.monitor = monitor
        self.widest = 1

    @property
    def busy(self):
        return all(model.busy for model in self.models)

    @property
    def expected(self):
        for model in self.models:
            if model.expected:
                return model.expected
        return self.models[0].expected

    # Candidates that have come together again are merged. deepest counts the
    # periods finished ahead of their send-out, and a merge keeps the smaller
    # count, which the block has then shown.
    def _merge(self, models):
        states = {}
        for model in models:
            state = dict(model.__dict__, deepest=0)
            kept = states.setdefault(pickle.dumps(state), model)
            kept.deepest = min(kept.deepest, model.deepest)
        self.models = list(states.values())
        self.widest = max(self.widest, len(self.models))

    def _split(self):
        grown = []
        for model in self.models:
            grown.append(model)
            branch = model
            while branch.busy and branch.early_ends < EARLY_LIMIT:
                branch = copy.deepcopy(branch)
                branch.early_ends += 1
                branch.deepest = max(branch.deepest, branch.early_ends)
                SlecModel.boundary_done(branch)
                grown.append(branch)
        self._merge(grown)

    def tick(self, reception_ended=True):
        if self.monitor.hold:
            self._split()
        else:
            # Without a hold every period ends before its tick
            ready = [model for model in self.models if not model.busy]
            self.models = ready or self.models
        outcomes = [model.tick(reception_ended) for model in self.models]
        self._merge(self.models)
        return outcomes[0]

    def boundary_done(self):
        for model in self.models:
            if model.early_ends:
                model.early_ends -= 1
            else:
                model.boundary_done()

    def next_frame(self, channel, words):
        self.models = [model for model in self.models if model.expected] or self.models
        return super().next_frame(channel, words)

    def read(self, addr, observed=None):
        if self.monitor.hold:
            self._split()
        return super().read(addr, observed)

    def drop_owing(self):
        """Keep the candidates that expect no further send-out."""
        done = [model for model in self.models if not model.expected]
        if not done:
            raise AssertionError(f"{len(self.models[0].expected)} send-out frames never came")
        self.models = done


# -----------------------------------------------------------------------------
# Input gaps
# -----------------------------------------------------------------------------
class InputGaps:
    """Random TVALID gaps on one slave port. A late frame gets one cycle to
    start and is then paused across the tick."""

    def __init__(self, source, rng):
        self.source = source
        self.rng = rng
        self.probability = 0.0
        self.pattern = deque()

    def install(self):
        self.pattern.clear()
        self.source.set_pause_generator(self._pauses())

    def pause_after_start(self, cycles):
        self.pattern.extend([False] + [True] * cycles)

    def _pauses(self):
        while True:
            if self.pattern:
                yield self.pattern.popleft()
            else:
                yield self.probability > 0 and self.rng.random() < self.probability


# -----------------------------------------------------------------------------
# Environment
# -----------------------------------------------------------------------------
class StressEnv(TopEnv):

    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.gaps = [InputGaps(driver.source, random.Random(seed * 2 + stream))
                     for stream, driver in zip(STREAMS, self.drivers)]
        self.hold_since = 0

    def hold(self, value):
        if value and not self.monitor.hold:
            self.hold_since = self.cycle
        self.monitor.hold = value

    # A reset flushes the drivers, which drops their pause generators
    async def reset(self, *args, **kwargs):
        await super().reset(*args, **kwargs)
        for gaps in self.gaps:
            gaps.install()

    def new_model(self):
        return StallCandidates(SlecModel(**model_options(self.params)), self.monitor)

    # A hold can start while the sequencer is in PROCESS, so the wait for a
    # quiet phase looks at the hold again every few cycles.
    async def _phase_change(self):
        phase = self.phase_signal
        while True:
            held = self.monitor.hold and self.cycle - self.hold_since >= HOLD_SETTLE
            quiet = (0, 2) if held else (0,)
            if int(phase.value) in quiet:
                return
            await First(phase.value_change, ClockCycles(self.dut.clk, 16))

    async def settle(self, periods=2):
        for _ in range(periods):
            await self.wait_tick()
        await self.quiet()
        self.model.drop_owing()


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------
class Stress:
    """Per-channel frame kinds on both slave ports, input gaps, send-out
    backpressure and holds, drawn per period."""

    def __init__(self, env):
        self.env = env
        self.rng = env.rng
        self.kinds = Counter()
        self.hold_target = None
        self.holds = Counter()
        self.cleared = Counter()

    def law(self, channel):
        return self.env.model.reception_tags()[channel].law

    def good(self, channel, offset):
        return item(offset, channel, random_words(self.rng, self.law(channel)))

    def window(self):
        return self.rng.randrange(int(WINDOW * self.env.model.period_cycles))

    def frames(self, stream, tick, stress, held):
        rng = self.rng
        env = self.env
        period = env.model.period_cycles
        weights = HELD_KINDS if held and not LOST_ERRORS else KINDS
        frames = []
        late = False
        for channel in range(env.num_channels):
            kind = "good"
            if stress:
                kind = rng.choices(list(weights), weights=list(weights.values()))[0]
                if kind == "late" and late:
                    kind = "good"
            self.kinds[kind] += 1
            frame = self.good(channel, self.window())
            beats = len(frame.words)

            if kind == "good":
                frames.append(frame)
            elif kind == "late":
                late = True
                lead = rng.randint(*LATE_LEAD)
                frames.append(frame._replace(offset=period - lead))
                cocotb.start_soon(self.late_pause(stream, tick + period - lead))
            elif kind == "duplicate":
                frames += [frame, self.good(channel, self.window())]
            elif kind == "short":
                cut = rng.randint(1, beats - 1)
                frames.append(frame._replace(words=frame.words[:cut], users=frame.users[:cut]))
            elif kind == "long":
                extra = [rng.getrandbits(32) for _ in range(rng.randint(1, 3))]
                frames.append(frame._replace(words=frame.words + extra,
                                             users=frame.users + [channel] * len(extra)))
            elif kind == "user_change":
                cut = rng.randint(1, beats - 1)
                if rng.random() < 0.2:
                    other = rng.randrange(env.num_channels, 512)
                    words = [rng.getrandbits(32) for _ in range(rng.randint(1, 4))]
                else:
                    other = rng.randrange(env.num_channels)
                    words = random_words(rng, self.law(other))
                frames.append(frame._replace(words=frame.words[:cut] + words,
                                             users=[channel] * cut + [other] * len(words)))
            elif kind == "wrong_law":
                law = rng.choice([law for law in LAWS
                                  if codec.FRAME_BEATS[law] != beats])
                frames.append(item(frame.offset, channel, random_words(rng, law)))
            elif kind == "bad_good":
                cut = rng.randint(1, beats - 1)
                frames.append(frame._replace(offset=max(0, frame.offset - 20),
                                             words=frame.words[:cut], users=frame.users[:cut]))
                frames.append(frame)

        if stress:
            for _ in range(rng.choice(RANGE_FRAMES)):
                channel = rng.randrange(env.num_channels, 512)
                words = [rng.getrandbits(32) for _ in range(rng.randint(1, 6))]
                frames.append(item(self.window(), channel, words))
                self.kinds["out_of_range"] += 1
        return frames

    async def late_pause(self, stream, cycle):
        await self.env.until(cycle)
        self.env.gaps[stream].pause_after_start(LATE_PAUSE)

    def start_period(self, index, tick, stress):
        env = self.env
        rng = self.rng

        # A hold that starts during send-out
        if stress and self.hold_target is None and index < PERIODS - QUIET_PERIODS \
                and rng.random() < HOLD_CHANCE / 2:
            self.hold_target = len(env.monitor.ticks) + rng.choice(HOLD_TICKS)
            self.holds[self.hold_target - len(env.monitor.ticks)] += 1
            cocotb.start_soon(self.hold_at(tick + rng.randint(*HOLD_MID_SEND_OUT)))

        held = self.hold_target is not None
        plan = [self.frames(stream, tick, stress, held) for stream in STREAMS]
        env.drive(tick, plan)
        if not stress:
            return
        for gaps in env.gaps:
            gaps.probability = rng.choice(GAPS)
        if not env.monitor.hold:
            env.monitor.ready_probability = rng.choice(READY)

    async def hold_at(self, cycle):
        await self.env.until(cycle)
        self.env.hold(True)

    async def between(self, index, tick):
        env = self.env
        rng = self.rng
        monitor = env.monitor

        # Release, early enough that the drained periods end before the tick
        if self.hold_target is not None and len(monitor.ticks) >= self.hold_target:
            await env.until(tick + rng.randint(*HOLD_RELEASE))
            monitor.ready_probability = 1.0
            env.hold(False)
            self.hold_target = None
            return

        if index < WARM_PERIODS or index >= PERIODS - QUIET_PERIODS \
                or self.hold_target is not None:
            return

        # Interrupt bits and counters
        roll = rng.random()
        if roll < 0.2:
            await env.apb.write(rm.IRQ_STATUS, rng.getrandbits(12))
        elif roll < 0.3:
            await env.apb.write(rm.IRQ_ENABLE, rng.getrandbits(12))
        elif roll < 0.35:
            channel = rng.randrange(env.num_channels)
            for field in COUNTS:
                self.cleared[field] += getattr(env.model.stats[channel], field)
            await env.apb.write(rm.cfg_addr(channel, rm.CH_CMD), rm.CMD_CLR_STATS)

        # A hold that starts in IDLE, before the next period's send-out
        if self.hold_target is None and rng.random() < HOLD_CHANCE / 2:
            end = tick + env.model.period_cycles - HOLD_TICK_MARGIN
            if end > env.cycle:
                await env.until(rng.randint(env.cycle, end))
                ticks = rng.choice(HOLD_TICKS)
                self.holds[ticks] += 1
                self.hold_target = len(monitor.ticks) + ticks
                env.hold(True)

    async def check(self):
        """Every register of the checks, or during a hold those that a held
        tick does not leave behind the model."""
        env = self.env
        if not env.monitor.hold:
            await env.check_registers()
            return
        async with env.quiet_part():
            for addr in (rm.STATUS, rm.OVERRUN_COUNT, rm.LOST_COUNT, rm.RANGE_COUNT):
                await env.apb.read(addr)
            for channel in range(env.num_channels):
                await env.apb.read(rm.stat_addr(channel, rm.ST_ERRORS))


# -----------------------------------------------------------------------------
# Test
# -----------------------------------------------------------------------------
def count(model, field):
    return sum(getattr(stats, field) for stats in model.stats)


@cocotb.test()
async def test_stream_stress(dut):
    env = StressEnv(dut, cocotb.RANDOM_SEED)
    rng = env.rng
    await env.start()
    await env.until(env.monitor.ticks[-1] + 300)
    await env.apb.write(rm.IRQ_ENABLE, rng.getrandbits(12))

    # INHIBIT is set on every channel because this model has no adaptation,
    # so a transfer would leave it with the wrong foreground.
    for channel in range(env.num_channels):
        await env.configure(channel, law=rng.choice(LAWS), hpf=rng.random() < 0.5,
                            inhibit=True)
    await env.wait_tick()

    stress = Stress(env)

    def start_period(index, tick):
        stress.start_period(index, tick,
                            WARM_PERIODS <= index < PERIODS - QUIET_PERIODS)

    await env.run(PERIODS, start_period, check=stress.check, between=stress.between)
    env.hold(False)
    env.monitor.ready_probability = 1.0
    for gaps in env.gaps:
        gaps.probability = 0.0
    await env.settle()
    await env.check_registers()
    await env.check_channels()

    model = env.model
    lines = [
        f"seed {os.environ.get('COCOTB_RANDOM_SEED')}, {PERIODS} periods",
        "frames planned: " + ", ".join(f"{kind} {number}"
                                       for kind, number in sorted(stress.kinds.items())),
        f"holds by ticks crossed: {dict(sorted(stress.holds.items()))}",
        "counted: " + ", ".join(f"{field} {count(model, field) + stress.cleared[field]}"
                                for field in COUNTS)
        + f", range {model.range_count}, overrun {model.overrun_count}, "
        f"lost {model.lost_count}",
        f"model candidates at most {model.widest}, periods finished ahead of their "
        f"send-out {min(candidate.deepest for candidate in model.models)}",
        env.summary(),
    ]
    for line in lines:
        dut._log.info(line)
    assert model.overrun_count > 0 and model.lost_count > 0, \
        "no held tick or no lost period in the run"
