# Correlator unit tests

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, ReadOnly

from corr_bench import (CMD, EV_DUMP_LOST, OP_STOP, EV_LATE_START, LOSS_DUMP, LOSS_MEAS,
                        Bench, RefillTimer, slice_shape)
from azmodel import codes

RATE = 0x5E35_3F7D

# Issue an update this many cycles into the slot of a boundary, plus one cycle per context, so
# that it reaches the pending set in the cycle in which the context applies it
APPLY_CYCLE = 2


def m_sequence(stages, exponents, length=None):
    taps = codes.taps_from_exponents(stages, exponents)
    return codes.lfsr_code(length or (1 << stages) - 1, stages, taps, 1)


def gold31(init_b):
    a = codes.taps_from_exponents(5, [3])
    b = codes.taps_from_exponents(5, [4, 3, 2])
    return codes.lfsr_code(31, 5, a, 1, b_enable=True, b_stages=5, b_taps=b, b_init=init_b)


def channel_list(bench):
    return list(range(bench.channels))


def make_bench(dut, seed, total):
    channels = len(dut.chan_status_o) // 13
    return Bench(dut, seed=seed, total=total, slices=channels, contexts=1)


def random_start(bench, c, chips, first, **kwargs):
    args = dict(chip=bench.rng.randrange(len(chips)), fraction=bench.rng.getrandbits(32),
                code_rate=RATE + 0x11_0000 * c, carrier_rate=bench.rng.getrandbits(32),
                carrier_phase=bench.rng.getrandbits(32), band=c % 3)
    args.update(kwargs)
    return bench.start(c, chips, first, **args)


@cocotb.test()
async def test_codes_and_spacings(dut):
    """m-sequence, Gold and short-cycled codes at every spacing, restarted each round"""
    rounds = 4
    span = 900
    bench = make_bench(dut, 11, rounds * span + 100)
    await bench.reset()
    code_set = [m_sequence(7, [6]), m_sequence(5, [3]), gold31(0x15), m_sequence(7, [6], length=50)]
    spacing = 0
    for r in range(rounds):
        first = r * span + 70
        for c in channel_list(bench):
            chips = code_set[c % len(code_set)]
            bench.start(c, chips, first + 3 * c, chip=(17 * c + 5 * r) % len(chips),
                        fraction=bench.rng.getrandbits(32), code_rate=RATE + 0x10_0000 * c,
                        carrier_rate=bench.rng.getrandbits(32), carrier_phase=bench.rng.getrandbits(32),
                        spacing=spacing % 16, dump_periods=1 + (c % 2), band=c % 3)
            spacing += 1
        for c in channel_list(bench):
            bench.stop(c, bench.quiet(c, first + span - 80))
    dut._log.info(f"running {bench.total} samples on {bench.channels} channels")
    await bench.run()
    bench.check_branches()
    for c in channel_list(bench):
        bench.check_channel(c)
    assert bench.stale_refills == 0
    assert bench.late_pulses == 0 and not bench.events


@cocotb.test()
async def test_boc_and_secondary(dut):
    """BOC subcarriers of 2, 4 and 8 half-periods and a secondary code on multi-period dumps"""
    bench = make_bench(dut, 12, 2600)
    await bench.reset()
    bench.secondary[1] = np.array([1, 1, 1, 0, 0, 1, 0, 1, 0, 0, 0, 0, 1, 1, 0, 1, 1, 0, 0, 1],
                                  dtype=np.uint8)
    bench.secondary[2] = np.array([0, 1, 1], dtype=np.uint8)
    chips = m_sequence(5, [3])
    plan = [dict(boc=1, spacing=15, dump_periods=3, sec_slot=1, sec_index=17),
            dict(boc=2, spacing=4, dump_periods=2),
            dict(boc=3, spacing=9, dump_periods=1, sec_slot=2, sec_index=2),
            dict(boc=1, spacing=1, dump_periods=5, sec_slot=1, sec_index=0)]
    for c in channel_list(bench):
        random_start(bench, c, chips, 80 + 5 * c, **plan[c % len(plan)])
    await bench.run()
    bench.check_branches()
    for c in channel_list(bench):
        got, _ = bench.check_channel(c)
        assert len(got) >= 4
    assert bench.stale_refills == 0 and not bench.events


