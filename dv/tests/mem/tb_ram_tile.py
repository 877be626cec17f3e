# =============================================================================
# tb_ram_tile.py
# slec_ram_sp synthesis tiling against a dictionary
# =============================================================================

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

CYCLES = 4000


@cocotb.test()
async def test_random_access(dut):
    """Random reads and writes, with read data held across idle and write cycles."""
    width = int(os.environ["TILE_WIDTH"])
    depth = int(os.environ["TILE_DEPTH"])
    rng = random.Random(width * 7919 + depth)
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    contents = {}
    held = None
    checked = 0

    # Corner addresses first, then random ones
    corners = [0, depth - 1, depth // 2, min(depth - 1, 2047), min(depth - 1, 2048)]
    working = corners + [rng.randrange(depth) for _ in range(64)]
    last_read = False
    for cycle in range(CYCLES):
        await FallingEdge(dut.clk)
        if last_read or held is not None:
            got = int(dut.rdata.value)
            assert got == held, f"cycle {cycle}: read {got:#x}, expected {held:#x}"
            checked += last_read

        address = corners[cycle % len(corners)] if cycle < 40 else rng.choice(working)
        pick = rng.random()
        dut.ce.value = 0
        dut.we.value = 0
        dut.addr.value = address
        dut.wdata.value = rng.getrandbits(width)
        last_read = False
        if pick < 0.45 or address not in contents:
            data = rng.getrandbits(width)
            dut.ce.value = 1
            dut.we.value = 1
            dut.wdata.value = data
            contents[address] = data
        elif pick < 0.85:
            dut.ce.value = 1
            held = contents[address]
            last_read = True
    assert checked > CYCLES // 5, f"only {checked} reads checked"
