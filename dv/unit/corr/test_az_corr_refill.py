# Correlator refill maximum at the limits of its field
#
# These refills wait far longer than the formal environment's response bound, so this module runs
# without the formal checkers bound in.

import cocotb

from azmodel import codes
from corr_bench import REFILL_MAX_LIMIT, Bench, RefillTimer, slice_shape

RATE = 0x5E35_3F7D


def m_sequence(stages, exponents):
    taps = codes.taps_from_exponents(stages, exponents)
    return codes.lfsr_code((1 << stages) - 1, stages, taps, 1)


def make_bench(dut, seed, total):
    channels = len(dut.chan_status_o) // 13
    return Bench(dut, seed=seed, total=total, slices=channels, contexts=1)


def random_start(bench, c, chips, first):
    return bench.start(c, chips, first, chip=bench.rng.randrange(len(chips)),
                       fraction=bench.rng.getrandbits(32), code_rate=RATE,
                       carrier_rate=bench.rng.getrandbits(32),
                       carrier_phase=bench.rng.getrandbits(32), band=c % 3)


async def saturation_case(dut, target, cycles):
    slices, contexts = slice_shape(dut)
    bench = make_bench(dut, 32 + target, 400 + (cycles + 2000) // 13)
    await bench.reset()
    timer = RefillTimer(dut, slices, contexts, bench.rng)
    cocotb.start_soon(timer.run())
    normal = bench.refill_latency
    state = {"done": False}

    def latency(request):
        if request["channel"] == target and not state["done"]:
            state["done"] = True
            return cycles
        return normal(request)
    bench.refill_latency = latency

    # Stop the channel while its first refill is out, so that the slice stops waiting for it
    random_start(bench, target, m_sequence(5, [3]), 100)
    bench.stop(target, 110)
    await bench.run(cycles_after=100)
    got, want = await timer.read()
    assert timer.latencies, "the slow refill was not answered"
    longest = max(latency for _, latency in timer.latencies)
    dut._log.info(f"refill of {longest} cycles reads {got:#06x}")
    assert longest >= cycles
    assert want == min(longest, REFILL_MAX_LIMIT)
    assert got == want, f"read {got:#06x}, expected {want:#06x}"


@cocotb.test()
async def test_refill_maximum_below_limit(dut):
    """A refill of 65,500 cycles, which wraps the slice's cycle count, reads its length"""
    await saturation_case(dut, 0, 65500)


@cocotb.test()
async def test_refill_maximum_saturates(dut):
    """A refill of 65,600 cycles reads 0xFFFF"""
    slices, contexts = slice_shape(dut)
    await saturation_case(dut, slices * contexts - 1, 65600)
