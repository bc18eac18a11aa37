# Acquisition under full tracking load

import os

import pyuvm

from env import regs
from azmodel import acq, codes
from azmodel import commands
from test_top_acq import (ACQ_CHANNEL, BAND2_SIGNAL, CAPTURE_LEAD, INPUT_PER_MS, AcqTopTest,
                          lo_rate_word, mseq)

CHIPS_PER_SAMPLE = 1 << 30
TARGET_CYCLES = 3_500_000
SEGMENT_CYCLES = acq.POINTS
FULL_RUN = os.environ.get("AZ_ACQ_TIME") == "full"
MSEQ_CODE = mseq(9, [5])
MSEQ_IF_HZ = 500_000.0


class AcqLoadTest(AcqTopTest):
    """104 channels on 10.23 Mcps codes with AXI write-ready at 25% while searches run."""

    rings_log2 = (12, 6, 4, 8)
    drain_dumps = True

    async def start_player(self, code):
        chips = codes.code_chips(code)
        words = self.player_words((chips, 1.023e6, -1250.0, 321.0, 48.0), None,
                                  periods=12 if FULL_RUN else 3)
        await self.bring_up(samples=words)
        self.mem.backpressure("quarter")
        return chips

    async def start_channels(self):
        start = await self.sample_count() + 6000
        for channel in range(regs.NUM_CHANNELS):
            await self.start_channel(channel, codes.gps_ca(channel % 32 + 1), start,
                                     band=channel % self.num_bands, code_rate=CHIPS_PER_SAMPLE,
                                     carrier_rate=(channel * 7919) << 12, chip=0,
                                     spacing=channel % 16)
        await self.axil.wait_dispatcher_idle()
        self.progress("104 channels start at sample %d", start)
        await self.wait_count(start + 100)

    async def check_load(self):
        compared = await self.check_dumps(margin_samples=1500)
        err = await self.axil.read(regs.ERR_STATUS)
        bad = err & (1 << regs.ERR_DISCONTINUITY | 1 << regs.ERR_DUMP_LOST
                     | 1 << regs.ERR_DUMP_COPY_LOST | 1 << regs.ERR_EVENTS_LOST
                     | 1 << regs.ERR_LATE_START)
        assert not bad, f"ERR_STATUS 0x{err:x}"
        losses = [c for c in range(regs.NUM_CHANNELS) if await self.axil.read(regs.chan_loss(c))]
        assert not losses, f"channels with losses: {losses}"
        self.progress("%d dumps delivered bit-exact under the search, none lost", compared)

    async def timed_search(self, chips, bins, noncoh, job_id, ring_seq, start, first=-2250,
                           band=0, step=500, chips_per_ms=1023):
        """Cycles from the ACQ command's push to its record, dispatch included."""
        earliest = await self.sample_count()
        pushed = int(self.dut.core_cycles.value)
        await self.acq(band, self.code, chips_per_ms, first, step, bins, noncoh=noncoh,
                       job_id=job_id, capture=False, stage=False)
        got, arrived = await self.wait_acq_record(job_id, (bins * noncoh + 4) * SEGMENT_CYCLES
                                                  + 200_000, poll=256)
        want = self.model_record(band, start, noncoh, 0, chips, chips_per_ms, first, step, bins, 1,
                                 noncoh, job_id, ring_seq, capture=False)
        self.check_record(got, want, earliest)
        return arrived - pushed


