# Saturation unit tests

import random

import cocotb
from cocotb.triggers import Timer

from azmodel import acq

DATA_W = acq.LINE_BITS
WORD_W = acq.WORD_BITS

# Input and result widths of each saturation in the transforms
WIDTHS = {
    "scale": (WORD_W + DATA_W - 1, DATA_W),
    "butterfly": (DATA_W + 2, DATA_W),
    "twiddle": (DATA_W + 3, DATA_W),
    "word": (DATA_W, WORD_W),
}
RANDOM_VALUES = 200


def limits(bits):
    return -(1 << (bits - 1)), (1 << (bits - 1)) - 1


def expected(value, out_w):
    low, high = limits(out_w)
    return min(max(value, low), high), not low <= value <= high


def edge_values(in_w, out_w):
    """The largest value that fits, one above, the most negative, one below, and the input's ends."""
    low, high = limits(out_w)
    in_low, in_high = limits(in_w)
    return [high, high + 1, low, low - 1, in_high, in_low, 0, -1, 1, high - 1, low + 1]


async def apply(dut, name, value):
    in_w, out_w = WIDTHS[name]
    getattr(dut, f"{name}_value_i").value = value & ((1 << in_w) - 1)
    await Timer(1, "ns")
    result = getattr(dut, f"{name}_value_o").value.to_signed()
    saturated = bool(getattr(dut, f"{name}_saturated_o").value)
    want, want_saturated = expected(value, out_w)
    assert (result, saturated) == (want, want_saturated), \
        f"{name}: {value} gave {result} (saturated {saturated}), expected {want} ({want_saturated})"


@cocotb.test()
async def widths_match_the_transforms(dut):
    """Each instance has the widths that the transforms use."""
    for name, (in_w, out_w) in WIDTHS.items():
        found = (len(getattr(dut, f"{name}_value_i")), len(getattr(dut, f"{name}_value_o")))
        dut._log.info("%s: %d bits to %d", name, *found)
        assert found == (in_w, out_w), f"{name}: widths {found}, expected {(in_w, out_w)}"


@cocotb.test()
async def edge_values_at_every_width(dut):
    """The values at and next to each limit, and the input's own ends."""
    for name, (in_w, out_w) in WIDTHS.items():
        values = edge_values(in_w, out_w)
        for value in values:
            await apply(dut, name, value)
        dut._log.info("%s: %d edge values checked", name, len(values))


@cocotb.test()
async def random_values_at_every_width(dut):
    """Values spread over the input range and near the result's limits."""
    rng = random.Random(31)
    for name, (in_w, out_w) in WIDTHS.items():
        in_low, in_high = limits(in_w)
        low, high = limits(out_w)
        for _ in range(RANDOM_VALUES):
            await apply(dut, name, rng.randint(in_low, in_high))
            await apply(dut, name, rng.randint(low - 4, high + 4))
            await apply(dut, name, rng.randint(-8, 7) << rng.randint(0, in_w - 4))
        dut._log.info("%s: %d random values checked", name, 3 * RANDOM_VALUES)
