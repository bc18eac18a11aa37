"""Tap and initial-state bits above a register's stage count name no stage and change no chip."""

import dataclasses
import random

import cocotb

from test_az_codeng import codes, expected_period, start_bench, taps_from_primitive

LFSR_W = 17


@cocotb.test()
async def test_bits_above_the_stages(dut):
    """Gold and single-register codes with junk above stage n give the chips of the clean code."""
    bench = await start_bench(dut)
    rng = random.Random(31)
    for channel in range(8):
        a_stages = rng.randrange(2, LFSR_W)
        b_stages = rng.randrange(2, LFSR_W)
        clean = codes.gold(taps_from_primitive(a_stages), taps_from_primitive(b_stages, 1),
                           rng.randrange(1, 1 << a_stages), rng.randrange(1, 1 << b_stages),
                           len=rng.randrange(40, 600), stages_a=a_stages, stages_b=b_stages)
        if channel % 2:
            clean = codes.lfsr(a_stages, taps_from_primitive(a_stages), rng.randrange(1, 1 << a_stages),
                               length=rng.randrange(40, 600))

        # Set random bits at and above each register's stage count
        def junk(stages):
            return rng.randrange(1, 1 << (LFSR_W - stages)) << stages

        sent = dataclasses.replace(clean, a_taps=clean.a_taps | junk(clean.a_stages),
                                   a_init=clean.a_init | junk(clean.a_stages),
                                   b_taps=clean.b_taps | junk(clean.b_stages),
                                   b_init=clean.b_init | junk(clean.b_stages))
        dut._log.info(f"channel {channel}: stages {clean.a_stages}/{clean.b_stages}, "
                      f"taps sent {sent.a_taps:#x}/{sent.b_taps:#x}")
        await bench.setup(channel, sent, period=expected_period(clean))
    await bench.stream(list(range(8)), 24)
    bench.check()
