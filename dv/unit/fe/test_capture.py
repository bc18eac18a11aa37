"""Snapshot capture tests: az_fe's capture against the model's capture of the same input samples.

The input samples of a capture are taken from the tracking token, which carries every sample after
DC removal with its count, so the test compares the capture with the specification's mixer and
decimator applied to exactly the samples that tracking saw.
"""

import random

import cocotb
import numpy as np
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time

from azmodel.acq import capture_exact

MS_INPUTS = 40_920
MS_SNAPSHOT = 8_184
CORE_PERIOD_PS = 1880
CAUSE_FIFO_EMPTY = 0b010
CAUSE_FIFO_FULL = 0b100


def signed4(value):
    return value - 16 if value & 8 else value


class CaptureBench:
    """Resets, capture requests, and monitors of the token and the snapshot samples."""

    def __init__(self, dut):
        self.dut = dut
        self.tokens = {}
        self.gaps = {}
        self.last_count = None
        self.snaps = []
        self.aborts = []
        self.discontinuities = []

    async def start(self):
        dut = self.dut
        dut.capture_valid.value = 0
        dut.capture_band.value = 0
        dut.capture_lo_rate.value = 0
        dut.capture_start.value = 0
        dut.capture_ms.value = 1
        dut.fe_stop.value = 0
        dut.fe_fast.value = 0

        # Give both resets a falling edge before the testbench's first clock edge at 940 ps
        dut.core_rst_n.value = Immediate(1)
        dut.fe_rst_n.value = Immediate(1)
        await Timer(1, unit="ps")
        dut.core_rst_n.value = 0
        dut.fe_rst_n.value = 0
        await self.reset(core=True, fe=True)
        cocotb.start_soon(self.watch_tokens())
        cocotb.start_soon(self.watch_snapshot())
        cocotb.start_soon(self.watch_aborts())
        cocotb.start_soon(self.watch_discontinuities())
        while self.last_count is None or self.last_count < 20:
            await ClockCycles(dut.core_clk, 100)
        dut._log.info("samples flowing, count %d", self.last_count)

    async def wait_new_count(self, count):
        """Wait, a slot at a time, until a sample count other than count arrives."""
        while self.last_count == count:
            await ClockCycles(self.dut.core_clk, 13)

    async def reset(self, core=True, fe=False, cycles=20):
        dut = self.dut
        await FallingEdge(dut.core_clk)
        if core:
            dut.core_rst_n.value = 0
        if fe:
            dut.fe_rst_n.value = 0
        await ClockCycles(dut.core_clk, cycles)
        await FallingEdge(dut.core_clk)
        if fe:
            dut.fe_rst_n.value = 1
        await ClockCycles(dut.core_clk, 3)
        await FallingEdge(dut.core_clk)
        if core:
            dut.core_rst_n.value = 1
            self.tokens.clear()
            self.last_count = None

    async def watch_tokens(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.token_valid)
            await ReadOnly()
            count = int(dut.token_count.value)
            if self.last_count is not None and count != self.last_count + 1:
                raise AssertionError(f"token count {count} after {self.last_count}")
            self.last_count = count
            self.tokens[count] = int(dut.token_samples.value)
            self.gaps[count] = int(dut.token_gap.value)

    async def watch_snapshot(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.snap_valid)
            await ReadOnly()
            word = int(dut.snap_sample.value)
            self.snaps.append((signed4(word & 0xF), signed4(word >> 4), int(dut.snap_first.value),
                               int(dut.snap_count.value)))

    async def watch_aborts(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.capture_abort)
            await ReadOnly()
            cut = int(dut.capture_discontinuity.value)
            self.aborts.append((get_sim_time(unit="ps"), len(self.snaps), cut))
            dut._log.info("capture ended by %s after %d snapshot samples",
                          "a sample discontinuity" if cut else "the front-end reset",
                          len(self.snaps))

    async def watch_discontinuities(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.discontinuity)
            await ReadOnly()
            cause = int(dut.u_fe.discontinuity_cause_q.value)
            self.discontinuities.append((get_sim_time(unit="ps"), cause))
            dut._log.info("sample discontinuity, cause %s, count %s", f"{cause:03b}",
                          self.last_count)

    async def request(self, band, lo_rate, start, ms):
        """Hand over one capture request and return the sample count when it was taken."""
        dut = self.dut
        await FallingEdge(dut.core_clk)
        dut.capture_valid.value = 1
        dut.capture_band.value = band
        dut.capture_lo_rate.value = lo_rate
        dut.capture_start.value = start
        dut.capture_ms.value = ms
        while True:
            await ReadOnly()
            ready = int(dut.capture_ready.value)
            await RisingEdge(dut.core_clk)
            if ready:
                break
            await FallingEdge(dut.core_clk)
        taken = self.last_count
        await FallingEdge(dut.core_clk)
        dut.capture_valid.value = 0
        return taken

    async def wait_snapshot(self, count, timeout_samples):
        for _ in range(timeout_samples // 100):
            if len(self.snaps) >= count:
                return
            await ClockCycles(self.dut.core_clk, 1300)
        raise AssertionError(f"{len(self.snaps)} snapshot samples, expected {count}")

    def expected(self, band, first, lo_rate, ms):
        words = [self.tokens[first + n] for n in range(MS_INPUTS * ms)]
        i = np.array([signed4(w >> (8 * band) & 0xF) for w in words])
        q = np.array([signed4(w >> (8 * band + 4) & 0xF) for w in words])
        return capture_exact(i, q, lo_rate, ms)

    def check(self, snaps, band, lo_rate, ms, first_range):
        assert len(snaps) == MS_SNAPSHOT * ms, f"{len(snaps)} snapshot samples for {ms} ms"
        first = snaps[0][3]
        assert snaps[0][2] == 1, "the first snapshot sample is not marked first"
        assert all(s[2] == 0 for s in snaps[1:]), "a later snapshot sample is marked first"
        assert first_range[0] <= first <= first_range[1], \
            f"capture starts at sample {first}, expected {first_range[0]} to {first_range[1]}"
        want_i, want_q = self.expected(band, first, lo_rate, ms)
        got_i = np.array([s[0] for s in snaps])
        got_q = np.array([s[1] for s in snaps])
        bad = np.nonzero((got_i != want_i) | (got_q != want_q))[0]
        assert len(bad) == 0, (f"{len(bad)} snapshot samples differ, first at {bad[0]}: "
                               f"({got_i[bad[0]]}, {got_q[bad[0]]}) for "
                               f"({want_i[bad[0]]}, {want_q[bad[0]]})")
        self.dut._log.info("band %d, %d ms from sample %d, LO rate %#010x: %d samples match",
                           band, ms, first, lo_rate, len(snaps))
        return first

    def check_invalid(self, first, ms):
        """The capture's invalid-sample count is the number of gaps among its input samples."""
        want = sum(self.gaps[first + n] for n in range(MS_INPUTS * ms))
        got = int(self.dut.snap_invalid.value)
        self.dut._log.info("%d invalid input samples counted, %d in the tokens", got, want)
        assert want > 0, "no invalid sample in the capture"
        assert got == want, f"invalid-sample count {got}, expected {want}"


@cocotb.test()
async def test_capture_next_sample(dut):
    """A capture with start count 0 begins at the next sample and matches the model."""
    bench = CaptureBench(dut)
    await bench.start()
    lo_rate = random.Random(1).getrandbits(32)
    taken = await bench.request(band=0, lo_rate=lo_rate, start=0, ms=1)
    await bench.wait_snapshot(MS_SNAPSHOT, 50_000)
    first = bench.check(bench.snaps, 0, lo_rate, 1, (taken, taken + 2))
    bench.check_invalid(first, 1)
    await ClockCycles(dut.core_clk, 13 * 200)
    assert len(bench.snaps) == MS_SNAPSHOT, "snapshot samples after the capture ended"
    assert not bench.aborts, "a capture ended without a front-end reset"


@cocotb.test()
async def test_capture_future_start(dut):
    """A capture waits for its start count, here two milliseconds of band 1."""
    bench = CaptureBench(dut)
    await bench.start()
    start = bench.last_count + 3000
    taken = await bench.request(band=1, lo_rate=0x2000_0000, start=start, ms=2)
    assert taken < start
    await ClockCycles(dut.core_clk, 13 * 2000)
    assert bench.snaps == [], "the capture started early"
    await bench.wait_snapshot(2 * MS_SNAPSHOT, 110_000)
    bench.check(bench.snaps, 1, 0x2000_0000, 2, (start, start))
    bench.check_invalid(start, 2)


@cocotb.test()
async def test_capture_past_start_back_to_back(dut):
    """A start count already passed means the next sample; a waiting request follows at once."""
    bench = CaptureBench(dut)
    await bench.start()
    taken = await bench.request(band=1, lo_rate=0xF000_0001, start=5, ms=1)

    # The second request waits for the first capture to end
    second = cocotb.start_soon(bench.request(band=0, lo_rate=0, start=0, ms=1))
    await bench.wait_snapshot(2 * MS_SNAPSHOT, 100_000)
    taken_second = await second
    bench.check(bench.snaps[:MS_SNAPSHOT], 1, 0xF000_0001, 1, (taken, taken + 2))
    end = bench.snaps[0][3] + MS_INPUTS
    bench.check(bench.snaps[MS_SNAPSHOT:], 0, 0, 1, (end, taken_second + 2))


@cocotb.test()
async def test_reset_mid_capture(dut):
    """A core reset abandons a capture; the port is closed in reset and works after it."""
    bench = CaptureBench(dut)
    await bench.start()
    await bench.request(band=0, lo_rate=0x1234_5678, start=0, ms=3)
    await bench.wait_snapshot(100, 10_000)

    # Hold the reset and see the port closed
    await FallingEdge(dut.core_clk)
    dut.core_rst_n.value = 0
    await ClockCycles(dut.core_clk, 5)
    await ReadOnly()
    assert int(dut.capture_ready.value) == 0, "capture port open in reset"
    bench.tokens.clear()
    bench.last_count = None
    bench.snaps.clear()
    await FallingEdge(dut.core_clk)
    dut.core_rst_n.value = 1

    # Request a new capture in the first cycle after the reset; a capture that went on after the
    # reset would add samples or change them
    taken = await bench.request(band=1, lo_rate=0x8000_0000, start=0, ms=1)
    assert taken is None, "a sample was counted before the first request"
    await bench.wait_snapshot(MS_SNAPSHOT, 50_000)
    bench.check(bench.snaps, 1, 0x8000_0000, 1, (0, 0))
    await ClockCycles(dut.core_clk, 13 * 200)
    assert len(bench.snaps) == MS_SNAPSHOT, "snapshot samples after the capture ended"


async def front_end_reset(bench, hold_cycles):
    """Hold the front-end reset alone for hold_cycles core cycles, then wait for samples."""
    dut = bench.dut
    await FallingEdge(dut.core_clk)
    dut.fe_rst_n.value = 0
    await ClockCycles(dut.core_clk, hold_cycles)
    await FallingEdge(dut.core_clk)
    dut.fe_rst_n.value = 1
    await bench.wait_new_count(bench.last_count)


async def expect_one_abort(bench, snaps_before, discontinuity=False):
    """One abort pulse of the given cause, no snapshot sample after it, and the port open again."""
    dut = bench.dut
    await ClockCycles(dut.core_clk, 13 * 20)
    assert len(bench.aborts) == 1, f"{len(bench.aborts)} abort pulses"
    assert bench.aborts[0][1] == len(bench.snaps), "snapshot samples after the abort"
    assert bench.aborts[0][2] == int(discontinuity), \
        f"abort marked as {'a discontinuity' if bench.aborts[0][2] else 'a reset'}"
    assert snaps_before is None or len(bench.snaps) == snaps_before
    await ReadOnly()
    assert int(dut.capture_ready.value) == 1, "capture port closed after the abort"


@cocotb.test()
async def test_front_end_reset_mid_capture(dut):
    """A front-end reset in mid-capture ends it with one abort pulse and no further samples. The
    next capture after the reset starts on a fresh group of five and matches the model."""
    bench = CaptureBench(dut)
    await bench.start()
    await bench.request(band=0, lo_rate=0x0765_4321, start=0, ms=2)
    await bench.wait_snapshot(1000, 10_000)
    await FallingEdge(dut.core_clk)
    dut.fe_rst_n.value = 0
    await ClockCycles(dut.core_clk, 30)
    await expect_one_abort(bench, None)
    dut._log.info("%d of %d snapshot samples before the reset", len(bench.snaps), 2 * MS_SNAPSHOT)
    assert 1000 <= len(bench.snaps) < 2 * MS_SNAPSHOT

    # Release the reset and capture again, from an input sample that is not on a group boundary
    frozen = bench.last_count
    await FallingEdge(dut.core_clk)
    dut.fe_rst_n.value = 1
    await bench.wait_new_count(frozen)
    await ClockCycles(dut.core_clk, 13 * 3)
    bench.snaps.clear()
    taken = await bench.request(band=1, lo_rate=0x1111_0000, start=0, ms=1)
    await bench.wait_snapshot(MS_SNAPSHOT, 50_000)
    first = bench.check(bench.snaps, 1, 0x1111_0000, 1, (taken, taken + 2))
    bench.check_invalid(first, 1)
    assert len(bench.aborts) == 1, "a second abort pulse"


@cocotb.test()
async def test_front_end_held_in_reset(dut):
    """A request taken while the front end is held in reset ends at once instead of waiting, and
    one that waits for its start count ends when a short reset comes before that count."""
    bench = CaptureBench(dut)
    await bench.start()
    await FallingEdge(dut.core_clk)
    dut.fe_rst_n.value = 0
    await ClockCycles(dut.core_clk, 10)
    await bench.request(band=0, lo_rate=0, start=0, ms=1)
    await expect_one_abort(bench, 0)
    await ClockCycles(dut.core_clk, 13 * 100)
    assert not bench.snaps, "snapshot samples with the front end in reset"
    frozen = bench.last_count
    await FallingEdge(dut.core_clk)
    dut.fe_rst_n.value = 1
    await bench.wait_new_count(frozen)
    await ClockCycles(dut.core_clk, 13 * 30)

    # A short reset while a request waits for a start count still ahead
    bench.aborts.clear()
    start = bench.last_count + 2000
    await bench.request(band=1, lo_rate=0x3000_0000, start=start, ms=1)
    await ClockCycles(dut.core_clk, 13 * 100)
    await front_end_reset(bench, 3)
    await expect_one_abort(bench, 0)
    dut._log.info("waiting capture ended at count %d, its start was %d", bench.last_count, start)
    await ClockCycles(dut.core_clk, 13 * 2500)
    assert not bench.snaps, "the ended capture started at its count"

    # The port works in the first cycle it is open again, here on band 2
    taken = await bench.request(band=2, lo_rate=0x4000_0000, start=0, ms=1)
    await bench.wait_snapshot(MS_SNAPSHOT, 50_000)
    bench.check(bench.snaps, 2, 0x4000_0000, 1, (taken, taken + 2))



@cocotb.test()
async def test_request_in_last_reset_cycle(dut):
    """A request taken in the last core cycle in which the front-end reset is seen is made while
    the front end is held in reset, so it ends with one abort pulse marked as a reset and no
    snapshot sample, like a request taken earlier in the reset."""
    bench = CaptureBench(dut)
    await bench.start()

    async def reset_front_end():
        """Hold the front end in reset for 20 core cycles from a fixed phase of its clock and
        return at the falling core edge of the release."""
        await RisingEdge(dut.fe_clk)
        await FallingEdge(dut.core_clk)
        dut.fe_rst_n.value = 0
        await ClockCycles(dut.core_clk, 20)
        await FallingEdge(dut.core_clk)
        dut.fe_rst_n.value = 1

    # Count the cycles from the release until the core no longer sees the reset
    await reset_front_end()
    seen_for = 0
    while int(dut.u_fe.fe_in_reset_o.value):
        seen_for += 1
        assert seen_for < 13 * 8, "the front-end reset is still seen 8 front-end periods on"
        await FallingEdge(dut.core_clk)
    assert seen_for > 0, "the core no longer sees the front-end reset at its release"
    dut._log.info("the core sees the reset for %d cycles after the release", seen_for)
    await bench.wait_new_count(bench.last_count)

    # Request in the last cycle that sees the same reset again
    await reset_front_end()
    await ClockCycles(dut.core_clk, seen_for - 1, rising=False)
    dut.capture_valid.value = 1
    dut.capture_band.value = 0
    dut.capture_lo_rate.value = 0x0123_4567
    dut.capture_start.value = 0
    dut.capture_ms.value = 1
    await ReadOnly()
    in_reset = int(dut.u_fe.fe_in_reset_o.value)
    ready = int(dut.capture_ready.value)
    assert in_reset == 1 and ready == 1, f"front end in reset {in_reset}, capture ready {ready}"
    await RisingEdge(dut.core_clk)
    await FallingEdge(dut.core_clk)
    dut.capture_valid.value = 0
    assert int(dut.u_fe.fe_in_reset_o.value) == 0, "the reset is still seen after the request"
    dut._log.info("request taken in the last cycle of the front-end reset")
    await expect_one_abort(bench, 0)


async def disturb_front_end(bench, stop_periods=0, fast_periods=0):
    """Skip front-end periods, which empties the sample FIFO at a slot, or run the front end at
    twice its rate, which fills it, then wait until samples flow again."""
    dut = bench.dut
    await FallingEdge(dut.core_clk)
    dut.fe_stop.value = int(stop_periods > 0)
    dut.fe_fast.value = int(fast_periods > 0)
    await ClockCycles(dut.core_clk, 13 * max(stop_periods, fast_periods))
    await FallingEdge(dut.core_clk)
    dut.fe_stop.value = 0
    dut.fe_fast.value = 0
    await bench.wait_new_count(bench.last_count)


def check_cut(bench, cause):
    """The first discontinuity has the cause given, and the abort follows it by one cycle."""
    (seen, found), = bench.discontinuities[:1]
    assert found == cause, f"discontinuity cause {found:#05b}, expected {cause:#05b}"
    assert bench.aborts[0][0] - seen == CORE_PERIOD_PS, \
        f"abort {bench.aborts[0][0] - seen} ps after the discontinuity"


@cocotb.test()
async def test_discontinuity_mid_capture(dut):
    """A sample discontinuity in mid-capture (the FIFO empty at a slot) ends the capture with
    one abort pulse marked as a discontinuity and no further snapshot samples. The next capture
    matches the model."""
    bench = CaptureBench(dut)
    await bench.start()
    await bench.request(band=0, lo_rate=0x0765_4321, start=0, ms=2)
    await bench.wait_snapshot(1000, 10_000)
    await disturb_front_end(bench, stop_periods=8)
    await expect_one_abort(bench, None, discontinuity=True)
    check_cut(bench, CAUSE_FIFO_EMPTY)
    dut._log.info("%d of %d snapshot samples before the discontinuity", len(bench.snaps),
                  2 * MS_SNAPSHOT)
    assert 1000 <= len(bench.snaps) < 2 * MS_SNAPSHOT

    # Capture again once the samples flow
    bench.snaps.clear()
    taken = await bench.request(band=1, lo_rate=0x1111_0000, start=0, ms=1)
    await bench.wait_snapshot(MS_SNAPSHOT, 50_000)
    first = bench.check(bench.snaps, 1, 0x1111_0000, 1, (taken, taken + 2))
    bench.check_invalid(first, 1)
    assert len(bench.aborts) == 1 and len(bench.discontinuities) == 1


@cocotb.test()
async def test_discontinuity_fifo_full(dut):
    """A push refused by a full FIFO in mid-capture ends the capture as well, and the sample
    popped after the lost one never enters the snapshot."""
    bench = CaptureBench(dut)
    await bench.start()
    await bench.request(band=1, lo_rate=0x2345_6789, start=0, ms=1)
    await bench.wait_snapshot(500, 10_000)
    await disturb_front_end(bench, fast_periods=24)
    await expect_one_abort(bench, None, discontinuity=True)
    check_cut(bench, CAUSE_FIFO_FULL)
    dut._log.info("%d snapshot samples before the discontinuity, %d discontinuities",
                  len(bench.snaps), len(bench.discontinuities))
    assert 500 <= len(bench.snaps) < MS_SNAPSHOT


async def cut_capture(bench, reset_at, cycles=120):
    """Run a capture, then, counted from a slot start, stop the front end at cycle 0 and assert
    its reset at cycle reset_at (None for no reset). Return the cycles in which the reset is
    first seen in the core clock, the discontinuity is raised and the capture ends, the abort's
    cause and the number of abort pulses."""
    dut = bench.dut
    bench.aborts.clear()
    bench.snaps.clear()
    await bench.request(band=0, lo_rate=0x0765_4321, start=0, ms=2)
    await bench.wait_snapshot(50, 10_000)
    await RisingEdge(dut.token_valid)
    seen = {}
    for cycle in range(cycles):
        await FallingEdge(dut.core_clk)
        if cycle == 0:
            dut.fe_stop.value = 1
        if cycle == reset_at:
            dut.fe_rst_n.value = 0
        await RisingEdge(dut.core_clk)
        await ReadOnly()
        for name, signal in (("reset", dut.fe_in_reset), ("discontinuity", dut.discontinuity),
                             ("abort", dut.capture_abort)):
            if name not in seen and int(signal.value):
                seen[name] = cycle
        if "abort" in seen and seen["abort"] == cycle:
            seen["cause"] = int(dut.capture_discontinuity.value)
    await FallingEdge(dut.core_clk)
    dut.fe_stop.value = 0
    dut.fe_rst_n.value = 1
    await bench.wait_new_count(bench.last_count)
    await ClockCycles(dut.core_clk, 13 * 10)
    return seen, len(bench.aborts)


@cocotb.test()
async def test_reset_meets_discontinuity(dut):
    """A front-end reset and a sample discontinuity that both end one capture: the first that the
    core sees sets the cause, and in the same cycle the reset wins."""
    bench = CaptureBench(dut)
    await bench.start()
    alone, pulses = await cut_capture(bench, None)
    assert pulses == 1 and alone.get("cause") == 1, f"discontinuity alone: {alone}, {pulses} aborts"
    raised = alone["discontinuity"]
    dut._log.info("with the front end stopped, the discontinuity is raised in cycle %d", raised)

    # Assert the reset at cycles around the discontinuity. Both are read after the edge that
    # raises them, so they share a cycle when both are read in the same one.
    outcomes = []
    for reset_at in range(raised - 3, raised + 4):
        seen, pulses = await cut_capture(bench, reset_at)
        reset, disc = seen.get("reset"), seen.get("discontinuity")
        outcomes.append((reset_at, reset, disc, seen.get("cause")))
        dut._log.info("reset asserted in cycle %d: seen in %s, discontinuity in %s, abort in %s "
                      "marked %s", reset_at, reset, disc, seen.get("abort"),
                      "discontinuity" if seen.get("cause") else "reset")
        assert pulses == 1, f"{pulses} abort pulses with the reset in cycle {reset_at}"
        assert reset is not None, "the reset was never seen"
        want = 1 if disc is not None and disc < reset else 0
        assert seen.get("cause") == want, (f"reset seen in cycle {reset}, discontinuity in {disc}: "
                                           f"abort marked {seen.get('cause')}")
    assert any(o[2] is not None and o[2] == o[1] for o in outcomes), \
        f"the reset was never seen in the cycle of the discontinuity: {outcomes}"
    assert any(o[2] is not None and o[2] < o[1] for o in outcomes), \
        f"the discontinuity never came first: {outcomes}"


@cocotb.test()
async def test_discontinuity_outside_capture(dut):
    """A discontinuity with no capture requested, or after a capture's last input sample, ends
    nothing, and the capture after it matches the model. One while a request waits for its start
    count ends that request."""
    bench = CaptureBench(dut)
    await bench.start()
    await disturb_front_end(bench, stop_periods=6)
    await ClockCycles(dut.core_clk, 13 * 20)
    assert len(bench.discontinuities) == 1 and not bench.aborts, "no discontinuity or an abort"

    # A capture after it, then a discontinuity once it has ended
    taken = await bench.request(band=0, lo_rate=0x0F0F_0F0F, start=0, ms=1)
    await bench.wait_snapshot(MS_SNAPSHOT, 50_000)
    first = bench.check(bench.snaps, 0, 0x0F0F_0F0F, 1, (taken, taken + 2))
    bench.check_invalid(first, 1)
    await disturb_front_end(bench, stop_periods=6)
    await ClockCycles(dut.core_clk, 13 * 20)
    assert len(bench.discontinuities) == 2 and not bench.aborts, \
        "a discontinuity after the capture ended it"
    assert len(bench.snaps) == MS_SNAPSHOT, "snapshot samples after the capture ended"

    # A request that waits for its start count ends at the next discontinuity
    bench.snaps.clear()
    bench.discontinuities.clear()
    start = bench.last_count + 3000
    await bench.request(band=1, lo_rate=0, start=start, ms=1)
    await ClockCycles(dut.core_clk, 13 * 100)
    await disturb_front_end(bench, stop_periods=6)
    await expect_one_abort(bench, 0, discontinuity=True)
    check_cut(bench, CAUSE_FIFO_EMPTY)
    await ClockCycles(dut.core_clk, 13 * 3500)
    assert bench.last_count > start and not bench.snaps, "the ended request started at its count"
