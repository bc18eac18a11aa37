# Acquisition engine directed tests

import math
import random
import sys
from collections import deque
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Event, FallingEdge, First, ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from azmodel import acq  # noqa: E402
from done_events import DoneEvents  # noqa: E402
from env.fields import pack, unpack  # noqa: E402

CLOCK_PS = 1880
POINTS = 8192
SEGMENT_SAMPLES = 8184
HALF_CHIPS = 32
ACQ_JOBS = 8
CODE_LFSR = 0
CODE_WEIL = 1
FRAME_SPECTRUM = 1
FRAME_SEGMENT = 2
FRAME_KIND_SHIFT = 13
M32 = 0xFFFF_FFFF
RATE_FACTOR = 550_293_210
RECORD_SHIFT = 24
REACH_MAX = 31
MS_INPUTS = 40_920
STATUS_DONE = 0
STATUS_REJECTED = 1
STATUS_FE_RESET = 2
STATUS_DISCONTINUITY = 3
PRODUCT_SHIFT = 9
PRODUCT_PART_W = 18
SPECTRUM_EXPONENT = 13
SEGMENT_EXPONENT = 14
INVERSE_EXPONENT = 7
FORWARD_BOUND = 17
INVERSE_BOUND = 17
BOUND_SUM = 31
CANDIDATE_W = 32 + 7 + 13

# Packed struct layouts of az_pkg, most significant field first
CODE_FIELDS = (("code_type", 2), ("boc", 2), ("sec_enable", 1), ("sec_slot", 2),
               ("a_stages", 5), ("b_stages", 5), ("b_enable", 1), ("length", 17),
               ("a_taps", 17), ("a_init", 17), ("b_taps", 17), ("b_init", 17), ("a_short", 17),
               ("b_short", 17))
CODE_W = sum(width for _, width in CODE_FIELDS)
JOB_FIELDS = (("number", 16), ("job_id", 8), ("band", 2), ("capture", 1), ("coh_m1", 4),
              ("noncoh", 8), ("first_bin_hz", 32), ("bin_step_hz", 16), ("bin_count", 7),
              ("chips_per_ms", 14), ("lo_rate", 32), ("start_count", 64)) + CODE_FIELDS
CAPTURE_FIELDS = (("band", 2), ("lo_rate", 32), ("start_count", 64), ("ms", 5))
PEAK_FIELDS = (("value", 32), ("code_point", 13), ("bin", 7))
RESULT_FIELDS = (("job_id", 8), ("status", 8), ("bin_count", 8), ("coh", 4), ("noncoh", 8),
                 ("snapshot_count", 64), ("noise_floor", 32)) + tuple(
    (f"peak{k}_{name}", width) for k in (2, 1, 0) for name, width in PEAK_FIELDS) + (
    ("first_bin_hz", 32), ("invalid_samples", 32), ("saturated_frames", 16))


CHIP_LISTS = {}


def code_chips(cfg, count):
    """Chips that the testbench's code engine gives a definition, from chip 0."""
    chips = CHIP_LISTS.setdefault(cfg, [])
    if len(chips) < count:
        rng = random.Random(cfg)
        chips[:] = [rng.getrandbits(1) for _ in range(max(count, 2 * len(chips), 1024))]
    return chips[:count]


def gold_code(taps_b):
    """A 1,023-chip Gold-like definition: G1 of GPS C/A and a second 10-stage register."""
    return dict(code_type=CODE_LFSR, a_stages=10, b_stages=10, b_enable=1, length=1023,
                a_taps=0x204, a_init=0x3FF, b_taps=taps_b, b_init=0x3FF, a_short=1023,
                b_short=1023)


def weil_code(shift):
    return dict(code_type=CODE_WEIL, length=10230, a_taps=10223, a_init=shift, b_taps=2,
                b_init=0x34, a_short=0)


class Job:
    def __init__(self, job_id, code, chips_per_ms=1023, bins=1, coh=1, noncoh=1, band=0,
                 capture=False, first_bin_hz=-1000, step_hz=500):
        self.job_id = job_id
        self.code = code
        self.chips_per_ms = chips_per_ms
        self.bins = bins
        self.coh = coh
        self.noncoh = noncoh
        self.band = band
        self.capture = capture
        self.first_bin_hz = first_bin_hz
        self.step_hz = step_hz

    @property
    def ms(self):
        return self.coh * self.noncoh

    def word(self):
        fields = dict(job_id=self.job_id, band=self.band, capture=int(self.capture),
                      coh_m1=self.coh - 1, noncoh=self.noncoh, first_bin_hz=self.first_bin_hz,
                      bin_step_hz=self.step_hz, bin_count=self.bins,
                      chips_per_ms=self.chips_per_ms, lo_rate=0x1234_5678,
                      start_count=1000 + self.job_id)
        fields.update(self.code)
        return pack(JOB_FIELDS, fields)

    def frames(self, spectrum):
        return self.bins * self.ms + int(spectrum)


