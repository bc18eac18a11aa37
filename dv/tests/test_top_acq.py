# Top-level acquisition sessions against the fixed-point model

import numpy as np
import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge
from cocotbext.axi import AxiResp

from env import regs
from env.env import AzTest
from azmodel import acq, codes, commands, frontend, records
from test_top_codes import CODE_BASE, DONE, PRIME, TAKEN, CodesTest, rate

FS = 40.92e6
INPUT_PER_MS = 40_920
ACQ_CHANNEL = 104
CAPTURE_LEAD = 1200
CUT_SAMPLES = 1000
RESET_TIMEOUT = 40_000
# Stop the front-end clock well past the slot of the first missing sample, at most 56 core
# cycles after the last edge (FE_TO_SLOT and one slot), so that the FIFO is empty at its start
PAUSE_PERIODS = 8
M32 = 0xFFFF_FFFF
RECORD_FIELDS = ("ring_seq", "job_id", "status", "bins", "coh", "noncoh", "snapshot_count",
                 "noise_floor", "peaks", "first_bin_hz", "invalid_samples", "saturated_frames")


def lo_rate_word(hz):
    return round(hz / FS * 2**32) & M32


def lo_hz(rate):
    rate &= M32
    return (rate - (1 << 32) if rate >> 31 else rate) * FS / 2**32


def band_signal(rng, n, chips, chip_rate, doppler_hz, phase_chips, cn0_dbhz):
    return frontend.signal(rng, n, chips, fs=FS, chip_rate=chip_rate, doppler_hz=doppler_hz,
                           code_phase_chips=phase_chips, cn0_dbhz=cn0_dbhz)


def band_mix(rng, n, signals, sigma=2.5):
    """Noise and several codes on one band, each given as (chips, chip rate, Doppler, code phase,
    C/N0)."""
    t = np.arange(n, dtype=np.float64)
    i = rng.normal(0, sigma, n)
    q = rng.normal(0, sigma, n)
    for chips, chip_rate, doppler_hz, phase_chips, cn0_dbhz in signals:
        chips = np.asarray(chips, dtype=np.uint8)
        chip = np.floor(phase_chips + t * chip_rate / FS).astype(np.int64)
        sign = 1.0 - 2.0 * chips[chip % len(chips)]
        amplitude = np.sqrt(10 ** (cn0_dbhz / 10) * 2 * sigma**2 / FS)
        carrier = 2 * np.pi * doppler_hz * t / FS
        i += amplitude * sign * np.cos(carrier)
        q += amplitude * sign * np.sin(carrier)
    return frontend.quantize(i), frontend.quantize(q)


def mseq(stages, exponents):
    return codes.lfsr(stages, codes.taps_from_exponents(stages, exponents), (1 << stages) - 1)


# A code that only band 2 carries, one period a millisecond at a Doppler of whole kHz, so that a
# player of whole milliseconds repeats it without a seam
BAND2_CODE = mseq(10, [3])
BAND2_CHIPS = codes.code_chips(BAND2_CODE)
BAND2_DOPPLER = -1000.0
BAND2_SIGNAL = (BAND2_CHIPS, 1.023e6, BAND2_DOPPLER, 412.5, 50.0)
BAND2_STEP = 500
BAND2_BINS = 3

# A search finds a code when its strongest cell lies in the code's bin, 30 times the noise floor
# (about 9 on noise alone and 80 on the band-2 code, in 1 ms at 50 dB-Hz)
DETECTION_RATIO = 30


def band_two_first_bin(lo_rate=0):
    """First of three bins with the band-2 code in the middle one, after a capture's LO."""
    return round(BAND2_DOPPLER - lo_hz(lo_rate)) - BAND2_STEP


def detected(record, bin_index=1):
    """Whether the strongest cell stands out, in the given bin or, with None, in any."""
    peak, _, found_bin = record.peaks[0]
    return bin_index in (None, found_bin) and peak >= DETECTION_RATIO * record.noise_floor


