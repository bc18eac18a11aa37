# Top-level smoke test, run on every shipped build

from dataclasses import astuple

import pyuvm
from cocotb.triggers import ClockCycles

from env import regs
from azmodel import acq, codes, commands, records
from azmodel.block import Block
from env.env import AzTest

SHORT_CODE = codes.lfsr(5, codes.taps_from_exponents(5, [3]), 0x1F)
GOLD_31 = codes.gold(codes.taps_from_exponents(5, [3]), codes.taps_from_exponents(5, [1, 2, 3]),
                     0x1F, 0x0B, len=31, stages_a=5, stages_b=5)
FAST_RATE = int(0.4 * 2**32)
RUN_SAMPLES = 1600
EIGHTH_CHIP = 1
SHORT_CHIPS_PER_MS = 9 * 31
CAPTURE_LEAD = 600
CAPTURE_JOB = 5
ACQ_TIMEOUT = 40_000

# One channel a band: band 0 at 1/8-chip spacing, which sets ARG0[9] next to the low band bit
CHANNELS = ((3, SHORT_CODE, dict(spacing=EIGHTH_CHIP)),
            (70, GOLD_31, dict(spacing=7)),
            (100, SHORT_CODE, dict(spacing=15, carrier_rate=0x0123_4567)))


@pyuvm.test(timeout_time=4000, timeout_unit="us")
class Smoke(AzTest):
    """Identify the build, track one channel per band bit-exact, reject every band that the build
    lacks, and take two-band firmware's commands as that firmware meant them."""

    async def body(self):
        await self.bring_up()
        self.model = Block(num_bands=self.num_bands, has_weil=bool(self.has_weil),
                           has_loop=bool(self.has_loop))

        # Identify the build by every field of CONFIG
        assert await self.axil.read(regs.ID) == regs.ID_VALUE
        config = await self.axil.read(regs.CONFIG)
        want = self.model.register(regs.CONFIG)
        assert want == regs.config_value(self.num_bands, self.has_weil, self.has_loop)
        assert config == want, f"CONFIG 0x{config:08x}, expected 0x{want:08x} for this build"
        assert config & 3 == self.num_bands, f"CONFIG reports {config & 3} bands"
        self.progress("build: %d bands, CONFIG 0x%08x", self.num_bands, config)

        await self.track_every_band()
        await self.refuse_absent_bands()
        await self.capture_band_zero()

    async def track_every_band(self):
        """One channel on each band, the band-0 channel at 1/8-chip spacing."""
        now = await self.sample_count()
        start = now + 256
        channels = []
        eighth = commands.chan_start(3, 0, 0, FAST_RATE, 0, 0, start, spacing=EIGHTH_CHIP)
        assert (eighth.args[0] >> 8) & 0x43 == 0x02, "ARG0[14], [9] and [8] are not 0, 1 and 0"
        for band, (channel, code, settings) in enumerate(CHANNELS[:self.num_bands]):
            await self.start_channel(channel, code, start, band=band, code_rate=FAST_RATE,
                                     **settings)
            channels.append(channel)
        await self.wait_count(start + RUN_SAMPLES)
        compared = await self.check_dumps()

        # Every channel closed one dump per 31-chip period from its start on chip 0
        periods = RUN_SAMPLES * FAST_RATE // (31 << 32)
        for channel in channels:
            closed = [r for r in self.scoreboard.dumps[(channel, 1)]
                      if r.boundary_count <= start + RUN_SAMPLES]
            assert len(closed) >= periods, \
                f"channel {channel}: {len(closed)} dumps by sample {start + RUN_SAMPLES}, " \
                f"{periods} periods run"
        assert compared >= periods * len(channels), f"only {compared} dumps compared"

    async def refuse_absent_bands(self):
        """CHAN_START and ACQ on every band from the build's count to 3, with the causes that the
        model's dispatcher gives."""
        now = await self.sample_count()
        first = (await self.axil.read(regs.CMD_STATUS)) >> 16
        pushed = [commands.chan_code(9, SHORT_CODE),
                  commands.chan_code(regs.ACQ_CHANNEL, SHORT_CODE)]
        for band in range(self.num_bands, 4):
            pushed += [commands.chan_start(9, band, 0, FAST_RATE, 0, 0, now + 8192),
                       commands.acq(band, 1, 1, 0, 500, 1, SHORT_CHIPS_PER_MS, capture=False)]
        for command in pushed:
            await self.command(command)
        await self.axil.wait_dispatcher_idle()
        await self.events.drain()

        # Replay the pushes into the model's dispatcher
        for offset, command in enumerate(pushed):
            self.model._execute(now, (first + offset) & 0xFFFF, command)
        want = [(e.fields()["number"], e.fields()["opcode"], e.fields()["cause"])
                for e in self.model.event_records({records.EV_CMD_REJECTED})]
        refused = [(r.fields()["number"], r.fields()["opcode"], r.fields()["cause"])
                   for r in self.events.records if r.event_type == records.EV_CMD_REJECTED]
        assert len(want) == 2 * (4 - self.num_bands)
        assert all(cause == commands.REJ_UNIT_ABSENT for _, _, cause in want)
        assert refused == want, f"rejections (number, opcode, cause) {refused}, model {want}"
        status = await self.axil.read(regs.chan_status(9))
        assert status & 1 == 0, f"CHAN_STATUS 0x{status:08x} after the refused starts"
        await self.rings[regs.RING_ACQ].poll_once()
        assert not self.rings[regs.RING_ACQ].records, "a refused ACQ left a record"
        self.progress("bands %d to 3 refused with UNIT_ABSENT for CHAN_START and ACQ",
                      self.num_bands)

    async def capture_band_zero(self):
        """ACQ of band 0 with capture, ARG0[1:0] = 0b10, must be taken as a capture of band 0.
        A front-end reset ends it in its capture with status 2, which only a capturing job gets."""
        start = await self.sample_count() + CAPTURE_LEAD
        command = commands.acq(0, 1, 1, 0, 500, 1, SHORT_CHIPS_PER_MS, job_id=CAPTURE_JOB,
                               capture=True, capture_count=start)
        assert command.args[0] & 0b111 == 0b010
        rejected = len([r for r in self.events.records
                        if r.event_type == records.EV_CMD_REJECTED])
        await self.command(commands.chan_code(regs.ACQ_CHANNEL, SHORT_CODE))
        await self.command(command)
        await self.axil.wait_dispatcher_idle()
        await self.events.drain()
        now = [r for r in self.events.records if r.event_type == records.EV_CMD_REJECTED]
        assert len(now) == rejected, f"ACQ of band 0 with capture refused: {now[-1].fields()}"

        # Let the capture take samples, then reset the front end in it
        await self.wait_count(start + 200)
        busy = (await self.axil.read(regs.STATUS)) >> 12 & 1
        ring = self.rings[regs.RING_ACQ]
        await ring.poll_once()
        assert busy and not ring.records, "the capture of band 0 is not running"
        frozen = await self.fe_reset_and_recalibrate()
        self.progress("front end reset at sample %d, %d samples into the capture", frozen,
                      frozen - start)
        for _ in range(ACQ_TIMEOUT // 256):
            await ring.poll_once()
            if ring.records:
                break
            await ClockCycles(self.dut.core_clk, 256)
        want = acq.AcqEngine().front_end_reset(CAPTURE_JOB, 1, 1, 1, 0)
        assert [astuple(r) for r in ring.records] == [astuple(want)], \
            f"acquisition records {ring.records}, model {want}"
        await self.events.drain()
        done = [r.word1 for r in self.events.records if r.event_type == records.EV_ACQ_DONE]
        assert done == [want.done_event().word1], \
            f"ACQ_DONE word 1 {[hex(w) for w in done]}, model 0x{want.done_event().word1:x}"
        self.progress("ACQ of band 0 with capture ended in its capture with status %d",
                      want.status)
