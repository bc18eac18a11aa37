# Top-level throughput tests: 104 channels at 10.23 Mcps with write-ready held at 25%

from collections import Counter

import numpy as np
import pyuvm

from env import regs
from azmodel import acq, codes, commands, records
from env.env import AzTest
from test_top_acq import (BAND2_CHIPS, BAND2_CODE, BAND2_SIGNAL, BAND2_STEP, BAND2_BINS,
                          INPUT_PER_MS, AcqTopTest, band_two_first_bin, detected)

CHIPS_PER_SAMPLE = 1 << 30
PERIOD_SAMPLES = 4092
PERIODS = 3
START_LEAD = 512

# Spread load: in every slice, contexts 0 to 8 close their dumps together every 510 chips
COMMON_DUMP_CHIPS = 510
COMMON_DUMP_SAMPLES = 4 * COMMON_DUMP_CHIPS
TOGETHER = 9
TAPS5 = codes.taps_from_exponents(5, [3])
TAPS6 = codes.taps_from_exponents(6, [5])
TAPS7 = codes.taps_from_exponents(7, [3])
TAPS7B = codes.taps_from_exponents(7, [1, 2, 3])
TAPS8 = codes.taps_from_exponents(8, [4, 5, 6])
TAPS8B = codes.taps_from_exponents(8, [1, 5, 6])
TAPS9 = codes.taps_from_exponents(9, [5])
TAPS10 = codes.taps_from_exponents(10, [3])
TAPS10B = codes.taps_from_exponents(10, [2, 3, 6, 8, 9])

# Slices 0 and 1 close on one sample and slices 2 and 3 on the two samples after it
SLICE_OFFSETS = (0, 0, 1, 2, 13, 77, 150, 301)
SPREAD_LEAD = 600
SPREAD_STARTS = 1000
TOGETHER_WINDOW = 600
CLOSE_MARGIN = 200
CODE_DOPPLER = 3400
CARRIER_SPAN = 0x0080_0000


def together_codes(slice_index):
    """Codes whose lengths divide COMMON_DUMP_CHIPS, with initial states that differ by slice."""
    s = slice_index + 1
    return [
        codes.lfsr(6, TAPS6, 0x2B ^ s, length=34),
        codes.lfsr(6, TAPS6, 0x15 ^ s, length=51),
        codes.lfsr(7, TAPS7, 0x41 ^ s, length=85),
        codes.gold(TAPS7, TAPS7B, 0x7F, 0x15 ^ s, len=102, stages_a=7, stages_b=7),
        codes.lfsr(8, TAPS8, 0x9C ^ s, length=170),
        codes.lfsr(8, TAPS8, 0xFF ^ s),
        codes.gold(TAPS8, TAPS8B, 0xFF, 0x5A ^ s, len=255, stages_a=8, stages_b=8),
        codes.lfsr(9, TAPS9, 0x1FF ^ s, length=510),
        codes.lfsr(10, TAPS10, 0x3A5 ^ s, length=510, short=255),
    ]


def spread_code(index):
    """Codes of 31 to 1,023 chips, m-sequences, Gold, truncated and short-cycled."""
    s = index + 1
    choices = [
        codes.lfsr(5, TAPS5, 0x1F ^ (s & 0xF)),
        codes.lfsr(6, TAPS6, 0x3F ^ s, length=47),
        codes.lfsr(6, TAPS6, 0x21 ^ s),
        codes.lfsr(7, TAPS7, 0x55 ^ s, length=93),
        codes.gold(TAPS7, TAPS7B, 0x7F, 0x33 ^ s, len=127, stages_a=7, stages_b=7),
        codes.lfsr(8, TAPS8, 0xA1 ^ s, length=200),
        codes.lfsr(9, TAPS9, 0x123 ^ s, length=333),
        codes.lfsr(9, TAPS9, 0x1F0 ^ s),
        codes.lfsr(10, TAPS10, 0x2C9 ^ s, length=700, short=350),
        codes.gold(TAPS10, TAPS10B, 0x3FF, 0x1A5 ^ s, len=1000, stages_a=10, stages_b=10),
        codes.gps_ca(index % 32 + 1),
    ]
    return choices[index % len(choices)]


