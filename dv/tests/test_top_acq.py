# Top-level acquisition searches against the fixed-point model

import numpy as np
import pyuvm
from cocotb.triggers import ClockCycles

from env import regs
from env.env import RING_BASES, AzTest
from azmodel import acq, codes, commands, frontend, records

FS = 40.92e6
INPUT_PER_MS = 40_920
ACQ_CHANNEL = 104
CAPTURE_LEAD = 3000
M32 = 0xFFFF_FFFF


def lo_rate_word(hz):
    return round(hz / FS * 2**32) & M32


def band_signal(rng, n, chips, chip_rate, doppler_hz, phase_chips, cn0_dbhz):
    return frontend.signal(rng, n, chips, fs=FS, chip_rate=chip_rate, doppler_hz=doppler_hz,
                           code_phase_chips=phase_chips, cn0_dbhz=cn0_dbhz)


class AcqTopTest(AzTest):
    """Searches through the command port, checked field by field against the model."""

    rings_log2 = (10, 8, 4, 8)
    drain_dumps = False

    def player_words(self, band0, band1, periods=3):
        rng = np.random.default_rng(self.seed)
        n = INPUT_PER_MS * periods
        i0, q0 = band_signal(rng, n, *band0)
        i1, q1 = band_signal(rng, n, *band1) if band1 else frontend.noise(rng, n)
        return frontend.sample_words(i0, q0, i1, q1)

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

    def model_record(self, band, start, ms, lo_rate, chips, chips_per_ms, first, step, bins, coh,
                     noncoh, job_id, ring_seq, capture=True):
        if capture:
            i, q = self.harness.samples(start, INPUT_PER_MS * ms, band)
            valid = (self.harness.words(start, INPUT_PER_MS * ms) >> 16) & 1
            self.model = getattr(self, "model", None) or acq.AcqEngine()
            self.model.capture(band, start, i, q, lo_rate, ms, valid=valid)
        return self.model.run(job_id, band, coh, noncoh, first, step, bins, chips, chips_per_ms,
                              ring_seq)

    def compare(self, got, want):
        fields = ("ring_seq", "job_id", "status", "bins", "coh", "noncoh", "snapshot_count",
                  "noise_floor", "peaks", "first_bin_hz", "invalid_samples", "saturated_frames")
        diff = [f"{f}: got {getattr(got, f)}, expected {getattr(want, f)}" for f in fields
                if getattr(got, f) != getattr(want, f)]
        self.progress("job %d: peak %s, noise floor %d, %s", got.job_id, got.peaks[0],
                      got.noise_floor, "as the model" if not diff else "DIFFERS from the model")
        assert not diff, "; ".join(diff)

    async def check_acq_done(self, expected, earliest=0):
        """Exactly one ACQ_DONE event per acquisition record, with the record's own fields.

        expected lists the model's records in ring order. Each event must be raised no earlier
        than earliest and no later than the sample count at which the events ring is read."""
        await self.events.drain()
        now = await self.sample_count()
        seen = [r for r in self.events.records if r.event_type == records.EV_ACQ_DONE]
        want = [record.done_event() for record in expected]
        got = [(r.word1, r.fields()) for r in seen]
        self.progress("ACQ_DONE events: %s", [f for _, f in got])
        assert [w for w, _ in got] == [e.word1 for e in want], \
            f"ACQ_DONE events {[f for _, f in got]}, model {[e.fields() for e in want]}"
        for event in seen:
            assert earliest <= event.sample_count <= now, \
                f"ACQ_DONE raised at sample {event.sample_count}, outside {earliest} to {now}"

    def capture_cycles(self, ms):
        return INPUT_PER_MS * ms * regs.FE_RATIO


GPS_CODE = codes.gps_ca(7)
MSEQ_CODE = codes.lfsr(9, codes.taps_from_exponents(9, [5]), 0x1FF)
MSEQ_IF_HZ = 500_000.0


class AcqTwoBands(AcqTopTest):
    """A C/A code on band 0 and an m-sequence at an IF on band 1. Each band's search captures its
    own millisecond, which the simulator takes about ten minutes over, so each runs as a test."""

    async def bring_up_bands(self):
        words = self.player_words((codes.code_chips(GPS_CODE), 1.023e6, 1750.0, 250.5, 50.0),
                                  (codes.code_chips(MSEQ_CODE), 1.022e6, MSEQ_IF_HZ - 2250.0,
                                   100.0, 50.0))
        await self.bring_up(samples=words)


