# =============================================================================
# timing.py
# Apply pass and BOUNDARY timing for the block model
# =============================================================================

import copy
import pickle

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

PHASE_BOUNDARY = 3

# Each open write doubles the candidates, so a run that keeps this many
# undecided stops instead of slowing down.
CANDIDATE_LIMIT = 16


class Candidates:
    """Models that differ only in the pass of open writes.

    Inputs reach every candidate. A send-out frame or a register read drops
    the candidates that do not match it, and the first one left answers for
    the set, so a mismatch of every candidate is reported against it.
    """

    def __init__(self, model):
        self.models = [model]
        self.forks = 0
        self.merges = 0
        self.drops = 0

    def __getattr__(self, name):
        return getattr(self.models[0], name)

    # Inputs
    def beat(self, *args):
        for model in self.models:
            model.beat(*args)

    def tick(self, reception_ended=True):
        outcomes = {model.tick(reception_ended) for model in self.models}
        if len(outcomes) != 1:
            raise AssertionError(f"candidates disagree on the tick: {sorted(outcomes)}")
        return outcomes.pop()

    def boundary_done(self):
        for model in self.models:
            model.boundary_done()

    def boundary_start(self):
        for model in self.models:
            model.boundary_start()

    def close_event_window(self):
        for model in self.models:
            model.close_event_window()

    def idle(self, visits=None):
        for model in self.models:
            model.idle(visits)

    def upset(self, *args):
        for model in self.models:
            model.upset(*args)

    def upset_before_boundary(self, *args):
        for model in self.models:
            model.upset_before_boundary(*args)

    def write(self, addr, data, strb=0xF, cycle=None):
        errors = {model.write(addr, data, strb, cycle=cycle) for model in self.models}
        if len(errors) != 1:
            raise AssertionError(f"candidates disagree on PSLVERR of a write to 0x{addr:05x}")
        return errors.pop()

    # A write completed between the start of the pass and the beat of its
    # channel may be read by the pass or not, so both outcomes are kept.
    def apply_pass(self, start, first_beat):
        models = []
        for model in self.models:
            if model.open_writes(start, first_beat):
                other = copy.deepcopy(model)
                model.apply_pass(start, first_beat, take_open=True)
                other.apply_pass(start, first_beat, take_open=False)
                models += [model, other]
                self.forks += 1
            else:
                model.apply_pass(start, first_beat)
                models.append(model)

        # Candidates whose states have come together again are merged
        if len(models) > 1:
            states = {}
            for model in models:
                states.setdefault(pickle.dumps(model.__dict__), model)
            self.merges += len(models) - len(states)
            models = list(states.values())
        if len(models) > CANDIDATE_LIMIT:
            raise AssertionError(f"{len(models)} candidates after the apply pass at "
                                 f"edge {start}")
        self.models = models

    def _keep(self, matching):
        self.drops += len(self.models) - len(matching)
        self.models = [self.models[index] for index in matching]

    # Observations
    def next_frame(self, channel, words):
        frames = [model.next_frame(channel, words) for model in self.models]
        matching = [index for index, frame in enumerate(frames)
                    if frame.channel == channel and frame.words == words]
        if not matching:
            return frames[0]
        self._keep(matching)
        return frames[matching[0]]

    def read(self, addr, observed=None):
        results = [model.read(addr, observed) for model in self.models]
        if observed is None:
            return results[0]
        matching = [index for index, (value, mask, _) in enumerate(results)
                    if not (observed ^ value) & mask]
        if not matching:
            return results[0]
        self._keep(matching)
        return results[matching[0]]


class PassWatch:
    """Tells the model each apply pass and each BOUNDARY start, on the
    falling edge after the edge that samples them, so that every write
    completed at that edge has reached the model first."""

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.passes = []
        self.boundaries = []
        self.tasks = [cocotb.start_soon(self._apply()), cocotb.start_soon(self._boundary())]

    async def _apply(self):
        dut = self.dut
        env = self.env
        while True:
            await RisingEdge(dut.seq_apply_start)

            # Ignore a rise before the block has left reset. The random
            # initial state of the flop can raise it before the first edge.
            if env.monitor.release_cycle is None:
                continue
            start = env.cycle + 1
            if not int(dut.apply_valid.value):
                await RisingEdge(dut.apply_valid)
            first_beat = env.cycle + 1
            await env.until(first_beat + env.num_channels - 1)
            await FallingEdge(dut.clk)
            if not int(dut.rst_n.value) or env.model is None:
                continue
            self.passes.append((start, first_beat))
            env.model.apply_pass(start, first_beat)

    async def _boundary(self):
        dut = self.dut
        env = self.env
        while True:
            await dut.seq_phase.value_change
            if int(dut.seq_phase.value) != PHASE_BOUNDARY:
                continue
            await FallingEdge(dut.clk)
            if not int(dut.rst_n.value) or env.model is None:
                continue
            self.boundaries.append(env.cycle)
            env.model.boundary_start()
