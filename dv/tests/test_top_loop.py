# Top-level loop and bit-sync tests on synthetic signals

import numpy as np
import pyuvm

from env import regs
from azmodel import codes, commands, frontend, loop, records
from env.env import AzTest

FS = frontend.FS
SAMPLES_PER_MS = 40_920
TAPS7 = codes.taps_from_exponents(7, [3])
TAPS7B = codes.taps_from_exponents(7, [1, 2, 3])
TAPS5 = codes.taps_from_exponents(5, [3])


def rate_word(cycles_per_sample):
    return round(cycles_per_sample * 2**32) & 0xFFFF_FFFF


class LoopTest(AzTest):
    async def require_loop_unit(self):
        config = await self.axil.read(regs.CONFIG)
        assert config >> 3 & 1, f"CONFIG 0x{config:08x} reports no az_loop in the build"

    async def status(self, channel):
        word = await self.axil.read(regs.chan_status(channel))
        return dict(active=word & 1, gen=(word >> 1) & 0xF, phase_lock=(word >> 5) & 1,
                    code_lock=(word >> 6) & 1, bitsync=(word >> 7) & 1, tag=(word >> 8) & 0xFF,
                    cn0=(word >> 16) / 256)

    def player_index(self, count):
        """Word of the replayed signal that the block numbers count."""
        segment = self.harness.segments[-1]
        return int((segment["zero_edge"] + count - segment["first_edge"]) % segment["length"])

    def channel_dumps(self, channel, gen):
        return [r for r in self.dumps.records if r.channel == channel and r.gen == gen]

    def events_of(self, event_type, channel):
        return [r for r in self.events.records if r.event_type == event_type
                and r.channel == channel]

    async def close_loop(self, channel, period_s, dump_periods, pll_bw, dll_bw, spacing,
                         fll_bw=0.0, cn0_window=10, pilot=False):
        """Stage loop settings and bind them with a CHAN_UPDATE."""
        dump_ms = period_s * dump_periods * 1e3
        words = loop.loop_coefficients(pll_bw, dll_bw, dump_ms, spacing=spacing, fll_bw=fll_bw)
        await self.command(commands.chan_loop(channel, words, enable=True, pilot=pilot,
                                              fll=bool(fll_bw), cn0_window=cn0_window,
                                              phase_lock=0x80, code_lock=3 * 16, aiding=0))
        await self.command(commands.chan_update(channel, loop=True))
        await self.axil.wait_dispatcher_idle()


@pyuvm.test(timeout_time=60000, timeout_unit="us")
class LoopsCloseAndHold(LoopTest):
    """Two channels on both bands pull in from carrier and code errors, lock and hold lock."""

    async def body(self):
        # A 127-chip code at a quarter chip per sample repeats every 508 samples, and the
        # Doppler makes whole cycles over the player, so the replay has no phase step
        length = 508 * 1024
        doppler = [4 * FS / length, -6 * FS / length]
        chips = [codes.code_chips(codes.lfsr(7, TAPS7, 0x55)),
                 codes.code_chips(codes.lfsr(7, TAPS7B, 0x3A))]
        rng = np.random.default_rng(self.seed)
        bands = [frontend.signal(rng, length, c, chip_rate=0.25 * FS, doppler_hz=d,
                                 cn0_dbhz=50.0) for c, d in zip(chips, doppler)]
        samples = frontend.sample_words(bands[0][0], bands[0][1], bands[1][0], bands[1][1])
        await self.bring_up(samples=samples)
        await self.require_loop_unit()
        band1 = 1 if self.num_bands > 1 else 0
        plan = [(12, 0, codes.lfsr(7, TAPS7, 0x55), doppler[0] + 12.0, 0.3),
                (71, band1, codes.lfsr(7, TAPS7B, 0x3A) if band1 else codes.lfsr(7, TAPS7, 0x55),
                 (doppler[1] if band1 else doppler[0]) - 9.0, -0.25)]
        now = await self.sample_count()
        start = now + 4096

        # Start each channel a fraction of a chip off the signal's code phase
        position = self.player_index(start) * 0.25
        for channel, band, code, carrier_hz, error in plan:
            phase = position + error
            chip = int(np.floor(phase)) % 127
            fraction = int((phase - np.floor(phase)) * 2**32)
            await self.command(commands.chan_code(channel, code))
            await self.command(commands.chan_start(channel, band, rate_word(carrier_hz / FS),
                                                   1 << 30, fraction, chip, start, spacing=7,
                                                   loop_enable=True, dump_periods=4))
        for channel, *_ in plan:
            await self.close_loop(channel, 508 / FS, 4, pll_bw=200.0, dll_bw=20.0, spacing=7,
                                  fll_bw=100.0)
        self.progress("loops of channels %s bound, start at sample %d",
                      [p[0] for p in plan], start)

        # Pull in, then hold lock with dumps still delivered
        await self.wait_count(start + 5 * SAMPLES_PER_MS)
        await self.dumps.drain()
        for channel, *_ in plan:
            status = await self.status(channel)
            self.progress("channel %d after 5 ms: %s", channel, status)
            assert status["phase_lock"] and status["code_lock"], f"channel {channel}: {status}"
            assert 40.0 < status["cn0"] < 56.0, f"channel {channel}: C/N0 {status['cn0']}"
            await self.events.drain()
            locks = self.events_of(records.EV_LOCK, channel)
            assert locks and locks[-1].fields()["phase_lock"] and locks[-1].fields()["code_lock"]
        held = {c: len(self.channel_dumps(c, 1)) for c, *_ in plan}
        await self.wait_count(start + 8 * SAMPLES_PER_MS)
        await self.dumps.drain()
        await self.events.drain()
        for channel, *_ in plan:
            status = await self.status(channel)
            assert status["phase_lock"] and status["code_lock"], f"channel {channel} lost lock"
            dumps = self.channel_dumps(channel, 1)
            assert len(dumps) >= held[channel] + 50, f"channel {channel}: dumps stopped"
            prompt = np.array([d.sums[2] for d in dumps[-20:]], dtype=np.float64)
            ratio = np.mean(np.abs(prompt[:, 0])) / max(1.0, np.mean(np.abs(prompt[:, 1])))
            self.progress("channel %d held lock over %d more dumps, |I|/|Q| %.1f", channel,
                          len(dumps) - held[channel], ratio)
            assert ratio > 4.0, f"channel {channel}: prompt power not in I"
            loss = await self.axil.read(regs.chan_loss(channel))
            assert loss == 0, f"channel {channel}: CHAN_LOSS 0x{loss:08x}"
        self.dumps.check()