@cocotb.test()
async def test_update_and_loop_rates(dut):
    """CHAN_UPDATE inside a multi-period dump closes it short; loop rates never do"""
    bench = make_bench(dut, 13, 4200)
    await bench.reset()
    chips = gold31(0x0B)
    for c in channel_list(bench):
        random_start(bench, c, chips, 70 + 2 * c, dump_periods=4, spacing=6)
    for c in channel_list(bench):
        period = int(len(chips) * 2**32 / (RATE + 0x11_0000 * c))
        n = bench.quiet(c, 70 + 6 * period)
        if c % 2 == 0:
            bench.update(c, n, tag=1, spacing=12, code_rate=RATE + 0x23_4567, dump_periods=3)
        else:
            bench.update(c, n, tag=1, carrier_rate=0x0123_4567)
        n = bench.quiet(c, n + 7 * period)
        bench.rate_write(c, n, 0xFEDC_BA98, RATE - 0x45_6789)
        n = bench.quiet(c, n + 5 * period)
        bench.rate_write(c, n, 0x7777_0000, RATE)
        bench.update(c, bench.quiet(c, n + 2), tag=2, spacing=2)
        n = bench.quiet(c, n + 6 * period)
        bench.rate_write(c, n, 0x1111_0000, RATE, gen=(bench.gen[c] + 5) & 0xF)
        n = bench.quiet(c, n + 3 * period)
        bench.update(c, n, tag=3)
    await bench.run()
    bench.check_branches()
    for c in channel_list(bench):
        got, ch = bench.check_channel(c)
        assert any(d["short"] and d["seq"] > 0 for d in got), "no short dump from an update"
        assert [d["tag"] for d in got][-1] == 3
        assert bench.status(c)["tag"] == 3 and bench.status(c)["active"] == 1
    assert not bench.events


@cocotb.test()
async def test_updates_meet_at_boundary(dut):
    """Two updates that reach the same boundary apply together: a field set by both takes the
    later value, a field set by one keeps it, and the dumps carry the later tag"""
    bench = make_bench(dut, 23, 1000)
    await bench.reset()
    chips = gold31(0x0B)
    for c in channel_list(bench):
        random_start(bench, c, chips, 70 + 2 * c, dump_periods=3, spacing=6)

    # Alternate the fields that each update sets, so that every field is set by the second update
    # on one channel and left to the first on another
    for c in channel_list(bench):
        n = bench.quiet(c, 500 + 20 * c, margin=10)
        if c % 2 == 0:
            bench.update(c, n - 5, tag=1, carrier_rate=0x0123_4567, spacing=3, dump_periods=1)
            bench.update(c, n + 5, tag=2, code_rate=RATE - 0x12_3456)
        else:
            bench.update(c, n - 5, tag=1, code_rate=RATE + 0x9_8765, dump_periods=5)
            bench.update(c, n + 5, tag=2, carrier_rate=0x0765_4321 + 0x100 * c, spacing=11 - c,
                         dump_periods=1)
    await bench.run()
    bench.check_branches()
    for c in channel_list(bench):
        got, _ = bench.check_channel(c)
        tags = [d["tag"] for d in got if d["seq"] > 0]
        assert 1 not in tags, f"channel {c}: a dump carries the earlier tag"
        assert tags[-1] == 2 and got[-1]["periods"] == 1
    assert not bench.events


