# Acquisition error cases at the top level

import numpy as np
import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge

from env import regs
from azmodel import acq, codes, commands, frontend, records
from test_top_acq import ACQ_CHANNEL, INPUT_PER_MS, AcqTopTest

RECORD_FIELDS = ("ring_seq", "job_id", "status", "bins", "coh", "noncoh", "snapshot_count",
                 "noise_floor", "peaks", "first_bin_hz", "invalid_samples", "saturated_frames")
RESET_TIMEOUT = 40_000
CAPTURE_LEAD = 1200


def mseq(stages, exponents):
    return codes.lfsr(stages, codes.taps_from_exponents(stages, exponents), (1 << stages) - 1)


class AcqErrorTest(AcqTopTest):
    """Checks every record field, words 12 and 13 included, and the record order.

    A record that differs from the model is reported at once and fails the test at its end, so
    that the error cases behind it still run."""

    async def run_phase(self):
        self.differences = []
        await super().run_phase()

    def compare(self, got, want):
        diff = [f"{f}: got {getattr(got, f)}, expected {getattr(want, f)}" for f in RECORD_FIELDS
                if getattr(got, f) != getattr(want, f)]
        self.progress("job %d: status %d, peak %s, invalid %d, saturated %d, %s", got.job_id,
                      got.status, got.peaks[0], got.invalid_samples, got.saturated_frames,
                      "as the model" if not diff else "DIFFERS from the model")
        if diff:
            self.logger.error("job %d: %s", got.job_id, "; ".join(diff))
            self.differences.append(f"job {got.job_id}: " + "; ".join(diff))

    def check_differences(self):
        assert not self.differences, " | ".join(self.differences)

    async def acq_status(self):
        return (await self.axil.read(regs.STATUS)) >> 12 & 1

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

    def model_capture(self, band, start, ms, lo_rate):
        """Capture the model's snapshot from the samples the block numbered from start."""
        n = INPUT_PER_MS * ms
        i, q = self.harness.samples(start, n, band)
        valid = (self.harness.words(start, n) >> 16) & 1
        self.model.capture(band, start, i, q, lo_rate, ms, valid=valid)
        return int(n - valid.sum())


