# Acquisition engine against the fixed-point model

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

from azmodel import acq, codes, frontend  # noqa: E402
from done_events import DoneEvents  # noqa: E402
from env.fields import pack, unpack  # noqa: E402

CLOCK_PS = 1880
HALF_CHIPS = 32
ACQ_JOBS = 8
SEEDED = 12
FS = 40.92e6
M32 = 0xFFFF_FFFF

# Packed struct layouts of az_pkg, most significant field first
CODE_FIELDS = (("code_type", 2), ("boc", 2), ("sec_enable", 1), ("sec_slot", 2),
               ("a_stages", 5), ("b_stages", 5), ("b_enable", 1), ("length", 17),
               ("a_taps", 17), ("a_init", 17), ("b_taps", 17), ("b_init", 17), ("a_short", 17),
               ("b_short", 17))
JOB_FIELDS = (("number", 16), ("job_id", 8), ("band", 2), ("capture", 1), ("coh_m1", 4),
              ("noncoh", 8), ("first_bin_hz", 32), ("bin_step_hz", 16), ("bin_count", 7),
              ("chips_per_ms", 14), ("lo_rate", 32), ("start_count", 64)) + CODE_FIELDS
CAPTURE_FIELDS = (("band", 2), ("lo_rate", 32), ("start_count", 64), ("ms", 5))
CODE_W = sum(width for _, width in CODE_FIELDS)
PEAK_FIELDS = (("value", 32), ("code_point", 13), ("bin", 7))
RESULT_FIELDS = (("job_id", 8), ("status", 8), ("bin_count", 8), ("coh", 4), ("noncoh", 8),
                 ("snapshot_count", 64), ("noise_floor", 32)) + tuple(
    (f"peak{k}_{name}", width) for k in (2, 1, 0) for name, width in PEAK_FIELDS) + (
    ("first_bin_hz", 32), ("invalid_samples", 32), ("saturated_frames", 16))


def code_fields(code):
    fields = dict(code_type=code.code_type, boc=code.boc, sec_enable=int(code.sec_enable),
                  sec_slot=code.sec_slot, length=code.length)
    if code.code_type == codes.CODE_LFSR:
        fields.update(a_stages=code.a_stages, b_stages=code.b_stages, b_enable=int(code.b_enable),
                      a_taps=code.a_taps, a_init=code.a_init, b_taps=code.b_taps,
                      b_init=code.b_init, a_short=code.a_short, b_short=code.b_short)
    elif code.code_type == codes.CODE_WEIL:
        fields.update(a_taps=code.prime, a_init=code.shift, b_taps=code.insert_at,
                      b_init=code.insert, a_short=code.slot)
    else:
        fields.update(a_short=code.slot)
    return fields


def definition(code):
    return pack(CODE_FIELDS, code_fields(code))


def lo_rate_word(hz):
    return round(hz / FS * 2**32) & M32


class Job:
    """One acquisition job with its code chips and, for a capture, its snapshot."""

    def __init__(self, job_id, code, chips, chips_per_ms, first_bin_hz, step_hz, bins, coh=1,
                 noncoh=1, band=0, capture=True, lo_rate=0, start_count=0, snapshot=None,
                 snapshot_count=0, number=0):
        self.job_id = job_id
        self.code = code
        self.chips = np.asarray(chips, dtype=np.uint8)
        self.chips_per_ms = chips_per_ms
        self.first_bin_hz = first_bin_hz
        self.step_hz = step_hz
        self.bins = bins
        self.coh = coh
        self.noncoh = noncoh
        self.band = band
        self.capture = capture
        self.lo_rate = lo_rate
        self.start_count = start_count
        self.snapshot = snapshot
        self.snapshot_count = snapshot_count
        self.number = number
        self.captured = False

    @property
    def ms(self):
        return self.coh * self.noncoh

    def word(self):
        fields = dict(number=self.number, job_id=self.job_id, band=self.band,
                      capture=int(self.capture), coh_m1=self.coh - 1, noncoh=self.noncoh,
                      first_bin_hz=self.first_bin_hz, bin_step_hz=self.step_hz,
                      bin_count=self.bins, chips_per_ms=self.chips_per_ms, lo_rate=self.lo_rate,
                      start_count=self.start_count)
        fields.update(code_fields(self.code))
        return pack(JOB_FIELDS, fields)

    def cycle_budget(self):
        search = (self.bins * self.ms + 2) * acq.POINTS
        return (acq.SEGMENT_SAMPLES * self.ms if self.capture else 0) + search + 60_000