@pyuvm.test(timeout_time=120000, timeout_unit="us")
class BitsyncAndSecondaryEvents(LoopTest):
    """BITSYNC on a channel with data and SECONDARY_SEARCH on one with a secondary code."""

    async def body(self):
        # 127-chip codes of 1 ms, data bits of two periods on band 0, a 5-chip secondary on band 1,
        # all repeating over the 20 ms of the player
        player_ms = 20
        length = player_ms * SAMPLES_PER_MS
        chip_rate = 127e3
        data = [0, 1, 1, 0, 1, 0, 0, 0, 1, 1]
        secondary = [0, 0, 1, 1, 0]
        band1 = 1 if self.num_bands > 1 else 0
        rng = np.random.default_rng(self.seed)
        data_code = codes.lfsr(7, TAPS7, 0x7F)
        # The search channel names slot 1 but does not wipe the secondary code off
        sec_code = codes.CodeDef(codes.CODE_LFSR, 127, a_stages=7, a_taps=TAPS7B, a_init=0x11,
                                 sec_enable=False, sec_slot=1)
        i0, q0 = frontend.signal(rng, length, codes.code_chips(data_code), chip_rate=chip_rate,
                                 doppler_hz=250.0, cn0_dbhz=55.0, data=data, data_chips=254)
        i1, q1 = frontend.signal(rng, length, codes.code_chips(sec_code), chip_rate=chip_rate,
                                 doppler_hz=-150.0, cn0_dbhz=55.0, secondary=secondary)
        if not band1:
            i1, q1 = i0, q0
        await self.bring_up(samples=frontend.sample_words(i0, q0, i1, q1))
        await self.require_loop_unit()
        await self.load_secondary(1, secondary)

        # Start both channels on a period boundary of the replayed signal
        now = await self.sample_count()
        start = now + 4096
        start += -self.player_index(start) % SAMPLES_PER_MS
        start_period = self.player_index(start) // SAMPLES_PER_MS
        code_rate = rate_word(127 / SAMPLES_PER_MS)
        await self.command(commands.chan_code(30, data_code))
        await self.command(commands.chan_start(30, 0, rate_word(250.0 / FS), code_rate, 0, 0,
                                               start, spacing=15))
        await self.command(commands.chan_code(31, sec_code))
        await self.command(commands.chan_start(31, band1, rate_word(-150.0 / FS), code_rate, 0,
                                               0, start, spacing=15))
        await self.wait_count(start + 2 * SAMPLES_PER_MS)
        await self.command(commands.bitsync(30, tint_ms=1, periods_per_bit=2, margin=1.0,
                                            min_sums=8, max_sums=40))
        await self.command(commands.secondary_search(31, 10, apply=True))
        await self.axil.wait_dispatcher_idle()
        executed = await self.sample_count()
        assert (await self.status(30))["bitsync"], "CHAN_STATUS shows no bit sync running"

        # The decided edge follows from the first summed dump and the bit pattern
        event = await self.wait_event(lambda r: r.event_type == records.EV_BITSYNC
                                      and r.channel == 30, timeout_cycles=30 * 532_000)
        fields = event.fields()
        self.progress("BITSYNC: %s", {k: v for k, v in fields.items() if k != "signs"})
        assert fields["status"] == 1, f"bit sync not decided: {fields}"
        first_period = (start_period + fields["first_seq"]) % player_ms
        assert (start + (fields["first_seq"]) * SAMPLES_PER_MS) > executed - SAMPLES_PER_MS
        assert fields["edge"] == (1 if first_period % 2 == 0 else 0), \
            f"edge {fields['edge']} for a first summed period {first_period}"
        bit = first_period // 2
        expected = [1 - 2 * data[(bit + k) % len(data)] for k in range(4)]
        polarity = fields["signs"][0] * expected[0]
        assert [polarity * s for s in fields["signs"][:4]] == expected, \
            f"signs {fields['signs'][:4]}, data {expected}"

        # The secondary phase is the index of the first correlated period
        event = await self.wait_event(lambda r: r.event_type == records.EV_SECONDARY
                                      and r.channel == 31, timeout_cycles=20 * 532_000)
        fields = event.fields()
        self.progress("SECONDARY: %s", fields)
        assert fields["status"] == 1 and fields["applied"] == 1
        dumps = self.channel_dumps(31, 1)
        await self.dumps.drain()
        dumps = self.channel_dumps(31, 1)
        searched = [d for d in dumps if d.boundary_count - SAMPLES_PER_MS > executed]
        assert searched, "no dump of channel 31 after the search started"
        first = (start_period + searched[0].seq) % len(secondary)
        assert fields["phase"] == first, f"phase {fields['phase']}, signal period index {first}"
        assert fields["magnitude"] == 10
        assert not (await self.status(30))["bitsync"]