@cocotb.test()
async def test_secondary_phase(dut):
    """A secondary phase from a search and an update of the index close the dump short"""
    bench = make_bench(dut, 14, 3000)
    await bench.reset()
    bench.secondary[0] = np.array([0, 0, 1, 0, 1, 1, 1, 0, 1, 0, 0, 1, 1], dtype=np.uint8)
    chips = m_sequence(5, [3])
    for c in channel_list(bench):
        random_start(bench, c, chips, 70 + 3 * c, dump_periods=3, sec_slot=0, sec_index=c)
    for c in channel_list(bench):
        period = int(len(chips) * 2**32 / (RATE + 0x11_0000 * c))
        n = bench.quiet(c, 70 + 5 * period)
        bench.phase_write(c, n, (7 * c + 3) % 13)
        n = bench.quiet(c, n + 7 * period)
        bench.update(c, n, tag=1, sec_index=(5 * c + 11) % 13, spacing=3)
    await bench.run()
    bench.check_branches()
    for c in channel_list(bench):
        got, _ = bench.check_channel(c)
        assert sum(d["short"] for d in got) >= 3
    assert not bench.events


@cocotb.test()
async def test_secondary_from_search(dut):
    """A channel started without its secondary enable applies the code from the boundary at which a
    searched phase applies, and a restart without the enable runs without it again"""
    bench = make_bench(dut, 21, 4400)
    await bench.reset()
    bench.secondary[2] = np.array([1, 0, 0, 1, 1, 0, 1, 0, 0, 0, 1, 1, 1], dtype=np.uint8)
    chips = m_sequence(5, [3])
    target = bench.channels - 1
    for c in channel_list(bench):
        random_start(bench, c, chips, 70 + 3 * c, dump_periods=2, sec_slot=2, sec_index=c % 13,
                     sec_enable=False)

    # Write a searched phase, then update the index of the applied code
    for c in channel_list(bench):
        period = int(len(chips) * 2**32 / (RATE + 0x11_0000 * c))
        n = bench.quiet(c, 70 + 5 * period)
        bench.phase_write(c, n, (3 * c + 4) % 13)
        n = bench.quiet(c, n + 6 * period)
        bench.update(c, n, tag=1, sec_index=(5 * c + 2) % 13, dump_periods=3)
        if c == target:
            stop = bench.quiet(c, n + 8 * period)

    # Restart one channel without the enable
    bench.stop(target, stop)
    random_start(bench, target, chips, stop + 200, lead=120, dump_periods=2, sec_slot=2,
                 sec_index=4, sec_enable=False)
    dut._log.info(f"running {bench.total} samples, channel {target} restarts at {stop + 200}")
    await bench.run()
    bench.check_branches()
    for c in channel_list(bench):
        got, ch = bench.check_channel(c)
        assert any(d["tag"] == 1 for d in got), f"channel {c}: the update never applied"
        assert ch.sec_enabled == (c != target)
        assert bench.status(c)["active"] == 1

    # Check against an all-zero code, which closes the same dumps, that the applied code changes
    # the sums, so that the comparison above can fail
    for c in channel_list(bench):
        kwargs = bench.runs[c][0].start[2]
        code = kwargs["secondary"]
        kwargs["secondary"] = np.zeros_like(code)
        plain = bench.model(c)
        kwargs["secondary"] = code
        plain_sums = {d.boundary_count: [tuple(int(x) for x in row) for row in d.sums]
                      for d in plain.dumps if d.gen == kwargs["gen"]}
        changed = [d for d in bench.dumps_of(c)
                   if d["gen"] == kwargs["gen"] and d["sums"] != plain_sums[d["boundary_count"]]]
        assert changed, f"channel {c}: the applied code changed no dump"
        dut._log.info(f"channel {c}: {len(changed)} dumps carry the applied code")
    assert bench.stale_refills == 0 and not bench.events