@pyuvm.test(timeout_time=6_000, timeout_unit="us")
class AcqBand0Search(AcqTwoBands):
    """A capture at a named sample count on band 0, without LO."""

    async def body(self):
        gps_chips = codes.code_chips(GPS_CODE)
        await self.bring_up_bands()

        # Band 0 search of a C/A code, no LO
        start = await self.sample_count() + CAPTURE_LEAD
        await self.acq(0, GPS_CODE, 1023, 1250, 500, 3, job_id=11, capture_count=start)
        got, _ = await self.wait_acq_record(11, self.capture_cycles(1) + 400_000)
        want = self.model_record(0, start, 1, 0, gps_chips, 1023, 1250, 500, 3, 1, 1, 11, 0)
        self.compare(got, want)
        assert got.peaks[0][2] == 1 and got.snapshot_count == start
        await self.check_acq_done([want], start + INPUT_PER_MS)


@pyuvm.test(timeout_time=6_000, timeout_unit="us")
class AcqBand1SearchAndHeld(AcqTwoBands):
    """A capture at a named sample count on band 1 with the LO at the IF, and a search of the
    held snapshot."""

    async def body(self):
        mseq_chips = codes.code_chips(MSEQ_CODE)
        band1 = 1 if self.num_bands > 1 else 0
        await self.bring_up_bands()

        # Band 1 search of a 511-chip m-sequence at two periods per millisecond, LO at the IF
        lo_rate = lo_rate_word(MSEQ_IF_HZ)
        start = await self.sample_count() + CAPTURE_LEAD
        await self.acq(band1, MSEQ_CODE, 1022, -3000, 250, 5, job_id=12, lo_rate=lo_rate,
                       capture_count=start)
        got, _ = await self.wait_acq_record(12, self.capture_cycles(1) + 400_000)
        want = self.model_record(band1, start, 1, lo_rate, mseq_chips, 1022, -3000, 250, 5, 1, 1,
                                 12, 0)
        self.compare(got, want)
        assert got.snapshot_count == start
        done = [want]
        first_start = start + INPUT_PER_MS
        await self.check_acq_done(done, first_start)

        # The held snapshot again, other bins, no capture
        await self.acq(band1, MSEQ_CODE, 1022, -2500, 125, 3, job_id=13, capture=False,
                       stage=False)
        got, _ = await self.wait_acq_record(13, 200_000)
        want = self.model_record(band1, start, 1, lo_rate, mseq_chips, 1022, -2500, 125, 3, 1, 1,
                                 13, 1, capture=False)
        self.compare(got, want)
        done.append(want)
        await self.check_acq_done(done, first_start)


@pyuvm.test(timeout_time=6_000, timeout_unit="us")
class AcqCoreResetMidJob(AcqTopTest):
    """A core reset in mid-search leaves no record, an empty queue and no held snapshot."""

    async def body(self):
        code = codes.gps_ca(3)
        chips = codes.code_chips(code)
        await self.bring_up(samples=self.player_words((chips, 1.023e6, 0.0, 10.0, 48.0), None))
        start = await self.sample_count() + CAPTURE_LEAD
        await self.acq(0, code, 1023, -2000, 500, 8, job_id=21, capture_count=start)
        await self.acq(0, code, 1023, 0, 500, 1, job_id=22, capture=False, stage=False)
        status = await self.axil.read(regs.STATUS)
        assert status & 1 << 12, f"STATUS 0x{status:x} does not show the acquisition busy"

        # Reset in the third bin of the search
        await self.wait_count(start + INPUT_PER_MS + 3 * acq.POINTS // regs.FE_RATIO)
        ring = self.rings[regs.RING_ACQ]
        await ring.poll_once()
        assert not ring.records, "the search finished before the reset"
        for each in self.rings:
            each.enabled = False
        self.dut.player_enable.value = 0
        await self.harness.core_reset(hold_cycles=10)
        self.axil.forget()
        await ClockCycles(self.dut.core_clk, 8)
        status = await self.axil.read(regs.STATUS)
        assert not status & 1 << 12, f"STATUS 0x{status:x} shows the acquisition busy after reset"
        image = self.mem.read(RING_BASES[regs.RING_ACQ], 64 << self.rings_log2[regs.RING_ACQ])
        assert not any(image), "an acquisition record was written across the reset"

        # A search of the held snapshot now finds none
        self.harness.clear_segments()
        await self.calibrate(base=0)
        await self.setup_rings()
        await self.acq(0, code, 1023, 0, 500, 1, job_id=23, capture=False)
        got, _ = await self.wait_acq_record(23, 100_000)
        self.progress("after the reset: status %d, snapshot count %d", got.status,
                      got.snapshot_count)
        assert (got.status, got.snapshot_count, got.noise_floor) == (1, 0, 0)
        assert got.peaks == [(0, 0, 0)] * 3
        await self.wait_samples(2000)
        await ring.poll_once()
        assert [r.job_id for r in ring.records] == [23], "a job from before the reset ran"
        await self.check_acq_done([acq.AcqEngine().run(23, 0, 1, 1, 0, 500, 1, chips, 1023, 0)])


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
