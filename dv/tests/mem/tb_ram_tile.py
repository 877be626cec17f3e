# =============================================================================
# tb_ram_tile.py
# slec_ram_sp synthesis tiling against a dictionary
# =============================================================================

import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

CYCLES = 4000


@cocotb.test()
async def test_random_access(dut):
    """Random reads and writes, with read data held across idle and write cycles."""
    width = int(os.environ["TILE_WIDTH"])
    depth = int(os.environ["TILE_DEPTH"])
    latency = int(os.environ["TILE_LATENCY"])
    rng = random.Random(width * 7919 + depth + latency)
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    contents = {}
    held = None
    checked = 0

    # Reads issued in the last cycles, oldest first, each arriving after latency cycles
    issued = deque([None] * latency, maxlen=latency)

    # Corner addresses first, then random ones
    corners = [0, depth - 1, depth // 2, min(depth - 1, 2047), min(depth - 1, 2048)]
    working = corners + [rng.randrange(depth) for _ in range(64)]
    for cycle in range(CYCLES):
        await FallingEdge(dut.clk)
        arrived = issued[0]
        if arrived is not None:
            held = arrived
        if held is not None:
            got = int(dut.rdata.value)
            assert got == held, f"cycle {cycle}: read {got:#x}, expected {held:#x}"
            checked += arrived is not None

        address = corners[cycle % len(corners)] if cycle < 40 else rng.choice(working)
        pick = rng.random()
        dut.ce.value = 0
        dut.we.value = 0
        dut.addr.value = address
        dut.wdata.value = rng.getrandbits(width)
        read = None
        if pick < 0.45 or address not in contents:
            data = rng.getrandbits(width)
            dut.ce.value = 1
            dut.we.value = 1
            dut.wdata.value = data
            contents[address] = data
        elif pick < 0.85:
            dut.ce.value = 1
            read = contents[address]
        issued.append(read)
    assert checked > CYCLES // 5, f"only {checked} reads checked"
