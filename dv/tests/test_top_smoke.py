# Top-level smoke test, run on every shipped build

import pyuvm

from env import regs
from azmodel import codes, commands, records
from env.env import AzTest

SHORT_CODE = codes.lfsr(5, codes.taps_from_exponents(5, [3]), 0x1F)
GOLD_31 = codes.gold(codes.taps_from_exponents(5, [3]), codes.taps_from_exponents(5, [1, 2, 3]),
                     0x1F, 0x0B, len=31, stages_a=5, stages_b=5)
FAST_RATE = int(0.4 * 2**32)
RUN_SAMPLES = 1600


@pyuvm.test(timeout_time=4000, timeout_unit="us")
class Smoke(AzTest):
    """Identify the build, track one channel per band bit-exact, and reject what the build lacks."""

    async def body(self):
        await self.bring_up()

        # Identify the build by every field of CONFIG
        assert await self.axil.read(regs.ID) == regs.ID_VALUE
        config = await self.axil.read(regs.CONFIG)
        want = regs.config_value(self.num_bands, self.has_weil, self.has_loop)
        assert config == want, f"CONFIG 0x{config:08x}, expected 0x{want:08x} for this build"
        self.progress("build: %d bands, CONFIG 0x%08x", self.num_bands, config)

        # Track one channel on each band
        now = await self.sample_count()
        start = now + 256
        channels = [3]
        await self.start_channel(3, SHORT_CODE, start, band=0, code_rate=FAST_RATE)
        if self.num_bands > 1:
            await self.start_channel(70, GOLD_31, start, band=1, code_rate=FAST_RATE, spacing=7)
            channels.append(70)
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

        # Reject a second band in a one-band build, and only that command
        if self.num_bands == 1:
            first = (await self.axil.read(regs.CMD_STATUS)) >> 16
            await self.command(commands.chan_code(9, SHORT_CODE))
            await self.command(commands.chan_start(9, 1, 0, FAST_RATE, 0, 0, start + 8192, 0, 15))
            await self.axil.wait_dispatcher_idle()
            await self.events.drain()
            refused = [(r.fields()["number"], r.fields()["opcode"], r.fields()["cause"])
                       for r in self.events.records if r.event_type == records.EV_CMD_REJECTED]
            assert refused == [(first + 1, commands.OP_CHAN_START, commands.REJ_UNIT_ABSENT)], \
                f"rejections (number, opcode, cause) {refused}, expected CHAN_START " \
                f"#{first + 1} as UNIT_ABSENT"
            status = await self.axil.read(regs.chan_status(9))
            assert status & 1 == 0, f"CHAN_STATUS 0x{status:08x} after the refused start"
            self.progress("CHAN_START on band 1 rejected as UNIT_ABSENT")