@cocotb.test()
async def test_phase_write_of_old_run(dut):
    """A searched phase for a stopped or restarted channel is discarded, and one that reached the
    channel before its stop is cleared with it, so the next run starts without the code"""
    bench = make_bench(dut, 24, 1900)
    await bench.reset()
    bench.secondary[1] = np.array([1, 1, 0, 1, 0, 0, 0, 1, 1, 0, 1, 1, 1], dtype=np.uint8)
    chips = m_sequence(5, [3])
    for c in channel_list(bench):
        random_start(bench, c, chips, 70 + 3 * c, dump_periods=2, sec_slot=1, sec_index=c,
                     sec_enable=False)

    # Write a phase before the stop, between the stop and the restart, or after the restart
    cases = ("before the stop", "after the stop", "after the restart")
    index = {}
    for c in channel_list(bench):
        period = int(len(chips) * 2**32 / (RATE + 0x11_0000 * c))
        case = cases[c % 3]
        index[c] = (3 * c + 4) % 13
        stop = bench.quiet(c, 70 + 5 * period, margin=8)
        old = bench.gen[c]
        if case == "before the stop":
            bench.phase_write(c, stop - 4, index[c])
        bench.stop(c, stop)
        restart = stop + 200
        random_start(bench, c, chips, restart, lead=120, dump_periods=2, sec_slot=1,
                     sec_index=(c + 5) % 13, sec_enable=False)
        if case == "after the stop":
            bench.phase_write(c, stop + 40, index[c], gen=old)
        elif case == "after the restart":
            bench.phase_write(c, bench.quiet(c, restart + 3 * period), index[c], gen=old)
        dut._log.info(f"channel {c}: phase written {case}, stop at {stop}, restart at {restart}")
    await bench.run()
    assert bench.phase_current is None and not bench.phase_queue, "a phase write was not taken"
    bench.check_branches()
    for c in channel_list(bench):
        got, ch = bench.check_channel(c)
        assert not ch.sec_enabled and bench.status(c)["active"] == 1

    # Check that the phase, had it applied in the new run, would have changed its dumps
    for c in channel_list(bench):
        run = bench.runs[c][-1]
        gen = run.start[2]["gen"]
        plain = {d.boundary_count: d.sums.tolist() for d in bench.model(c).dumps if d.gen == gen}
        run.events.append(("phase", run.start[1] + 1, index[c]))
        applied = bench.model(c)
        run.events.pop()
        changed = [d for d in applied.dumps
                   if d.gen == gen and d.sums.tolist() != plain.get(d.boundary_count)]
        assert changed, f"channel {c}: the phase would change no dump, so the check is blind"
    assert bench.stale_refills == 0 and not bench.events


@cocotb.test()
async def test_restart_with_refill_in_flight(dut):
    """CHAN_STOP and CHAN_START while a refill of the old run is in flight"""
    bench = make_bench(dut, 15, 3600)
    await bench.reset()
    chips = m_sequence(7, [6])
    target = bench.channels - 1
    for c in channel_list(bench):
        random_start(bench, c, chips, 70 + 2 * c)
    state = {"armed": False, "done": False}
    normal = bench.refill_latency

    def latency(request):
        if state["armed"] and request["channel"] == target and not state["done"]:
            state["slow"] = bench.cycle
            return 900
        return normal(request)
    bench.refill_latency = latency

    def arm():
        state["armed"] = True
    bench.at(1200, arm)

    def restart():
        if state["done"] or "slow" not in state:
            bench.at(bench.count + 1, restart)
            return
        if bench.boundaries(target, bench.count - 4, bench.count + 4):
            bench.at(bench.count + 1, restart)
            return
        state["done"] = True
        bench.runs[target][-1].stop = bench.count
        bench.cmd_queue.append(CMD.pack(op=OP_STOP, channel=target))
        random_start(bench, target, m_sequence(5, [3]), bench.count + 121, lead=120, spacing=5)
        dut._log.info(f"restarted channel {target} at sample {bench.count} with a refill in flight")
    bench.at(1201, restart)
    await bench.run()
    assert state["done"], "no refill was caught in flight"
    assert bench.stale_responses == 1, "the slow refill should come back after the restart"
    assert bench.late_pulses == 0
    bench.check_branches()
    for c in channel_list(bench):
        bench.check_channel(c)
    gens = {d["gen"] for d in bench.dumps_of(target)}
    assert gens == {bench.gen[target] - 1, bench.gen[target]}