class Bench:
    """Drives every port of az_acq at the falling edge and records what it sees."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.errors = []
        self.result_ready_rate = 1.0
        self.code_ready_rate = 0.7
        self.code_latency = (4, 300)
        self.capture_counts = deque()
        self.invalid_counts = deque()
        self.next_snapshot = None
        self.abort_plan = deque()
        self.abort_delay = 0
        self.abort_discontinuity = False
        self.aborts = []
        self.released = 0
        self.wake = Event()
        self.done = DoneEvents(dut, self.rng, first_seq=0xFFFD)
        self.clear()

    def clear(self):
        self.jobs = deque()
        self.offered = None
        self.accepted = []
        self.results = []
        self.requests = []
        self.frames = []
        self.gaps = []
        self.code_rsp = deque()
        self.code_pos = 0
        self.code_cfg = None
        self.snap_queue = deque()
        self.abort_wait = None
        self.invalid_value = 0
        self.capture_wait = None
        self.written_pulse = False
        self.writing = False
        self.driving = False

    async def start(self):
        dut = self.dut
        self.idle()

        # Give the reset a falling edge before the first clock, whatever the start state
        dut.core_rst_ni.value = 1
        await Timer(1, unit="ns")
        dut.core_rst_ni.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.core_clk_i, CLOCK_PS, unit="ps").start())
        await ClockCycles(dut.core_clk_i, 4)
        await FallingEdge(dut.core_clk_i)
        dut.core_rst_ni.value = 1
        cocotb.start_soon(self.run())
        cocotb.start_soon(self.watch_frames())
        cocotb.start_soon(self.watch_gaps())

    def now(self):
        return get_sim_time(unit="ps") // CLOCK_PS

    def idle(self):
        dut = self.dut
        for name in ("job_valid_i", "job_i", "capture_ready_i", "capture_abort_i",
                     "capture_discontinuity_i", "snap_invalid_i", "snap_valid_i", "snap_sample_i",
                     "snap_first_i", "snap_count_i", "code_req_ready_i", "code_rsp_valid_i",
                     "code_rsp_i", "code_ram_writing_i", "result_ready_i"):
            getattr(dut, name).value = 0
        self.done.idle()

    async def reset(self, cycles=5):
        """Assert the core reset between two falling edges and drop everything in flight."""
        dut = self.dut
        await FallingEdge(dut.core_clk_i)
        dut.core_rst_ni.value = 0
        self.idle()
        self.clear()
        self.done.restart()
        for _ in range(cycles):
            await ReadOnly()
            for port in ("job_ready_o", "result_valid_o", "capture_valid_o", "code_req_valid_o",
                         "ev_valid_o"):
                if int(getattr(dut, port).value):
                    self.error(f"{port} high in reset")
            await FallingEdge(dut.core_clk_i)
        dut.core_rst_ni.value = 1
        self.released = self.now()

    def error(self, message):
        self.dut._log.error("cycle %d: %s", self.now(), message)
        self.errors.append(message)

    def submit(self, *jobs):
        self.jobs.extend(jobs)
        self.wake.set()

    def pulse_written(self):
        self.written_pulse = True
        self.wake.set()

    def hold_writing(self, writing):
        """Hold the code RAM write flag, as the code RAM does for the whole of a load or build."""
        self.writing = writing
        self.wake.set()

    def quiet(self):
        """Nothing for the testbench to drive until the unit raises a request or a record."""
        dut = self.dut
        return not (self.jobs or self.offered or self.snap_queue or self.code_rsp or
                    self.abort_wait is not None or self.written_pulse or
                    self.capture_wait is not None or self.driving or
                    int(dut.capture_valid_o.value) or int(dut.code_req_valid_o.value) or
                    int(dut.result_valid_o.value) or self.done.waiting())

    async def run(self):
        dut = self.dut
        while True:
            if int(dut.core_rst_ni.value) and self.quiet():
                self.wake.clear()
                await First(RisingEdge(dut.capture_valid_o), RisingEdge(dut.code_req_valid_o),
                            RisingEdge(dut.result_valid_o), RisingEdge(dut.ev_valid_o),
                            self.wake.wait())
            await FallingEdge(dut.core_clk_i)
            self.cycle = self.now()
            if not int(dut.core_rst_ni.value):
                continue
            self.drive()
            await ReadOnly()
            self.observe()

    async def watch_frames(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.frame_push)
            await ReadOnly()
            if int(dut.core_rst_ni.value):
                kind = int(dut.frame_in.value) >> FRAME_KIND_SHIFT
                self.frames.append((self.now(), kind))

    async def watch_gaps(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.fft_in_valid)
            await ReadOnly()
            if int(dut.core_rst_ni.value) and int(dut.u_feed.busy_o.value):
                self.gaps.append(self.now())

    def drive(self):
        dut = self.dut
        rng = self.rng
        if self.offered is None and self.jobs:
            self.offered = self.jobs.popleft()
            dut.job_i.value = self.offered.word()
        dut.job_valid_i.value = int(self.offered is not None)
        driving = self.offered is not None or self.written_pulse

        if self.capture_wait is not None:
            self.capture_wait -= 1
        dut.capture_ready_i.value = int(self.capture_wait is not None and self.capture_wait <= 0)

        # The front end holds its invalid-sample count and ends a capture on its reset or on a
        # sample discontinuity
        dut.snap_invalid_i.value = self.invalid_value
        dut.capture_abort_i.value = 0
        dut.capture_discontinuity_i.value = 0
        if self.abort_wait is not None and not self.snap_queue:
            if self.abort_wait <= 0:
                dut.capture_abort_i.value = 1
                dut.capture_discontinuity_i.value = int(self.abort_discontinuity)
                self.aborts.append(self.cycle)
                self.abort_wait = None
            else:
                self.abort_wait -= 1
            driving = True

        if self.snap_queue:
            first, count, sample = self.snap_queue.popleft()
            dut.snap_valid_i.value = 1
            dut.snap_sample_i.value = sample
            dut.snap_first_i.value = int(first)
            dut.snap_count_i.value = count if first else rng.getrandbits(64)
            driving = True
        else:
            dut.snap_valid_i.value = 0
            dut.snap_first_i.value = 0

        dut.code_req_ready_i.value = int(rng.random() < self.code_ready_rate)
        if self.code_rsp and self.code_rsp[0][0] <= self.cycle:
            dut.code_rsp_valid_i.value = 1
            dut.code_rsp_i.value = self.code_rsp.popleft()[1]
            driving = True
        else:
            dut.code_rsp_valid_i.value = 0

        dut.code_ram_writing_i.value = int(self.written_pulse or self.writing)
        self.written_pulse = False
        self.driving = driving
        dut.result_ready_i.value = int(rng.random() < self.result_ready_rate)
        self.done.drive(self.cycle)

    def observe(self):
        dut = self.dut
        if self.offered is not None and int(dut.job_ready_o.value):
            self.accepted.append((self.cycle, self.offered))
            self.dut._log.info("job %d accepted at cycle %d", self.offered.job_id, self.cycle)
            self.offered = None

        if int(dut.capture_valid_o.value):
            if self.capture_wait is None:
                self.capture_wait = self.rng.randint(1, 20)
            elif int(dut.capture_ready_i.value):
                self.start_capture(unpack(CAPTURE_FIELDS, int(dut.capture_o.value)))
                self.capture_wait = None

        if int(dut.code_req_valid_o.value) and int(dut.code_req_ready_i.value):
            self.answer(int(dut.code_req_o.value))

        if int(dut.result_valid_o.value) and int(dut.result_ready_i.value):
            record = unpack(RESULT_FIELDS, int(dut.result_o.value))
            self.results.append((self.cycle, record))
            self.done.record_entered(self.cycle, record)
            self.dut._log.info("record of job %d at cycle %d, status %d", record["job_id"],
                               self.cycle, record["status"])
        self.done.observe(self.cycle)


    def start_capture(self, fields):
        """Deliver the snapshot samples of a capture, or end it as the front end does on its reset
        or a sample discontinuity."""
        count = self.rng.getrandbits(48)
        samples = SEGMENT_SAMPLES * fields["ms"]
        if self.next_snapshot is not None:
            self.snapshot, self.next_snapshot = self.next_snapshot, None
        else:
            self.snapshot = [self.rng.getrandbits(8) for _ in range(samples)]
        self.invalid_value = self.rng.randrange(MS_INPUTS * fields["ms"] + 1)
        if self.abort_plan:
            samples = self.abort_plan.popleft()
            self.abort_wait = self.abort_delay
            self.dut._log.info("capture to end after %d samples", samples)
        else:
            self.capture_counts.append(count)
            self.invalid_counts.append(self.invalid_value)
        for m, sample in enumerate(self.snapshot[:samples]):
            self.snap_queue.append((m == 0, count, sample))

    def answer(self, word):
        restart = word >> CODE_W
        cfg = word & ((1 << CODE_W) - 1)
        if restart:
            self.code_cfg = cfg
            self.code_pos = 0
        elif cfg != self.code_cfg:
            self.error("a code request changed the definition without restart")
        chips = code_chips(cfg, self.code_pos + HALF_CHIPS)
        value = sum(chip << j for j, chip in enumerate(chips[self.code_pos:]))
        self.code_pos += HALF_CHIPS
        ready = max(self.cycle + self.rng.randint(*self.code_latency),
                    self.code_rsp[-1][0] + 1 if self.code_rsp else 0)
        self.code_rsp.append((ready, value))
        self.requests.append((self.cycle, restart))

    async def wait_results(self, count, budget):
        deadline = self.now() + budget
        while len(self.results) < count:
            if self.now() >= deadline:
                raise AssertionError(f"{len(self.results)} of {count} records after {budget} "
                                     "cycles")
            await First(RisingEdge(self.dut.result_valid_o), Timer(20_000 * CLOCK_PS, unit="ps"))
            await ClockCycles(self.dut.core_clk_i, 2)

    def check_clean(self):
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"

    async def finish(self, budget=2_000):
        """Let the last ACQ_DONE be taken, then check the run and the events."""
        for _ in range(budget):
            if len(self.done.events) >= len(self.done.entries) and not self.done.waiting():
                break
            await ClockCycles(self.dut.core_clk_i, 1)
        self.check_clean()
        self.done.check()


async def new_bench(dut, seed):
    bench = Bench(dut, seed)
    await bench.start()
    return bench


def frame_budget(job, spectrum):
    """Upper bound of a search in cycles: its frames, four drain frames and the pipelines."""
    return (job.frames(spectrum) + 4) * POINTS + 2_000


def capture_cycles(job):
    return SEGMENT_SAMPLES * job.ms + 100 if job.capture else 0


def segment_starts(bench, since):
    return [c for c, kind in bench.frames if c >= since and kind == FRAME_SEGMENT]


@cocotb.test()
async def queue_full_level(dut):
    """Eight jobs wait behind a record that is held, then QUEUE_FULL; records leave in order."""
    bench = await new_bench(dut, 11)
    bench.result_ready_rate = 0.0
    code = gold_code(0x3A6)
    jobs = [Job(k, code) for k in range(ACQ_JOBS + 4)]
    bench.submit(*jobs)
    await ClockCycles(dut.core_clk_i, 200)
    await ReadOnly()

    # One record waits at the output and eight jobs queue, none started before its ACQ_DONE
    dut._log.info("%d jobs accepted with the output held", len(bench.accepted))
    assert len(bench.accepted) == ACQ_JOBS + 1, f"{len(bench.accepted)} jobs accepted"
    assert int(dut.queue_full_o.value) == 1, "queue_full_o low with eight jobs waiting"
    assert int(dut.job_ready_o.value) == 0, "job_ready_o high with eight jobs waiting"
    assert int(dut.busy_o.value) == 1, "busy_o low with jobs waiting"

    # Let the records go and check their order and status
    await FallingEdge(dut.core_clk_i)
    bench.result_ready_rate = 0.6
    await bench.wait_results(len(jobs), 5_000)
    ids = [record["job_id"] for _, record in bench.results]
    assert ids == list(range(len(jobs))), f"records out of order: {ids}"
    for _, record in bench.results:
        assert record["status"] == 1 and record["snapshot_count"] == 0, record
        assert record["peak0_value"] == 0 and record["noise_floor"] == 0, record
        assert record["invalid_samples"] == 0 and record["saturated_frames"] == 0, record
    await ClockCycles(dut.core_clk_i, 4)
    await ReadOnly()
    assert int(dut.busy_o.value) == 0, "busy_o high with nothing queued"
    assert int(dut.queue_full_o.value) == 0
    assert not bench.requests, "a rejected job requested code chips"
    await bench.finish()


@cocotb.test()
async def reject_at_start(dut):
    """A held snapshot of the wrong band or too few milliseconds rejects a job at start."""
    bench = await new_bench(dut, 12)
    code = gold_code(0x3A6)
    first = Job(1, code, coh=1, noncoh=2, capture=True)
    wrong_band = Job(2, code, coh=1, noncoh=1, band=1)
    too_long = Job(3, code, coh=3, noncoh=1)
    fits = Job(4, code, coh=2, noncoh=1)
    bench.submit(first, wrong_band, too_long, fits)
    budget = capture_cycles(first) + frame_budget(first, True) + frame_budget(fits, False)
    await bench.wait_results(4, budget)
    count = bench.capture_counts[0]
    invalid = bench.invalid_counts[0]
    status = {record["job_id"]: record for _, record in bench.results}
    for job_id, want in ((1, 0), (2, 1), (3, 1), (4, 0)):
        record = status[job_id]
        dut._log.info("job %d: status %d, snapshot count %d, %d invalid samples", job_id,
                      record["status"], record["snapshot_count"], record["invalid_samples"])
        assert record["status"] == want, f"job {job_id} status {record['status']}"
        assert record["snapshot_count"] == count, f"job {job_id} names another snapshot"
        assert record["invalid_samples"] == invalid, f"job {job_id} invalid-sample count"
    for job_id in (2, 3):
        record = status[job_id]
        assert all(record[f"peak{k}_value"] == 0 for k in range(3)) and \
            record["noise_floor"] == 0, record
    assert status[1]["noise_floor"] != 0 and status[4]["noise_floor"] != 0
    await bench.finish()


@cocotb.test()
async def segment_and_bin_timing(dut):
    """Segments and bins follow each other exactly 8,192 cycles apart, with no gap."""
    bench = await new_bench(dut, 13)
    job = Job(5, gold_code(0x2C4), bins=3, coh=2, noncoh=1, capture=True)
    bench.submit(job)
    await bench.wait_results(1, capture_cycles(job) + frame_budget(job, True))
    starts = segment_starts(bench, 0)
    steps = sorted(set(b - a for a, b in zip(starts, starts[1:])))
    dut._log.info("%d segment frames, spacing %s cycles", len(starts), steps)
    assert len(starts) == job.bins * job.ms, f"{len(starts)} segment frames"
    assert steps == [POINTS], f"segment spacing {steps}"
    spectrum = [c for c, kind in bench.frames if kind == FRAME_SPECTRUM]
    assert len(spectrum) == 1 and starts[0] - spectrum[0] >= POINTS
    gaps = [c for c in bench.gaps if c > starts[0]]
    assert not gaps, f"input gaps after the first segment at {gaps[:4]}"
    search = bench.results[0][0] - spectrum[0]
    dut._log.info("search from the spectrum frame to the record: %d cycles (%d frames)",
                  search, job.frames(True))
    assert search <= frame_budget(job, True)
    await bench.finish()


@cocotb.test()
async def back_to_back_and_cache_hit(dut):
    """A repeated code skips the spectrum pass and requests no chips."""
    bench = await new_bench(dut, 14)
    code = gold_code(0x3A6)
    first = Job(6, code, bins=2, coh=1, noncoh=2, capture=True)
    again = Job(7, code, bins=2, coh=1, noncoh=2)
    other = Job(8, gold_code(0x2C4), bins=1, chips_per_ms=2046)
    bench.submit(first, again, other)
    budget = capture_cycles(first) + frame_budget(first, True) + frame_budget(again, False) + \
        frame_budget(other, True)
    await bench.wait_results(3, budget)
    (end1, record1), (end2, record2), (end3, _) = bench.results
    assert [record1["job_id"], record2["job_id"]] == [6, 7]
    during_second = [c for c, _ in bench.requests if end1 < c <= end2]
    during_third = [c for c, restart in bench.requests if end2 < c <= end3 and restart]
    dut._log.info("chip requests: %d in the first job, %d in the second, third restarted %d",
                  len([c for c, _ in bench.requests if c <= end1]), len(during_second),
                  len(during_third))
    assert not during_second, "the repeated code requested chips"
    assert len(during_third) == 1, "a new chips per ms did not rebuild the spectrum"
    assert [c for c, kind in bench.frames if end1 < c <= end2 and kind == FRAME_SPECTRUM] == []
    assert end2 - end1 <= frame_budget(again, False)

    # The same snapshot and code give the same record
    for name in ("noise_floor", "peak0_value", "peak0_code_point", "peak0_bin"):
        assert record1[name] == record2[name], f"{name} differs on a cache hit"
    await bench.finish()


@cocotb.test()
async def cache_invalidation(dut):
    """A code RAM write drops Weil spectra, including one being built, but keeps LFSR spectra."""
    bench = await new_bench(dut, 15)
    weil = weil_code(17)
    lfsr = gold_code(0x3A6)
    bench.submit(Job(9, weil, chips_per_ms=10230, capture=True), Job(10, weil, chips_per_ms=10230))
    await bench.wait_results(2, capture_cycles(Job(0, weil, capture=True)) + 4 * 6 * POINTS)
    end = bench.results[-1][0]
    assert [c for c, _ in bench.requests if c > bench.results[0][0]] == [], "Weil spectrum missed"

    # A write between jobs
    await FallingEdge(dut.core_clk_i)
    bench.pulse_written()
    bench.submit(Job(11, weil, chips_per_ms=10230), Job(12, lfsr), Job(13, lfsr))
    await bench.wait_results(5, 3 * 6 * POINTS)
    restarts = [c for c, restart in bench.requests if c > end and restart]
    dut._log.info("restarts after the write: %d", len(restarts))
    assert len(restarts) == 2, "the Weil spectrum survived the write or the LFSR one missed twice"

    # A write while another Weil spectrum is being built, then that code again
    end = bench.results[-1][0]
    other = weil_code(18)
    bench.submit(Job(14, other, chips_per_ms=10230))
    while not [c for c, restart in bench.requests if c > end and restart]:
        await ClockCycles(dut.core_clk_i, 10)
    await FallingEdge(dut.core_clk_i)
    bench.pulse_written()
    bench.submit(Job(15, other, chips_per_ms=10230), Job(16, lfsr))
    await bench.wait_results(8, 3 * 6 * POINTS)
    restarts = [c for c, restart in bench.requests if c > end and restart]
    assert len(restarts) == 2, f"{len(restarts)} restarts, the spoiled spectrum was kept"
    await bench.finish()


@cocotb.test()
async def cache_invalidation_while_writing(dut):
    """A write held over a whole spectrum pass drops the Weil entry cached before it and the one
    built under it, as the model's cache predicts, and the next pass of either code runs again."""
    bench = await new_bench(dut, 18)
    model = acq.AcqEngine()
    first = weil_code(21)
    second = weil_code(22)

    def restarts(since, until):
        return len([c for c, restart in bench.requests if since < c <= until and restart])

    # Cache the first code, then build the second one while the flag is held
    bench.submit(Job(40, first, chips_per_ms=10230, capture=True))
    await bench.wait_results(1, capture_cycles(Job(0, first, capture=True)) + 4 * POINTS)
    want = [model.spectrum_lookup(("first",), True)]
    await FallingEdge(dut.core_clk_i)
    bench.hold_writing(True)
    model.code_ram_written()
    built = Job(41, second, chips_per_ms=10230)
    bench.submit(built)
    await bench.wait_results(2, frame_budget(built, True))
    want.append(model.spectrum_lookup(("second",), True))
    model.code_ram_written()
    await FallingEdge(dut.core_clk_i)
    bench.hold_writing(False)

    # Both codes miss once after the write, then the first one hits
    after = [Job(42, second, chips_per_ms=10230), Job(43, first, chips_per_ms=10230),
             Job(44, first, chips_per_ms=10230)]
    bench.submit(*after)
    await bench.wait_results(5, sum(frame_budget(job, True) for job in after))
    want += [model.spectrum_lookup(tag, True) for tag in (("second",), ("first",), ("first",))]
    ends = [0] + [cycle for cycle, _ in bench.results]
    got = [restarts(ends[k], ends[k + 1]) for k in range(len(ends) - 1)]
    dut._log.info("spectrum passes per job %s, model %s", got, [int(miss) for miss in want])
    assert got == [int(miss) for miss in want], "a spectrum built under the write was kept"
    await bench.finish()


