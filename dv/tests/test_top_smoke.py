# Top-level smoke test, run on every shipped build

import pyuvm

from env import regs
from azmodel import codes, commands, records
from env.env import AzTest

SHORT_CODE = codes.lfsr(5, codes.taps_from_exponents(5, [3]), 0x1F)
GOLD_31 = codes.gold(codes.taps_from_exponents(5, [3]), codes.taps_from_exponents(5, [1, 2, 3]),
                     0x1F, 0x0B, len=31, stages_a=5, stages_b=5)
FAST_RATE = int(0.4 * 2**32)


@pyuvm.test(timeout_time=4000, timeout_unit="us")
class Smoke(AzTest):
    """Identify the build, track one channel per band bit-exact, and reject what the build lacks."""

    async def body(self):
        await self.bring_up()

        # Identify the build
        assert await self.axil.read(regs.ID) == regs.ID_VALUE
        config = await self.axil.read(regs.CONFIG)
        assert config & 0x3 == self.num_bands, f"CONFIG 0x{config:08x} for {self.num_bands} bands"
        assert (config >> 8) & 0xFF == 104, f"CONFIG 0x{config:08x} reports the wrong channel count"
        assert not (config >> 2) & 1 or self.has_weil, "CONFIG reports az_weil in a build without it"
        assert not (config >> 3) & 1 or self.has_loop, "CONFIG reports az_loop in a build without it"
        self.progress("build: %d bands, CONFIG 0x%08x", self.num_bands, config)

        # Track one channel on each band
        now = await self.sample_count()
        start = now + 256
        await self.start_channel(3, SHORT_CODE, start, band=0, code_rate=FAST_RATE)
        if self.num_bands > 1:
            await self.start_channel(70, GOLD_31, start, band=1, code_rate=FAST_RATE, spacing=7)
        await self.wait_count(start + 1600)
        compared = await self.check_dumps()
        assert compared >= 20, f"only {compared} dumps compared"

        # Reject a second band in a one-band build
        if self.num_bands == 1:
            await self.command(commands.chan_code(9, SHORT_CODE))
            await self.command(commands.chan_start(9, 1, 0, FAST_RATE, 0, 0, start + 8192, 0, 15))
            event = await self.wait_event(lambda r: r.event_type == records.EV_CMD_REJECTED)
            cause = event.fields()["cause"]
            assert cause == commands.REJ_UNIT_ABSENT, f"band 1 rejected with cause {cause}"
            self.progress("CHAN_START on band 1 rejected as UNIT_ABSENT")