@pyuvm.test(timeout_time=8_000, timeout_unit="us")
class AcqBand1Session(AcqLoadTest):
    """One capture of band 1 serves the searches and the front-end resets that follow it.

    Band 1 carries a 511-chip m-sequence at an IF, which the capture removes with its LO, and
    band 2 alone a 1,023-chip m-sequence. A front-end reset after the capture's last sample
    leaves its job alone. A search of the snapshot for band 2's code must find nothing. Searches of the held
    snapshot are then timed while 104 channels track 10.23 Mcps codes at 25% write-ready: a
    search of 4 bins takes three segments of 8,192 cycles longer than one of 1 bin. A front-end
    reset ends the session in a capture with a search queued behind it, which finds the held
    snapshot dropped."""

    async def body(self):
        band1 = 1 if self.num_bands > 1 else 0
        self.code = MSEQ_CODE
        chips = codes.code_chips(MSEQ_CODE)
        lo_rate = lo_rate_word(MSEQ_IF_HZ)
        await self.bring_up(samples=self.player_words(
            (codes.code_chips(codes.gps_ca(19)), 1.023e6, -1250.0, 321.0, 48.0),
            (chips, 1.022e6, MSEQ_IF_HZ - 2250.0, 100.0, 50.0), band2=BAND2_SIGNAL))
        self.mem.backpressure("quarter")

        # Capture band 1 at a named count with the LO at the IF, and reset the front end once
        # the capture has taken its last sample
        start = await self.sample_count() + CAPTURE_LEAD
        await self.acq(band1, MSEQ_CODE, 1022, -3000, 250, 5, job_id=12, lo_rate=lo_rate,
                       capture_count=start)
        await self.front_end_reset_after_capture(12, start, 1)
        got, _ = await self.wait_acq_record(12, 400_000)
        want = self.model_record(band1, start, 1, lo_rate, chips, 1022, -3000, 250, 5, 1, 1, 12,
                                 len(self.done))
        self.check_record(got, want, start + INPUT_PER_MS)
        assert got.snapshot_count == start, f"snapshot count {got.snapshot_count}, asked {start}"

        # Clear the discontinuity that the reset reported, which the load check counts as an error
        err = await self.axil.read(regs.ERR_STATUS)
        await self.axil.write_ok(regs.ERR_STATUS, err)

        # Find nothing of band 2's code in the snapshot, then stage the session's code again
        await self.band_two_code_absent(band1, job_id=17, lo_rate=lo_rate)
        cause = await self.command_outcome(commands.chan_code(ACQ_CHANNEL, MSEQ_CODE))
        assert cause == 0, f"CHAN_CODE of pseudo-channel 104 rejected with cause {cause}"

        # Time searches of the held snapshot in other bins under the full load
        await self.start_channels()
        one = await self.timed_search(chips, 1, 1, 13, len(self.done), start, first=-2500,
                                      band=band1, step=125, chips_per_ms=1022)
        four = await self.timed_search(chips, 4, 1, 14, len(self.done), start, first=-2500,
                                       band=band1, step=125, chips_per_ms=1022)
        per_bin = (four - one) / 3
        self.progress("1 bin in %d cycles, 4 bins in %d: %.0f cycles per one-segment bin", one,
                      four, per_bin)
        assert abs(per_bin - SEGMENT_CYCLES) <= 0.02 * SEGMENT_CYCLES, \
            f"{per_bin:.0f} cycles per segment, expected {SEGMENT_CYCLES}"
        await self.check_load()

        # Cut a capture with a front-end reset, which drops the held snapshot
        await self.front_end_reset_in_capture(band1, MSEQ_CODE, 1022, job_id=15, lo_rate=lo_rate)
        await self.check_done()


@pyuvm.test(timeout_time=40_000, timeout_unit="us", skip=not FULL_RUN)
class AcqTime41Bins(AcqLoadTest):
    """A 41-bin, coh 1, noncoh 10 search of a held 10 ms snapshot, from its command to its record."""

    async def body(self):
        # The 10 ms capture runs before the channels start, so that the simulator spends its
        # hours on the search; the search of the held snapshot is timed under the full load
        self.code = codes.gps_ca(19)
        chips = await self.start_player(self.code)
        ms = 10
        start = await self.sample_count() + 2000
        await self.acq(0, self.code, 1023, -10_000, 500, 1, noncoh=ms, job_id=6,
                       capture_count=start)
        got, _ = await self.wait_acq_record(6, self.capture_cycles(ms) + 400_000, poll=2048)
        self.compare(got, self.model_record(0, start, ms, 0, chips, 1023, -10_000, 500, 1, 1, ms,
                                            6, 0))
        await self.start_channels()
        cycles = await self.timed_search(chips, 41, ms, 7, 1, start, first=-10_000)
        self.progress("41 bins, coh 1, noncoh 10: %d core cycles from the ACQ command to the "
                      "record (target %d)", cycles, TARGET_CYCLES)
        await self.check_load()
        assert cycles <= TARGET_CYCLES, f"{cycles} cycles, target {TARGET_CYCLES}"