class AcqTopTest(AzTest):
    """Searches through the command port, checked field by field against the model.

    A record that differs from the model is reported at once and fails the test at its end, so
    that the cases behind it still run."""

    rings_log2 = (10, 8, 4, 8)
    drain_dumps = False

    async def run_phase(self):
        self.raise_objection()
        self.progress("seed %d", self.seed)
        self.model = acq.AcqEngine()
        self.differences = []
        self.done = []
        self.done_after = []
        await self.body()
        for ring in self.rings:
            ring.check()
        assert not self.differences, " | ".join(self.differences)
        self.drop_objection()

    def player_words(self, band0, band1, periods=3, band2=None):
        rng = np.random.default_rng(self.seed)
        n = INPUT_PER_MS * periods
        i0, q0 = band_signal(rng, n, *band0)
        i1, q1 = band_signal(rng, n, *band1) if band1 else frontend.noise(rng, n)
        i2, q2 = band_signal(rng, n, *band2) if band2 else frontend.noise(rng, n)
        return frontend.sample_words(i0, q0, i1, q1, None, i2, q2)

    # Commands

    async def next_number(self):
        return (await self.axil.read(regs.CMD_STATUS)) >> 16

    async def command_outcome(self, command):
        """Push one command and return its rejection cause, or 0 once it was taken."""
        number = await self.next_number()
        await self.command(command)
        await self.axil.wait_dispatcher_idle()
        await self.events.drain()
        for record in self.events.records:
            if record.event_type == records.EV_CMD_REJECTED and record.fields()["number"] == number:
                return record.fields()["cause"]
        return 0

    async def acq(self, band, code, chips_per_ms, first, step, bins, coh=1, noncoh=1, job_id=0,
                  capture=True, lo_rate=0, capture_count=0, stage=True):
        if stage:
            cause = await self.command_outcome(commands.chan_code(ACQ_CHANNEL, code))
            assert cause == 0, f"CHAN_CODE of pseudo-channel 104 rejected with cause {cause}"
        cause = await self.command_outcome(commands.acq(band, coh, noncoh, first, step, bins,
                                                        chips_per_ms, job_id=job_id,
                                                        capture=capture, lo_rate=lo_rate,
                                                        capture_count=capture_count))
        assert cause == 0, f"ACQ rejected with cause {cause}"
        self.progress("ACQ job %d queued: band %d, %d bins from %d Hz, coh %d, noncoh %d%s",
                      job_id, band, bins, first, coh, noncoh,
                      f", capture at sample {capture_count}" if capture else "")

    async def acq_status(self):
        return (await self.axil.read(regs.STATUS)) >> 12 & 1

    async def wait_acq_record(self, job_id, timeout_cycles, poll=2048):
        ring = self.rings[regs.RING_ACQ]
        for k in range(timeout_cycles // poll + 1):
            await ring.poll_once()
            if self.drain_dumps and k % 16 == 0:
                await self.dumps.poll_once()
            for record in ring.records:
                if record.job_id == job_id:
                    return record, int(self.dut.core_cycles.value)
            await ClockCycles(self.dut.core_clk, poll)
        raise AssertionError(f"no acquisition record of job {job_id} after {timeout_cycles} cycles")

    async def assert_running(self, job_id):
        ring = self.rings[regs.RING_ACQ]
        await ring.poll_once()
        assert all(r.job_id != job_id for r in ring.records), f"job {job_id} ended too early"

    def capture_cycles(self, ms):
        return INPUT_PER_MS * ms * regs.FE_RATIO

    # Model

    def model_capture(self, band, start, ms, lo_rate):
        """Capture the model's snapshot from the samples the block numbered from start, and
        return the number of invalid ones."""
        n = INPUT_PER_MS * ms
        i, q = self.harness.samples(start, n, band)
        valid = frontend.word_valid(self.harness.words(start, n))
        self.model.capture(band, start, i, q, lo_rate, ms, valid=valid)
        return int(n - valid.sum())

    def model_record(self, band, start, ms, lo_rate, chips, chips_per_ms, first, step, bins, coh,
                     noncoh, job_id, ring_seq, capture=True):
        if capture:
            self.model_capture(band, start, ms, lo_rate)
        return self.model.run(job_id, band, coh, noncoh, first, step, bins, chips, chips_per_ms,
                              ring_seq)

    def compare(self, got, want):
        diff = [f"{f}: got {getattr(got, f)}, expected {getattr(want, f)}" for f in RECORD_FIELDS
                if getattr(got, f) != getattr(want, f)]
        self.progress("job %d: status %d, peak %s, noise floor %d, invalid %d, saturated %d, %s",
                      got.job_id, got.status, got.peaks[0], got.noise_floor, got.invalid_samples,
                      got.saturated_frames,
                      "as the model" if not diff else "DIFFERS from the model")
        if diff:
            self.logger.error("job %d: %s", got.job_id, "; ".join(diff))
            self.differences.append(f"job {got.job_id}: " + "; ".join(diff))

    def band_two_probe(self, first_count, ms, lo_rate, first_bin_hz, band=2):
        """The model's search for the band-2 code in one band's samples of a capture window,
        which the block does not capture."""
        n = INPUT_PER_MS * ms
        probe = acq.AcqEngine()
        probe.capture(band, first_count, *self.harness.samples(first_count, n, band), lo_rate, ms,
                      valid=frontend.word_valid(self.harness.words(first_count, n)))
        return probe.run(0, band, 1, 1, first_bin_hz, BAND2_STEP, BAND2_BINS, BAND2_CHIPS, 1023)

    async def band_two_code_absent(self, band, job_id, lo_rate=0):
        """Search the held snapshot of band 0 or 1 for the code that only band 2 carries, in the
        bins where a capture of band 2 through the same LO finds it. The record must equal the
        model's and find nothing, while the model finds the code in band 2's samples of the
        same window."""
        snapshot = self.model.snapshot
        assert snapshot is not None and snapshot.band == band, "no snapshot of the band held"
        first = band_two_first_bin(lo_rate)
        earliest = await self.sample_count()
        await self.acq(band, BAND2_CODE, 1023, first, BAND2_STEP, BAND2_BINS, job_id=job_id,
                       capture=False)
        got, _ = await self.wait_acq_record(job_id, (BAND2_BINS + 2) * acq.POINTS + 100_000,
                                            poll=1024)
        want = self.model.run(job_id, band, 1, 1, first, BAND2_STEP, BAND2_BINS, BAND2_CHIPS, 1023,
                              len(self.done))
        self.check_record(got, want, earliest)
        probe = self.band_two_probe(snapshot.first_count, snapshot.ms, lo_rate, first)
        self.progress("band-2 code in band %d's snapshot: peak %s over noise floor %d; in band 2's "
                      "samples of the window: peak %s over %d", band, want.peaks[0],
                      want.noise_floor, probe.peaks[0], probe.noise_floor)
        assert detected(probe), f"the model does not find the band-2 code in band 2: {probe}"
        assert not detected(want, None), \
            f"the model finds the band-2 code in band {band}: {want}"

    def check_record(self, got, want, earliest=0):
        """Compare a record and keep the model's for the ACQ_DONE check, whose event must come
        no earlier than sample earliest."""
        self.compare(got, want)
        self.done.append(want)
        self.done_after.append(earliest)

    async def check_acq_done(self, expected, earliest=0):
        """Exactly one ACQ_DONE event per acquisition record, with the record's own fields.

        expected lists the model's records in ring order. Each event must be raised no earlier
        than earliest (one count, or one for each record) and no later than the sample count at
        which the events ring is read."""
        await self.events.drain()
        now = await self.sample_count()
        seen = [r for r in self.events.records if r.event_type == records.EV_ACQ_DONE]
        want = [record.done_event() for record in expected]
        got = [(r.word1, r.fields()) for r in seen]
        self.progress("ACQ_DONE events: %s", [f for _, f in got])
        assert [w for w, _ in got] == [e.word1 for e in want], \
            f"ACQ_DONE events {[f for _, f in got]}, model {[e.fields() for e in want]}"
        bounds = earliest if isinstance(earliest, list) else [earliest] * len(seen)
        for event, low in zip(seen, bounds):
            assert low <= event.sample_count <= now, \
                f"ACQ_DONE raised at sample {event.sample_count}, outside {low} to {now}"

    async def check_done(self):
        await self.check_acq_done(self.done, self.done_after)

    # Front-end reset

    async def hold_fe_reset(self):
        """Assert the front-end reset and stop the player; returns the frozen sample count."""
        await self.axil.read(regs.SAMPLE_GAP_COUNT)
        await FallingEdge(self.dut.fe_clk)
        self.dut.fe_rst_n.value = 0
        await ClockCycles(self.dut.core_clk, 8)
        self.dut.player_enable.value = 0
        return await self.sample_count()

    async def release_fe_reset(self, frozen):
        await FallingEdge(self.dut.fe_clk)
        self.dut.fe_rst_n.value = 1
        await self.calibrate(base=frozen + 1)

    async def queue_capture_and_search(self, band, code, chips_per_ms, job_id, lo_rate=0):
        """Queue a 3-bin capture job and a 1-bin search of the held snapshot behind it, and wait
        until the capture has taken CUT_SAMPLES samples; returns the capture's start count."""
        start = await self.sample_count() + CAPTURE_LEAD
        await self.acq(band, code, chips_per_ms, 0, 500, 3, job_id=job_id, lo_rate=lo_rate,
                       capture_count=start)
        await self.acq(band, code, chips_per_ms, 500, 500, 1, job_id=job_id + 1, capture=False,
                       stage=False)
        await self.wait_count(start + CUT_SAMPLES)
        await self.assert_running(job_id)
        return start

    async def front_end_reset_in_capture(self, band, code, chips_per_ms, job_id, lo_rate=0):
        """A front-end reset in a capture with a search queued behind it. While the reset lasts,
        the capture ends with status 2 and the search, which finds no snapshot held, with
        status 1."""
        chips = codes.code_chips(code)
        start = await self.queue_capture_and_search(band, code, chips_per_ms, job_id, lo_rate)
        frozen = await self.hold_fe_reset()
        self.progress("front end in reset at sample %d, %d samples into the capture of job %d",
                      frozen, frozen - start, job_id)
        cut, _ = await self.wait_acq_record(job_id, RESET_TIMEOUT, poll=256)
        behind, _ = await self.wait_acq_record(job_id + 1, RESET_TIMEOUT, poll=256)
        busy = await self.acq_status()
        await self.release_fe_reset(frozen)
        running = start + CUT_SAMPLES
        self.check_record(cut, self.model.front_end_reset(job_id, 3, 1, 1, 0,
                                                          ring_seq=len(self.done)), running)
        self.check_record(behind, self.model.run(job_id + 1, band, 1, 1, 500, 500, 1, chips,
                                                 chips_per_ms, len(self.done)), running)
        assert busy == 0, "STATUS[12] still set with the queue empty in front-end reset"

    # Sample discontinuity

    async def pause_front_end_clock(self, periods):
        """Stop the player, then the front-end clock for periods front-end periods, and restart
        the clock at its phase with the numbering recalibrated. Returns the count that the last
        sample before the gap must have and the count read in the gap."""
        h = self.harness
        await FallingEdge(self.dut.fe_clk)
        self.dut.player_enable.value = 0
        await ClockCycles(self.dut.fe_clk, 1)
        await FallingEdge(self.dut.fe_clk)
        h.stop_fe_clock()
        edges = int(self.dut.fe_edges.value)
        last = edges - h.sample_zero_edge
        await ClockCycles(self.dut.core_clk, periods * regs.FE_RATIO)

        # Clear the gap counter in the gap, as the recalibration needs
        await self.axil.read(regs.SAMPLE_GAP_COUNT)
        frozen = await self.sample_count()
        assert int(self.dut.fe_edges.value) == edges, "the front-end clock did not stop"
        await h.start_fe_clock(h.phase_ps)
        await self.calibrate(base=frozen + 1)
        return last, frozen

    async def discontinuity_cuts_capture(self, band, code, chips_per_ms, job_id, lead, taken,
                                         queue_behind):
        """A sample discontinuity (the FIFO empty at a slot) in a 3-bin capture named lead
        samples ahead, once the capture has taken `taken` samples, or while it still waits for its
        start count when `taken` is 0. queue_behind(start) queues the job behind it. The capture
        ends with status 3, with one event and the error counters. Returns the start count and
        the count read in the gap."""
        await self.axil.read(regs.DISCONTINUITY_COUNT)
        await self.axil.write_ok(regs.ERR_STATUS, 1 << regs.ERR_DISCONTINUITY)
        await self.events.drain()
        seen = len(self.events.records)
        start = await self.sample_count() + lead
        await self.acq(band, code, chips_per_ms, 0, 500, 3, job_id=job_id, capture_count=start,
                       stage=False)
        await queue_behind(start)
        if taken:
            await self.wait_count(start + taken)
        else:
            await self.wait_samples(16)
        await self.assert_running(job_id)

        # Stop the front-end clock and compare the cut record with the model
        last, frozen = await self.pause_front_end_clock(PAUSE_PERIODS)
        self.progress("front-end clock stopped for %d periods at sample %d, job %d captures from "
                      "sample %d", PAUSE_PERIODS, frozen, job_id, start)
        assert frozen == last, f"sample count {frozen} in the gap, last sample pushed {last}"
        if taken:
            assert frozen >= start + taken, f"gap at sample {frozen}, before the capture's sample {taken}"
        else:
            assert frozen < start, f"gap at sample {frozen}, after the start count {start}"
        cut, _ = await self.wait_acq_record(job_id, RESET_TIMEOUT, poll=256)
        want_cut = self.model.sample_discontinuity(job_id, 3, 1, 1, 0, ring_seq=len(self.done))
        self.check_record(cut, want_cut, frozen)
        assert want_cut.status == 3, "the model does not cut the capture"

        # Check the event, the cut job's ACQ_DONE and the error counters
        await self.events.drain()
        new = self.events.records[seen:]
        cuts = [(r.word1, r.sample_count) for r in new
                if r.event_type == records.EV_SAMPLE_DISCONTINUITY]
        self.progress("SAMPLE_DISCONTINUITY events (word 1, count): %s", cuts)
        assert cuts == [(0x2, last)], \
            f"SAMPLE_DISCONTINUITY events {cuts}, expected one (0x2, {last})"
        done = [r.word1 for r in new if r.event_type == records.EV_ACQ_DONE]
        assert done[:1] == [want_cut.done_event().word1], \
            f"ACQ_DONE word 1 {[hex(w) for w in done]}, first expected " \
            f"0x{want_cut.done_event().word1:x}"
        count = await self.axil.read(regs.DISCONTINUITY_COUNT)
        err = await self.axil.read(regs.ERR_STATUS)
        assert count == 1, f"DISCONTINUITY_COUNT {count} after one discontinuity"
        assert err >> regs.ERR_DISCONTINUITY & 1, f"ERR_STATUS 0x{err:x} misses the discontinuity"
        await self.axil.write_ok(regs.ERR_STATUS, 1 << regs.ERR_DISCONTINUITY)
        return start, frozen

    async def front_end_reset_after_capture(self, job_id, start, ms):
        """A front-end reset once the capture of a running job has taken its last sample."""
        await self.wait_count(start + INPUT_PER_MS * ms + 500)
        await self.assert_running(job_id)
        late = await self.hold_fe_reset()
        await ClockCycles(self.dut.core_clk, 200)
        await self.release_fe_reset(late)
        self.progress("front end reset at sample %d, %d samples after the capture of job %d",
                      late, late - start - INPUT_PER_MS * ms, job_id)


GPS_CODE = codes.gps_ca(7)
SHORT_CODE = mseq(5, [3])
SHORT_RATE = 9 * 31
SEARCHED_SLOT = 20
CHANNEL_SLOT = 30
SEARCHED_CODE = codes.mem(SEARCHED_SLOT, 1023)
WAITING_LEAD = 8000
SESSION_CAPTURE_AFTER = 2000


@pyuvm.test(timeout_time=8_000, timeout_unit="us")
class AcqBand0Session(AcqTopTest, CodesTest):
    """One capture of band 0 serves the searches, code loads and resets that follow it.

    Band 0 carries a C/A code, a 31-chip m-sequence at 279 chips per ms, whose peaks need the
    suppression of 29 points, and a memory code, with invalid samples scattered through every
    millisecond. Band 2 alone carries a 1,023-chip m-sequence. A front-end reset first cuts a
    capture with a search queued behind it. Two
    pauses of the front-end clock then cut a capture that waits for its start count, with a
    search queued behind it, and a running capture, with the session's capture queued behind it.
    That capture runs under code loads into the code RAM and serves a reload between two
    searches of one memory code, searches of the two LFSR codes, a job rejected at start and a
    search for band 2's code, which must find nothing. A core reset ends the session in the
    third bin of a search."""

    async def body(self):
        assert self.has_weil, "the session searches memory codes, which need az_weil"
        await self.bring_up(samples=self.band0_words())
        await self.front_end_reset_in_capture(0, GPS_CODE, 1023, job_id=1)
        await self.stage_memory_codes()
        await self.discontinuity_while_waiting(job_id=10)
        await self.discontinuity_in_capture(job_id=8)
        await self.capture_under_loads()
        await self.reload_between_searches()
        await self.search_lfsr_codes()
        await self.reject_at_start()
        await self.band_two_code_absent(0, job_id=9)
        await self.check_done()
        await self.core_reset_in_search()

    def band0_words(self):
        rng = np.random.default_rng(self.seed)
        self.code_a = rng.integers(0, 2, 1023, dtype=np.uint8)
        self.code_b = rng.integers(0, 2, 1023, dtype=np.uint8)
        self.code_c = rng.integers(0, 2, 511, dtype=np.uint8)
        n = 3 * INPUT_PER_MS
        i0, q0 = band_mix(rng, n, [
            (codes.code_chips(GPS_CODE), 1.023e6, 1750.0, 250.5, 50.0),
            (codes.code_chips(SHORT_CODE), SHORT_RATE * 1e3, -400.0, 11.5, 52.0),
            (self.code_b, 1.023e6, 1250.0, 300.5, 50.0)])
        i1, q1 = frontend.noise(rng, n)
        i2, q2 = band_signal(rng, n, *BAND2_SIGNAL)

        # Scatter single gaps and put in bursts of 300 that every capture meets, clear of the
        # calibration's first words
        valid = np.ones(n, dtype=np.int64)
        valid[2000::997] = 0
        for first in range(20_000, n - 300, INPUT_PER_MS // 2):
            valid[first:first + 300] = 0
        return frontend.sample_words(i0, q0, i1, q1, valid, i2, q2)

    async def load_code(self, slot, src, chips, want=DONE):
        number = await super().load_code(slot, src, chips, want)
        if want in (DONE, "LOAD_ERROR"):
            self.model.code_ram_written()
        return number

    def memory_record(self, job_id, chips, first, ring_seq):
        return self.model.run(job_id, 0, 1, 1, first, 500, 2, chips, 1023, ring_seq,
                              code_tag=("memory", SEARCHED_SLOT, 1023), in_code_ram=True)

    async def stage_memory_codes(self):
        """Load the searched memory code and the channel's, and stage the searched one for the
        jobs that follow."""
        await self.load_code(SEARCHED_SLOT, CODE_BASE, self.code_a)
        await self.load_code(CHANNEL_SLOT, CODE_BASE + 0x1000, self.code_c)
        await self.expect(commands.chan_code(ACQ_CHANNEL, SEARCHED_CODE), TAKEN)

    async def discontinuity_while_waiting(self, job_id):
        """A discontinuity while a capture waits for its start count, with a search queued
        behind it. The capture ends with status 3 and the search, which finds no snapshot held,
        with status 1."""
        async def queue_search(start):
            await self.acq(0, SEARCHED_CODE, 1023, 500, 500, 1, job_id=job_id + 1, capture=False,
                           stage=False)

        _, frozen = await self.discontinuity_cuts_capture(0, SEARCHED_CODE, 1023, job_id,
                                                          WAITING_LEAD, 0, queue_search)
        behind, _ = await self.wait_acq_record(job_id + 1, RESET_TIMEOUT, poll=256)
        want = self.model.run(job_id + 1, 0, 1, 1, 500, 500, 1, self.code_a, 1023,
                              len(self.done))
        self.check_record(behind, want, frozen)
        assert (want.status, want.snapshot_count) == (1, 0), "the model searched a snapshot"
        assert await self.acq_status() == 0, "STATUS[12] set after the last record"

    async def discontinuity_in_capture(self, job_id):
        """A discontinuity in a running capture, with the session's capture queued behind it,
        which must start after the gap and hold a whole snapshot (checked with its record)."""
        async def queue_capture(start):
            self.capture_start = start + CUT_SAMPLES + SESSION_CAPTURE_AFTER
            await self.acq(0, SEARCHED_CODE, 1023, 750, 500, 2, job_id=3,
                           capture_count=self.capture_start, stage=False)

        await self.discontinuity_cuts_capture(0, SEARCHED_CODE, 1023, job_id, CAPTURE_LEAD,
                                              CUT_SAMPLES, queue_capture)
        assert await self.acq_status(), "the capture queued behind the cut one is not running"

    async def capture_under_loads(self):
        """Capture with a memory code while the code RAM is loaded: SLOT_IN_USE for a running
        channel and a queued job, LOAD_ERROR on SLVERR and DECERR, and clean loads beside them."""
        band1 = 1 if self.num_bands > 1 else 0
        start = await self.sample_count() + 4096
        await self.start_code(33, codes.mem(CHANNEL_SLOT, 511), start, band=band1,
                              code_rate=rate(0.4), chip=100, spacing=7)
        await self.expect_taken()

        # Refuse slots that the queued job or the running channel uses
        rejected = [
            (commands.code_load(SEARCHED_SLOT, CODE_BASE, 1023), "SLOT_IN_USE"),
            (commands.legendre_build(18, PRIME), "SLOT_IN_USE"),
            (commands.code_load(CHANNEL_SLOT, CODE_BASE + 0x1000, 511), "SLOT_IN_USE"),
            (commands.code_load(29, CODE_BASE + 0x1000, 5000), "SLOT_IN_USE"),
            (commands.legendre_build(28, PRIME), "SLOT_IN_USE"),
        ]
        reads = len(self.bursts)
        for command, cause in rejected:
            await self.expect(command, cause)
        assert len(self.bursts) == reads, "a refused load read system memory"
        await self.load_code(31, CODE_BASE + 0x2000, self.code_c[::-1].copy())
        assert await self.acq_status(), "the search ended before the loads"
        self.progress("%d loads and builds refused with SLOT_IN_USE, slot 31 loaded", len(rejected))

        # End loads with LOAD_ERROR on read errors, then reload cleanly
        for slot, word, resp in ((40, 5, AxiResp.SLVERR), (41, 0, AxiResp.DECERR)):
            src = CODE_BASE + 0x3000 + 0x400 * (slot - 40)
            self.read_errors = [(src + 8 * word, src + 8 * word + 8, resp)]
            hits = self.read_error_hits
            await self.load_code(slot, src, self.code_a, want="LOAD_ERROR")
            self.read_errors = []
            assert self.read_error_hits > hits, f"the {resp.name} region was never read"
            self.progress("read word %d of the load into slot %d answered %s: LOAD_ERROR", word,
                          slot, resp.name)
        err = await self.axil.read(regs.ERR_STATUS)
        assert err >> regs.ERR_CMD_REJECTED & 1, f"ERR_STATUS 0x{err:x} misses the rejections"
        await self.load_code(40, CODE_BASE + 0x3000, self.code_a)
        restart = await self.sample_count() + 4096
        await self.start_code(46, codes.mem(40, 1023), restart, code_rate=rate(0.25), chip=3)
        await self.expect_taken()

        # Compare the capture's record with code A
        got, _ = await self.wait_acq_record(3, self.capture_cycles(1) + 600_000)
        self.invalid = self.model_capture(0, self.capture_start, 1, 0)
        want = self.memory_record(3, self.code_a, 750, len(self.done))
        self.check_record(got, want, self.capture_start + INPUT_PER_MS)
        self.progress("%d invalid samples in the capture, record word 12 holds %d", self.invalid,
                      got.invalid_samples)
        assert got.snapshot_count == self.capture_start, \
            f"snapshot count {got.snapshot_count}, capture asked at {self.capture_start}"
        assert self.invalid > 300, f"only {self.invalid} invalid samples in the capture"

    async def reload_between_searches(self):
        """Reload the searched slot with code B and search the held snapshot again, so that the
        search must fetch the new code's spectrum."""
        await self.wait_samples(64)
        assert not await self.acq_status(), "STATUS[12] still shows the acquisition busy"
        await self.load_code(SEARCHED_SLOT, CODE_BASE, self.code_b)
        earliest = await self.sample_count()
        await self.acq(0, codes.mem(SEARCHED_SLOT, 1023), 1023, 750, 500, 2, job_id=4,
                       capture=False, stage=False)
        got, _ = await self.wait_acq_record(4, 600_000)
        probe = acq.AcqEngine()
        probe.snapshot = self.model.snapshot
        stale = probe.run(4, 0, 1, 1, 750, 500, 2, self.code_a, 1023, len(self.done))
        fresh = self.memory_record(4, self.code_b, 750, len(self.done))
        assert stale.peaks != fresh.peaks, "codes A and B give the same peaks, so the test is blind"
        assert got.peaks != stale.peaks, "the second search used the spectrum of the old code"
        self.check_record(got, fresh, earliest)

    async def search_lfsr_codes(self):
        """Search the held snapshot for the C/A code, whose signal lies in bin 1, and for the
        31-chip code, whose signal repeats nine times a millisecond in bin 1."""
        earliest = await self.sample_count()
        await self.acq(0, GPS_CODE, 1023, 1250, 500, 3, job_id=5, capture=False)

        # Check the channels' dumps while the search runs
        await self.check_channels()
        got, _ = await self.wait_acq_record(5, 400_000, poll=1024)
        want = self.model.run(5, 0, 1, 1, 1250, 500, 3, codes.code_chips(GPS_CODE), 1023,
                              len(self.done))
        self.check_record(got, want, earliest)
        assert got.peaks[0][2] == 1, f"C/A peak {got.peaks[0]} not in bin 1"
        assert got.snapshot_count == self.capture_start, f"snapshot count {got.snapshot_count}"

        earliest = await self.sample_count()
        await self.acq(0, SHORT_CODE, SHORT_RATE, -900, 500, 2, job_id=6, capture=False)
        got, _ = await self.wait_acq_record(6, 300_000, poll=1024)
        want = self.model.run(6, 0, 1, 1, -900, 500, 2, codes.code_chips(SHORT_CODE), SHORT_RATE,
                              len(self.done))
        self.check_record(got, want, earliest)
        assert want.peaks[0][2] == 1, f"the model finds the 31-chip code at {want.peaks[0]}"

    async def check_channels(self):
        """Check that the channels kept their codes through the refused loads."""
        compared = await self.check_dumps()
        for channel in (33, 46):
            assert len(self.scoreboard.dumps[(channel, 1)]) >= 2, f"channel {channel} has no dumps"
        self.progress("%d dumps bit-exact on the channels of slots 30 and 40", compared)

    async def reject_at_start(self):
        """A job that needs more milliseconds than are held is rejected at start and reports the
        held snapshot's first sample count and invalid samples."""
        earliest = await self.sample_count()
        await self.acq(0, SHORT_CODE, SHORT_RATE, 0, 500, 1, coh=2, job_id=7, capture=False,
                       stage=False)
        got, _ = await self.wait_acq_record(7, RESET_TIMEOUT, poll=256)
        want = self.model.run(7, 0, 2, 1, 0, 500, 1, codes.code_chips(SHORT_CODE), SHORT_RATE,
                              len(self.done))
        self.check_record(got, want, earliest)
        assert (got.status, got.snapshot_count, got.invalid_samples) == \
            (1, self.capture_start, self.invalid), f"job 7 record {got}"
        assert await self.acq_status() == 0, "STATUS[12] set after the last record"

    async def core_reset_in_search(self):
        """A core reset in mid-search with a job queued behind it leaves no record, an empty
        queue and no held snapshot."""
        code = codes.gps_ca(3)
        chips = codes.code_chips(code)
        cause = await self.command_outcome(commands.chan_code(ACQ_CHANNEL, code))
        assert cause == 0, f"CHAN_CODE of pseudo-channel 104 rejected with cause {cause}"
        pushed = int(self.dut.core_cycles.value)
        await self.acq(0, code, 1023, -2000, 500, 8, job_id=21, capture=False, stage=False)
        await self.acq(0, code, 1023, 0, 500, 1, job_id=22, capture=False, stage=False)
        assert await self.acq_status(), "STATUS[12] does not show the acquisition busy"

        # Reset halfway through the third bin, which follows the spectrum frame and two bins
        third = pushed + 7 * acq.POINTS // 2
        await ClockCycles(self.dut.core_clk, max(1, third - int(self.dut.core_cycles.value)))
        ring = self.rings[regs.RING_ACQ]
        await self.assert_running(21)
        written = len(ring.records)
        for each in self.rings:
            each.enabled = False
        self.dut.player_enable.value = 0
        await self.harness.core_reset(hold_cycles=10)
        self.axil.forget()
        await ClockCycles(self.dut.core_clk, 8)
        assert not await self.acq_status(), "STATUS[12] shows the acquisition busy after reset"
        depth = 1 << self.rings_log2[regs.RING_ACQ]
        image = self.mem.read(ring.slot_address(written), 64 * (depth - written))
        assert not any(image), "an acquisition record was written across the reset"

        # Search the held snapshot, which the reset dropped
        self.harness.clear_segments()
        await self.calibrate(base=0)
        await self.setup_rings()
        self.model.reset()
        self.done, self.done_after = [], []
        await self.acq(0, code, 1023, 0, 500, 1, job_id=23, capture=False)
        got, _ = await self.wait_acq_record(23, 100_000)
        self.progress("after the reset: status %d, snapshot count %d", got.status,
                      got.snapshot_count)
        assert (got.status, got.snapshot_count, got.noise_floor) == (1, 0, 0)
        assert got.peaks == [(0, 0, 0)] * 3
        self.check_record(got, self.model.run(23, 0, 1, 1, 0, 500, 1, chips, 1023, 0))
        await self.wait_samples(2000)
        await ring.poll_once()
        assert [r.job_id for r in ring.records] == [23], "a job from before the reset ran"
        await self.check_done()


@pyuvm.test(timeout_time=3_000, timeout_unit="us")
class AcqRejected(AcqTopTest):
    """ACQ without a code, with too many milliseconds, with a full queue, and CHAN_CODE 104 busy."""

    async def body(self):
        await self.bring_up()
        code = codes.gps_ca(1)
        cause = await self.command_outcome(commands.acq(0, 1, 1, 0, 500, 1, 1023))
        assert cause == commands.REJ_NO_CODE, f"ACQ without a code: cause {cause}"
        await self.command_outcome(commands.chan_code(ACQ_CHANNEL, code))
        cause = await self.command_outcome(commands.acq(0, 2, 9, 0, 500, 1, 1023))
        assert cause == commands.REJ_BAD_ARGUMENT, f"coh 2 by noncoh 9: cause {cause}"

        # A capture far ahead keeps the first job running while eight wait behind it
        far = await self.sample_count() + 200_000
        await self.acq(0, code, 1023, 0, 500, 1, job_id=31, capture_count=far, stage=False)
        for k in range(8):
            await self.acq(0, code, 1023, 0, 500, 1, job_id=32 + k, capture=False, stage=False)
        cause = await self.command_outcome(commands.acq(0, 1, 1, 0, 500, 1, 1023, job_id=40,
                                                        capture=False))
        assert cause == commands.REJ_QUEUE_FULL, f"tenth job: cause {cause}"
        cause = await self.command_outcome(commands.chan_code(ACQ_CHANNEL, codes.gps_ca(2)))
        assert cause == commands.REJ_CHANNEL_BUSY, f"CHAN_CODE 104 while busy: cause {cause}"
        status = await self.axil.read(regs.STATUS)
        assert status & 1 << 12, f"STATUS 0x{status:x} does not show the acquisition busy"
        self.progress("NO_CODE, BAD_ARGUMENT, QUEUE_FULL and CHANNEL_BUSY as specified")

        # Neither the refused jobs nor the waiting ones have a record, so none has an ACQ_DONE
        await self.rings[regs.RING_ACQ].poll_once()
        assert not self.rings[regs.RING_ACQ].records, "a job finished before its capture"
        await self.check_acq_done([])