@pyuvm.test(timeout_time=8_000, timeout_unit="us")
class AcqFrontEndResetInCapture(AcqErrorTest):
    """A front-end reset in mid-capture ends that job with status 2 and drops the snapshot.

    The samples carry invalid words, which the captures count in word 12, and the 31-chip code
    at 279 chips per ms needs the suppression of 29 points around a peak."""

    async def body(self):
        code = mseq(5, [3])
        chips = codes.code_chips(code)
        rate = 9 * len(chips)
        self.model = acq.AcqEngine()
        rng = np.random.default_rng(self.seed)
        n = INPUT_PER_MS * 3
        i0, q0 = frontend.signal(rng, n, chips, chip_rate=rate * 1e3, doppler_hz=-400.0,
                                 code_phase_chips=11.5, cn0_dbhz=52.0)
        i1, q1 = frontend.noise(rng, n)

        # Scatter single gaps and put in one burst of 300, clear of the calibration's first words
        valid = np.ones(n, dtype=np.int64)
        valid[2000::997] = 0
        valid[20_000:20_300] = 0
        await self.bring_up(samples=frontend.sample_words(i0, q0, i1, q1, valid))

        # Capture a snapshot, then queue a capture that the reset will cut and a search behind it
        first = await self.sample_count() + CAPTURE_LEAD
        second = first + INPUT_PER_MS + 5000
        await self.acq(0, code, rate, -900, 500, 2, job_id=40, capture_count=first)
        await self.acq(0, code, rate, 0, 250, 3, job_id=41, capture_count=second, stage=False)
        await self.acq(0, code, rate, 500, 500, 1, job_id=42, capture=False, stage=False)
        got, _ = await self.wait_acq_record(40, self.capture_cycles(1) + 300_000)
        invalid = self.model_capture(0, first, 1, 0)
        want = [self.model.run(40, 0, 1, 1, -900, 500, 2, chips, rate, 0)]
        self.progress("%d invalid samples in the capture, record word 12 holds %d", invalid,
                      got.invalid_samples)
        self.compare(got, want[0])
        assert invalid > 300 and want[0].peaks[0][2] == 1, "no gaps or no signal in the capture"

        # Reset the front end in the second capture and wait there for both records
        await self.wait_count(second + 1000)
        ring = self.rings[regs.RING_ACQ]
        await ring.poll_once()
        assert [r.job_id for r in ring.records] == [40], "job 41 ended before the reset"
        frozen = await self.hold_fe_reset()
        self.progress("front end in reset at sample %d, %d samples into the capture of job 41",
                      frozen, frozen - second)
        reset_record, _ = await self.wait_acq_record(41, RESET_TIMEOUT, poll=256)
        held_record, _ = await self.wait_acq_record(42, RESET_TIMEOUT, poll=256)
        busy = await self.acq_status()
        await self.release_fe_reset(frozen)
        want.append(self.model.front_end_reset(41, 3, 1, 1, 0, ring_seq=1))
        want.append(self.model.run(42, 0, 1, 1, 500, 500, 1, chips, rate, 2))
        self.compare(reset_record, want[1])
        self.compare(held_record, want[2])
        assert busy == 0, "STATUS[12] still set with the queue empty in front-end reset"

        # A new capture after the reset searches as the model does, and a reset that comes
        # once its last sample is taken leaves it alone
        start = await self.sample_count() + CAPTURE_LEAD
        await self.acq(0, code, rate, -900, 500, 2, job_id=43, capture_count=start, stage=False)
        await self.wait_count(start + INPUT_PER_MS + 500)
        await ring.poll_once()
        assert [r.job_id for r in ring.records] == [40, 41, 42], "job 43 ended before its search"
        late = await self.hold_fe_reset()
        await ClockCycles(self.dut.core_clk, 200)
        await self.release_fe_reset(late)
        self.progress("front end reset at sample %d, %d samples after the capture of job 43",
                      late, late - start - INPUT_PER_MS)
        got, _ = await self.wait_acq_record(43, 300_000)
        invalid = self.model_capture(0, start, 1, 0)
        want.append(self.model.run(43, 0, 1, 1, -900, 500, 2, chips, rate, 3))
        self.compare(got, want[3])

        # A job rejected at start reports the held snapshot's counts
        await self.acq(0, code, rate, 0, 500, 1, coh=2, job_id=44, capture=False, stage=False)
        got, _ = await self.wait_acq_record(44, RESET_TIMEOUT, poll=256)
        want.append(self.model.run(44, 0, 2, 1, 0, 500, 1, chips, rate, 4))
        self.compare(got, want[4])
        assert (got.status, got.snapshot_count, got.invalid_samples) == (1, start, invalid)
        await self.check_acq_done(want)
        assert await self.acq_status() == 0, "STATUS[12] set after the last record"
        self.check_differences()


