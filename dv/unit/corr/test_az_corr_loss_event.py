# Dump-loss events at every cycle of the slot

import cocotb

from corr_bench import EV_DUMP_LOST, SLOT, slice_shape
from test_az_corr import RATE, gold31, make_bench

HOLD_END = 470
CLEAR_PHASE = 6


@cocotb.test()
async def test_dump_lost_at_slot_start(dut):
    """Every context of slice 0 closes its dumps on samples of its own while the dump branches are
    held, so that each loss is reported alone, at a cycle of the slot set by its context. Firmware
    clears ERR_STATUS[4] in cycle 6 of every slot, so that each loss reported in another cycle
    raises DUMP_LOST. Every event must carry the sample count of the slot in which it was raised,
    one of them raised in the first cycle of a slot."""
    bench = make_bench(dut, 26, HOLD_END + 60)
    await bench.reset()
    _, contexts = slice_shape(dut)
    assert contexts == 13, "the contexts must cover every cycle of the slot"
    for c in range(contexts):
        bench.start(c, gold31(0x15), 60 + 6 * c, code_rate=RATE, band=c % 2)
    bench.hold["loop"] = SLOT * HOLD_END
    for count in range(100, HOLD_END):
        bench.at(count, lambda: bench.err_clears.add(bench.cycle + CLEAR_PHASE))
    dut._log.info(f"running {bench.total} samples, dumps held until sample {HOLD_END}")
    await bench.run()
    assert bench.late_pulses == 0
    bench.check_branches()
    for c in range(contexts):
        lost, _ = bench.check_dump_losses(c, bench.total)
        assert lost, f"channel {c} lost no dump"
        bench.check_channel(c, lost=lost)

    # Each event carries the count of the slot of its rise, whose cycle the bench counts from the
    # token
    lost_events = [e for e in bench.events if e["event_type"] == EV_DUMP_LOST]
    phases = sorted({cycle % SLOT for cycle, _, _ in bench.rises})
    dut._log.info(f"{len(bench.rises)} rises of ERR_STATUS[4] at slot cycles {phases}, "
                  f"{len(lost_events)} DUMP_LOST events")
    assert 0 in phases, "no loss was reported in the first cycle of a slot"
    assert len(lost_events) == len(bench.rises)
    for event, (cycle, loss, count) in zip(lost_events, bench.rises):
        want = dict(channel=loss["channel"], gen=loss["gen"], count=count)
        have = dict(channel=event["channel"], gen=event["word1"] & 0xF, count=event["words23"])
        assert have == want, \
            f"event for the rise in cycle {cycle % SLOT} of a slot: {have}, expected {want}"
