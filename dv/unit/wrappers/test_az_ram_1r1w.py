"""Unit test of the register file wrapper against a Python reference."""

import random

import cocotb
from cocotb.triggers import FallingEdge

from bench import check_tiling, describe_tiling, expected_tiling, start_clock

# Macro shapes (depth, width) and outlines (um) as the PDK's LEF views give them
MACROS = [
    ("fakeregfile_128x64", 128, 64, 8.360, 33.600),
    ("fakeregfile_64x64", 64, 64, 8.360, 28.000),
    ("fakeregfile_32x46", 32, 46, 6.080, 16.800),
]


@cocotb.test()
async def random_access(dut):
    """Random reads and writes on both ports, with collisions on one address."""
    width = len(dut.wdata_i)
    depth = int(dut.DEPTH.value)
    rng = random.Random(0x3C9)
    words = [None] * depth
    tiling = expected_tiling(width, depth, MACROS)
    dut._log.info(
        "register file %d x %d bits, expected mapping %s", depth, width, describe_tiling(tiling)
    )

    # Check the chosen macro
    check_tiling(dut, MACROS, tiling)

    start_clock(dut)
    dut.we_i.value = 0
    dut.re_i.value = 0
    await FallingEdge(dut.clk_i)

    # Write every word, then mix both ports
    plan = [(1, a, rng.getrandbits(width), 0, 0) for a in range(depth)]
    for _ in range(max(4 * depth, 4000)):
        write_address = rng.randrange(depth)
        if rng.random() < 0.2:
            read_address = write_address
        else:
            read_address = rng.randrange(depth)
        plan.append(
            (
                int(rng.random() < 0.5),
                write_address,
                rng.getrandbits(width),
                int(rng.random() < 0.7),
                read_address,
            )
        )

    expected = None
    checked = 0
    collisions = 0
    for write, write_address, data, read, read_address in plan:
        dut.we_i.value = write
        dut.waddr_i.value = write_address
        dut.wdata_i.value = data
        dut.re_i.value = read
        dut.raddr_i.value = read_address
        await FallingEdge(dut.clk_i)

        # Read the old word, then write
        if read:
            expected = words[read_address]
            collisions += int(write and read_address == write_address)
        if write:
            words[write_address] = data
        if expected is not None:
            got = int(dut.rdata_o.value)
            assert got == expected, f"read {got:#x}, expected {expected:#x}"
            checked += 1
    dut._log.info("checked %d cycles, %d reads of the word being written", checked, collisions)
