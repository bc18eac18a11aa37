# Top-level loop and bit-sync tests on synthetic signals

import numpy as np
import pyuvm

from env import regs
from azmodel import codes, commands, frontend, loop, records
from env.env import AzTest

FS = frontend.FS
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

    def report_channel(self, channel):
        """Log a channel's last prompts and its events, to explain a failure."""
        dumps = self.dumps.records
        last = [(d.seq, d.boundary_count, tuple(int(v) for v in d.sums[2])) for d in dumps
                if d.channel == channel][-4:]
        self.progress("channel %d last dumps (seq, boundary, prompt): %s", channel, last)
        for record in self.events.records:
            if record.channel == channel or record.event_type == records.EV_CMD_REJECTED:
                self.progress("event %s %s", record.name, record.fields())

    def channel_dumps(self, channel, gen):
        return [r for r in self.dumps.records if r.channel == channel and r.gen == gen]

    def events_of(self, event_type, channel):
        return [r for r in self.events.records if r.event_type == event_type
                and r.channel == channel]

    async def close_loop(self, channel, period_s, dump_periods, pll_bw, dll_bw, spacing,
                         fll_bw=0.0, cn0_window=10, pilot=False, phase_lock=0x80):
        """Stage loop settings and bind them with a CHAN_UPDATE."""
        dump_ms = period_s * dump_periods * 1e3
        words = loop.loop_coefficients(pll_bw, dll_bw, dump_ms, spacing=spacing, fll_bw=fll_bw)
        await self.command(commands.chan_loop(channel, words, enable=True, pilot=pilot,
                                              fll=bool(fll_bw), cn0_window=cn0_window,
                                              phase_lock=phase_lock, code_lock=3 * 16, aiding=0))
        await self.command(commands.chan_update(channel, loop=True))
        await self.axil.wait_dispatcher_idle()