def phase_before_boundary(samples, rng):
    """Chips to go and fraction that put the first boundary exactly samples after the start at
    a quarter chip per sample: (4 m - samples) quarters <= fraction / 2^30 < that + 1."""
    chips = -(-samples // 4)
    quarters = 4 * chips - samples
    return chips, int(rng.integers(quarters << 30, (quarters + 1) << 30))


def samples_to_boundary(length, chip, fraction, rate):
    """Samples from a start on chip and fraction to the first boundary, where the prompt chip
    wraps to 0 (Interface specification, Code-period boundaries and dumps)."""
    return -(-((length - chip) * 2**32 - fraction) // rate)


class LoadTest(AzTest):
    rings_log2 = (10, 6, 4, 8)

    async def check_clean(self):
        """No sample skipped, no late start and no dump, copy, event or ring write lost."""
        await self.events.drain()
        late = [r for r in self.events.records if r.event_type == records.EV_LATE_START]
        assert not late, f"{len(late)} late starts"
        err = await self.axil.read(regs.ERR_STATUS)
        bad = err & (1 << regs.ERR_DISCONTINUITY | 1 << regs.ERR_DUMP_LOST | 1 << regs.ERR_DUMP_COPY_LOST
                     | 1 << regs.ERR_EVENTS_LOST | 1 << regs.ERR_LATE_START | 0xF << regs.ERR_RING_WRITE)
        assert not bad, f"ERR_STATUS 0x{err:x}"
        losses = [c for c in range(regs.NUM_CHANNELS) if await self.axil.read(regs.chan_loss(c))]
        assert not losses, f"channels with losses: {losses}"
        assert await self.axil.read(regs.DISCONTINUITY_COUNT) == 0, "samples skipped"


@pyuvm.test(timeout_time=200_000, timeout_unit="us")
class FullLoad(LoadTest):
    """104 channels of 1,023-chip codes, a dump every period, AXI write-ready at 25%."""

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
        for period in range(1, PERIODS + 1):
            await self.wait_count(start + period * PERIOD_SAMPLES + 200)
            self.progress("period %d: %d dump records so far", period, len(self.dumps.records))
        compared = await self.check_dumps(margin_samples=1500)
        assert compared >= regs.NUM_CHANNELS * PERIODS, f"only {compared} dumps compared"
        await self.check_clean()
        self.progress("%d dumps from 104 channels delivered bit-exact, none lost", compared)


@pyuvm.test(timeout_time=200_000, timeout_unit="us")
class SpreadLoad(LoadTest):
    """104 channels with spread start samples, start chips, code phases, code lengths, code
    rates and dump lengths, AXI write-ready at 25%. In every slice nine channels of different
    code lengths close their dumps in one slice pass, each slice on its own sample or with one
    other, and the other 32 channels close on samples of their own."""

    def plan(self, first_start, end, band1):
        """(channel, code, start sample, settings) of every channel, by start sample."""
        rng = np.random.default_rng(self.seed)
        first_close = first_start + TOGETHER_WINDOW
        plan = []
        for slice_index in range(regs.NUM_CHANNELS // 13):
            close = first_close + SLICE_OFFSETS[slice_index]
            for context in range(13):
                channel = 13 * slice_index + context
                settings = dict(band=int(rng.integers(0, 2)) * band1, spacing=int(rng.integers(0, 16)),
                                carrier_rate=int(rng.integers(-CARRIER_SPAN, CARRIER_SPAN)) & 0xFFFF_FFFF,
                                carrier_phase=int(rng.integers(0, 2**32)),
                                fraction=int(rng.integers(0, 2**32)))
                if context < TOGETHER:
                    # Name the start so that the first boundary falls on the slice's sample
                    code = together_codes(slice_index)[context]
                    rate = CHIPS_PER_SAMPLE
                    lead = int(rng.integers(1, min(4 * (code.length - 1), TOGETHER_WINDOW) + 1))
                    to_go, settings["fraction"] = phase_before_boundary(lead, rng)
                    chip = code.length - to_go
                    assert samples_to_boundary(code.length, chip, settings["fraction"], rate) == lead
                    start = close - lead
                    periods = COMMON_DUMP_CHIPS // code.length
                else:
                    # Put the first boundary at least CLOSE_MARGIN before the end
                    code = spread_code(channel)
                    rate = CHIPS_PER_SAMPLE + int(rng.integers(-CODE_DOPPLER, CODE_DOPPLER))
                    start = first_start + int(rng.integers(0, SPREAD_STARTS))
                    lowest = max(0, code.length - (end - start - CLOSE_MARGIN) // 4)
                    chip = int(rng.integers(lowest, code.length))
                    dump_samples = int(rng.integers(500, 1800))
                    periods = int(np.clip(round(dump_samples / (4 * code.length)), 1, 255))
                settings.update(chip=chip, code_rate=rate, dump_periods=periods)
                plan.append((channel, code, start, settings))
        return sorted(plan, key=lambda entry: entry[2])

    async def body(self):
        await self.bring_up(samples=self.noise_words(1 << 14))
        self.mem.backpressure("quarter")
        band1 = 1 if self.num_bands > 1 else 0
        now = await self.sample_count()
        end = now + SPREAD_LEAD + TOGETHER_WINDOW + max(SLICE_OFFSETS) + COMMON_DUMP_SAMPLES + 16
        plan = self.plan(now + SPREAD_LEAD, end, band1)
        first, last = plan[0][2], plan[-1][2]
        assert first > now + SPREAD_LEAD // 2, f"first start {first} too near sample {now}"

        # Push every code, then the starts in the order of their start samples
        for channel, code, _, _ in plan:
            await self.command(commands.chan_code(channel, code))
        for channel, code, start, settings in plan:
            await self.start_coded(channel, code, start, **settings)
        pushed = await self.sample_count()
        self.progress("208 commands pushed by sample %d, channels start at %d to %d", pushed,
                      first, last)
        await self.wait_count(end)
        compared = await self.check_dumps(margin_samples=1500)

        # Count the model's closes by slice pass, to show that the plan spreads and gathers them
        closes = Counter()
        for channel, model in self.scoreboard.models.items():
            closed = [d.boundary_count for d in model.dumps if d.boundary_count < end]
            assert closed, f"channel {channel} closed no dump before sample {end}"
            for count in closed:
                closes[(channel // 13, count)] += 1
        expected = sum(closes.values())
        busiest = [max(n for (s, _), n in closes.items() if s == slice_index)
                   for slice_index in range(regs.NUM_CHANNELS // 13)]
        samples = len({count for _, count in closes})
        self.progress("%d dumps closed on %d samples; most in one pass of each slice: %s",
                      expected, samples, busiest)
        assert compared >= expected, f"{compared} dumps compared, the model closed {expected}"
        assert min(busiest) >= TOGETHER, f"fewer than {TOGETHER} closes in one pass: {busiest}"
        assert samples >= expected // 3, f"{expected} dumps closed on only {samples} samples"
        await self.check_clean()
        self.progress("%d dumps from 104 channels delivered bit-exact, none lost", compared)


# Three bands: C/A codes, Gold codes of another pair and phases of the band-2 code's m-sequence,
# each band with Dopplers of its own
BAND0_SIGNAL = (codes.code_chips(codes.gps_ca(19)), 1.023e6, 2000.0, 321.0, 45.0)
CAPTURE_AFTER_START = 200
ACQ_JOB = 1


def band_code(channel, band):
    s = channel // 3 + 1
    if band == 0:
        return codes.gps_ca(s % 32 + 1)
    if band == 1:
        return codes.gold(TAPS10, TAPS10B, 0x3FF, 0x1A5 ^ s, len=1023, stages_a=10, stages_b=10)
    return codes.lfsr(10, TAPS10, 0x2C9 ^ (37 * s & 0x3FF))


def band_carrier(channel, band):
    if band == 0:
        return (channel * 7919) << 12
    if band == 1:
        return -((channel * 6007) << 12) & 0xFFFF_FFFF
    return (0x0040_0000 - channel * 3001 * 256) & 0xFFFF_FFFF


@pyuvm.test(timeout_time=4000, timeout_unit="us")
class ThreeBandLoad(AcqTopTest, LoadTest):
    """104 channels of 1,023-chip codes spread over the three bands, a dump every period and AXI
    write-ready held at 25%, while band 2 is captured and searched for a code that only band 2
    carries."""

    rings_log2 = (12, 6, 4, 8)
    drain_dumps = True

    async def body(self):
        assert self.num_bands == 3, "the test spreads its channels over three bands"
        await self.bring_up(samples=self.player_words(BAND0_SIGNAL, None, periods=1,
                                                      band2=BAND2_SIGNAL))
        self.mem.backpressure("quarter")
        now = await self.sample_count()
        start = now + START_LEAD

        # Start on chip 2, whose first window needs no slew, so that the dispatcher keeps up
        plan = []
        for channel in range(regs.NUM_CHANNELS):
            band = channel % 3
            plan.append((channel, band_code(channel, band),
                         dict(band=band, code_rate=CHIPS_PER_SAMPLE, chip=2, spacing=channel % 16,
                              carrier_rate=band_carrier(channel, band))))
        await self.start_all(plan, start)
        await self.axil.wait_dispatcher_idle()
        ready = await self.sample_count()
        assert ready < start, f"dispatcher still busy at sample {ready}, start at {start}"
        self.progress("104 channels on three bands start at sample %d", start)

        # Capture band 2 once the channels run, and search it for its own code
        capture = start + CAPTURE_AFTER_START
        first = band_two_first_bin()
        await self.acq(2, BAND2_CODE, 1023, first, BAND2_STEP, BAND2_BINS, job_id=ACQ_JOB,
                       capture_count=capture)
        timeout = self.capture_cycles(1) + (BAND2_BINS + 2) * acq.POINTS + 200_000
        got, _ = await self.wait_acq_record(ACQ_JOB, timeout)
        want = self.model_record(2, capture, 1, 0, BAND2_CHIPS, 1023, first, BAND2_STEP,
                                 BAND2_BINS, 1, 1, ACQ_JOB, 0)
        self.check_record(got, want, capture + INPUT_PER_MS)
        others = [self.band_two_probe(capture, 1, 0, first, band=band) for band in (0, 1)]
        self.progress("band-2 code: peak %s over noise floor %d in band 2, %s in bands 0 and 1",
                      got.peaks[0], got.noise_floor, [(p.peaks[0], p.noise_floor) for p in others])
        assert detected(want), f"the model does not find the band-2 code in band 2: {want}"
        assert not any(detected(p, None) for p in others), "a band other than 2 has the code"

        # Every dump up to the search's end, in order and none lost
        compared = await self.check_dumps(margin_samples=1500)
        closed = sum(len(m.dumps) for m in self.scoreboard.models.values())
        assert compared >= regs.NUM_CHANNELS * (INPUT_PER_MS // 4092), \
            f"only {compared} dumps compared"
        await self.check_clean()
        await self.check_done()
        self.progress("%d dumps from 104 channels on three bands delivered bit-exact, none lost, "
                      "with the model closing %d", compared, closed)
