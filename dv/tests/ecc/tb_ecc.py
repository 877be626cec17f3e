# =============================================================================
# tb_ecc.py
# SECDED encoder and decoder against the reference code
# =============================================================================

import itertools
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from ecc_ref import (CHECK_BITS, CLEAN, CODE_BITS, CORRECTED, DATA_BITS, UNCORRECTABLE,
                     decode_word, encode_word)

CODES = int(os.environ["ECC_CODES"])
SEED = int(os.environ["ECC_SEED"])
RANDOM_VECTORS = 3000

ALL_ONES = (1 << DATA_BITS) - 1
CODE_MASK = (1 << CODE_BITS) - 1


def data_words(rng):
    """All-zero, all-ones, walking ones and zeros, and random words."""
    words = [0, ALL_ONES]
    words += [1 << i for i in range(DATA_BITS)]
    words += [ALL_ONES ^ 1 << i for i in range(DATA_BITS)]
    words += [rng.getrandbits(DATA_BITS) for _ in range(16)]
    return words


def join(values, bits):
    word = 0
    for g, value in enumerate(values):
        word |= value << (bits * g)
    return word


def split(word, bits):
    return [word >> (bits * g) & ((1 << bits) - 1) for g in range(CODES)]


# -----------------------------------------------------------------------------
# One vector per cycle
# -----------------------------------------------------------------------------
async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.data.value = 0
    dut.flip.value = 0
    await FallingEdge(dut.clk)


async def apply(dut, groups, flips):
    """Drive one stored word with errors and compare every output with the
    reference. Returns the outcome of each codeword."""
    data = join(groups, DATA_BITS)
    flip = join(flips, CODE_BITS)
    dut.data.value = data
    dut.flip.value = flip
    await RisingEdge(dut.clk)

    stored = encode_word(data, CODES)
    got_stored = int(dut.stored.value)
    assert got_stored == stored, f"data {data:#x}: stored {got_stored:#x}, expected {stored:#x}"

    expected = decode_word(stored ^ flip, CODES)
    got_data = split(int(dut.dec_data.value), DATA_BITS)
    got_syndrome = split(int(dut.syndrome.value), CHECK_BITS)
    got_corrected = int(dut.corrected.value)
    got_uncorrectable = int(dut.uncorrectable.value)
    for g, (want_data, outcome, want_syndrome) in enumerate(expected):
        where = f"codeword {g}, data {groups[g]:#010x}, flip {flips[g]:#012x}"
        assert got_syndrome[g] == want_syndrome, \
            f"{where}: syndrome {got_syndrome[g]:#04x}, expected {want_syndrome:#04x}"
        assert (got_corrected >> g & 1) == (outcome == CORRECTED), f"{where}: corrected flag"
        assert (got_uncorrectable >> g & 1) == (outcome == UNCORRECTABLE), \
            f"{where}: uncorrectable flag"
        # Data of an uncorrectable codeword is free, because slec_mem zeroes the word
        if outcome != UNCORRECTABLE:
            assert got_data[g] == want_data, \
                f"{where}: data {got_data[g]:#010x}, expected {want_data:#010x}"

    await FallingEdge(dut.clk)
    return [outcome for _, outcome, _ in expected]


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_single_and_double_errors(dut):
    """Every data word of the set in every codeword, each with no error, every
    single stored-bit error and every pair of distinct positions."""
    rng = random.Random(SEED)
    await start(dut)
    words = data_words(rng)
    patterns = [0]
    patterns += [1 << p for p in range(CODE_BITS)]
    patterns += [1 << a | 1 << b for a, b in itertools.combinations(range(CODE_BITS), 2)]
    assert len(patterns) == 1 + 39 + 741

    counts = {CLEAN: 0, CORRECTED: 0, UNCORRECTABLE: 0}
    for round_index in range(len(words)):
        groups = [words[(round_index + g) % len(words)] for g in range(CODES)]
        for pattern in patterns:
            outcomes = await apply(dut, groups, [pattern] * CODES)
            weight = bin(pattern).count("1")
            want = (CLEAN, CORRECTED, UNCORRECTABLE)[weight]
            assert outcomes == [want] * CODES, f"pattern {pattern:#x}: {outcomes}"
            counts[want] += CODES
    dut._log.info("codewords checked: %s", counts)


@cocotb.test()
async def test_every_syndrome(dut):
    """Each of the 128 syndromes, made by flipping check bits only, so the
    unused weight-three columns and every even or wide syndrome are reached."""
    rng = random.Random(SEED + 1)
    await start(dut)
    outcomes = set()
    for data_word in (0, ALL_ONES, rng.getrandbits(DATA_BITS)):
        for syndrome in range(1 << CHECK_BITS):
            groups = [data_word ^ rng.getrandbits(DATA_BITS) if g else data_word
                      for g in range(CODES)]
            flips = [(syndrome + 37 * g) % (1 << CHECK_BITS) << DATA_BITS for g in range(CODES)]
            outcomes.update(await apply(dut, groups, flips))
    assert outcomes == {CLEAN, CORRECTED, UNCORRECTABLE}


@cocotb.test()
async def test_random_errors(dut):
    """Random words with an independent random error in every codeword: none,
    one bit, two bits or three to six bits."""
    rng = random.Random(SEED + 2)
    await start(dut)
    counts = {CLEAN: 0, CORRECTED: 0, UNCORRECTABLE: 0}
    for _ in range(RANDOM_VECTORS):
        groups = [rng.getrandbits(DATA_BITS) for _ in range(CODES)]
        flips = []
        for _ in range(CODES):
            weight = rng.choice((0, 1, 2, rng.randint(3, 6)))
            flips.append(sum(1 << p for p in rng.sample(range(CODE_BITS), weight)))
        for outcome in await apply(dut, groups, flips):
            counts[outcome] += 1
    dut._log.info("codewords checked: %s", counts)
    assert min(counts.values()) > RANDOM_VECTORS * CODES // 10