@cocotb.test()
async def reset_in_mid_job(dut):
    """A core reset in mid-search leaves no record, an empty queue and no held snapshot."""
    bench = await new_bench(dut, 16)
    code = gold_code(0x3A6)
    job = Job(17, code, bins=4, coh=1, noncoh=2, capture=True)
    bench.submit(job, Job(18, code), Job(19, code))
    while len(segment_starts(bench, 0)) < 3:
        await ClockCycles(dut.core_clk_i, 100)
    await ClockCycles(dut.core_clk_i, 1234)
    dut._log.info("reset in the third segment frame at cycle %d", bench.cycle)
    await bench.reset()

    # The first cycle after reset
    await ReadOnly()
    for port in ("result_valid_o", "busy_o", "queue_full_o", "capture_valid_o",
                 "code_req_valid_o"):
        assert int(getattr(dut, port).value) == 0, f"{port} high after reset"
    await ClockCycles(dut.core_clk_i, 2 * POINTS + 20)
    assert not bench.results, "a record of the job in flight appeared after reset"

    # An access in the first cycle after reset, then a search of the snapshot held
    await bench.reset()
    bench.submit(Job(20, code), Job(21, code, bins=1, coh=1, noncoh=1, capture=True))
    await bench.wait_results(2, capture_cycles(Job(0, code, capture=True)) + 6 * POINTS)
    first, second = (record for _, record in bench.results)
    delay = bench.accepted[0][0] - bench.released
    assert delay <= 2, f"job accepted {delay} cycles after reset"
    assert first["status"] == 1 and first["snapshot_count"] == 0, "snapshot held across reset"
    assert second["status"] == 0, "capture after reset failed"
    await bench.finish()