@cocotb.test()
async def test_epoch_latch(dut):
    """Every active channel latches its measurement on the epoch sample, also on a boundary"""
    bench = make_bench(dut, 16, 2400)
    await bench.reset()
    chips = gold31(0x1F)
    for c in channel_list(bench):
        random_start(bench, c, chips, 60 + 4 * c, dump_periods=2)
    bench.epochs = [100, 401, 402, 777]
    edge = bench.boundaries(0, 1000, 1200)[0]
    bench.update(0, edge - 20, tag=1, carrier_rate=0x0200_0000)
    bench.epochs.append(edge)
    bench.epochs += list(range(1500, 1700, 11))
    bench.epochs.sort()
    await bench.run()
    for c in channel_list(bench):
        got = bench.check_measurements(c)
        assert len(got) == len(bench.epochs)
        bench.check_channel(c)
    epoch_numbers = sorted({m["epoch_number"] for m in bench.meas})
    assert epoch_numbers == list(range(len(bench.epochs)))


@cocotb.test()
async def test_late_start(dut):
    """A start whose windows are not loaded in time raises LATE_START and stays idle"""
    bench = make_bench(dut, 17, 1500)
    await bench.reset()
    chips = m_sequence(5, [3])
    late = bench.start(0, chips, 300, lead=1)
    bench.runs[0].remove(late)
    late_gen = bench.gen[0]
    random_start(bench, 0, chips, 700)
    await bench.run()
    assert bench.late_pulses == 1
    late_events = [e for e in bench.events if e["event_type"] == EV_LATE_START]
    assert len(late_events) == 1
    event = late_events[0]
    assert event["channel"] == 0 and event["word1"] & 0xF == late_gen
    assert event["word1"] >> 16 == 1, "the command number of the start"
    assert event["words23"] == 300
    got, _ = bench.check_channel(0)
    assert got and all(d["gen"] == bench.gen[0] for d in got)


@cocotb.test()
async def test_dump_fifo_full(dut):
    """A full slice dump FIFO loses dumps, reports them and keeps counting sequence numbers"""
    bench = make_bench(dut, 18, 3000)
    await bench.reset()
    chips = m_sequence(5, [3])
    for c in channel_list(bench):
        random_start(bench, c, chips, 60 + c)
    bench.hold["loop"] = 30000
    bench.epochs = list(range(1200, 1400, 4))
    bench.hold["meas"] = 30000
    await bench.run()
    bench.check_branches()
    lost_total = 0
    for c in channel_list(bench):
        got = bench.dumps_of(c)
        seqs = [d["seq"] for d in got]
        assert seqs == sorted(seqs) and len(set(seqs)) == len(seqs)
        missing = sorted(set(range(seqs[-1] + 1)) - set(seqs))
        assert missing, f"channel {c} lost no dump"
        for d in got:
            assert d["lost_before"] == int(d["seq"] - 1 in missing), f"lost flag of {d['seq']}"
        reported = sum(x["count"] for x in bench.losses
                       if x["kind"] == LOSS_DUMP and x["channel"] == c)
        assert reported == len(missing), f"channel {c}: {reported} losses for {len(missing)} gaps"
        bench.check_channel(c, lost={(bench.gen[c], s) for s in missing})
        lost_total += len(missing)
        model = bench.model(c).measurements
        got_meas = [m for m in bench.meas if m["channel"] == c]
        assert len(got_meas) < len(model)
    meas_losses = sum(1 for x in bench.losses if x["kind"] == LOSS_MEAS)
    assert meas_losses == len(bench.epochs) * bench.channels - len(bench.meas)
    assert sum(1 for e in bench.events if e["event_type"] == EV_DUMP_LOST) == 1
    dut._log.info(f"{lost_total} dumps and {meas_losses} measurements lost and reported")