@pyuvm.test(timeout_time=60000, timeout_unit="us")
class LoopUpdateAtCoincidence(LoopTest):
    """Loop settings bound by CHAN_UPDATE land on the sample of a short-cycle restart, a
    secondary wrap and an epoch, with the loop's rates for that boundary discarded."""

    async def body(self):
        await self.bring_up()
        await self.require_loop_unit()
        await self.load_secondary(2, [1, 1, 0, 1])

        # A 100-chip code at a quarter chip per sample has 400-sample periods
        code = codes.lfsr(5, TAPS5, 0x1F, length=100, short=25, sec_slot=2)
        now = await self.sample_count()
        start = now + 4096
        await self.command(commands.chan_code(30, code))
        await self.command(commands.chan_start(30, 0, rate_word(0.0123), 1 << 30, 0, 0, start,
                                               spacing=7, loop_enable=True, sec_index=1))
        await self.close_loop(30, 400 / FS, 1, pll_bw=100.0, dll_bw=5.0, spacing=7)

        # Secondary index 0 comes back at period 3 + 4k, and an epoch falls on every period
        periods = max(0, -(-(now + 8000 - start - 1200) // 1600))
        wrap = start + 400 * (3 + 4 * periods)
        await self.command(commands.epoch(400, wrap))
        await self.wait_count(wrap - 300)
        changed = rate_word(-0.01)
        await self.command(commands.chan_loop(30, loop.loop_coefficients(50.0, 2.0, 400 / FS * 1e3,
                                                                         spacing=7),
                                              enable=True, cn0_window=10, phase_lock=0x80,
                                              code_lock=48))
        await self.command(commands.chan_update(30, carrier_rate=changed, loop=True))
        await self.axil.wait_dispatcher_idle()
        applied = await self.sample_count()
        assert applied + 16 < wrap, f"update reached sample {applied}, wrap at {wrap}"
        await self.wait_count(wrap + 1600)
        await self.dumps.drain()
        await self.rings[regs.RING_MEAS].drain()

        # The dump closed by the update is short with the old tag, and later dumps carry the new
        dumps = self.channel_dumps(30, 1)
        closing = [d for d in dumps if d.boundary_count == wrap]
        assert closing and closing[0].tag == 1, f"dump closed at the wrap: {closing}"
        after = [d for d in dumps if d.boundary_count > wrap]
        assert after and all(d.tag == 2 for d in after), f"tags after the wrap {[d.tag for d in after]}"

        # Epochs: before the update, the commanded rate alone, then the new loop's rates
        records_30 = [m for m in self.rings[regs.RING_MEAS].records if m.channel == 30]
        rates = [m.carrier_rate for m in records_30[:4]]
        self.progress("carrier rates at the epochs from the wrap: %s", [hex(r) for r in rates])
        assert len(rates) >= 3, f"{len(rates)} measurements"
        assert rates[0] != changed, "the epoch on the update sample shows the new rate"
        assert rates[1] == changed, "the loop's rate for the update boundary was not discarded"
        assert rates[2] != changed, "the loop did not run with the new settings"
        status = await self.status(30)
        assert status["tag"] == 2, f"CHAN_STATUS {status}"