@pyuvm.test(timeout_time=1500, timeout_unit="us")
class LoopsCloseAndHold(LoopTest):
    """Two channels on both bands run their loops on the signal, lock and hold lock.

    A 15-chip code with 60-sample periods keeps the run to a few thousand samples. The loop
    dynamics are measured at unit level, so here each channel starts on its signal and the test
    checks that rates reach the correlator, locks and C/N0 are reported and dumps keep flowing."""

    async def body(self):
        # The code repeats every 60 samples and the Doppler makes whole cycles over the player,
        # so the replay has no phase step
        length = 60 * 1024
        doppler = [3 * FS / length, -5 * FS / length]
        taps4 = codes.taps_from_exponents(4, [1])
        plan_codes = [codes.lfsr(4, taps4, 0xF), codes.lfsr(4, taps4, 0x9)]
        rng = np.random.default_rng(self.seed)
        bands = [frontend.signal(rng, length, codes.code_chips(c), chip_rate=0.25 * FS,
                                 doppler_hz=d, cn0_dbhz=66.0) for c, d in zip(plan_codes, doppler)]
        samples = frontend.sample_words(bands[0][0], bands[0][1], bands[1][0], bands[1][1])
        await self.bring_up(samples=samples)
        await self.require_loop_unit()
        band1 = 1 if self.num_bands > 1 else 0
        plan = [(12, 0, 0.05), (71, band1, -0.04)]
        now = await self.sample_count()
        start = now + 256

        # Start each channel on its signal's carrier phase, a little off its code phase
        index = self.player_index(start)
        for channel, band, error in plan:
            phase = index * 0.25 + error
            chip = int(np.floor(phase)) % 15
            fraction = int((phase - np.floor(phase)) * 2**32)
            carrier_phase = rate_word(doppler[band] * index / FS % 1.0)
            await self.command(commands.chan_code(channel, plan_codes[band]))
            await self.command(commands.chan_start(channel, band, rate_word(doppler[band] / FS),
                                                   1 << 30, fraction, chip, start,
                                                   carrier_phase, spacing=7, loop_enable=True,
                                                   dump_periods=2))
        # The 3-bit carrier table leaves up to 22.5 degrees that a 15 Hz loop does not remove
        # in this run, so the phase-lock threshold is cos 2 theta above 1/4
        for channel, *_ in plan:
            await self.close_loop(channel, 60 / FS, 2, pll_bw=15.0, dll_bw=2.0, spacing=7,
                                  phase_lock=0x40)
        await self.command(commands.epoch(600, start + 600))
        self.progress("loops of channels %s bound, start at sample %d",
                      [p[0] for p in plan], start)

        # Locked within the first 60 dumps, and still so with a C/N0 window and an epoch after
        # the later lock, with the loops' rates in the measurements
        locked = {}
        deadline = start + 60 * 120
        for channel, *_ in plan:
            now = await self.sample_count()
            event = await self.wait_event(
                lambda r, c=channel: r.event_type == records.EV_LOCK and r.channel == c
                and r.fields()["phase_lock"] and r.fields()["code_lock"],
                timeout_cycles=max(deadline - now + 120, 64) * regs.FE_RATIO)
            locked[channel] = event.fields()["count"]
            assert locked[channel] <= deadline, \
                f"channel {channel} locked at sample {locked[channel]}, after 60 dumps ({deadline})"
        await self.wait_count(max(locked.values()) + 10 * 120)
        await self.dumps.drain()
        await self.events.drain()
        await self.rings[regs.RING_MEAS].drain()
        for channel, band, _ in plan:
            status = await self.status(channel)
            self.progress("channel %d locked at sample %d: %s", channel, locked[channel], status)
            self.report_channel(channel)
            assert status["phase_lock"] and status["code_lock"], f"channel {channel}: {status}"
            assert status["cn0"] > 50.0, f"channel {channel}: C/N0 {status['cn0']}"
            locks = self.events_of(records.EV_LOCK, channel)
            assert locks and locks[-1].fields()["phase_lock"] and locks[-1].fields()["code_lock"]
            rates = {m.carrier_rate for m in self.rings[regs.RING_MEAS].records
                     if m.channel == channel}
            self.progress("channel %d carrier rates at the epochs: %s", channel,
                          sorted(hex(r) for r in rates))
            assert rates and rates != {rate_word(doppler[band] / FS)}, \
                f"channel {channel}: no loop rate reached the correlator"

        # Hold lock with dumps still delivered
        held = {c: len(self.channel_dumps(c, 1)) for c, *_ in plan}
        await self.wait_count(await self.sample_count() + 30 * 120)
        await self.dumps.drain()
        await self.events.drain()
        for channel, *_ in plan:
            status = await self.status(channel)
            assert status["phase_lock"] and status["code_lock"], f"channel {channel} lost lock"
            dumps = self.channel_dumps(channel, 1)
            assert len(dumps) >= held[channel] + 25, f"channel {channel}: dumps stopped"
            prompt = np.array([d.sums[2] for d in dumps[-20:]], dtype=np.float64)
            ratio = np.mean(np.abs(prompt[:, 0])) / max(1.0, np.mean(np.abs(prompt[:, 1])))
            self.progress("channel %d held lock over %d more dumps, |I|/|Q| %.1f", channel,
                          len(dumps) - held[channel], ratio)
            assert ratio > 2.0, f"channel {channel}: prompt power not in I"
            loss = await self.axil.read(regs.chan_loss(channel))
            assert loss == 0, f"channel {channel}: CHAN_LOSS 0x{loss:08x}"
        self.dumps.check()


