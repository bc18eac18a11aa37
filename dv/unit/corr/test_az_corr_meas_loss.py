# Measurement-loss count of the correlator slices

import cocotb

from corr_bench import LOSS_MEAS, LOSS_MEAS_OVERFLOW
from test_az_corr import m_sequence, make_bench, random_start

COUNTER_MAX = 0xFFFF_FFFF
FIRST_EPOCHS = list(range(300, 312))
SECOND_EPOCHS = [450, 451]


def counter_after(reports):
    """MEAS_LOST_COUNT after the given loss reports, from zero, as the register map defines it."""
    count = 0
    for report in reports:
        if report["kind"] == LOSS_MEAS_OVERFLOW:
            count = COUNTER_MAX
        elif report["kind"] == LOSS_MEAS:
            count = min(count + 1, COUNTER_MAX)
    return count


@cocotb.test()
async def test_pending_count_saturates(dut):
    """Losses beyond a slice's pending count saturate the register, and later ones count exactly.

    Every context of both slices latches on twelve epochs in a row while the measurement output is
    held, so each slice loses one measurement a cycle. The loss port takes at most one report a
    cycle, so the pending counts must pass their maximum (15 at the row's 4-bit width).
    """
    bench = make_bench(dut, 41, 600)
    await bench.reset()
    chips = m_sequence(5, [3])
    for c in range(bench.channels):
        random_start(bench, c, chips, 60 + c, dump_periods=2)
    bench.epochs = FIRST_EPOCHS + SECOND_EPOCHS

    # Hold the measurement output over both groups of epochs
    bench.hold["meas"] = 13 * (FIRST_EPOCHS[-1] + 4)
    marks = []
    bench.at(430, lambda: marks.append((len(bench.losses), len(bench.meas))))
    bench.at(440, lambda: bench.hold.update(meas=13 * (SECOND_EPOCHS[-1] + 4)))
    dut._log.info(f"running {bench.total} samples on {bench.channels} channels")
    await bench.run()

    # Count what the model latches and what came out, epoch group by epoch group
    first_group = range(len(FIRST_EPOCHS))
    latched = [0, 0]
    for c in range(bench.channels):
        for m in bench.model(c).measurements:
            latched[0 if m.count in FIRST_EPOCHS else 1] += 1
    delivered = [sum(1 for m in bench.meas if m["epoch_number"] in first_group), 0]
    delivered[1] = len(bench.meas) - delivered[0]
    lost = [latched[g] - delivered[g] for g in range(2)]
    split = marks[0][0]
    first_reports = [x for x in bench.losses[:split] if x["kind"] != 0]
    second_reports = [x for x in bench.losses[split:] if x["kind"] != 0]
    dut._log.info(f"latched {latched}, delivered {delivered}, lost {lost}; "
                  f"{len(first_reports)} and {len(second_reports)} reports")
    assert marks[0][1] == delivered[0], "first-group measurements still arriving at the split"
    assert lost[0] > 2 * 15 + 13 * len(FIRST_EPOCHS) + 40, "too few losses to overflow a slice"

    # The first group overflows a slice, so the register saturates
    overflows = sum(1 for x in first_reports if x["kind"] == LOSS_MEAS_OVERFLOW)
    counted = sum(1 for x in first_reports if x["kind"] == LOSS_MEAS)
    assert overflows >= 1, f"no overflow report, {counted} single reports for {lost[0]} losses"
    assert counted <= lost[0], f"{counted} reports for {lost[0]} losses"
    assert counter_after(first_reports) == COUNTER_MAX

    # After a read, the second group counts exactly
    assert lost[1] > 0, "the second group lost nothing"
    assert all(x["kind"] == LOSS_MEAS for x in second_reports)
    assert counter_after(second_reports) == lost[1], \
        f"{counter_after(second_reports)} counted for {lost[1]} losses"
