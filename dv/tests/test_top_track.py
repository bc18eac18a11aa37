# Top-level tracking tests: codes on both bands, updates, stop and start, epochs

import numpy as np
import pyuvm

from env import regs
from azmodel import codes, commands, frontend, records
from env.env import AzTest

RATE_1023 = 1 << 30
TAPS5 = codes.taps_from_exponents(5, [3])
TAPS5B = codes.taps_from_exponents(5, [1, 2, 3])
TAPS7 = codes.taps_from_exponents(7, [3])
TAPS9 = codes.taps_from_exponents(9, [5])
TAPS10 = codes.taps_from_exponents(10, [3])


def rate(chips_per_sample):
    return int(chips_per_sample * 2**32)


class TrackTest(AzTest):
    def signal_words(self, n, band_codes, rates):
        """Noise with one code per band, so the prompt sums carry a correlation peak."""
        rng = np.random.default_rng(self.seed)
        bands = []
        for chips, chips_per_sample in zip(band_codes, rates):
            i, q = frontend.signal(rng, n, chips, chip_rate=chips_per_sample * frontend.FS,
                                   cn0_dbhz=60.0, doppler_hz=250.0)
            bands.append((i, q))
        return frontend.sample_words(bands[0][0], bands[0][1], bands[1][0], bands[1][1])

    async def wait_after_boundary(self, channel, margin=16):
        """Wait until just after a boundary; return (count, next boundary)."""
        now = await self.sample_count()
        boundary = self.next_boundary(channel, now + 64)
        await self.wait_count(boundary + margin)
        now = await self.sample_count()
        return now, self.next_boundary(channel, now + 1)

    async def update_between_boundaries(self, channel, **fields):
        """Push a CHAN_UPDATE right after a boundary and mirror it in the model."""
        before, boundary = await self.wait_after_boundary(channel)
        await self.command(commands.chan_update(channel, **fields))
        await self.axil.wait_dispatcher_idle()
        after = await self.sample_count()
        assert after + 16 < boundary, f"update reached sample {after}, too near boundary {boundary}"
        self.scoreboard.update(channel, after, **fields)
        return boundary


@pyuvm.test(timeout_time=40000, timeout_unit="us")
class LfsrCodes(TrackTest):
    """m-sequence, Gold, truncated and short-cycled codes with secondary codes and BOC on both bands."""

    async def body(self):
        band1 = 1 if self.num_bands > 1 else 0
        gold31 = codes.gold(TAPS5, TAPS5B, 0x1F, 0x0B, len=31, stages_a=5, stages_b=5)
        samples = self.signal_words(1 << 15, [codes.code_chips(gold31), codes.code_chips(codes.gps_ca(3))],
                                    [0.4, 0.45])
        await self.bring_up(samples=samples)
        await self.load_secondary(0, [1, 0, 0, 1, 1, 1, 0, 1, 0, 0, 0, 0, 1, 0, 1, 1, 0, 0, 1, 0])
        await self.load_secondary(1, [0, 1, 1, 0, 1, 0, 0])
        now = await self.sample_count()
        start = now + 512
        plan = [
            (0, codes.lfsr(5, TAPS5, 0x1F), 0, dict(code_rate=rate(0.4))),
            (1, gold31, band1, dict(code_rate=rate(0.4), carrier_rate=rate(0.01), spacing=7)),
            (2, codes.gps_ca(3), band1, dict(code_rate=rate(0.45), chip=1000, fraction=0x4000_0000)),
            (13, codes.lfsr(7, TAPS7, 0x55, length=100), 0,
             dict(code_rate=rate(0.3), chip=37, fraction=0x9000_0000, spacing=3,
                  carrier_rate=rate(-0.02), carrier_phase=0x6000_0000)),
            (27, codes.gold(TAPS7, codes.taps_from_exponents(7, [1, 2, 3]), 0x7F, 0x11, len=150,
                            stages_a=7, stages_b=7, short_a=50), band1,
             dict(code_rate=rate(0.35), spacing=1)),
            (40, codes.lfsr(9, TAPS9, 0x1FF, length=255, boc=1, sec_slot=0), 0,
             dict(code_rate=rate(0.2), sec_index=5, spacing=0)),
            (53, codes.gold(TAPS5, TAPS5B, 0x1F, 0x03, len=31, stages_a=5, stages_b=5, boc=2,
                            sec_slot=1), band1,
             dict(code_rate=rate(0.1), sec_index=6, chip=30, fraction=0xF000_0000, spacing=15)),
            (103, codes.lfsr(9, TAPS9, 0x0F3, length=511), 0,
             dict(code_rate=rate(0.45), chip=400, dump_periods=3)),
        ]
        for channel, code, band, kwargs in plan:
            await self.start_channel(channel, code, start, band=band, **kwargs)
        self.progress("%d channels start at sample %d", len(plan), start)
        await self.wait_count(start + 3800)
        compared = await self.check_dumps()
        per_channel = {c: len(self.scoreboard.dumps[(c, 1)]) for c, _, _, _ in plan}
        self.progress("dumps per channel: %s", per_channel)
        assert all(n >= 2 for n in per_channel.values()), "a channel delivered fewer than 2 dumps"
        prompt = abs(complex(*self.scoreboard.dumps[(1, 1)][-1].sums[2]))
        late = abs(complex(*self.scoreboard.dumps[(1, 1)][-1].sums[4]))
        self.progress("gold 31 on its own signal: |prompt| %.0f, |very late| %.0f", prompt, late)
        assert compared >= 40


