"""AXI4-Lite write channels driven independently: data offered early must not replace a held write's data."""

import random

import cocotb
from cocotb.triggers import FallingEdge

from host_env import CMD_ARG0, RING_BASE, RING_BASE_HI, RING_STRIDE, HostEnv

REGISTERS = [CMD_ARG0 + 4 * a for a in range(8)] + [RING_BASE + RING_STRIDE * r + RING_BASE_HI
                                                     for r in range(4)]
GAPS = [0, 0, 0, 1, 2, 5, 9]


async def send(dut, channel, items, rng):
    """Offer each item on one channel after a random gap, holding valid until ready."""
    valid = getattr(dut, f"s_axil_{channel}valid")
    ready = getattr(dut, f"s_axil_{channel}ready")
    for fields in items:
        for _ in range(rng.choice(GAPS)):
            await FallingEdge(dut.core_clk_i)
        for name, value in fields.items():
            getattr(dut, f"s_axil_{name}").value = value
        valid.value = 1
        while True:
            taken = int(ready.value)
            await FallingEdge(dut.core_clk_i)
            if taken:
                break
        valid.value = 0


async def collect_responses(dut, count, rng):
    """Take write responses with a random bready and return their codes."""
    responses = []
    while len(responses) < count:
        bready = int(rng.random() < 0.4)
        dut.s_axil_bready.value = bready
        response = (int(dut.s_axil_bvalid.value), int(dut.s_axil_bresp.value))
        await FallingEdge(dut.core_clk_i)
        if bready and response[0]:
            responses.append(response[1])
    dut.s_axil_bready.value = 0
    return responses


async def raw_read(dut, address):
    dut.s_axil_araddr.value = address
    dut.s_axil_arvalid.value = 1
    dut.s_axil_rready.value = 1
    while True:
        taken = int(dut.s_axil_arready.value)
        await FallingEdge(dut.core_clk_i)
        if taken:
            break
    dut.s_axil_arvalid.value = 0
    for _ in range(20):
        if int(dut.s_axil_rvalid.value):
            value = int(dut.s_axil_rdata.value)
            await FallingEdge(dut.core_clk_i)
            return value
        await FallingEdge(dut.core_clk_i)
    raise AssertionError(f"no read response from {address:#05x}")


@cocotb.test()
async def test_write_channels_independent(dut):
    """Random AW and W timing and a slow B channel leave every register with its last written bytes."""
    rng = random.Random(4242)
    env = HostEnv(dut, master=False)
    await env.start()

    # Drive every channel from the falling edge, so that each handshake is decided before the clock
    await FallingEdge(dut.core_clk_i)
    expected = {address: await raw_read(dut, address) for address in REGISTERS}

    # Run rounds of overlapping writes, each followed by a read-back of every register
    for round_number in range(8):
        writes = [(rng.choice(REGISTERS), rng.randrange(1 << 32), rng.choice([0xF, 0xF, 0x3, 0xC, 0x1]))
                  for _ in range(24)]
        aw = cocotb.start_soon(send(dut, "aw", [{"awaddr": a} for a, _, _ in writes], rng))
        w = cocotb.start_soon(send(dut, "w", [{"wdata": d, "wstrb": s} for _, d, s in writes], rng))
        responses = await collect_responses(dut, len(writes), rng)
        await aw
        await w
        assert responses == [0] * len(writes), f"round {round_number}: responses {responses}"
        for address, data, strobes in writes:
            mask = sum(0xFF << (8 * lane) for lane in range(4) if (strobes >> lane) & 1)
            expected[address] = (expected[address] & ~mask) | (data & mask)
        for address in REGISTERS:
            got = await raw_read(dut, address)
            assert got == expected[address], (f"round {round_number}: {address:#05x} reads {got:#010x},"
                                              f" expected {expected[address]:#010x}")
        dut._log.info("round %d: %d writes checked", round_number, len(writes))