def stop_after_boundaries(bench, channels, first, gap):
    """Stop each channel right after a boundary, at a different cycle of the next slot."""
    closing = {}
    for n, c in enumerate(channels):
        edge = bench.boundaries(c, first + gap * n, first + gap * (n + 1))[0]
        closing[c] = edge
        bench.stop(c, edge + 1, delay=(0, 4, 9)[n % 3])
    return closing


@cocotb.test()
async def test_late_starts_held(dut):
    """Late starts wait while their event output is held. A slice whose event FIFO is full holds
    the decision, so the channel stays armed, and every LATE_START arrives once the output is
    free again"""
    bench = make_bench(dut, 23, 1100)
    await bench.reset()
    bench.start_ready = False
    chips = m_sequence(5, [3])
    expected = []
    for first in (200, 400):
        for c in channel_list(bench):
            late = bench.start(c, chips, first + 3 * c, lead=1)
            bench.runs[c].remove(late)
            expected.append((c, bench.gen[c]))

    # Look at the channels while the output is held, then free it
    held = {}
    bench.at(700, lambda: held.update({c: bench.status(c)["active"] for c in channel_list(bench)}))
    bench.at(800, lambda: setattr(bench, "start_ready", True))
    await bench.run()

    late = [(e["channel"], e["word1"] & 0xF) for e in bench.events
            if e["event_type"] == EV_LATE_START]
    dut._log.info(f"channels armed while held: {sorted(c for c, a in held.items() if a)}, "
                  f"{len(late)} LATE_START events after the release")
    assert sorted(late) == sorted(expected)
    assert any(held.values()), "no late start waited for the event output"
    assert all(bench.status(c)["active"] == 0 for c in channel_list(bench))


def check_stopped(bench, closing):
    """Every channel delivers the dump closed at its last boundary and ends idle."""
    bench.check_branches()
    for c, edge in closing.items():
        got, _ = bench.check_channel(c)
        assert got[-1]["boundary_count"] == edge, \
            f"channel {c}: last dump closed at {got[-1]['boundary_count']}, stop after {edge}"
        assert bench.status(c)["active"] == 0
    assert bench.late_pulses == 0 and not bench.events


@cocotb.test()
async def test_stop_after_boundary(dut):
    """A CHAN_STOP during the slot after a boundary still delivers the dump closed there"""
    bench = make_bench(dut, 19, 1600)
    await bench.reset()
    chips = m_sequence(5, [3])
    for c in channel_list(bench):
        random_start(bench, c, chips, 60 + 3 * c, spacing=7)
    closing = stop_after_boundaries(bench, channel_list(bench), 700, 120)
    await bench.run()
    check_stopped(bench, closing)


def restart_after(bench, channel, edge, delay, chips, lead, **kwargs):
    """Stop a channel in the slot after a boundary and queue its next start right behind the stop,
    so that the start finds the context idle as soon as the stop has applied."""
    bench.runs[channel][-1].stop = edge + 1
    random_start(bench, channel, chips, edge + 1 + lead, lead=lead + 1, **kwargs)
    issue_start = bench.actions[edge].pop()
    stop_word = CMD.pack(op=OP_STOP, channel=channel)

    def issue_both():
        bench.cmd_queue.append(stop_word)
        issue_start()
    bench.at(edge, lambda: bench.after(delay, issue_both))


