"""Unit test of the single-port RAM wrapper against a Python reference."""

import random

import cocotb
from cocotb.triggers import FallingEdge

from bench import check_tiling, describe_tiling, expected_tiling, start_clock

# Macro shapes (depth, width) and outlines (um) as the PDK's LEF views give them
MACROS = [
    ("fakeram7_2048x39", 2048, 39, 20.330, 166.600),
    ("fakeram7_256x256", 256, 256, 33.250, 84.000),
    ("fakeram7_256x34", 256, 34, 8.930, 42.000),
    ("fakeram7_256x32", 256, 32, 8.360, 42.000),
    ("fakeram7_128x64", 128, 64, 16.720, 21.600),
    ("fakeram7_64x256", 64, 256, 33.250, 46.800),
    ("fakeram7_64x28", 64, 28, 14.630, 6.000),
    ("fakeram7_64x25", 64, 25, 13.110, 6.000),
    ("fakeram7_64x21", 64, 21, 5.510, 11.200),
]


class RamModel:
    """Single-port memory that returns the old word on every access."""

    def __init__(self, depth):
        self.words = [None] * depth

    def access(self, write, address, data):
        old = self.words[address]
        if write:
            self.words[address] = data
        return old


async def setup(dut):
    start_clock(dut)
    dut.en_i.value = 0
    dut.we_i.value = 0
    dut.addr_i.value = 0
    dut.wdata_i.value = 0
    await FallingEdge(dut.clk_i)


async def run_accesses(dut, model, accesses):
    """Apply (enable, write, address, data) per cycle and check rdata_o after each."""
    expected = None
    checked = 0
    for enable, write, address, data in accesses:
        dut.en_i.value = enable
        dut.we_i.value = write
        dut.addr_i.value = address
        dut.wdata_i.value = data
        await FallingEdge(dut.clk_i)
        if enable:
            expected = model.access(write, address, data)
        if expected is not None:
            got = int(dut.rdata_o.value)
            assert got == expected, (
                f"address {address:#x}: read {got:#x}, expected {expected:#x}"
            )
            checked += 1
    return checked


@cocotb.test()
async def random_access(dut):
    """Fill the RAM, then run random reads and writes with idle cycles."""
    width = len(dut.wdata_i)
    depth = int(dut.DEPTH.value)
    rng = random.Random(0x1A5)
    model = RamModel(depth)
    tiling = expected_tiling(width, depth, MACROS)
    dut._log.info("RAM %d x %d bits, expected mapping %s", depth, width, describe_tiling(tiling))

    # Check the chosen macro
    check_tiling(dut, MACROS, tiling)

    await setup(dut)

    # Write every word once
    fill = [(1, 1, a, rng.getrandbits(width)) for a in range(depth)]
    await run_accesses(dut, model, fill)
    dut._log.info("filled %d words", depth)

    # Mix reads, writes, idle cycles and the first and last addresses
    accesses = []
    for _ in range(max(4 * depth, 4000)):
        enable = rng.random() < 0.8
        write = rng.random() < 0.4
        if rng.random() < 0.1:
            address = rng.choice([0, depth - 1])
        else:
            address = rng.randrange(depth)
        accesses.append((int(enable), int(write), address, rng.getrandbits(width)))
    checked = await run_accesses(dut, model, accesses)
    dut._log.info("checked %d cycles of random traffic", checked)


@cocotb.test()
async def read_during_write(dut):
    """A write returns the old word and the next read the new one."""
    width = len(dut.wdata_i)
    depth = int(dut.DEPTH.value)
    rng = random.Random(0x2B7)
    model = RamModel(depth)
    await setup(dut)

    addresses = sorted({0, depth - 1, depth // 2, rng.randrange(depth)})
    accesses = []
    for address in addresses:
        accesses.append((1, 1, address, rng.getrandbits(width)))
        accesses.append((1, 1, address, rng.getrandbits(width)))
        accesses.append((1, 0, address, 0))
        accesses.append((0, 0, 0, 0))
        accesses.append((0, 1, address, rng.getrandbits(width)))
        accesses.append((1, 0, address, 0))
    checked = await run_accesses(dut, model, accesses)
    dut._log.info("checked %d cycles around writes to %s", checked, addresses)
