# Top-level throughput test: 104 channels at 10.23 Mcps with write-ready held at 25%

import pyuvm

from env import regs
from azmodel import codes, records
from env.env import AzTest

CHIPS_PER_SAMPLE = 1 << 30
PERIOD_SAMPLES = 4092
PERIODS = 3
START_LEAD = 512


@pyuvm.test(timeout_time=200_000, timeout_unit="us")
class FullLoad(AzTest):
    """104 channels of 1,023-chip codes, a dump every period, AXI write-ready at 25%."""

    rings_log2 = (10, 6, 4, 8)

    async def body(self):
        await self.bring_up(samples=self.noise_words(1 << 14))
        self.mem.backpressure("quarter")
        band1 = 1 if self.num_bands > 1 else 0
        now = await self.sample_count()
        start = now + START_LEAD

        # Start on chip 2, whose first window needs no slew, so that the dispatcher keeps up
        plan = [(channel, codes.gps_ca(channel % 32 + 1),
                 dict(band=channel % 2 * band1, code_rate=CHIPS_PER_SAMPLE,
                      carrier_rate=(channel * 7919) << 12, chip=2, spacing=channel % 16))
                for channel in range(regs.NUM_CHANNELS)]
        await self.start_all(plan, start)
        pushed = await self.sample_count()
        self.progress("208 commands pushed by sample %d, channels start at %d", pushed, start)
        await self.axil.wait_dispatcher_idle()
        ready = await self.sample_count()
        self.progress("dispatcher idle at sample %d", ready)
        assert ready < start, f"dispatcher still busy at sample {ready}, start at {start}"
        late = [r for r in self.events.records if r.event_type == records.EV_LATE_START]
        assert not late, f"{len(late)} late starts"
        for period in range(1, PERIODS + 1):
            await self.wait_count(start + period * PERIOD_SAMPLES + 200)
            self.progress("period %d: %d dump records so far", period, len(self.dumps.records))
        compared = await self.check_dumps(margin_samples=1500)
        assert compared >= regs.NUM_CHANNELS * PERIODS, f"only {compared} dumps compared"
        err = await self.axil.read(regs.ERR_STATUS)
        bad = err & (1 << regs.ERR_DISCONTINUITY | 1 << regs.ERR_DUMP_LOST | 1 << regs.ERR_DUMP_COPY_LOST
                     | 1 << regs.ERR_EVENTS_LOST | 1 << regs.ERR_LATE_START | 0xF << regs.ERR_RING_WRITE)
        assert not bad, f"ERR_STATUS 0x{err:x}"
        losses = [c for c in range(regs.NUM_CHANNELS) if await self.axil.read(regs.chan_loss(c))]
        assert not losses, f"channels with losses: {losses}"
        assert await self.axil.read(regs.DISCONTINUITY_COUNT) == 0, "samples skipped"
        self.progress("%d dumps from 104 channels delivered bit-exact, none lost", compared)