@pyuvm.test(timeout_time=1500, timeout_unit="us")
class BitsyncAndSecondaryEvents(LoopTest):
    """BITSYNC on a channel with data, and SECONDARY_SEARCH with apply on a channel that names
    a secondary slot but tracks without it.

    Both channels run one-period dumps of a 15-chip code (60 samples) in place of 1 ms, so the
    engine sees the same sequence of dumps in a fraction of the time. The search channel's
    dumps are compared with the model before and after the applied phase."""

    async def body(self):
        # Data bits of two periods on band 0 and a 5-chip secondary code on band 1, all
        # repeating over the 60,000 samples of the player with whole Doppler cycles
        period = 60
        length = 1000 * period
        data = [0, 1, 1, 0, 1, 0, 0, 0, 1, 1]
        secondary = [0, 0, 1, 1, 0]
        doppler = [FS / length, -2 * FS / length]
        band1 = 1 if self.num_bands > 1 else 0
        taps4 = codes.taps_from_exponents(4, [1])
        rng = np.random.default_rng(self.seed)
        data_code = codes.lfsr(4, taps4, 0xF)

        # The search channel names slot 1 but does not wipe the secondary code off
        sec_code = codes.CodeDef(codes.CODE_LFSR, 15, a_stages=4, a_taps=taps4, a_init=0x9,
                                 sec_enable=False, sec_slot=1)
        i0, q0 = frontend.signal(rng, length, codes.code_chips(data_code), chip_rate=0.25 * FS,
                                 doppler_hz=doppler[0], cn0_dbhz=64.0, data=data, data_chips=30)
        i1, q1 = frontend.signal(rng, length, codes.code_chips(sec_code), chip_rate=0.25 * FS,
                                 doppler_hz=doppler[1], cn0_dbhz=64.0, secondary=secondary)
        if not band1:
            i1, q1 = i0, q0
            doppler[1] = doppler[0]
        await self.bring_up(samples=frontend.sample_words(i0, q0, i1, q1))
        await self.require_loop_unit()
        await self.load_secondary(1, secondary)

        # Start both channels on a period boundary and on the carrier phase of the replay
        now = await self.sample_count()
        start = now + 256
        start += -self.player_index(start) % period
        index = self.player_index(start)
        start_period = index // period
        for channel, band, code in ((30, 0, data_code), (31, band1, sec_code)):
            await self.command(commands.chan_code(channel, code))
            await self.command(commands.chan_start(
                channel, band, rate_word(doppler[band] / FS), 1 << 30, 0, 0, start,
                rate_word(doppler[band] * index / FS % 1.0), spacing=15))
        model = self.scoreboard.start(31, sec_code, start, band=band1, code_rate=1 << 30,
                                      carrier_rate=rate_word(doppler[band1] / FS),
                                      carrier_phase=rate_word(doppler[band1] * index / FS % 1.0),
                                      spacing=15, secondary=secondary, sec_enable=False)
        await self.wait_count(start + 4 * period)
        await self.command(commands.bitsync(30, tint_ms=1, periods_per_bit=2, margin=1.0,
                                            min_sums=8, max_sums=40))
        await self.command(commands.secondary_search(31, 10, apply=True))
        await self.axil.wait_dispatcher_idle()
        executed = await self.sample_count()
        assert (await self.status(30))["bitsync"], "CHAN_STATUS shows no bit sync running"

        # The decided edge follows from the first summed dump and the bit pattern
        event = await self.wait_event(lambda r: r.event_type == records.EV_BITSYNC
                                      and r.channel == 30, timeout_cycles=300_000)
        fields = event.fields()
        self.progress("BITSYNC: %s", {k: v for k, v in fields.items() if k != "signs"})
        assert fields["status"] == 1, f"bit sync not decided: {fields}"
        first_start = start + fields["first_seq"] * period
        assert executed - 2 * period < first_start <= executed + period, \
            f"first summed dump starts at {first_start}, command executed near {executed}"
        first_period = (start_period + fields["first_seq"]) % (2 * len(data))
        assert fields["edge"] == (1 if first_period % 2 == 0 else 0), \
            f"edge {fields['edge']} for a first summed period {first_period}"
        bit = first_period // 2
        expected = [1 - 2 * data[(bit + k) % len(data)] for k in range(4)]
        polarity = fields["signs"][0] * expected[0]
        assert [polarity * s for s in fields["signs"][:4]] == expected, \
            f"signs {fields['signs'][:4]}, data {expected}"
        assert not (await self.status(30))["bitsync"], "bit sync still running after its event"

        # The secondary phase is the index of the first of the 10 correlated periods, whose
        # last boundary is in words 2 and 3
        try:
            event = await self.wait_event(lambda r: r.event_type == records.EV_SECONDARY
                                          and r.channel == 31, timeout_cycles=300_000)
        finally:
            self.report_channel(31)
        fields = event.fields()
        self.progress("SECONDARY: %s, last boundary %d", fields, event.words23)
        assert fields["status"] == 1 and fields["applied"] == 1
        last = event.words23
        assert executed - 2 * period < last - 10 * period <= executed + period, \
            f"last correlated boundary {last}, search executed near {executed}"
        first = (round(self.player_index(last) / period) - 10) % len(secondary)
        assert fields["phase"] == first, f"phase {fields['phase']}, signal period index {first}"
        assert fields["magnitude"] == 10

        # The phase applies at the boundary after the last correlated one, with the index of
        # the signal's period there, and the code stays on
        applied = (first + 10 + 1) % len(secondary)
        model.secondary_phase(last + 1, applied)
        await self.wait_count(last + 16 * period)
        compared = await self.check_dumps(margin_samples=4 * period)
        dumps = self.channel_dumps(31, 1)
        prompts = {d.boundary_count - period: int(d.sums[2][0]) for d in dumps}
        after = [prompts[b] for b in range(last + period, last + 15 * period, period)]
        self.progress("channel 31: %d dumps match the model, prompts after the apply %s",
                      compared, after[:6])
        assert all(np.sign(p) == np.sign(after[0]) for p in after), \
            f"prompts after the applied phase still carry the secondary code: {after}"
        before = [prompts[b] * (1 - 2 * secondary[(round(self.player_index(b) / period))
                                                  % len(secondary)])
                  for b in range(last - 10 * period, last + period, period)]
        assert len({np.sign(p) for p in before}) == 1, f"prompts before the apply {before}"


