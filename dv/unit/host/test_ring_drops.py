"""Drop counts of each ring"""

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

from host_env import RING_STATUS, HostEnv, pack, width

RING_DROP_COUNT = 0x0A0
RINGS = 4
DROPS = (3, 1, 4)
QUIET_CYCLES = 12


def drops_on(ring, amount):
    """Ring status inputs with only one ring's per-cycle drop amount set."""
    status = 0
    for index in reversed(range(RINGS)):
        fields = dict(dropped=amount if index == ring else 0)
        status = (status << width(RING_STATUS)) | pack(fields, RING_STATUS)
    return status


@cocotb.test()
async def test_drops_on_one_ring(dut):
    """Drops on one ring at a time: that ring counts them and every other ring reads zero."""
    env = HostEnv(dut)
    await env.start()
    for ring in range(RINGS):

        # Drop records on one ring, then leave every ring quiet
        for amount in DROPS:
            await FallingEdge(dut.core_clk_i)
            dut.ring_status_i.value = drops_on(ring, amount)
        await FallingEdge(dut.core_clk_i)
        dut.ring_status_i.value = 0
        await ClockCycles(dut.core_clk_i, QUIET_CYCLES)

        # Read every count, the dropping ring's last so the others are read while it holds
        order = [r for r in range(RINGS) if r != ring] + [ring]
        counts = {r: await env.read(RING_DROP_COUNT + 4 * r) for r in order}
        expected = {r: sum(DROPS) if r == ring else 0 for r in range(RINGS)}
        dut._log.info("drops of %d on ring %d read back as %s", sum(DROPS), ring, counts)
        assert counts == expected, f"ring {ring} dropped {sum(DROPS)}, counts read {counts}"