@cocotb.test()
async def done_events(dut):
    """Every record raises one ACQ_DONE with its job, status and ring sequence, and the next job
    waits until that event is taken. A reset drops an event that waits."""
    bench = await new_bench(dut, 17)
    bench.result_ready_rate = 0.5
    bench.done.ready_rate = 0.3
    code = gold_code(0x3A6)

    # Searches and rejections at start, numbered across the sequence wrap
    first = Job(30, code, capture=True)
    jobs = [first, Job(31, code, band=1), Job(32, code, band=1), Job(33, code),
            Job(34, code, coh=2), Job(35, code, band=1)]
    bench.submit(*jobs)
    budget = capture_cycles(first) + frame_budget(first, True) + frame_budget(jobs[3], False)
    await bench.wait_results(len(jobs), budget)
    statuses = [record["status"] for _, record in bench.results]
    assert statuses == [0, 1, 1, 0, 1, 1], f"statuses {statuses}"
    await bench.finish()
    sequences = [event["word1"] >> 16 for _, event in bench.done.events]
    dut._log.info("ACQ_DONE sequences %s", [hex(s) for s in sequences])
    assert sequences == [0xFFFD, 0xFFFE, 0xFFFF, 0, 1, 2]

    # An ACQ_DONE that is not taken holds the next job in the queue
    bench.done.ready_rate = 0.0
    bench.result_ready_rate = 1.0
    bench.submit(Job(40, code, band=1), Job(41, code))
    await bench.wait_results(len(jobs) + 1, 2_000)
    requests = len(bench.requests)
    await ClockCycles(dut.core_clk_i, 3_000)
    await ReadOnly()
    assert len(bench.results) == len(jobs) + 1, "a record came out while ACQ_DONE waited"
    assert int(dut.ev_valid_o.value) == 1, "ACQ_DONE withdrawn"
    assert int(dut.busy_o.value) == 1, "busy_o low with a job queued"
    assert len(bench.requests) == requests, "the waiting job requested code chips"
    assert not [c for c, _ in bench.frames if c > bench.results[-1][0]], "a search started"
    await FallingEdge(dut.core_clk_i)
    bench.done.ready_rate = 1.0
    await bench.wait_results(len(jobs) + 2, frame_budget(jobs[3], False))
    await bench.finish()

    # A reset drops the ACQ_DONE that waits, and no event follows
    bench.done.ready_rate = 0.0
    bench.submit(Job(42, code, band=1))
    await RisingEdge(dut.ev_valid_o)
    await ClockCycles(dut.core_clk_i, 20)
    await bench.reset()
    await ReadOnly()
    assert int(dut.ev_valid_o.value) == 0, "ACQ_DONE survived the reset"
    bench.done.ready_rate = 1.0
    await ClockCycles(dut.core_clk_i, 200)
    assert not bench.done.events, "an event appeared after the reset"
    await bench.finish()