@pyuvm.test(timeout_time=40000, timeout_unit="us")
class ChanUpdateAtBoundary(TrackTest):
    """Updates apply at the next boundary, close a multi-period dump short, and merge."""

    async def body(self):
        code = codes.gold(TAPS7, codes.taps_from_exponents(7, [1, 2, 3]), 0x7F, 0x15, len=127,
                          stages_a=7, stages_b=7)
        await self.bring_up()
        now = await self.sample_count()
        await self.start_channel(7, code, now + 256, code_rate=rate(0.45), carrier_rate=rate(0.003))
        await self.start_channel(8, code, now + 256, code_rate=rate(0.45), dump_periods=4)

        # One-period dumps change rates and spacing at the boundary
        await self.update_between_boundaries(7, carrier_rate=rate(-0.004), code_rate=rate(0.46),
                                             spacing=4)
        self.progress("update of channel 7 placed")

        # A four-period dump closes short when an update lands inside it
        model = self.scoreboard.models[8]
        for _ in range(6):
            now, _ = await self.wait_after_boundary(8)
            self.scoreboard.advance(now)
            if model.open.whole and model.open.boundaries == 1:
                break
        await self.update_between_boundaries(8, dump_periods=2, carrier_rate=rate(0.001))
        self.progress("update of channel 8 placed inside a four-period dump")

        # Two updates before one boundary merge, and the later tag wins
        before, boundary = await self.wait_after_boundary(7)
        await self.command(commands.chan_update(7, spacing=9, carrier_rate=rate(0.002)))
        await self.command(commands.chan_update(7, spacing=12))
        await self.axil.wait_dispatcher_idle()
        after = await self.sample_count()
        assert after + 16 < boundary
        self.scoreboard.update(7, after, spacing=9, carrier_rate=rate(0.002))
        self.scoreboard.update(7, after, spacing=12)
        await self.wait_count(boundary + 3 * 290)
        await self.check_dumps()
        shorts = [r.seq for r in self.scoreboard.dumps[(8, 1)] if r.short]
        assert shorts, "no short dump on channel 8"
        tags = [r.tag for r in self.scoreboard.dumps[(7, 1)]]
        assert tags[-1] == 3, f"channel 7 tags {tags}"
        status = await self.axil.read(regs.chan_status(7))
        assert status & 1 and (status >> 8) & 0xFF == 3, f"CHAN_STATUS 0x{status:x}"


