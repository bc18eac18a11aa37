"""Stage-count fields of the code engine."""

import dataclasses
import random

import cocotb
import numpy as np

from test_az_codeng import (HALF_CHIPS, codes, expected_period, galois_lfsr, start_bench,
                            taps_from_primitive)

LFSR_W = 17
UNREAD_B_STAGES = (0, 1, 18, 31)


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


@cocotb.test()
async def test_b_stages_without_b(dut):
    """Single-register codes with B enable 0 and B stages 0, 1, 18 and 31 are set up and give
    the chips of the A register alone."""
    bench = await start_bench(dut)
    rng = random.Random(47)

    # Pair every B stages value with the C/A G1 register and a short-cycled A register
    g1 = codes.lfsr(10, codes.GPS_G1_TAPS, 0x3FF)
    a_stages = rng.randrange(11, LFSR_W + 1)
    cycled = codes.lfsr(a_stages, taps_from_primitive(a_stages), rng.randrange(1, 1 << a_stages),
                        length=rng.randrange(200, 700), short=rng.randrange(40, 200))
    channels = []
    for index, b_stages in enumerate(UNREAD_B_STAGES):
        for offset, clean in enumerate((g1, cycled)):
            channel = 2 * index + offset
            sent = dataclasses.replace(clean, b_stages=b_stages)
            assert not sent.b_enable

            # Take the expected chips from galois alone, then check the model against them
            run = clean.a_short or clean.length
            period = np.resize(galois_lfsr(clean.a_stages, clean.a_taps, clean.a_init, run),
                               clean.length)
            assert np.array_equal(expected_period(sent), period), "model and galois disagree"
            first_chip = rng.randrange(clean.length)
            dut._log.info(f"channel {channel}: A stages {clean.a_stages}, length {clean.length}, "
                          f"short {clean.a_short}, B stages {b_stages}, from chip {first_chip}")
            await bench.setup(channel, sent, first_chip=first_chip, period=period)
            channels.append(channel)

    # Stream past every period end
    windows = -(-max(g1.length, cycled.length) // HALF_CHIPS) + 2
    await bench.stream(channels, windows)
    bench.check()
    dut._log.info(f"{len(channels)} setups with B stages {UNREAD_B_STAGES} match galois over "
                  f"{windows} windows each")
