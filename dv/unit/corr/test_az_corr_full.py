# Correlator smoke test at full size

import cocotb

from test_az_corr import (check_stopped, gold31, m_sequence, make_bench, random_start,
                          stop_after_boundaries)


@cocotb.test()
async def test_full_size_smoke(dut):
    """Channels in the first, a middle and the last slice, at the first and last context"""
    bench = make_bench(dut, 21, 1400)
    await bench.reset()
    assert bench.channels == 104
    picks = [0, 12, 13, 58, 90, 103]
    for n, c in enumerate(picks):
        chips = m_sequence(5, [3]) if n % 2 else gold31(0x07)
        random_start(bench, c, chips, 60 + 5 * n, spacing=(5 * n) % 16, dump_periods=1 + n % 3,
                     band=n % 3)
    bench.epochs = [700, 1001]
    await bench.run()
    bench.check_branches()
    for c in picks:
        got, _ = bench.check_channel(c)
        assert len(got) >= 4
        bench.check_measurements(c)
        assert bench.status(c)["active"] == 1
    assert {m["channel"] for m in bench.meas} == set(picks)
    assert not bench.events and bench.late_pulses == 0


@cocotb.test()
async def test_full_size_stops(dut):
    """Stops after a boundary at the first, middle and last contexts, which wait for a later slot"""
    bench = make_bench(dut, 22, 1500)
    await bench.reset()
    picks = [0, 6, 12, 25, 51, 103]
    chips = m_sequence(5, [3])
    for n, c in enumerate(picks):
        random_start(bench, c, chips, 60 + 5 * n, spacing=(3 * n) % 16)
    closing = stop_after_boundaries(bench, picks, 500, 140)
    await bench.run()
    check_stopped(bench, closing)
