# Acquisition time under full tracking load

import os

import pyuvm

from env import regs
from azmodel import acq, codes
from test_top_acq import AcqTopTest

CHIPS_PER_SAMPLE = 1 << 30
TARGET_CYCLES = 3_500_000
SEGMENT_CYCLES = acq.POINTS
FULL_RUN = os.environ.get("AZ_ACQ_TIME") == "full"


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
        band1 = 1 if self.num_bands > 1 else 0
        start = await self.sample_count() + 6000
        for channel in range(regs.NUM_CHANNELS):
            await self.start_channel(channel, codes.gps_ca(channel % 32 + 1), start,
                                     band=channel % 2 * band1, code_rate=CHIPS_PER_SAMPLE,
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

    async def timed_search(self, chips, bins, noncoh, job_id, ring_seq, start, first=-2250):
        """Cycles from the ACQ command's push to its record, dispatch included."""
        pushed = int(self.dut.core_cycles.value)
        await self.acq(0, self.code, 1023, first, 500, bins, noncoh=noncoh, job_id=job_id,
                       capture=False, stage=False)
        got, arrived = await self.wait_acq_record(job_id, (bins * noncoh + 4) * SEGMENT_CYCLES
                                                  + 200_000, poll=256)
        want = self.model_record(0, start, noncoh, 0, chips, 1023, first, 500, bins, 1, noncoh,
                                 job_id, ring_seq, capture=False)
        self.compare(got, want)
        return arrived - pushed


@pyuvm.test(timeout_time=6_000, timeout_unit="us")
class AcqCyclesUnderLoad(AcqLoadTest):
    """Held-snapshot searches of 1 and 4 bins differ by three segments of 8,192 cycles."""

    async def body(self):
        # Capture before the channels start, as the 41-bin run does, and time the searches of
        # the held snapshot under the load
        self.code = codes.gps_ca(19)
        chips = await self.start_player(self.code)
        start = await self.sample_count() + 2000
        await self.acq(0, self.code, 1023, -2250, 500, 1, job_id=1, capture_count=start)
        got, _ = await self.wait_acq_record(1, self.capture_cycles(1) + 200_000)
        self.compare(got, self.model_record(0, start, 1, 0, chips, 1023, -2250, 500, 1, 1, 1, 1, 0))
        await self.start_channels()
        one = await self.timed_search(chips, 1, 1, 2, 1, start)
        four = await self.timed_search(chips, 4, 1, 3, 2, start)
        per_bin = (four - one) / 3
        self.progress("1 bin in %d cycles, 4 bins in %d: %.0f cycles per one-segment bin", one,
                      four, per_bin)
        assert abs(per_bin - SEGMENT_CYCLES) <= 0.02 * SEGMENT_CYCLES, \
            f"{per_bin:.0f} cycles per segment, expected {SEGMENT_CYCLES}"
        await self.check_load()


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