# Fixed-point search arithmetic around the transforms, written from the specification

def round_shift(value, amount):
    return value if amount <= 0 else (value + (1 << (amount - 1))) >> amount


def saturate(value, low, high):
    return max(low, min(high, value))


def split_word(word, width):
    """Real and imaginary parts of a packed complex word, real part in the upper half."""
    mask = (1 << width) - 1

    def signed(v):
        return v - (1 << width) if v >> (width - 1) else v
    return signed((word >> width) & mask), signed(word & mask)


def wipe_table():
    cos = [round(127 * math.cos(2 * math.pi * k / 64)) for k in range(64)]
    sin = [round(127 * math.sin(2 * math.pi * k / 64)) for k in range(64)]
    return cos, sin


def expected_segment_input(snapshot, segment, hz, width):
    cos, sin = wipe_table()
    rate = ((hz * RATE_FACTOR) >> 20) & M32
    points = []
    for n in range(POINTS):
        m = SEGMENT_SAMPLES * segment + (1023 * n) // 1024
        k = ((m * rate) & M32) >> 26
        byte = snapshot[m]
        i = (byte & 0xF) - 16 * ((byte >> 3) & 1)
        q = (byte >> 4) - 16 * (byte >> 7)
        points.append(((i * cos[k] + q * sin[k]) << (width - 12),
                       (q * cos[k] - i * sin[k]) << (width - 12)))
    return points