@pyuvm.test(timeout_time=4_000, timeout_unit="us")
class AcqFrontEndHeldInReset(AcqErrorTest):
    """Jobs that wait for a capture while the front end is held in reset end with status 2."""

    async def body(self):
        code = mseq(5, [2])
        chips = codes.code_chips(code)
        self.model = acq.AcqEngine()
        await self.bring_up()

        # A job waits for a start count far ahead when the reset comes
        far = await self.sample_count() + 200_000
        await self.acq(0, code, 1023, -1000, 500, 4, job_id=50, capture_count=far)
        assert await self.acq_status() == 1, "job 50 is not running"
        frozen = await self.hold_fe_reset()
        got, _ = await self.wait_acq_record(50, RESET_TIMEOUT, poll=256)
        want = [self.model.front_end_reset(50, 4, 1, 1, -1000, ring_seq=0)]
        self.compare(got, want[0])

        # Jobs that start with the reset held end as soon as they ask for their capture
        await self.acq(0, code, 1023, 0, 500, 1, job_id=51, stage=False)
        await self.acq(0, code, 1023, 0, 250, 2, coh=2, noncoh=3, job_id=52,
                       capture_count=frozen + 10, stage=False)
        await self.acq(0, code, 1023, 0, 500, 1, job_id=53, capture=False, stage=False)
        for job_id, bins, coh, noncoh, first in ((51, 1, 1, 1, 0), (52, 2, 2, 3, 0)):
            got, _ = await self.wait_acq_record(job_id, RESET_TIMEOUT, poll=256)
            want.append(self.model.front_end_reset(job_id, bins, coh, noncoh, first,
                                                   ring_seq=len(want)))
            self.compare(got, want[-1])
        got, _ = await self.wait_acq_record(53, RESET_TIMEOUT, poll=256)
        want.append(self.model.run(53, 0, 1, 1, 0, 500, 1, chips, 1023, 3))
        self.compare(got, want[-1])
        busy = await self.acq_status()
        still = await self.sample_count()
        await self.release_fe_reset(frozen)
        assert still == frozen, f"sample count moved from {frozen} to {still} in front-end reset"
        assert busy == 0, "STATUS[12] set with the front end held in reset and no job left"
        await self.check_acq_done(want)
        self.progress("four jobs ended in front-end reset: statuses %s",
                      [r.status for r in want])

        # The block takes a job again once the front end runs
        await self.acq(0, code, 1023, 0, 500, 1, job_id=54, capture=False, stage=False)
        got, _ = await self.wait_acq_record(54, RESET_TIMEOUT, poll=256)
        want.append(self.model.run(54, 0, 1, 1, 0, 500, 1, chips, 1023, 4))
        self.compare(got, want[-1])
        await self.check_acq_done(want)
        self.check_differences()


@pyuvm.test(timeout_time=3_000, timeout_unit="us")
class AcqChipRateLimit(AcqErrorTest):
    """ACQ takes chip rates from 256 per millisecond; 255 is a bad argument before NO_CODE."""

    async def body(self):
        await self.bring_up()
        self.model = acq.AcqEngine()
        for rate in (255, 0):
            cause = await self.command_outcome(commands.acq(0, 1, 1, 0, 500, 1, rate))
            assert cause == commands.REJ_BAD_ARGUMENT, f"{rate} chips per ms, no code: cause {cause}"
        cause = await self.command_outcome(commands.acq(0, 1, 1, 0, 500, 1, 256, capture=False))
        assert cause == commands.REJ_NO_CODE, f"256 chips per ms, no code: cause {cause}"

        # With a 255-chip code staged, 255 is refused and 510 is taken
        m255 = mseq(8, [6, 5, 4])
        await self.command_outcome(commands.chan_code(ACQ_CHANNEL, m255))
        cause = await self.command_outcome(commands.acq(0, 1, 1, 0, 500, 1, 255, job_id=70,
                                                        capture=False))
        assert cause == commands.REJ_BAD_ARGUMENT, f"255 chips per ms: cause {cause}"
        await self.acq(0, m255, 510, 0, 500, 1, job_id=71, capture=False, stage=False)
        got, _ = await self.wait_acq_record(71, RESET_TIMEOUT, poll=256)
        want = [self.model.run(71, 0, 1, 1, 0, 500, 1, codes.code_chips(m255), 510, 0)]
        self.compare(got, want[0])
        await self.check_acq_done(want)

        # A 128-chip code at exactly 256 chips per ms is taken
        short = codes.lfsr(9, codes.taps_from_exponents(9, [5]), 0x1FF, length=128)
        await self.acq(0, short, 256, 0, 500, 1, job_id=72, capture=False)
        got, _ = await self.wait_acq_record(72, RESET_TIMEOUT, poll=256)
        want.append(self.model.run(72, 0, 1, 1, 0, 500, 1, codes.code_chips(short), 256, 1))
        self.compare(got, want[1])
        await self.check_acq_done(want)
        self.check_differences()
        self.progress("255 chips per ms refused with BAD_ARGUMENT, 256 and 510 taken")