@cocotb.test()
async def test_restart_after_boundary(dut):
    """A stop in the slot after a boundary, with the next start right behind it, still delivers
    the dump closed there under the old generation, and the new run starts at sequence 0"""
    rounds = 5
    lead = 50
    bench = make_bench(dut, 22, 300 * rounds + 400)
    await bench.reset()
    chips = m_sequence(5, [3])
    later = {}
    for c in channel_list(bench):
        random_start(bench, c, chips, 60 + 3 * c, spacing=7)
        later[c] = 61 + 3 * c

    # Restart every channel once a round, so that each context sees the stop at cycles 0 to 9 of
    # the slot over its two slices
    _, contexts = slice_shape(dut)
    closing = {c: [] for c in channel_list(bench)}
    for r in range(rounds):
        for c in channel_list(bench):
            edge = bench.boundaries(c, later[c] + 1, later[c] + 400)[1]
            delay = (2 * r + c // contexts) % 10
            restart_after(bench, c, edge, delay, chips, lead, spacing=(r + c) % 16)
            closing[c].append((edge, (bench.gen[c] - 1) & 0xF))
            later[c] = edge + 1 + lead
    assert max(later.values()) + 200 < bench.total
    dut._log.info(f"running {bench.total} samples, {rounds} restarts on each of "
                  f"{bench.channels} channels")
    await bench.run()
    bench.check_branches()
    for c in channel_list(bench):
        got, _ = bench.check_channel(c)
        by_boundary = {d["boundary_count"]: n for n, d in enumerate(got)}
        for edge, gen in closing[c]:
            assert edge in by_boundary, f"channel {c}: no dump closed at {edge}"
            n = by_boundary[edge]
            assert got[n]["gen"] == gen, \
                f"channel {c}: dump at {edge} has generation {got[n]['gen']}"
            following = got[n + 1]
            assert following["gen"] == (gen + 1) & 0xF and following["seq"] == 0, \
                f"channel {c}: dump after {edge} is {following['gen']}/{following['seq']}"
        assert len({d["gen"] for d in got}) == rounds + 1
        assert bench.status(c)["active"] == 1
    assert bench.late_pulses == 0 and not bench.events


@cocotb.test()
async def test_refill_maximum(dut):
    """CODE_REFILL_MAX is the longest refill from the slice's request to the window's arrival"""
    bench = make_bench(dut, 31, 2400)
    await bench.reset()
    slices, contexts = slice_shape(dut)
    timer = RefillTimer(dut, slices, contexts, bench.rng, clear_every=700)
    cocotb.start_soon(timer.run())
    normal = bench.refill_latency
    slow = {"left": 6}

    # Make a few refills slow, so the maximum moves between reads
    def latency(request):
        if slow["left"] and bench.rng.random() < 0.02:
            slow["left"] -= 1
            return bench.rng.randint(100, 600)
        return normal(request)
    bench.refill_latency = latency
    chips = m_sequence(7, [6])
    for c in channel_list(bench):
        random_start(bench, c, chips, 70 + 2 * c)
    await bench.run()
    got, want = await timer.read()
    timer.check()
    longest = max(latency for _, latency in timer.latencies)
    dut._log.info(f"{len(timer.latencies)} refills timed at the slice ports, longest {longest} "
                  f"cycles, {len(timer.reads)} clearing reads agree")
    assert len(timer.reads) >= 5 and len(timer.latencies) > 100
    assert longest > 100, "no slow refill was timed"
    for c in channel_list(bench):
        bench.check_channel(c)


class ApplyMeetings:
    """Count the cycles in which an update is written to a context while a boundary applies its
    pending set, the case that the test below must reach."""

    def __init__(self, dut):
        self.dut = dut
        self.met = []

    async def run(self):
        controls = [slice_.u_slice.u_control for slice_ in self.dut.u_corr.gen_slice]
        while True:
            await FallingEdge(self.dut.core_clk_i)
            await ReadOnly()
            for s, control in enumerate(controls):
                if (int(control.update_write.value) and int(control.p2_write.value)
                        and int(control.p2_update_apply.value)
                        and int(control.update_context.value) == int(control.p2_context_i.value)):
                    self.met.append((s, int(control.p2_context_i.value)))


@cocotb.test()
async def test_update_meets_apply(dut):
    """An update written in the cycle in which a boundary applies the pending one stays pending
    for the next boundary, and the apply takes the set as it stood before"""
    bench = make_bench(dut, 20, 1400)
    await bench.reset()
    slices, contexts = slice_shape(dut)
    meetings = ApplyMeetings(dut)
    cocotb.start_soon(meetings.run())
    chips = gold31(0x0B)
    for c in channel_list(bench):
        random_start(bench, c, chips, 70 + 2 * c, dump_periods=4, spacing=6)

    # Write the second update in the cycle of the slot in which the context's boundary applies
    for c in channel_list(bench):
        n = bench.quiet(c, 400 + 10 * c)
        bench.update(c, n, tag=1, carrier_rate=0x0123_4567 + 0x1000 * c)
        edge = bench.boundaries(c, n + 1, n + 400)[0]
        bench.update(c, edge + 1, tag=2, spacing=2, delay=APPLY_CYCLE + c % contexts)
    await bench.run()
    assert sorted(meetings.met) == [(s, k) for s in range(slices) for k in range(contexts)], \
        f"updates met the apply in slices and contexts {meetings.met}"
    bench.check_branches()
    for c in channel_list(bench):
        got, _ = bench.check_channel(c)
        assert [d["tag"] for d in got if d["seq"] > 0][-1] == 2
        assert bench.status(c)["tag"] == 2
    assert not bench.events


@cocotb.test()
async def test_dump_lost_event(dut):
    """DUMP_LOST is raised exactly when ERR_STATUS[4] goes from 0 to 1: once for two losses in
    consecutive cycles, again after each clear, never for a loss that meets a clear or finds the
    bit set"""
    bench = make_bench(dut, 24, 3000)
    await bench.reset()
    slices, contexts = slice_shape(dut)
    chips = m_sequence(5, [3])

    # Give channels of one context index in different slices the same boundaries, so that both
    # slices lose a dump in one cycle and the loss merge reports them in consecutive cycles
    for c in channel_list(bench):
        bench.start(c, chips, 60 + 40 * (c % contexts), code_rate=RATE, band=0)
    bench.hold["loop"] = 10**9

    # Clear ERR_STATUS[4] between losses and once in the cycle of a loss
    for count in (1200, 1600, 2400):
        bench.clear_dump_lost(count)
    bench.at(2000, lambda: setattr(bench, "clear_on_loss", 1))
    await bench.run()

    lost = [e for e in bench.events if e["event_type"] == EV_DUMP_LOST]
    dut._log.info(f"{len(bench.loss_cycles)} dump losses, {len(bench.rises)} rises of "
                  f"ERR_STATUS[4], {len(lost)} DUMP_LOST events")
    assert bench.clears_met == 1, "no clear met a loss"
    assert len(bench.rises) == 4, f"ERR_STATUS[4] rose {len(bench.rises)} times"
    assert len(lost) == len(bench.rises), \
        f"{len(lost)} DUMP_LOST events for {len(bench.rises)} rises of ERR_STATUS[4]"
    for event, (cycle, loss, count) in zip(lost, bench.rises):
        want = dict(channel=loss["channel"], gen=loss["gen"], count=count)
        have = dict(channel=event["channel"], gen=event["word1"] & 0xF, count=event["words23"])
        assert have == want, f"event for the rise in cycle {cycle}: {have}, expected {want}"

    # Check that the cases were reached: a second loss in the cycle after a rise, and losses
    # after the last rise with the bit set
    cycles = set(bench.loss_cycles)
    assert any(cycle + 1 in cycles for cycle, _, _ in bench.rises), "no loss right after a rise"
    later = [c for c in bench.loss_cycles if c > bench.rises[-1][0]]
    assert len(later) >= 10, f"only {len(later)} losses after the last rise"