def expected_fields(record):
    fields = dict(job_id=record.job_id, status=record.status, bin_count=record.bins,
                  coh=record.coh - 1, noncoh=record.noncoh,
                  snapshot_count=record.snapshot_count, noise_floor=record.noise_floor,
                  first_bin_hz=record.first_bin_hz & M32,
                  invalid_samples=record.invalid_samples,
                  saturated_frames=record.saturated_frames)
    for k, (value, point, bin_index) in enumerate(record.peaks):
        fields.update({f"peak{k}_value": value, f"peak{k}_code_point": point,
                       f"peak{k}_bin": bin_index})
    return fields


class Bench:
    """Drives every port of az_acq from one falling-edge loop and checks the handshakes."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.wake = Event()
        self.model = acq.AcqEngine()
        self.jobs = deque()
        self.sent = deque()
        self.results = []
        self.errors = []
        self.code_ram = {}
        self.result_ready_rate = 0.5
        self.capture_delay = (2, 40)
        self.code_latency = (4, 300)
        self.snap_gap_rate = 0.0
        self.done = DoneEvents(dut, self.rng, first_seq=self.rng.getrandbits(16))
        self.reset_state()

    def reset_state(self):
        self.job_valid = False
        self.current_job = None
        self.pending_capture = None
        self.snap_queue = deque()
        self.snap_count = 0
        self.code_pos = 0
        self.code_cfg = None
        self.code_rsp = deque()
        self.held_result = None
        self.held_capture = None
        self.held_code_req = None
        self.busy_since_idle = 0
        self.outstanding = 0
        self.requests = 0
        self.restarts = 0
        self.written_pulse = False
        self.write_delay = None
        self.write_at = None

    async def start(self):
        dut = self.dut
        dut.core_clk_i.value = 0
        dut.core_rst_ni.value = 1
        self.drive_idle()
        await Timer(1, unit="ns")
        dut.core_rst_ni.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.core_clk_i, CLOCK_PS, unit="ps").start())
        await self.reset()
        cocotb.start_soon(self.run())

    def drive_idle(self):
        dut = self.dut
        dut.job_valid_i.value = 0
        dut.job_i.value = 0
        dut.capture_ready_i.value = 0
        dut.capture_abort_i.value = 0
        dut.capture_discontinuity_i.value = 0
        dut.snap_invalid_i.value = 0
        dut.snap_valid_i.value = 0
        dut.snap_sample_i.value = 0
        dut.snap_first_i.value = 0
        dut.snap_count_i.value = 0
        dut.code_req_ready_i.value = 0
        dut.code_rsp_valid_i.value = 0
        dut.code_rsp_i.value = 0
        dut.code_ram_writing_i.value = 0
        dut.result_ready_i.value = 0
        self.done.idle()

    async def reset(self, cycles=6):
        dut = self.dut
        await FallingEdge(dut.core_clk_i)
        dut.core_rst_ni.value = 0
        self.drive_idle()
        self.reset_state()
        self.sent.clear()
        self.model.reset()
        self.done.restart()
        await ClockCycles(dut.core_clk_i, cycles)
        await FallingEdge(dut.core_clk_i)
        dut.core_rst_ni.value = 1

    @property
    def cycle(self):
        return int(get_sim_time("ps")) // CLOCK_PS

    def error(self, message):
        if len(self.errors) < 20:
            cocotb.log.error("cycle %d: %s", self.cycle, message)
        self.errors.append(message)

    # Stimulus

    def submit(self, job):
        self.jobs.append(job)
        self.wake.set()

    def pulse_code_ram_written(self):
        self.written_pulse = True
        self.model.code_ram_written()
        self.wake.set()

    def chips_for(self, cfg_word):
        fields = unpack(CODE_FIELDS, cfg_word)
        if cfg_word not in self.code_ram:
            self.error(f"code request for an unknown definition {fields}")
            return np.zeros(1, dtype=np.uint8)
        return self.code_ram[cfg_word]

    def register_code(self, job):
        self.code_ram[definition(job.code)] = job.chips

    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.core_clk_i)
            if not int(dut.core_rst_ni.value):
                continue
            self.drive()
            await ReadOnly()
            self.observe()
            if not self.quiet():
                continue

            # Drive every valid and ready low for one cycle before sleeping
            await FallingEdge(dut.core_clk_i)
            self.drive()
            await ReadOnly()
            self.observe()
            if self.quiet():
                await self.sleep()

    def quiet(self):
        dut = self.dut
        return not (self.jobs or self.job_valid or self.snap_queue or self.code_rsp
                    or self.written_pulse or self.write_at is not None
                    or self.held_capture is not None
                    or self.held_code_req is not None or self.held_result is not None
                    or int(dut.capture_valid_o.value) or int(dut.code_req_valid_o.value)
                    or int(dut.result_valid_o.value) or self.done.waiting())

    # Skip the cycles in which no port can move, to keep the long searches fast
    async def sleep(self):
        dut = self.dut
        self.wake.clear()
        await First(RisingEdge(dut.capture_valid_o), RisingEdge(dut.code_req_valid_o),
                    RisingEdge(dut.result_valid_o), RisingEdge(dut.ev_valid_o),
                    RisingEdge(dut.core_rst_ni),
                    self.wake.wait(), ClockCycles(dut.core_clk_i, 4096))

    def drive(self):
        dut = self.dut
        rng = self.rng

        # Offer the next job and hold it until it is taken
        if not self.job_valid and self.jobs:
            self.current_job = self.jobs.popleft()
            dut.job_i.value = self.current_job.word()
            self.job_valid = True
        dut.job_valid_i.value = int(self.job_valid)

        # Take a capture request after a random delay
        ready = False
        if self.held_capture is not None:
            self.held_capture["wait"] -= 1
            ready = self.held_capture["wait"] <= 0
        dut.capture_ready_i.value = int(ready)

        # Deliver snapshot samples, at most one a cycle
        if self.snap_queue and rng.random() >= self.snap_gap_rate:
            first, count, i, q = self.snap_queue.popleft()
            dut.snap_valid_i.value = 1
            dut.snap_sample_i.value = ((q & 0xF) << 4) | (i & 0xF)
            dut.snap_first_i.value = int(first)
            dut.snap_count_i.value = count if first else rng.getrandbits(64)
        else:
            dut.snap_valid_i.value = 0
            dut.snap_first_i.value = 0

        # Accept code requests at random and answer them in order after a latency
        dut.code_req_ready_i.value = int(rng.random() < 0.7)
        if self.code_rsp and self.code_rsp[0][0] <= self.cycle:
            dut.code_rsp_valid_i.value = 1
            dut.code_rsp_i.value = self.code_rsp.popleft()[1]
        else:
            dut.code_rsp_valid_i.value = 0

        if self.write_at is not None and self.cycle >= self.write_at:
            self.dut._log.info("code RAM write %d cycles after the job was accepted",
                               self.cycle - self.write_at + self.write_delay)
            self.written_pulse = True
            self.write_at = None
        dut.code_ram_writing_i.value = int(self.written_pulse)
        self.written_pulse = False
        dut.result_ready_i.value = int(rng.random() < self.result_ready_rate)
        self.done.drive(self.cycle)

    def observe(self):
        dut = self.dut

        # Job handshake
        if self.job_valid and int(dut.job_ready_o.value):
            if int(dut.queue_full_o.value):
                self.error("job_ready_o with queue_full_o")
            self.sent.append(self.current_job)
            self.outstanding += 1
            self.job_valid = False
            if self.write_delay is not None:
                self.write_at = self.cycle + self.write_delay
            self.dut._log.info("job %d accepted at cycle %d", self.current_job.job_id, self.cycle)

        # Capture request
        if int(dut.capture_valid_o.value):
            word = int(dut.capture_o.value)
            if self.held_capture is None:
                self.held_capture = dict(word=word, wait=self.rng.randint(*self.capture_delay))
            elif self.held_capture["word"] != word:
                self.error("capture_o changed while capture_valid_o waited")
            if int(dut.capture_ready_i.value):
                self.start_capture(unpack(CAPTURE_FIELDS, word))
                self.held_capture = None
        elif self.held_capture is not None:
            self.error("capture_valid_o dropped before capture_ready_i")
            self.held_capture = None

        # Code requests
        if int(dut.code_req_valid_o.value):
            word = int(dut.code_req_o.value)
            if self.held_code_req is not None and self.held_code_req != word:
                self.error("code_req_o changed while code_req_valid_o waited")
            self.held_code_req = word
            if int(dut.code_req_ready_i.value):
                self.answer_code_request(word)
                self.held_code_req = None
        elif self.held_code_req is not None:
            self.error("code_req_valid_o dropped before code_req_ready_i")
            self.held_code_req = None

        # Result records
        if int(dut.result_valid_o.value):
            word = int(dut.result_o.value)
            if self.held_result is not None and self.held_result != word:
                self.error("result_o changed while result_valid_o waited")
            self.held_result = word
            if int(dut.result_ready_i.value):
                self.results.append((self.cycle, unpack(RESULT_FIELDS, word)))
                self.done.record_entered(self.cycle, self.results[-1][1])
                self.held_result = None
                self.outstanding -= 1
                self.dut._log.info("result of job %d at cycle %d",
                                   self.results[-1][1]["job_id"], self.cycle)
        elif self.held_result is not None:
            self.error("result_valid_o dropped before result_ready_i")
            self.held_result = None
        self.done.observe(self.cycle)

        # Busy while a job is queued or running
        busy = int(dut.busy_o.value)
        self.busy_since_idle = self.busy_since_idle + 1 if self.outstanding else 0
        if self.busy_since_idle > 2 and not busy:
            self.error("busy_o low with a job queued or running")

    def start_capture(self, fields):
        job = self.capture_job()
        if job is None:
            self.error(f"capture request {fields} with no capture job queued")
            return
        expect = dict(band=job.band, lo_rate=job.lo_rate, start_count=job.start_count, ms=job.ms)
        if fields != expect:
            self.error(f"capture request {fields}, expected {expect}")
        snap_i, snap_q = job.snapshot
        count = job.snapshot_count
        for m in range(acq.SEGMENT_SAMPLES * fields["ms"]):
            self.snap_queue.append((m == 0, count, int(snap_i[m]), int(snap_q[m])))

    def capture_job(self):
        for job in self.sent:
            if job.capture and not job.captured:
                job.captured = True
                return job
        return None

    def answer_code_request(self, word):
        restart = word >> CODE_W
        cfg = word & ((1 << CODE_W) - 1)
        self.restarts += int(restart)
        if restart or self.code_cfg != cfg:
            if not restart:
                self.error("a code request changed the definition without restart")
            self.code_cfg = cfg
            self.code_pos = 0
        chips = self.chips_for(cfg)
        window = chips[(self.code_pos + np.arange(HALF_CHIPS)) % len(chips)]
        self.code_pos += HALF_CHIPS
        value = int(sum(int(c) << j for j, c in enumerate(window)))
        ready_at = max(self.cycle + self.rng.randint(*self.code_latency),
                       self.code_rsp[-1][0] + 1 if self.code_rsp else 0)
        self.code_rsp.append((ready_at, value))
        self.requests += 1

    # Checks

    def expected(self, job):
        if job.capture:
            self.model.snapshot = acq.Snapshot(job.band, job.snapshot_count, job.ms,
                                               *job.snapshot)
        return self.model.run(job.job_id, job.band, job.coh, job.noncoh, job.first_bin_hz,
                              job.step_hz, job.bins, job.chips, job.chips_per_ms,
                              code_tag=definition(job.code),
                              in_code_ram=job.code.code_type != codes.CODE_LFSR)

    def cached(self, job):
        """True when the model holds the job's spectrum, so that the job must request no chips."""
        tag = (definition(job.code), job.chips_per_ms)
        return any(entry is not None and entry[0] == tag for entry in self.model.spectra)

    async def wait_results(self, count, budget):
        for _ in range(budget // 1000 + 1):
            if len(self.results) >= count:
                return
            await ClockCycles(self.dut.core_clk_i, 1000)
        raise AssertionError(f"{len(self.results)} of {count} results after {budget} cycles")

    def check_results(self, jobs, first=0):
        failures = 0
        for k, job in enumerate(jobs):
            cycle, got = self.results[first + k]
            record = self.expected(job)
            want = expected_fields(record)
            diff = {n: (got[n], want[n]) for n in want if got[n] != want[n]}
            status = "matches" if not diff else f"differs in {sorted(diff)}"
            self.dut._log.info("job %d (%d bins, coh %d, noncoh %d) %s the model: peak %s, "
                               "noise %d", job.job_id, job.bins, job.coh, job.noncoh, status,
                               record.peaks[0], record.noise_floor)
            for name, (g, w) in sorted(diff.items()):
                self.dut._log.error("  %s: got %d, expected %d", name, g, w)
            failures += bool(diff)
        return failures


# Stimulus from the model

def snapshot_of(rng, ms, signals, lo_hz=0.0, sigma=2.5):
    """Capture of ms milliseconds of noise and the given signals, mixed down from lo_hz."""
    n = 40_920 * ms
    t = np.arange(n)
    i = rng.normal(0, sigma, n)
    q = rng.normal(0, sigma, n)
    for chips, doppler, phase, cn0 in signals:
        position = phase + t * 1.023e6 * len(chips) / 1023 / FS
        sign = 1.0 - 2.0 * np.asarray(chips)[np.floor(position).astype(np.int64) % len(chips)]
        amplitude = np.sqrt(10 ** (cn0 / 10) * 2 * sigma**2 / FS)
        carrier = 2 * np.pi * (lo_hz + doppler) * t / FS + rng.uniform(0, 2 * np.pi)
        i += amplitude * sign * np.cos(carrier)
        q += amplitude * sign * np.sin(carrier)
    lo_rate = lo_rate_word(lo_hz)
    return acq.capture_exact(frontend.quantize(i), frontend.quantize(q), lo_rate, ms), lo_rate


def gold_code(rng, length=1023):
    stages = 10
    taps_a = codes.GPS_G1_TAPS
    taps_b = codes.GPS_G2_TAPS
    code = codes.gold(taps_a, taps_b, rng.randrange(1, 1 << stages), rng.randrange(1, 1 << stages),
                      len=length, stages_a=stages, stages_b=stages)
    return code, codes.code_chips(code)


def make_job(bench, rng, job_id, code, chips, chips_per_ms, first, step, bins, coh=1, noncoh=1,
             signals=(), capture=True, band=0, lo_hz=0.0, start_count=0):
    job = Job(job_id, code, chips, chips_per_ms, first, step, bins, coh, noncoh, band=band,
              capture=capture, start_count=start_count, number=job_id)
    if capture:
        nrng = np.random.default_rng(rng.getrandbits(32))
        job.snapshot, job.lo_rate = snapshot_of(nrng, job.ms, signals, lo_hz)
        job.snapshot_count = start_count if start_count else rng.randrange(1, 1 << 40)
    bench.register_code(job)
    return job


async def start_bench(dut, seed):
    bench = Bench(dut, seed)
    await bench.start()
    return bench


async def check_events(bench, budget=2_000):
    """Every record so far has its ACQ_DONE, with the record's job, status and ring sequence."""
    for _ in range(budget):
        if len(bench.done.events) >= len(bench.done.entries) and not bench.done.waiting():
            break
        await ClockCycles(bench.dut.core_clk_i, 1)
    bench.done.check()


async def run_jobs(bench, jobs, first=0):
    for job in jobs:
        bench.submit(job)
    await bench.wait_results(first + len(jobs), sum(j.cycle_budget() for j in jobs))
    failures = bench.check_results(jobs, first)
    assert not bench.errors, bench.errors[:5]
    assert failures == 0, f"{failures} of {len(jobs)} records differ from the model"
    await check_events(bench)


# Tests

@cocotb.test()
async def test_seeded_snapshots(dut):
    """Twelve seeded captures of Gold and C/A codes, one or two bins each, bit-exact."""
    bench = await start_bench(dut, 101)
    rng = random.Random(101)
    for seed in range(SEEDED):
        code, chips = (gold_code(rng) if seed % 2 else
                       (codes.gps_ca(rng.randint(1, 32)), None))
        chips = codes.code_chips(code) if chips is None else chips
        doppler = rng.choice((-4000, -1500, 0, 750, 3250))
        job = make_job(bench, rng, seed, code, chips, 1023, doppler - 250, 500, 1 + seed % 3 // 2,
                       signals=[(chips, doppler + rng.uniform(-100, 100), rng.uniform(0, 1023),
                                 rng.uniform(40, 52))],
                       lo_hz=rng.choice((0.0, 4.092e6, -1.5e6)))
        dut._log.info("snapshot %d of %d: Doppler %d Hz", seed + 1, SEEDED, doppler)
        await run_jobs(bench, [job], first=seed)


@cocotb.test()
async def test_ca_eight_samples_per_chip(dut):
    """A 1,023-chip code at 8 samples per chip peaks on its resampled code phase."""
    bench = await start_bench(dut, 102)
    rng = random.Random(102)
    code = codes.gps_ca(17)
    chips = codes.code_chips(code)
    phase = 400.5
    job = make_job(bench, rng, 21, code, chips, 1023, -500, 500, 3,
                   signals=[(chips, 0.0, phase, 50.0)])
    await run_jobs(bench, [job])
    point = bench.results[0][1]["peak0_code_point"]
    expected = (1023 - phase) * 8192 / 1023
    dut._log.info("peak at point %d, code phase %.1f gives %.1f", point, phase, expected)
    assert abs(point - expected) <= 1.5 and bench.results[0][1]["peak0_bin"] == 1


@cocotb.test()
async def test_coherent_pair_at_minus_9500(dut):
    """Two coherent milliseconds at -9,500 Hz join without a phase step."""
    bench = await start_bench(dut, 103)
    rng = random.Random(103)
    code = codes.gps_ca(4)
    chips = codes.code_chips(code)
    job = make_job(bench, rng, 31, code, chips, 1023, -10_000, 500, 3, coh=2,
                   signals=[(chips, -9500.0, 123.0, 44.0)])
    await run_jobs(bench, [job])
    assert bench.results[0][1]["peak0_bin"] == 1


@cocotb.test()
async def test_sixteen_milliseconds(dut):
    """coh 4 by noncoh 4 fills the 16 ms snapshot."""
    bench = await start_bench(dut, 104)
    rng = random.Random(104)
    code, chips = gold_code(rng)
    job = make_job(bench, rng, 41, code, chips, 1023, 1000, 500, 1, coh=4, noncoh=4,
                   signals=[(chips, 1000.0, 812.25, 36.0)])
    await run_jobs(bench, [job])


@cocotb.test()
async def test_peak_at_circular_wrap(dut):
    """A strong peak on the last points of the frame suppresses its neighbours across the wrap."""
    bench = await start_bench(dut, 105)
    rng = random.Random(105)
    code = codes.gps_ca(23)
    chips = codes.code_chips(code)
    job = make_job(bench, rng, 51, code, chips, 1023, 250, 250, 1,
                   signals=[(chips, 250.0, 0.1, 55.0)])
    await run_jobs(bench, [job])
    got = bench.results[0][1]
    points = [got[f"peak{k}_code_point"] for k in range(3)]
    dut._log.info("peak points %s", points)
    assert points[0] >= 8190 or points[0] <= 1


@cocotb.test()
async def test_two_signals_in_one_bin(dut):
    """Two delays of one code in the same bin give the first two peaks."""
    bench = await start_bench(dut, 106)
    rng = random.Random(106)
    code = codes.gps_ca(8)
    chips = codes.code_chips(code)
    job = make_job(bench, rng, 61, code, chips, 1023, -250, 500, 1,
                   signals=[(chips, -200.0, 100.0, 50.0), (chips, -250.0, 600.0, 48.0)])
    await run_jobs(bench, [job])
    got = bench.results[0][1]
    assert got["peak0_bin"] == got["peak1_bin"] == 0


@cocotb.test()
async def test_held_snapshot(dut):
    """Searches of the held snapshot, and searches that it cannot serve."""
    bench = await start_bench(dut, 107)
    rng = random.Random(107)
    code = codes.gps_ca(12)
    chips = codes.code_chips(code)
    first = make_job(bench, rng, 71, code, chips, 1023, 0, 500, 1, coh=2, band=1,
                     signals=[(chips, 1500.0, 900.0, 46.0)], start_count=77_777)
    held = make_job(bench, rng, 72, code, chips, 1023, 1000, 500, 2, coh=1, noncoh=2, band=1,
                    capture=False)
    other_band = make_job(bench, rng, 73, code, chips, 1023, 0, 500, 1, band=0, capture=False)
    too_long = make_job(bench, rng, 74, code, chips, 1023, 0, 500, 1, coh=3, band=1,
                        capture=False)
    await run_jobs(bench, [first])
    requests = bench.requests
    await run_jobs(bench, [held, other_band, too_long], first=1)
    statuses = [r[1]["status"] for r in bench.results]
    dut._log.info("statuses %s, %d code requests for the first job, %d later", statuses,
                  requests, bench.requests - requests)
    assert statuses == [0, 0, 1, 1]
    assert bench.results[3][1]["snapshot_count"] == 77_777
    assert requests > 0 and bench.requests == requests, "a cached spectrum fetched chips again"


@cocotb.test()
async def test_rejected_at_start(dut):
    """After reset no snapshot is held, so a search without capture is rejected at start."""
    bench = await start_bench(dut, 108)
    rng = random.Random(108)
    code, chips = gold_code(rng)
    job = make_job(bench, rng, 81, code, chips, 1023, 0, 500, 4, capture=False)
    await run_jobs(bench, [job])
    assert bench.results[0][1]["status"] == 1


@cocotb.test()
async def test_full_queue(dut):
    """A capture and nine more jobs sent at once: eight wait besides the one that runs, and the
    ninth waits for room. Seven of them ask for the other band, so they end at once."""
    bench = await start_bench(dut, 109)
    rng = random.Random(109)
    code = codes.gps_ca(2)
    chips = codes.code_chips(code)
    jobs = [make_job(bench, rng, 90, code, chips, 1023, 0, 500, 1,
                     signals=[(chips, 0.0, 10.0, 47.0)])]
    jobs += [make_job(bench, rng, 91 + k, code, chips, 1023, -1000 + 250 * k, 250, 1,
                      band=int(k >= 2), capture=False) for k in range(ACQ_JOBS + 1)]
    for job in jobs:
        bench.submit(job)
    full_seen = 0
    accepted_at_full = None
    for _ in range(4000):
        await FallingEdge(dut.core_clk_i)
        if int(dut.queue_full_o.value):
            full_seen += 1
            if accepted_at_full is None:
                accepted_at_full = len(bench.sent)
    dut._log.info("queue_full_o after %s accepted jobs, high for %d cycles", accepted_at_full,
                  full_seen)
    assert accepted_at_full == ACQ_JOBS + 1
    await bench.wait_results(len(jobs), sum(j.cycle_budget() for j in jobs))
    assert bench.check_results(jobs) == 0
    assert not bench.errors, bench.errors[:5]
    await check_events(bench)
    await ClockCycles(dut.core_clk_i, 8)
    assert not int(dut.busy_o.value) and not int(dut.queue_full_o.value)


@cocotb.test()
async def test_reset_in_mid_job(dut):
    """A core reset in mid-search drops the job, the queue and the held snapshot."""
    bench = await start_bench(dut, 110)
    rng = random.Random(110)
    code = codes.gps_ca(30)
    chips = codes.code_chips(code)
    running = make_job(bench, rng, 101, code, chips, 1023, 0, 500, 4,
                       signals=[(chips, 0.0, 10.0, 47.0)])
    queued = make_job(bench, rng, 102, code, chips, 1023, 0, 500, 1, capture=False)
    bench.submit(running)
    bench.submit(queued)
    await ClockCycles(dut.core_clk_i, acq.SEGMENT_SAMPLES + 3 * acq.POINTS)
    assert not bench.results, "a result came out before the reset"
    await bench.reset()
    await ClockCycles(dut.core_clk_i, 2)
    assert not int(dut.busy_o.value) and not int(dut.queue_full_o.value)
    await ClockCycles(dut.core_clk_i, 3 * acq.POINTS)
    assert not bench.results, "a record of a job from before the reset came out"
    after = make_job(bench, rng, 103, code, chips, 1023, 0, 500, 1, capture=False)
    await run_jobs(bench, [after])
    assert bench.results[0][1]["status"] == 1


@cocotb.test()
async def test_code_ram_write_invalidates_spectrum(dut):
    """A memory code's spectrum is reused until the code RAM is written. The reloaded code is then
    fetched again, and a write at the start of that spectrum pass drops the spectrum it builds"""
    bench = await start_bench(dut, 111)
    rng = random.Random(111)
    old = codes.code_chips(codes.gps_ca(5))
    new = codes.code_chips(codes.gps_ca(6))
    memory = codes.mem(9, 1023)
    signals = [(old, 0.0, 200.0, 48.0), (new, 0.0, 700.0, 48.0)]

    async def search(job_id, chips, hit, capture=False):
        job = make_job(bench, rng, job_id, memory, chips, 1023, 0, 500, 1,
                       signals=signals if capture else (), capture=capture)
        assert bench.cached(job) == hit, f"job {job_id}: the model's cache disagrees with the plan"
        requests, restarts = bench.requests, bench.restarts
        await run_jobs(bench, [job], first=len(bench.results))
        fetched = bench.requests - requests
        dut._log.info("job %d: %s expected, %d code requests, %d restarts", job_id,
                      "hit" if hit else "miss", fetched, bench.restarts - restarts)
        if hit:
            assert fetched == 0, f"job {job_id}: a cached spectrum fetched chips again"
        else:
            assert bench.restarts - restarts == 1 and fetched > 0, \
                f"job {job_id}: the spectrum pass did not fetch the code once"

    # Cache the spectrum and reuse it
    await search(111, old, hit=False, capture=True)
    await search(112, old, hit=True)

    # Reload the slot between jobs, and write again while the next job's spectrum is being built,
    # three cycles after the job is accepted and one before its first code request
    bench.code_ram[definition(memory)] = new
    bench.pulse_code_ram_written()
    await ClockCycles(dut.core_clk_i, 20)
    bench.write_delay = 3
    await search(113, new, hit=False)
    bench.write_delay = None
    bench.model.code_ram_written()
    await search(114, new, hit=False)