def expected_replica(chips, chips_per_ms, width):
    one = 1 << (width - 2)
    return [(-one if chips[n * chips_per_ms // POINTS] else one, 0) for n in range(POINTS)]


def expected_product(data, spectrum):
    """Product points of a segment and the number of its parts that were clipped."""
    top = (1 << (PRODUCT_PART_W - 1)) - 1
    out = []
    clipped = 0
    for (xr, xi), (cr, ci) in zip(data, spectrum):
        re = round_shift(xr * cr + xi * ci, PRODUCT_SHIFT)
        im = round_shift(xi * cr - xr * ci, PRODUCT_SHIFT)
        clipped += (re != saturate(re, -top - 1, top)) + (im != saturate(im, -top - 1, top))
        out.append((saturate(re, -top - 1, top), saturate(im, -top - 1, top)))
    return out, clipped


def breaks_bounds(points, exponent, bound):
    """A transform flags a frame whose parts or sum break the bounds given with it."""
    total = sum(abs(re) + abs(im) for re, im in points)
    low = min(min(re, im) for re, im in points)
    high = max(max(re, im) for re, im in points)
    return total >= BOUND_SUM << (12 + exponent) or low < -(1 << bound) or \
        high > (1 << bound) - 1


def expected_cells(segments, coh, noncoh, width):
    """Cell values of one bin from its inverse outputs, each (points, exponent)."""
    coh_top = (1 << (width + 3)) - 1
    coh_shift = math.ceil(math.log2(coh))
    values = [0] * POINTS
    for group in range(noncoh):
        sums = None
        for k in range(coh):
            points, x = segments[group * coh + k]
            if sums is None:
                sums, exponent = list(points), x
                continue
            t = max(exponent, x)
            sums = [(saturate(round_shift(gr, t - exponent) + round_shift(yr, t - x),
                              -coh_top - 1, coh_top),
                     saturate(round_shift(gi, t - exponent) + round_shift(yi, t - x),
                              -coh_top - 1, coh_top))
                    for (gr, gi), (yr, yi) in zip(sums, points)]
            exponent = t
        scale = 2 * (exponent + coh_shift) - RECORD_SHIFT
        for n, (gr, gi) in enumerate(sums):
            power = round_shift(gr, coh_shift) ** 2 + round_shift(gi, coh_shift) ** 2
            p = power << scale if scale >= 0 else round_shift(power, -scale)
            values[n] = min(values[n] + min(p, M32), M32)
    return values


def expected_candidates(cells, chips_per_ms):
    """Cells that no larger cell of their bin within the suppression reach beats, circularly."""
    near = [d for d in range(1, REACH_MAX + 1) if d * chips_per_ms < POINTS]
    found = []
    for b, row in enumerate(cells):
        for n, value in enumerate(row):
            if all(row[(n + d) % POINTS] <= value and row[(n - d) % POINTS] <= value
                   for d in near):
                found.append((value, b, n))
    return found


def expected_peaks(candidates):
    ranked = sorted(candidates, key=lambda c: (-c[0], c[1], c[2]))
    return [(v, n, b) for v, b, n in ranked[:3]]


class Probe:
    """Records the points entering and leaving both transforms."""

    def __init__(self, dut):
        self.dut = dut
        self.forward_in = []
        self.forward_out = []
        self.inverse_in = []
        self.inverse_out = []
        self.candidates = []
        self.running = True

    async def run(self):
        dut = self.dut
        while self.running:
            await RisingEdge(dut.core_clk_i)
            await ReadOnly()
            if int(dut.fft_in_valid.value):
                self.forward_in.append(int(dut.fft_in_data.value))
            if int(dut.fwd_valid.value):
                if int(dut.fwd_first.value):
                    self.forward_out.append(([], int(dut.fwd_exponent.value)))
                if self.forward_out:
                    self.forward_out[-1][0].append(int(dut.fwd_data.value))
            if int(dut.inv_in_valid.value):
                self.inverse_in.append(int(dut.inv_in_data.value))
            if int(dut.inv_valid.value):
                if int(dut.inv_first.value):
                    self.inverse_out.append(([], int(dut.inv_exponent.value)))
                if self.inverse_out:
                    self.inverse_out[-1][0].append(int(dut.inv_data.value))
            candidate = int(dut.u_peak.candidate_q.value)
            if candidate >> CANDIDATE_W:
                self.candidates.append((candidate >> 20 & M32, candidate >> 13 & 0x7F,
                                        candidate & 0x1FFF))


async def check_stages(dut, seed, job, signal=None):
    """Run one capture job from reset and recompute every stage around the transforms. signal
    makes the snapshot from the bench's random source and the code chips (noise when None)."""
    bench = await new_bench(dut, seed)
    width = len(dut.fft_in_data) // 2
    probe = Probe(dut)
    cocotb.start_soon(probe.run())
    if signal is not None:
        bench.next_snapshot = signal(bench.rng, job_chips(job))
    bench.submit(job)
    await bench.wait_results(1, capture_cycles(job) + frame_budget(job, True))
    probe.running = False
    record = bench.results[0][1]
    segments = job.bins * job.ms
    chips = code_chips(int(dut.code_req_o.value) & ((1 << CODE_W) - 1), job.chips_per_ms)
    dut._log.info("%d-bit words, %d forward and %d inverse frames recorded", width,
                  len(probe.forward_out), len(probe.inverse_out))

    def words(flat, frame):
        return [split_word(w, width) for w in flat[frame * POINTS:(frame + 1) * POINTS]]

    # Transform inputs: the replica, then every segment of every bin
    assert words(probe.forward_in, 0) == expected_replica(chips, job.chips_per_ms, width), \
        "replica points differ"
    for s in range(segments):
        hz = job.first_bin_hz + job.step_hz * (s // job.ms)
        want = expected_segment_input(bench.snapshot, s % job.ms, hz, width)
        got = words(probe.forward_in, s + 1)
        bad = [n for n in range(POINTS) if got[n] != want[n]]
        assert not bad, f"segment {s}: {len(bad)} wiped points differ, first at {bad[0]}"
    dut._log.info("replica and %d wiped segments match", segments)

    # Frame exponents follow the bounds that the search gives each kind of frame
    exponents = ([probe.forward_out[0][1]], [f[1] for f in probe.forward_out[1:segments + 1]],
                 [f[1] for f in probe.inverse_out[:segments]])
    dut._log.info("exponents: spectrum %s, segments %s, inverse %s", *(sorted(set(e))
                                                                       for e in exponents))
    assert exponents == ([SPECTRUM_EXPONENT], [SEGMENT_EXPONENT] * segments,
                         [INVERSE_EXPONENT] * segments), "frame exponents differ from the bounds"

    # Conjugate multiply of every segment with the spectrum
    spectrum = [split_word(w, width) for w in probe.forward_out[0][0]]
    spectrum_exponent = probe.forward_out[0][1]
    clipped = []
    for s in range(segments):
        data = [split_word(w, width) for w in probe.forward_out[s + 1][0]]
        want, parts = expected_product(data, spectrum)
        got = words(probe.inverse_in, s)
        bad = [n for n in range(POINTS) if got[n] != want[n]]
        assert not bad, f"segment {s}: {len(bad)} products differ, first at {bad[0]}"
        clipped.append(parts)
    dut._log.info("products of %d segments match, clipped parts per segment %s", segments,
                  clipped)

    # Frames in which a value saturated: a transform's bounds broken or a clipped product
    saturated = int(breaks_bounds(words(probe.forward_in, 0), SPECTRUM_EXPONENT, FORWARD_BOUND))
    for s in range(segments):
        forward = breaks_bounds(words(probe.forward_in, s + 1), SEGMENT_EXPONENT, FORWARD_BOUND)
        inverse = breaks_bounds(words(probe.inverse_in, s), INVERSE_EXPONENT, INVERSE_BOUND)
        saturated += int(forward or clipped[s] > 0 or inverse)
    dut._log.info("record word 13: %d saturated frames, expected %d", record["saturated_frames"],
                  saturated)
    assert record["saturated_frames"] == saturated, "saturated frames differ from the rule"

    # Accumulation, peaks and noise floor
    offset = PRODUCT_SHIFT - (width - 12) - (width - 2) - 13
    cells = []
    for b in range(job.bins):
        outputs = []
        for s in range(b * job.ms, (b + 1) * job.ms):
            x = probe.forward_out[s + 1][1] + spectrum_exponent + probe.inverse_out[s][1] + offset
            outputs.append(([split_word(w, width) for w in probe.inverse_out[s][0]], x))
        cells.append(expected_cells(outputs, job.coh, job.noncoh, width))
    candidates = expected_candidates(cells, job.chips_per_ms)
    wrapped = [c for c in candidates if c[2] < REACH_MAX or c[2] >= POINTS - REACH_MAX]
    dut._log.info("%d candidates, %d of them within the reach of the wrap", len(candidates),
                  len(wrapped))
    assert sorted(probe.candidates) == sorted(candidates), "the suppression kept other cells"
    peaks = expected_peaks(candidates)
    noise = sum(cells[-1]) >> 13
    got = [(record[f"peak{k}_value"], record[f"peak{k}_code_point"], record[f"peak{k}_bin"])
           for k in range(3)]
    dut._log.info("record peaks %s, noise %d; expected %s, noise %d", got, record["noise_floor"],
                  peaks, noise)
    assert got == peaks and record["noise_floor"] == noise
    await bench.finish()
    return clipped


@cocotb.test()
async def stage_arithmetic(dut):
    """Two chips a point, multiply and both sums follow the search arithmetic (coh 2, noncoh 2)."""
    await check_stages(dut, 18, Job(24, weil_code(5), chips_per_ms=10230, bins=1, coh=2, noncoh=2,
                                    capture=True, first_bin_hz=-2750, step_hz=3125))


@cocotb.test()
async def stage_arithmetic_256(dut):
    """At 256 chips per ms the suppression reaches 31 points on both sides. The code and an
    opposite copy 31 points later straddle the circular wrap."""
    code = dict(gold_code(0x2C4), length=256, a_short=256, b_short=256)
    job = Job(26, code, chips_per_ms=256, bins=2, coh=1, noncoh=1, capture=True,
              first_bin_hz=-750, step_hz=500)
    await check_stages(dut, 23, job,
                       lambda rng, chips: two_path_snapshot(rng, chips, 256, POINTS - 12, 31))


def full_scale_snapshot(chips, chips_per_ms, ms):
    """The code at full scale on I and Q, with no noise, repeated every millisecond."""
    snapshot = []
    for m in range(SEGMENT_SAMPLES):
        n = -(-m * 1024 // 1023)
        level = 7 - 14 * chips[n * chips_per_ms // POINTS]
        snapshot.append((level & 0xF) | (level & 0xF) << 4)
    return snapshot * ms


@cocotb.test()
async def stage_arithmetic_clipped(dut):
    """A full-scale alternating code and its own replica put the spectrum into a few lines, where
    the product clips. The bin at 0 Hz clips and the bin at 4 kHz, which moves the lines off the
    replica's, does not. Record word 13 counts the segments with a clipped part."""
    code = dict(gold_code(0x3F1), length=256, a_short=256, b_short=256)
    job = Job(27, code, chips_per_ms=256, bins=2, coh=1, noncoh=2, capture=True, first_bin_hz=0,
              step_hz=4000)
    fields = unpack(JOB_FIELDS, job.word())
    cfg = pack(CODE_FIELDS, {name: fields[name] for name, _ in CODE_FIELDS})
    CHIP_LISTS[cfg] = [k & 1 for k in range(4096)]
    clipped = await check_stages(dut, 25, job,
                                 lambda rng, chips: full_scale_snapshot(chips, 256, job.ms))
    assert clipped[0] > 0, "the full-scale segment at 0 Hz did not clip"
    assert 0 in clipped, "every segment clipped, so the count of one per frame is not shown"


@cocotb.test()
async def stage_arithmetic_single(dut):
    """Bins of one segment each follow each other, and the peak search wraps between them."""
    await check_stages(dut, 19, Job(25, gold_code(0x2C4), bins=3, coh=1, noncoh=1, capture=True,
                                    first_bin_hz=4000, step_hz=250))


# Front-end resets, invalid samples and the peak window

def check_empty_record(record, status):
    """A record with nothing searched names no snapshot and holds no peaks or counts."""
    for name in ("snapshot_count", "noise_floor", "invalid_samples", "saturated_frames"):
        assert record[name] == 0, f"job {record['job_id']}: {name} {record[name]}"
    for k in range(3):
        assert record[f"peak{k}_value"] == 0, f"job {record['job_id']}: peak {k} set"
    assert record["status"] == status, f"job {record['job_id']}: status {record['status']}"


@cocotb.test()
async def front_end_reset_in_capture(dut):
    """A front-end reset in mid-capture ends the job with status 2 and its ACQ_DONE and drops the
    held snapshot. The search of the held snapshot queued behind it is rejected at start, and the
    capturing job after that runs normally."""
    bench = await new_bench(dut, 20)
    bench.done.ready_rate = 0.6
    code = gold_code(0x3A6)

    # Hold a snapshot first, so that the reset has one to drop
    held = Job(50, code, capture=True)
    bench.submit(held)
    await bench.wait_results(1, capture_cycles(held) + frame_budget(held, True))
    await bench.finish()

    # The reset comes 3,000 samples into a two-millisecond capture
    bench.abort_plan.append(3000)
    bench.abort_delay = 7
    cut = Job(51, code, bins=2, coh=1, noncoh=2, capture=True)
    behind = Job(52, code)
    again = Job(53, code, bins=1, coh=1, noncoh=1, capture=True)
    search = Job(54, code, bins=2)
    bench.submit(cut, behind, again, search)
    budget = capture_cycles(cut) + capture_cycles(again) + frame_budget(again, False) + \
        frame_budget(search, False)
    await bench.wait_results(5, budget)
    await bench.finish()
    (held_end, _), (cut_end, cut_record), (_, behind_record), (_, again_record), \
        (_, search_record) = bench.results
    dut._log.info("capture ended at cycle %s, record of job 51 at cycle %d", bench.aborts,
                  cut_end)
    assert len(bench.aborts) == 1 and 0 < cut_end - bench.aborts[0] <= 20, \
        "the record of the ended job did not follow the reset"
    check_empty_record(cut_record, STATUS_FE_RESET)
    check_empty_record(behind_record, STATUS_REJECTED)
    assert not [c for c, _ in bench.frames if held_end < c <= cut_end], "the ended job searched"

    # The next capture and a search of it run as usual
    count, invalid = bench.capture_counts[-1], bench.invalid_counts[-1]
    for record in (again_record, search_record):
        dut._log.info("job %d: status %d, snapshot count %d, %d invalid samples, noise %d",
                      record["job_id"], record["status"], record["snapshot_count"],
                      record["invalid_samples"], record["noise_floor"])
        assert record["status"] == STATUS_DONE and record["noise_floor"] != 0, record
        assert record["snapshot_count"] == count and record["invalid_samples"] == invalid, record
    statuses = [event["word1"] >> 8 & 0xFF for _, event in bench.done.events]
    assert statuses == [0, 2, 1, 0, 0], f"ACQ_DONE statuses {statuses}"
    await ReadOnly()
    assert int(dut.busy_o.value) == 0, "busy_o high after the last record"


@cocotb.test()
async def front_end_held_in_reset(dut):
    """Capturing jobs that find the front end held in reset end one after another with status 2
    and their ACQ_DONE, and the unit goes idle instead of waiting for samples."""
    bench = await new_bench(dut, 21)
    code = gold_code(0x2C4)
    jobs = [Job(60 + k, code, capture=True, coh=k + 1) for k in range(3)] + [Job(63, code)]
    bench.abort_plan.extend([0, 0, 0])
    bench.abort_delay = 2
    bench.submit(*jobs)
    await bench.wait_results(len(jobs), 2_000)
    await bench.finish()
    for _, record in bench.results[:3]:
        check_empty_record(record, STATUS_FE_RESET)
    check_empty_record(bench.results[3][1], STATUS_REJECTED)
    statuses = [event["word1"] >> 8 & 0xFF for _, event in bench.done.events]
    dut._log.info("records at cycles %s, ACQ_DONE statuses %s",
                  [c for c, _ in bench.results], statuses)
    assert statuses == [2, 2, 2, 1], f"ACQ_DONE statuses {statuses}"
    assert not bench.requests and not bench.frames, "a job ended by the reset searched"
    await ReadOnly()
    assert int(dut.busy_o.value) == 0, "busy_o high with the front end in reset"


def snapshot_parts(snapshot):
    """I and Q of the bench's snapshot bytes, I in the low nibble."""
    snap = np.array(snapshot)
    return (snap & 0xF) - ((snap & 0x8) << 1), (snap >> 4) - ((snap & 0x80) >> 3)


def model_run(model, job):
    """The model's record of a job that searches the snapshot that the model holds."""
    fields = unpack(JOB_FIELDS, job.word())
    tag = pack(CODE_FIELDS, {name: fields[name] for name, _ in CODE_FIELDS})
    return model.run(job.job_id, job.band, job.coh, job.noncoh, job.first_bin_hz, job.step_hz,
                     job.bins, job_chips(job), job.chips_per_ms, code_tag=tag)


def model_hold(model, bench, job):
    """Give the model the snapshot that the bench delivered for a capture that completed."""
    snap_i, snap_q = snapshot_parts(bench.snapshot)
    model.snapshot = acq.Snapshot(job.band, bench.capture_counts[-1], job.ms, snap_i, snap_q,
                                  bench.invalid_counts[-1])


def record_differences(got, want):
    """Fields of a record from the unit that differ from the model's record."""
    expected = dict(job_id=want.job_id, status=want.status, bin_count=want.bins,
                    coh=want.coh - 1, noncoh=want.noncoh, snapshot_count=want.snapshot_count,
                    noise_floor=want.noise_floor, first_bin_hz=want.first_bin_hz & M32,
                    invalid_samples=want.invalid_samples, saturated_frames=want.saturated_frames)
    for k, (value, point, bin_index) in enumerate(want.peaks):
        expected.update({f"peak{k}_value": value, f"peak{k}_code_point": point,
                         f"peak{k}_bin": bin_index})
    return {name: (got[name], value) for name, value in expected.items() if got[name] != value}


@cocotb.test()
async def discontinuity_in_capture(dut):
    """A sample discontinuity in mid-capture, and another while a capture waits for its start,
    each end their job with status 3 and its ACQ_DONE and leave no snapshot held. The search of
    the held snapshot queued behind the first is rejected at start, and the capture after them
    and a search of it give the model's records."""
    bench = await new_bench(dut, 27)
    bench.done.ready_rate = 0.7
    model = acq.AcqEngine()
    code = gold_code(0x3A6)

    # Hold a snapshot first, so that the discontinuity has one to drop
    held = Job(90, code, bins=2, capture=True)
    bench.submit(held)
    await bench.wait_results(1, capture_cycles(held) + frame_budget(held, True))
    await bench.finish()
    model_hold(model, bench, held)
    want = [model_run(model, held)]

    # Cut one capture 2,500 samples in and the next before its first sample
    bench.abort_plan.extend([2500, 0])
    bench.abort_delay = 5
    bench.abort_discontinuity = True
    cut = Job(91, code, bins=2, coh=1, noncoh=2, capture=True, first_bin_hz=1500)
    behind = Job(92, code)
    waiting = Job(93, code, bins=3, coh=2, noncoh=1, capture=True)
    again = Job(94, code, bins=1, capture=True, first_bin_hz=-500)
    search = Job(95, code, bins=2, first_bin_hz=250, step_hz=250)
    bench.submit(cut, behind, waiting, again, search)
    budget = capture_cycles(cut) + capture_cycles(waiting) + capture_cycles(again) + \
        frame_budget(again, False) + frame_budget(search, False)
    await bench.wait_results(6, budget)
    await bench.finish()
    want.append(model.sample_discontinuity(91, cut.bins, cut.coh, cut.noncoh, cut.first_bin_hz))
    want.append(model_run(model, behind))
    want.append(model.sample_discontinuity(93, waiting.bins, waiting.coh, waiting.noncoh,
                                           waiting.first_bin_hz))
    model_hold(model, bench, again)
    want += [model_run(model, again), model_run(model, search)]

    # Every record as the model gives it, in order
    for (cycle, record), expected in zip(bench.results, want):
        differences = record_differences(record, expected)
        dut._log.info("job %d at cycle %d: status %d, noise %d, peak %d, %s", record["job_id"],
                      cycle, record["status"], record["noise_floor"], record["peak0_value"],
                      "as the model" if not differences else f"differs {differences}")
        assert not differences, f"job {record['job_id']}: (unit, model) {differences}"
    assert [w.status for w in want] == [STATUS_DONE, STATUS_DISCONTINUITY, STATUS_REJECTED,
                                        STATUS_DISCONTINUITY, STATUS_DONE, STATUS_DONE]

    # Each ended job's record follows its abort at once, and neither searched
    ends = [bench.results[k][0] for k in (1, 3)]
    dut._log.info("captures ended at cycles %s, their records at %s", bench.aborts, ends)
    assert len(bench.aborts) == 2 and all(0 < end - abort <= 20
                                          for end, abort in zip(ends, bench.aborts)), \
        "the record of an ended job did not follow its discontinuity"
    assert not [c for c, _ in bench.frames if bench.results[0][0] < c <= ends[1]], \
        "a job ended by the discontinuity searched"
    statuses = [event["word1"] >> 8 & 0xFF for _, event in bench.done.events]
    assert statuses == [0, 3, 1, 3, 0, 0], f"ACQ_DONE statuses {statuses}"
    await ReadOnly()
    assert int(dut.busy_o.value) == 0, "busy_o high after the last record"


def job_chips(job):
    """The first millisecond of chips that the testbench's code engine gives a job's code."""
    fields = unpack(JOB_FIELDS, job.word())
    return code_chips(pack(CODE_FIELDS, {name: fields[name] for name, _ in CODE_FIELDS}),
                      job.chips_per_ms)


def two_path_snapshot(rng, chips, chips_per_ms, first_point, spacing):
    """One millisecond of a code at first_point and an opposite copy spacing points later, with
    one LSB of noise. The two correlation peaks share a bin, and the cells between them dip."""
    snapshot = []
    for m in range(SEGMENT_SAMPLES):
        n = -(-m * 1024 // 1023)
        direct = 1 - 2 * chips[((n - first_point) % POINTS) * chips_per_ms // POINTS]
        delayed = 1 - 2 * chips[((n - first_point - spacing) % POINTS) * chips_per_ms // POINTS]
        i = 3 * direct - 3 * delayed + rng.choice((-1, 0, 1))
        q = rng.choice((-1, 0, 1))
        snapshot.append((i & 0xF) | (q & 0xF) << 4)
    return snapshot


def candidates_within(row, chips_per_ms, reach):
    near = [d for d in range(1, reach + 1) if d * chips_per_ms < POINTS]
    found = [(int(row[n]), n) for n in range(POINTS)
             if all(row[(n + d) % POINTS] <= row[n] and row[(n - d) % POINTS] <= row[n]
                    for d in near)]
    return sorted(found, key=lambda c: (-c[0], c[1]))


@cocotb.test()
async def peak_window_at_511(dut):
    """At 511 chips per ms a cell 16 points (less than one chip) from the peak is larger than the
    true second peak. The record must skip it, which a 15-point window would not."""
    bench = await new_bench(dut, 22)
    chips_per_ms = 511
    job = Job(70, gold_code(0x2C4), chips_per_ms=chips_per_ms, capture=True, first_bin_hz=0)
    chips = job_chips(job)
    bench.next_snapshot = two_path_snapshot(bench.rng, chips, chips_per_ms, 3000, 16)
    bench.submit(job)
    await bench.wait_results(1, capture_cycles(job) + frame_budget(job, True))
    await bench.finish()
    record = bench.results[0][1]
    requested = int(dut.code_req_o.value) & ((1 << CODE_W) - 1)
    assert code_chips(requested, chips_per_ms) == chips, "the job requested another code"

    # Expected record from the model, and the case checked on its cells
    snap = np.array(bench.snapshot)
    snap_i = (snap & 0xF) - ((snap & 0x8) << 1)
    snap_q = (snap >> 4) - ((snap & 0x80) >> 3)
    model = acq.search_exact(snap_i, snap_q, chips, chips_per_ms, 0, job.step_hz, 1)
    row = model.cells[0]
    wide = candidates_within(row, chips_per_ms, REACH_MAX)
    narrow = candidates_within(row, chips_per_ms, 15)
    top = wide[0][1]
    beside = [(v, n) for v, n in narrow[1:3] if min((n - top) % POINTS, (top - n) % POINTS) == 16]
    dut._log.info("peak %s, candidates of a 31-point window %s, of a 15-point window %s",
                  wide[0], wide[1:3], narrow[1:3])
    assert beside and beside[0][0] > wide[1][0], \
        "the snapshot does not put a cell one chip beside the peak above the second peak"
    got = [(record[f"peak{k}_value"], record[f"peak{k}_code_point"], record[f"peak{k}_bin"])
           for k in range(3)]
    dut._log.info("record peaks %s, model %s", got, model.peaks)
    assert got == [tuple(p) for p in model.peaks], "peaks differ from the model"
    assert record["noise_floor"] == model.noise_floor, "noise floor differs from the model"
    assert [(v, n) for v, n, _ in got[:3]] == wide[:3], "peaks differ from the window rule"
    assert all(min((n - top) % POINTS, (top - n) % POINTS) > 16 for _, n, _ in got[1:]), \
        "a cell within one chip of the peak was recorded"


@cocotb.test()
async def saturated_frames_counted(dut):
    """With both transforms' saturation flags forced high, the record counts the spectrum frame on
    a miss and every segment once, and no zero frame."""
    from cocotb.handle import Force, Release
    bench = await new_bench(dut, 24)
    code = gold_code(0x3A6)
    miss = Job(80, code, bins=2, coh=1, noncoh=2, capture=True)
    hit = Job(81, code, bins=3)
    dut.fwd_saturated.value = Force(1)
    dut.inv_saturated.value = Force(1)

    # Check that the flags hold against their drivers, since a simulator can refuse a force
    await ClockCycles(dut.core_clk_i, 2)
    forced = (int(dut.fwd_saturated.value), int(dut.inv_saturated.value))
    dut._log.info("forced saturation flags read %s", forced)
    assert forced == (1, 1), f"the saturation flags read {forced} after the force"
    bench.submit(miss, hit)
    await bench.wait_results(2, capture_cycles(miss) + frame_budget(miss, True) +
                             frame_budget(hit, False))
    dut.fwd_saturated.value = Release()
    dut.inv_saturated.value = Release()
    await bench.finish()
    counts = [record["saturated_frames"] for _, record in bench.results]
    want = [1 + miss.bins * miss.ms, hit.bins * hit.ms]
    dut._log.info("saturated frames %s, expected %s", counts, want)
    assert counts == want, f"saturated frames {counts}, expected {want}"
