"""Unit test of the toggle pulse synchronizer with clocks at a ratio of 13."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, Timer

FAST_PERIOD_PS = 1880
SLOW_PERIOD_PS = 13 * FAST_PERIOD_PS
SYNC_STAGES = 2


async def count_pulses(dut, counts):
    while True:
        await FallingEdge(dut.dst_clk_i)
        counts["received"] += int(dut.pulse_o.value)


async def run(dut, source_period, destination_period, seed):
    rng = random.Random(seed)

    # Hold the clocks low and the resets high from before the first evaluation, then assert both
    # resets a nanosecond before the first clock edge
    dut.src_clk_i.value = Immediate(0)
    dut.dst_clk_i.value = Immediate(0)
    dut.src_rst_ni.value = Immediate(1)
    dut.dst_rst_ni.value = Immediate(1)
    dut.pulse_i.value = 0
    await Timer(1, unit="ns")
    dut.src_rst_ni.value = 0
    dut.dst_rst_ni.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.src_clk_i, source_period, unit="ps").start())
    await Timer(rng.randrange(3, FAST_PERIOD_PS // 2 - 3), unit="ps")
    cocotb.start_soon(Clock(dut.dst_clk_i, destination_period, unit="ps").start())
    for _ in range(4):
        await FallingEdge(dut.src_clk_i)
        await FallingEdge(dut.dst_clk_i)
    dut.src_rst_ni.value = 1
    dut.dst_rst_ni.value = 1
    counts = {"received": 0}
    cocotb.start_soon(count_pulses(dut, counts))

    # Send pulses spaced by the crossing time plus a random gap
    spacing = -(-(SYNC_STAGES + 2) * destination_period // source_period)
    sent = 0
    for _ in range(300):
        await FallingEdge(dut.src_clk_i)
        dut.pulse_i.value = 1
        await FallingEdge(dut.src_clk_i)
        dut.pulse_i.value = 0
        sent += 1
        for _ in range(spacing + rng.randrange(0, 3 * spacing)):
            await FallingEdge(dut.src_clk_i)

    # Let the last pulse arrive
    for _ in range(SYNC_STAGES + 2):
        await FallingEdge(dut.dst_clk_i)
    dut._log.info("sent %d pulses, received %d", sent, counts["received"])
    assert counts["received"] == sent


@cocotb.test()
async def slow_to_fast(dut):
    """Pulses from the slow clock into the fast one."""
    await run(dut, SLOW_PERIOD_PS, FAST_PERIOD_PS, seed=505)


@cocotb.test()
async def fast_to_slow(dut):
    """Pulses from the fast clock into the slow one."""
    await run(dut, FAST_PERIOD_PS, SLOW_PERIOD_PS, seed=606)
