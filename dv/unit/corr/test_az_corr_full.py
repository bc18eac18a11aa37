# Correlator smoke test at full size

import cocotb
import numpy as np

from corr_bench import EV_DUMP_LOST, LOSS_DUMP
from test_az_corr import (channel_list, check_stopped, gold31, m_sequence, make_bench,
                          random_start, restart_after, stop_after_boundaries)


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


# A 2-chip code at nearly half a chip per sample closes a dump every 4 or 5 samples
SHORT_CODE = np.array([0, 1], dtype=np.uint8)
SHORT_RATE = 0x7D00_0000


@cocotb.test()
async def test_losses_close_together(dut):
    """Every channel runs a 2-chip code near half a chip per sample, so that all 104 close a dump
    every 4 or 5 samples, far more than the collector drains. Each slice loses dumps without pause,
    the loss reports wait up to 104 cycles, and one context loses a second dump while its first
    waits. The reports must count every dump that the model closes and that never arrives, each
    with the generation of the first loss it counts. Two channels restart in the slot after a lost
    dump, so that the restart comes before the report."""
    bench = make_bench(dut, 25, 280)
    await bench.reset()
    for c in channel_list(bench):
        bench.start(c, SHORT_CODE, 60 + c % 5, chip=c % 2, fraction=bench.rng.getrandbits(32),
                    code_rate=SHORT_RATE + 0x3_0000 * c, carrier_rate=bench.rng.getrandbits(32),
                    band=c % 2)
    restarted = (40, 103)
    for n, c in enumerate(restarted):
        edge = bench.boundaries(c, 150 + 10 * n, 180 + 10 * n)[0]
        restart_after(bench, c, edge, (3, 9)[n], SHORT_CODE, 40,
                      code_rate=SHORT_RATE + 0x5_0000 * n, band=n)
        dut._log.info(f"channel {c} stops after its boundary at {edge} and starts at {edge + 41}")
    for count in (120, 200):
        bench.clear_dump_lost(count)
    await bench.run(cycles_after=1200)
    assert bench.late_pulses == 0
    bench.check_branches()

    # Match the reports with the model's lost dumps, and the rest with its dumps
    together = 0
    lost_total = 0
    for c in channel_list(bench):
        lost, reports = bench.check_dump_losses(c, bench.total)
        assert lost, f"channel {c} lost no dump"
        bench.check_channel(c, lost=lost)
        lost_total += len(lost)
        together += sum(1 for x in reports if x["count"] > 1)
    reports = [x for x in bench.losses if x["kind"] == LOSS_DUMP]
    dut._log.info(f"{lost_total} dumps lost in {len(reports)} reports, {together} of them count "
                  f"more than one loss, at most {max(x['count'] for x in reports)}, the longest "
                  f"{bench.longest_report_wait} cycles after its first loss's slot started")
    assert together > 0, "no report counts two losses of one context"
    for c in restarted:
        late = [x for x in reports if x["channel"] == c and x["gen"] != x["status_gen"]]
        assert late, f"channel {c}: no loss of the old run was reported after the restart"

    # Check every DUMP_LOST against the report that set ERR_STATUS[4]
    lost_events = [e for e in bench.events if e["event_type"] == EV_DUMP_LOST]
    assert len(lost_events) == len(bench.rises) >= 1, \
        f"{len(lost_events)} DUMP_LOST events for {len(bench.rises)} rises of ERR_STATUS[4]"
    for event, (cycle, loss, count) in zip(lost_events, bench.rises):
        want = dict(channel=loss["channel"], gen=loss["gen"], count=count)
        have = dict(channel=event["channel"], gen=event["word1"] & 0xF, count=event["words23"])
        assert have == want, f"event for the rise in cycle {cycle}: {have}, expected {want}"