@pyuvm.test(timeout_time=1500, timeout_unit="us")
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
        start = now + 256
        await self.command(commands.chan_code(30, code))
        await self.command(commands.chan_start(30, 0, rate_word(0.0123), 1 << 30, 0, 0, start,
                                               spacing=7, loop_enable=True, sec_index=1))
        # A zero DLL gain and no aiding keep the code rate, so the boundaries stay predictable
        await self.close_loop(30, 400 / FS, 1, pll_bw=15.0, dll_bw=0.0, spacing=7)

        # Secondary index 0 comes back at period 3 + 4k, and an epoch falls on every period
        periods = max(0, -(-(now + 1400 - start - 1200) // 1600))
        wrap = start + 400 * (3 + 4 * periods)
        await self.command(commands.epoch(400, wrap))
        await self.wait_count(wrap - 380)
        changed = rate_word(-0.01)
        await self.command(commands.chan_loop(30, loop.loop_coefficients(10.0, 0.0, 400 / FS * 1e3,
                                                                         spacing=7),
                                              enable=True, cn0_window=10, phase_lock=0x80,
                                              code_lock=48))
        await self.command(commands.chan_update(30, carrier_rate=changed, loop=True))
        await self.axil.wait_dispatcher_idle()
        applied = await self.sample_count()
        assert applied + 16 < wrap, f"update reached sample {applied}, wrap at {wrap}"
        await self.wait_count(wrap + 1300)
        await self.dumps.drain()
        await self.rings[regs.RING_MEAS].drain()

        # The dump closed by the update is short with the old tag, and later dumps carry the new
        dumps = self.channel_dumps(30, 1)
        self.progress("start %d, wrap %d, update seen at %d, boundaries %s", start, wrap, applied,
                      [(d.boundary_count, d.tag, d.short) for d in dumps[-8:]])
        self.report_channel(30)
        closing = [d for d in dumps if d.boundary_count == wrap]
        assert closing and closing[0].tag == 1, f"dump closed at the wrap: {closing}"
        after = [d for d in dumps if d.boundary_count > wrap]
        assert after and all(d.tag == 2 for d in after), f"tags after the wrap {[d.tag for d in after]}"

        # Epochs: before the update, the commanded rate alone until the loop's first write of
        # the update's tag applies, then the new loop's rates
        records_30 = [m for m in self.rings[regs.RING_MEAS].records if m.channel == 30]
        rates = [m.carrier_rate for m in records_30[:4]]
        self.progress("carrier rates at the epochs from the wrap: %s", [hex(r) for r in rates])
        assert len(rates) >= 4, f"{len(rates)} measurements"
        assert rates[0] != changed, "the epoch on the update sample shows the new rate"
        assert rates[1] == changed, "the loop's rate for the update boundary was not discarded"
        assert rates[2] == changed, "a write of the old tag overwrote the commanded rate"
        assert rates[3] != changed, "the loop did not run with the new settings"
        status = await self.status(30)
        assert status["tag"] == 2, f"CHAN_STATUS {status}"
