# =============================================================================
# nlp.py
# Residual echo suppressor and comfort noise generator
# =============================================================================

from dataclasses import dataclass

from .codec import FRAME_SAMPLES

# -----------------------------------------------------------------------------
# Constants
# -----------------------------------------------------------------------------
FAR_ACTIVE = 512
NOISE_RISE_SHIFT = 6
NOISE_FALL_SHIFT = 4
NOISE_FRACTION = 4
SEED_BASE = 0x5EED0000
LFSR_STEPS = 64
NOISE_GAIN = 163
AMP_MAX = 65535
COUNT32 = 0xFFFFFFFF


@dataclass
class NlpConfig:
    nlp: bool = False
    cng: bool = False
    margin: int = 0
    attack: int = 0
    release: int = 0
    tail: int = 0


@dataclass
class Snapshot:
    far_level: int = 0
    x_active: bool = False
    near_end: bool = False
    tone_disabled: bool = False


@dataclass
class NlpState:
    noise: int = 0
    seed: int = 0
    suppress: bool = False
    count: int = 0
    hold: int = 0
    reference: int = 0
    first: bool = True


@dataclass
class NlpFrame:
    """A frame leaving the unit, with the statistics updates it made."""
    samples: list
    bypass: bool
    suppressed: bool
    updates: list


def lfsr_bits(seed, steps=LFSR_STEPS):
    """Advance the generator; returns (bits in the order made, new seed)."""
    bits = []
    for _ in range(steps):
        bit = ((seed >> 31) ^ (seed >> 21) ^ (seed >> 1) ^ seed) & 1
        seed = ((seed << 1) | bit) & COUNT32
        bits.append(bit)
    return bits, seed


def comfort_noise(bits, noise):
    amp = min((noise * NOISE_GAIN) >> 10, AMP_MAX)
    samples = []
    for index in range(FRAME_SAMPLES):
        value = 0
        for bit in bits[8 * index:8 * index + 8]:
            value = (value << 1) | bit
        samples.append(((2 * value + 1 - 256) * amp) >> 11)
    return samples


class Suppressor:
    def __init__(self, num_channels, cng_en=True):
        self.num_channels = num_channels
        self.cng_en = cng_en
        self.config = [NlpConfig() for _ in range(num_channels)]
        self.snapshot = [Snapshot() for _ in range(num_channels)]
        self.state = [self._reset_state(channel) for channel in range(num_channels)]

    def _reset_state(self, channel):
        return NlpState(seed=SEED_BASE + channel)

    # -------------------------------------------------------------------------
    # COMMIT
    # -------------------------------------------------------------------------
    def apply(self, channel, nlp, cng, register, new_call, tail_change, tail):
        self.config[channel] = NlpConfig(nlp=nlp, cng=cng, margin=register & 0xFF,
                                         attack=(register >> 8) & 0xF,
                                         release=(register >> 16) & 0xFF, tail=tail)
        if new_call or tail_change:
            self.state[channel] = self._reset_state(channel)

    def beat(self, beat):
        self.snapshot[beat.channel] = Snapshot(beat.far_level, beat.x_level >= FAR_ACTIVE,
                                               beat.near_end, beat.tone_disabled)

    # -------------------------------------------------------------------------
    # PROCESS
    # -------------------------------------------------------------------------
    def frame(self, channel, error, bypass, mute):
        config = self.config[channel]
        snap = self.snapshot[channel]
        state = self.state[channel]

        # Far end held for one tail
        far = snap.x_active or state.hold > 0
        hold = config.tail << 3 if snap.x_active else max(state.hold - 1, 0)

        # Background noise estimate on the cancelled frame. While the far end
        # is active a frame above twice the estimate is residual echo.
        level = sum(abs(sample) for sample in error)
        error_level = level << NOISE_FRACTION
        noise = state.noise
        if snap.near_end:
            pass
        elif noise == 0:
            noise = error_level
        elif far and error_level > noise << 1:
            pass
        elif error_level > noise:
            noise += (error_level - noise) >> NOISE_RISE_SHIFT
        else:
            noise -= (noise - error_level) >> NOISE_FALL_SHIFT

        # Suppression decision
        reference = snap.far_level if far else state.reference
        ok = level * config.margin < reference << 4
        run = config.nlp and not bypass and not mute and not snap.tone_disabled
        if not run or not ok:
            suppress, count = False, 0
        elif far and not snap.near_end:
            if state.suppress or state.count + 1 > config.attack:
                suppress, count = True, config.release
            else:
                suppress, count = False, state.count + 1
        elif state.suppress and state.count > 0:
            suppress, count = True, state.count - 1
        else:
            suppress, count = False, 0

        # Generator runs on every frame
        bits, seed = lfsr_bits(state.seed)
        samples = list(error)
        if run and suppress:
            if self.cng_en and config.cng:
                samples = comfort_noise(bits, state.noise)
            else:
                samples = [0] * FRAME_SAMPLES

        # Statistics, in queue order
        updates = []
        if suppress != state.suppress or state.first:
            updates.append(("nlp_state", int(suppress) << 16))
        if run and suppress and snap.near_end:
            updates.append(("near_clipped", 1))
        if (noise >> NOISE_FRACTION) != (state.noise >> NOISE_FRACTION) or state.first:
            updates.append(("noise", noise >> NOISE_FRACTION))

        state.noise = noise
        state.seed = seed
        state.suppress = suppress
        state.count = count
        state.hold = hold
        state.reference = reference
        state.first = False
        return NlpFrame(samples, snap.tone_disabled and not mute, run and suppress, updates)