@pyuvm.test(timeout_time=40000, timeout_unit="us")
class UpdateOnCoincidence(TrackTest):
    """A chan_update on the sample where a short cycle, a secondary wrap and an epoch coincide."""

    async def body(self):
        await self.bring_up()
        await self.load_secondary(2, [1, 1, 0, 1])
        code = codes.lfsr(5, TAPS5, 0x1F, length=100, short=25, sec_slot=2)
        now = await self.sample_count()
        start = now + 256
        code_rate = rate(0.2)
        await self.start_channel(30, code, start, code_rate=code_rate, sec_index=1,
                                 carrier_rate=rate(0.0123), dump_periods=2)

        # Period 3 has secondary index 0, so its first sample is the wrap
        wrap = start + -(-3 * 100 * 2**32 // code_rate)
        await self.command(commands.epoch(1 << 40, wrap))
        self.scoreboard.epoch(wrap, 1 << 40, 1)
        await self.wait_count(start + -(-2 * 100 * 2**32 // code_rate) + 16)
        after = await self.sample_count()
        await self.command(commands.chan_update(30, carrier_rate=rate(-0.01), dump_periods=1,
                                                spacing=5, code_rate=rate(0.21)))
        await self.axil.wait_dispatcher_idle()
        applied = await self.sample_count()
        assert applied + 16 < wrap, f"update reached sample {applied}, boundary at {wrap}"
        self.scoreboard.update(30, applied, carrier_rate=rate(-0.01), dump_periods=1, spacing=5,
                               code_rate=rate(0.21))
        assert self.next_boundary(30, after) == wrap, "model boundary differs from the wrap sample"
        await self.wait_count(wrap + 1000)
        await self.check_dumps()
        assert await self.check_measurements(wrap + 1) == 1
        event = await self.wait_event(lambda r: r.event_type == records.EV_EPOCH)
        assert event.fields() == dict(number=0, count=wrap), f"epoch event {event.fields()}"
        dumps = self.scoreboard.dumps[(30, 1)]
        closing = [r for r in dumps if r.boundary_count == wrap]
        assert closing and closing[0].tag == 0 and closing[0].short, \
            "the dump closed by the update is not short with the old tag"
        self.progress("update, short-cycle restart, secondary wrap and epoch on sample %d", wrap)


@pyuvm.test(timeout_time=40000, timeout_unit="us")
class StopAndRestart(TrackTest):
    """chan_stop then chan_start with another code: a new generation starts clean."""

    async def body(self):
        await self.bring_up()
        first = codes.lfsr(7, TAPS7, 0x21, length=127)
        second = codes.gold(TAPS5, TAPS5B, 0x1F, 0x19, len=31, stages_a=5, stages_b=5, boc=1)
        now = await self.sample_count()
        await self.start_channel(66, first, now + 256, code_rate=rate(0.25), dump_periods=2)
        await self.start_channel(67, first, now + 256, code_rate=rate(0.25), band=1 if self.num_bands > 1 else 0)
        await self.wait_after_boundary(66)
        before, boundary = await self.wait_after_boundary(66)
        await self.command(commands.chan_stop(66))
        await self.axil.wait_dispatcher_idle()
        stopped = await self.sample_count()
        assert stopped + 16 < boundary
        self.scoreboard.stop(66, stopped)
        status = await self.axil.read(regs.chan_status(66))
        assert status & 1 == 0 and (status >> 1) & 0xF == 1, f"CHAN_STATUS 0x{status:x} after stop"
        restart = stopped + 256
        await self.start_channel(66, second, restart, code_rate=rate(0.4), chip=17, spacing=6)
        await self.wait_count(restart + 600)
        await self.check_dumps()
        gens = [r.gen for r in self.dumps.records if r.channel == 66]
        assert gens == sorted(gens) and set(gens) == {1, 2}, f"generations {gens}"
        assert self.scoreboard.dumps[(66, 2)][0].seq == 0
        self.progress("generation 2 started clean after %d dumps of generation 1",
                      len(self.scoreboard.dumps[(66, 1)]))


@pyuvm.test(timeout_time=40000, timeout_unit="us")
class EpochMeasurements(TrackTest):
    """Every active channel latches its phases on each epoch sample, bit-exact."""

    rings_log2 = (10, 6, 4, 8)

    async def body(self):
        await self.bring_up()
        now = await self.sample_count()
        start = now + 256
        plan = [(4, codes.lfsr(5, TAPS5, 0x1F), dict(code_rate=rate(0.4), carrier_rate=rate(0.013))),
                (17, codes.gps_ca(7), dict(code_rate=rate(0.45), chip=511, carrier_rate=rate(-0.2),
                                           carrier_phase=0xC000_0000)),
                (91, codes.lfsr(10, TAPS10, 0x2AB, length=700), dict(code_rate=rate(0.05), chip=699,
                                                                     fraction=0xFFFF_0000))]
        for channel, code, kwargs in plan:
            await self.start_channel(channel, code, start, **kwargs)
        period, first = 555, start + 333
        await self.command(commands.epoch(period, first))
        self.scoreboard.epoch(first, period, 64)
        await self.wait_count(first + 5 * period + 10)
        end = await self.sample_count()
        await self.check_dumps()
        count = await self.check_measurements(end)
        assert count >= 15, f"only {count} measurements compared"
        epoch_count = await self.axil.read64(regs.EPOCH_COUNT_LO)
        now = await self.sample_count()
        assert (epoch_count - first) % period == 0 and now - period < epoch_count <= now, \
            f"EPOCH_COUNT {epoch_count} at sample {now}"
        events = [r for r in self.events.records if r.event_type == records.EV_EPOCH]
        numbers = [(e.fields()["number"], e.fields()["count"]) for e in events]
        assert numbers[:5] == [(k, first + k * period) for k in range(5)], f"epoch events {numbers[:5]}"
        self.progress("%d measurements bit-exact over %d epochs", count, len(events))
