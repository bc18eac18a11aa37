# Top-level tests of sample timing: FE_TO_SLOT through PPS, time marks, sample gaps and a
# full sample FIFO

import numpy as np
import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from env import regs
from azmodel import acq, codes, commands, frontend, records
from env.env import AzTest

# The outer phases put the front-end edge just after and just before a core edge, so that the
# delay comes near both ends of its range of 42 to 43 cycles
PHASES_PS = (20, 150, 640, 1130, 1720, 1860)
SHORT_CODE = codes.lfsr(5, codes.taps_from_exponents(5, [3]), 0x1F)
FAST_RATE = int(0.4 * 2**32)
GOLD_127 = codes.gold(codes.taps_from_exponents(7, [3]), codes.taps_from_exponents(7, [1, 2, 3]),
                      0x7F, 0x15, len=127, stages_a=7, stages_b=7)
TRUNCATED_100 = codes.lfsr(10, codes.taps_from_exponents(10, [3]), 0x2A5, length=100)
SEARCHED_CODE = codes.gps_ca(5)
CHIP_RATE = 1 << 30
FIFO_DEPTH = 16
ACQ_CHANNEL = 104
RECORD_TIMEOUT_CYCLES = 40_000

# The FIFO holds about 4 entries while samples flow, so 24 periods fill it and refuse several pushes
PAUSE_FE_PERIODS = 24
CHANNEL_LEAD = 300
CAPTURE_LEAD = 450
CAPTURE_TAKEN = 100
AFTER_CUT_SAMPLES = 200
AFTER_RECALIBRATION_SAMPLES = 450
CHANNELS = (3, 45, 100)

# A PPS edge well ahead of the count, the slot phase that the reset cuts in and the samples that
# the reset lasts
PPS_LEAD = 64
CUT_PHASE = 5
RESET_SAMPLES = 8


class TimingTest(AzTest):
    async def pps_delay(self, phase, ahead=64, period=0, width=2):
        """Program PPS for a sample ahead of now and return (FE_TO_SLOT, sample, rise cycle)."""
        rises = int(self.dut.pps_rises.value)
        sample = await self.sample_count() + ahead
        await self.command(commands.pps(sample, phase, period, width))
        await self.wait_count(sample + 8)
        for _ in range(200):
            if int(self.dut.pps_rises.value) > rises:
                break
            await ClockCycles(self.dut.core_clk, 13)
        else:
            raise AssertionError(f"no PPS edge for sample {sample}")
        assert int(self.dut.pps_rises.value) == rises + 1, "more than one PPS edge"
        rise = int(self.dut.pps_rise_cycle.value)
        edge_cycle = self.harness.fe_edge_cycle(self.harness.sample_edge(sample))
        delay = rise - edge_cycle - phase - 1
        want = frontend.slot_start_edges(self.harness.phase_ps)
        assert delay == want, \
            f"PPS for sample {sample} phase {phase} rose {rise - edge_cycle} core edges after " \
            f"its front-end edge at {self.harness.phase_ps} ps, so its slot started {delay} " \
            f"edges after it, expected {want}"
        return delay, sample, rise

    async def change_phase(self, phase_ps):
        """Move the front-end clock under a front-end reset and renumber the samples."""
        async def move():
            await self.harness.start_fe_clock(phase_ps)
        await self.fe_reset_and_recalibrate(during=move)


@pyuvm.test(timeout_time=20000, timeout_unit="us")
class PpsFeToSlot(TimingTest):
    """PPS rises FE_TO_SLOT + phi + 1 core cycles after the edge of sample P, at several phases."""

    async def body(self):
        await self.bring_up(phase_ps=PHASES_PS[0])
        seen = {}
        for index, phase_ps in enumerate(PHASES_PS):
            if index:
                await self.change_phase(phase_ps)
            delays = []
            for phi in (0, 6, 12):
                delay, _, _ = await self.pps_delay(phi)
                delays.append(delay)
            assert len(set(delays)) == 1, f"FE_TO_SLOT changed with phi at {phase_ps} ps: {delays}"

            # Convert to the delay from the front-end edge itself, which must lie in 42 to 43
            cycles = (delays[0] * regs.CORE_PERIOD_PS - phase_ps) / regs.CORE_PERIOD_PS
            assert frontend.SLOT_DELAY_CYCLES < cycles <= frontend.SLOT_DELAY_CYCLES + 1, \
                f"FE_TO_SLOT {cycles:.3f} cycles at {phase_ps} ps"
            seen[phase_ps] = round(cycles, 3)
            self.progress("clock phase %d ps: slot start %d core edges on, FE_TO_SLOT = %.3f "
                          "cycles", phase_ps, delays[0], cycles)

        # Periodic edges and pulse width
        period, width = 100, 3
        _, sample, rise = await self.pps_delay(4, period=period, width=width)
        await self.wait_count(sample + 2 * period + 8)
        fall = int(self.dut.pps_fall_cycle.value)
        second = int(self.dut.pps_rise_cycle.value)
        assert second - rise == 2 * period * regs.FE_RATIO, f"edges {second - rise} cycles apart"
        assert fall - second == width * regs.FE_RATIO, f"pulse {fall - second} cycles wide"
        await self.command(commands.Command(commands.OP_PPS, [0, 0, 1 << 8, 0, 1, 0, 0, 0]))
        await self.wait_samples(2 * period)
        rises = int(self.dut.pps_rises.value)
        await self.wait_samples(2 * period)
        assert int(self.dut.pps_rises.value) == rises, "PPS still running after the stop"
        self.progress("FE_TO_SLOT by phase: %s", seen)


@pyuvm.test(timeout_time=20000, timeout_unit="us")
class TimeMarks(TimingTest):
    """A time mark is captured 2 or 3 cycles after its edge as sample count and slot phase."""

    async def body(self):
        await self.bring_up(phase_ps=PHASES_PS[2])
        await self.axil.write_ok(regs.IRQ_ENABLE, 1 << regs.IRQ_TIME_MARK)
        for index, phase_ps in enumerate(PHASES_PS[2:4]):
            if index:
                await self.change_phase(phase_ps)
            fe_to_slot, _, _ = await self.pps_delay(0)
            for offset_ps in (100, 900, 1500):
                for shift in range(0, 13, 4):
                    await self.axil.write_ok(regs.IRQ_STATUS, 1 << regs.IRQ_TIME_MARK)
                    await ClockCycles(self.dut.core_clk, shift)
                    mark_cycle = await self.harness.pulse_time_mark(offset_ps)
                    await ClockCycles(self.dut.core_clk, 20)
                    count = await self.axil.read64(regs.TIME_MARK_LO)
                    phase = await self.axil.read(regs.TIME_MARK_PHASE)
                    slot_start = self.harness.fe_edge_cycle(self.harness.sample_edge(count)) + fe_to_slot
                    seen_at = slot_start + phase
                    assert phase <= 12, f"slot phase {phase}"
                    assert seen_at - mark_cycle == 2, \
                        f"mark after core cycle {mark_cycle} captured as sample {count} phase " \
                        f"{phase}, {seen_at - mark_cycle} cycles later"
                    assert await self.axil.read(regs.IRQ_STATUS) >> regs.IRQ_TIME_MARK & 1
                    event = await self.wait_event(lambda r, c=count: r.event_type == records.EV_TIME_MARK
                                                  and r.sample_count == c)
                    assert event.fields()["phase"] == phase
            self.progress("time marks at phase %d ps captured to one core cycle", phase_ps)

        # Ignore a mark during a front-end reset: no capture, status bit or event
        await self.events.drain()
        seen = len(self.events.records)
        await self.axil.write_ok(regs.IRQ_STATUS, 1 << regs.IRQ_TIME_MARK)
        await FallingEdge(self.dut.fe_clk)
        self.dut.fe_rst_n.value = 0
        before = await self.axil.read64(regs.TIME_MARK_LO)
        await self.harness.pulse_time_mark()
        await ClockCycles(self.dut.core_clk, 20)
        after = await self.axil.read64(regs.TIME_MARK_LO)
        irq = await self.axil.read(regs.IRQ_STATUS)
        self.dut.fe_rst_n.value = 1
        await self.events.drain()
        marks = [r for r in self.events.records[seen:] if r.event_type == records.EV_TIME_MARK]
        assert after == before, "a time mark was captured during a front-end reset"
        assert not irq >> regs.IRQ_TIME_MARK & 1, f"IRQ_STATUS 0x{irq:x} after a mark in reset"
        assert not marks, f"TIME_MARK events for a mark in reset: {[r.fields() for r in marks]}"


@pyuvm.test(timeout_time=20000, timeout_unit="us")
class PpsAcrossFrontEndReset(TimingTest):
    """The PPS schedule counts samples, so it stops with the time base in a front-end reset and
    pps_o keeps its level. An edge due later in the slot in which the reset is seen comes at its
    phase in the first slot after the realignment, and a pulse in progress stays high through the
    reset and falls on its own sample."""

    async def body(self):
        await self.bring_up()
        dut = self.dut
        slot_delay = frontend.slot_start_edges(self.harness.phase_ps)

        def slot_start(sample):
            return self.harness.fe_edge_cycle(self.harness.sample_edge(sample)) + slot_delay

        # Cut the slot of sample P with the reset before its phase comes
        phi = 12
        rises = int(dut.pps_rises.value)
        sample = await self.sample_count() + PPS_LEAD
        await self.command(commands.pps(sample, phi, 0, 2))
        due = slot_start(sample) + phi + 1

        async def no_edge_in_reset():
            await self.wait_samples(RESET_SAMPLES)
            assert int(dut.pps_rises.value) == rises, "PPS rose during the front-end reset"

        frozen = await self.fe_reset_and_recalibrate(during=no_edge_in_reset,
                                                     at_cycle=due - phi + CUT_PHASE)
        assert frozen == sample, f"reset seen after sample {frozen}, expected in the slot of {sample}"
        await self.wait_count(sample + 8)
        assert int(dut.pps_rises.value) == rises + 1, \
            f"{int(dut.pps_rises.value) - rises} PPS edges for sample {sample}"
        rise = int(dut.pps_rise_cycle.value)
        want = slot_start(frozen + 1) + phi + 1
        self.progress("edge of sample %d due at cycle %d, cut by the reset, rose at %d",
                      sample, due, rise)
        assert rise == want, f"PPS rose at cycle {rise}, expected {want}, phase {phi} of the " \
            f"first slot after the realignment"

        # Hold a pulse in progress high through a reset longer than its width
        phi, width = 3, 40
        rises = int(dut.pps_rises.value)
        sample = await self.sample_count() + PPS_LEAD
        await self.command(commands.pps(sample, phi, 0, width))
        await self.wait_count(sample + 8)
        assert int(dut.pps_rises.value) == rises + 1, f"no PPS edge for sample {sample}"
        fall_before = int(dut.pps_fall_cycle.value)

        async def still_high():
            await self.wait_samples(2 * width)
            assert int(dut.pps.value) == 1, "PPS fell during the front-end reset"
            assert int(dut.pps_fall_cycle.value) == fall_before, "PPS fell during the reset"

        frozen = await self.fe_reset_and_recalibrate(during=still_high)
        assert frozen < sample + width, f"reset after sample {frozen}, past the pulse"
        await self.wait_count(sample + width + 8)
        fall = int(dut.pps_fall_cycle.value)
        want = slot_start(sample + width) + phi + 1
        self.progress("pulse of sample %d, width %d, held across a reset after sample %d, fell "
                      "at cycle %d", sample, width, frozen, fall)
        assert fall == want, f"PPS fell at cycle {fall}, expected {want}"
        assert int(dut.pps_rises.value) == rises + 1, "PPS rose again"


@pyuvm.test(timeout_time=20000, timeout_unit="us")
class SampleGaps(TimingTest):
    """Single invalid samples are counted, processed as zero and leave the delay unchanged."""

    async def body(self):
        n = 2048
        rng = np.random.default_rng(self.seed)
        words = np.asarray(self.noise_words(n), dtype=np.int64)
        gaps = np.arange(301, n, 97)
        words[gaps] &= ~(1 << frontend.VALID_BIT)
        await self.bring_up(samples=words)
        fe_to_slot, _, _ = await self.pps_delay(5)
        await self.axil.read(regs.SAMPLE_GAP_COUNT)
        first = await self.sample_count()
        now = first
        await self.start_channel(0, SHORT_CODE, now + 512, code_rate=FAST_RATE,
                                 carrier_rate=int(rng.integers(0, 2**32)))
        await self.wait_count(first + n)
        counted = await self.axil.read(regs.SAMPLE_GAP_COUNT)
        last = await self.sample_count()
        played = self.harness.words(first + 1, last - first)
        expected = int(np.count_nonzero(frontend.word_valid(played) == 0))
        assert abs(counted - expected) <= 1 and expected > 10, \
            f"SAMPLE_GAP_COUNT {counted}, {expected} invalid samples played"
        err = await self.axil.read(regs.ERR_STATUS)
        assert err >> regs.ERR_SAMPLE_GAP & 1, f"ERR_STATUS 0x{err:x} misses the sample gap"
        self.progress("%d invalid samples counted", counted)

        # The delay holds, also for a PPS on an invalid sample
        for _ in range(3):
            delay, sample, _ = await self.pps_delay(5)
            assert delay == fe_to_slot, f"FE_TO_SLOT moved from {fe_to_slot} to {delay}"
        now = await self.sample_count()
        word = self.harness.words(now, 2 * n)
        invalid = now + int(np.flatnonzero(frontend.word_valid(word) == 0)[1])
        rises = int(self.dut.pps_rises.value)
        await self.command(commands.pps(invalid, 5, 0, 2))
        await self.wait_count(invalid + 8)
        assert int(self.dut.pps_rises.value) == rises + 1
        edge_cycle = self.harness.fe_edge_cycle(self.harness.sample_edge(invalid))
        delay = int(self.dut.pps_rise_cycle.value) - edge_cycle - 6
        assert delay == fe_to_slot, f"PPS on an invalid sample: FE_TO_SLOT {delay}"

        # Invalid samples enter the correlator as zero
        await self.check_dumps()


@pyuvm.test(timeout_time=8_000, timeout_unit="us")
class CoreClockPaused(TimingTest):
    """The core clock stops while the front-end clock runs, so that the sample FIFO fills and
    refuses pushes, and then restarts at its former phase. Channels on both bands and a running
    capture, with a search queued behind it, meet the loss. The sequencer must raise one
    SAMPLE_DISCONTINUITY event with word 1 0x4, count it once, set ERR_STATUS[2] and realign. The
    capture must end with status 3 and the search with status 1, and the channels must go on with
    consecutive sample counts, bit-exact against the model."""

    async def acq_records(self, count):
        ring = self.rings[regs.RING_ACQ]
        for _ in range(RECORD_TIMEOUT_CYCLES // 256):
            await ring.poll_once()
            if len(ring.records) >= count:
                return ring.records
            await ClockCycles(self.dut.core_clk, 256)
        raise AssertionError(f"{len(ring.records)} acquisition records, expected {count}")

    async def body(self):
        await self.bring_up()
        self.mem.seed(self.seed)
        self.mem.backpressure("random")
        band1 = 1 if self.num_bands > 1 else 0

        # Start three channels and a capture of band 0 with a search behind it
        now = await self.sample_count()
        start = now + CHANNEL_LEAD
        await self.start_channel(CHANNELS[0], SHORT_CODE, start, code_rate=FAST_RATE,
                                 carrier_rate=0x0123_4567, dump_periods=3)
        await self.start_channel(CHANNELS[1], GOLD_127, start + 17, band=band1,
                                 code_rate=CHIP_RATE, chip=100, fraction=0x8000_0000,
                                 carrier_rate=-0x0234_5678 & 0xFFFF_FFFF, spacing=7)
        await self.start_channel(CHANNELS[2], TRUNCATED_100, start + 41, code_rate=CHIP_RATE + 4321,
                                 chip=60, fraction=0x1234_5678, carrier_rate=0x0345_6789,
                                 spacing=3)
        capture = now + CAPTURE_LEAD
        await self.command(commands.chan_code(ACQ_CHANNEL, SEARCHED_CODE))
        await self.command(commands.acq(0, 1, 1, 0, 500, 1, 1023, job_id=1, capture_count=capture))
        await self.command(commands.acq(0, 1, 1, 500, 500, 1, 1023, job_id=2, capture=False))
        await self.axil.wait_dispatcher_idle()
        await self.events.drain()
        rejected = [r.fields() for r in self.events.records
                    if r.event_type == records.EV_CMD_REJECTED]
        assert not rejected, f"commands rejected: {rejected}"
        await self.wait_count(capture + CAPTURE_TAKEN)
        await self.rings[regs.RING_ACQ].poll_once()
        assert not self.rings[regs.RING_ACQ].records, "the capture ended before the pause"

        # Clear the counters and status bits that the check reads. Every sample so far is
        # valid, so the gap counter will count exactly the samples numbered from the first
        # invalid one on, which the numbering after the loss needs
        await self.axil.read(regs.DISCONTINUITY_COUNT)
        await self.axil.read(regs.SAMPLE_GAP_COUNT)
        await self.axil.write_ok(regs.ERR_STATUS, 0xFFFF_FFFF)
        seen = len(self.events.records)

        # Stop the player, and wait until the FIFO holds invalid samples only, so that every
        # sample lost or numbered after the pause is invalid
        h = self.harness
        await FallingEdge(self.dut.fe_clk)
        self.dut.player_enable.value = 0
        silent = int(self.dut.fe_edges.value) + 2 - h.sample_zero_edge
        await self.wait_count(silent)
        await ClockCycles(self.dut.fe_clk, FIFO_DEPTH + 4)
        before = await self.sample_count()

        # Stop the core clock long enough to fill the FIFO
        cycles = int(self.dut.core_cycles.value)
        edges = int(self.dut.fe_edges.value)
        await h.pause_core_clock(PAUSE_FE_PERIODS)
        stopped_edges = int(self.dut.fe_edges.value) - edges
        ran = int(self.dut.core_cycles.value) - cycles
        self.progress("core clock stopped for %d front-end edges after sample %d (%d core edges "
                      "meanwhile)", stopped_edges, before, ran)
        assert stopped_edges >= PAUSE_FE_PERIODS and ran <= 2, \
            f"the core clock ran {ran} edges in {stopped_edges} front-end edges"

        # Check the event, the counters and the status bits
        await self.wait_event(lambda r: r.event_type == records.EV_SAMPLE_DISCONTINUITY
                              and r.index >= seen)
        await self.wait_samples(AFTER_CUT_SAMPLES)
        await self.events.drain()
        now = await self.sample_count()
        cuts = [(r.word1, r.sample_count) for r in self.events.records[seen:]
                if r.event_type == records.EV_SAMPLE_DISCONTINUITY]
        self.progress("SAMPLE_DISCONTINUITY events (word 1, count): %s; count %d before the "
                      "pause, %d now", cuts, before, now)
        assert len(cuts) == 1 and cuts[0][0] == 0x4 and before <= cuts[0][1] <= now, \
            f"SAMPLE_DISCONTINUITY events {cuts}, expected one with word 1 0x4 between samples " \
            f"{before} and {now}"
        assert now >= before + AFTER_CUT_SAMPLES - 2 * PAUSE_FE_PERIODS, \
            f"sample count {now} after the restart, {before} before the pause"
        count = await self.axil.read(regs.DISCONTINUITY_COUNT)
        assert count == 1, f"DISCONTINUITY_COUNT {count} after one full FIFO"
        err = await self.axil.read(regs.ERR_STATUS)
        want = 1 << regs.ERR_DISCONTINUITY | 1 << regs.ERR_SAMPLE_GAP
        assert err == want, f"ERR_STATUS 0x{err:x}, expected 0x{want:x}"
        status = await self.axil.read(regs.STATUS)
        assert status & 1, f"STATUS 0x{status:x}: samples not flowing after the restart"

        # The capture ends with status 3, and the search behind it finds no snapshot
        model = acq.AcqEngine()
        expected = [model.sample_discontinuity(1, 1, 1, 1, 0, ring_seq=0),
                    model.run(2, 0, 1, 1, 500, 500, 1, codes.code_chips(SEARCHED_CODE), 1023,
                              ring_seq=1)]
        got = await self.acq_records(2)
        assert got == expected, f"acquisition records {got}, model {expected}"
        await self.events.drain()
        done = [r.word1 for r in self.events.records if r.event_type == records.EV_ACQ_DONE]
        assert done == [r.done_event().word1 for r in expected], \
            f"ACQ_DONE word 1 {[hex(w) for w in done]}"
        status = await self.axil.read(regs.STATUS)
        assert not status >> 12 & 1, f"STATUS 0x{status:x}: acquisition busy after both records"
        self.progress("capture ended with status %d, the search behind it with status %d",
                      got[0].status, got[1].status)

        # Number the samples again from the first invalid one. The check of the count's lag
        # behind the front end and the PPS delay show that the sequencer realigned
        await self.calibrate(base=silent)
        await self.pps_delay(3)
        self.progress("samples numbered again from %d, PPS delay as specified", silent)

        # The channels went on across the loss with every sample numbered once
        await self.wait_samples(AFTER_RECALIBRATION_SAMPLES)
        compared = await self.check_dumps()
        for channel in CHANNELS:
            closes = [d.boundary_count for d in self.scoreboard.models[channel].dumps]
            assert any(c < before for c in closes) and any(c > now for c in closes), \
                f"channel {channel} has no compared dump on both sides of the loss: {closes}"
        self.progress("%d dumps bit-exact across the full FIFO", compared)


@pyuvm.test(timeout_time=6_000, timeout_unit="us")
class FullFifoValidSamples(TimingTest):
    """The core clock stops mid-slot while valid samples keep arriving. The FIFO holds the 16
    samples after the last one popped and refuses the rest. After the restart the sequencer pops
    those 16, discards the sample that the FIFO took first after refusing, and raises one
    SAMPLE_DISCONTINUITY with word 1 0x4 and the count of the sixteenth. ERR_STATUS shows the
    discontinuity alone, IRQ_STATUS[4] follows it until the ERR_STATUS bit is cleared, and the
    channels' dumps across the loss match the model, with the samples after the realignment
    numbered from the PPS edge that FE_TO_SLOT places."""

    async def body(self):
        await self.bring_up()
        band1 = 1 if self.num_bands > 1 else 0
        h = self.harness
        fe_to_slot, _, _ = await self.pps_delay(2)

        # Start a channel on each band, one with dumps of three short periods
        now = await self.sample_count()
        start = now + CHANNEL_LEAD
        await self.start_channel(CHANNELS[0], SHORT_CODE, start, code_rate=FAST_RATE,
                                 carrier_rate=0x0123_4567, dump_periods=3)
        await self.start_channel(CHANNELS[1], GOLD_127, start + 17, band=band1,
                                 code_rate=CHIP_RATE, chip=100, fraction=0x8000_0000,
                                 carrier_rate=-0x0234_5678 & 0xFFFF_FFFF, spacing=7)
        await self.wait_count(start + 600)

        # Clear the counters and status bits that the check reads, and enable the error interrupt
        await self.axil.read(regs.DISCONTINUITY_COUNT)
        await self.axil.read(regs.SAMPLE_GAP_COUNT)
        await self.axil.write_ok(regs.ERR_STATUS, 0xFFFF_FFFF)
        await self.axil.write_ok(regs.IRQ_STATUS, 0xFFFF_FFFF)
        await self.axil.write_ok(regs.IRQ_ENABLE, 1 << regs.IRQ_ERROR)
        await self.events.drain()
        seen = len(self.events.records)
        assert not int(self.dut.irq.value), "irq_o high before the pause"

        # Stop the core clock in the middle of a slot, so that the last sample popped is known
        await RisingEdge(self.dut.fe_clk)
        await ClockCycles(self.dut.core_clk, 8)
        edges = int(self.dut.fe_edges.value)
        edge_cycle = int(self.dut.fe_edge_cycle.value)
        await h.pause_core_clock(PAUSE_FE_PERIODS)
        stop_cycle = int(self.dut.core_cycles.value)
        stopped_edges = int(self.dut.fe_edges.value) - edges

        offset = stop_cycle - edge_cycle - fe_to_slot
        last_popped = edges - h.sample_zero_edge + offset // regs.FE_RATIO
        into_slot = offset % regs.FE_RATIO
        assert 2 <= into_slot <= regs.FE_RATIO - 3, \
            f"the core clock stopped {into_slot} cycles into the slot of sample {last_popped}"
        held = h.sample_edge(last_popped) + FIFO_DEPTH
        refused = edges + stopped_edges - held
        self.progress("core clock stopped %d cycles into the slot of sample %d for %d front-end "
                      "edges, so at least %d pushes found the FIFO full", into_slot, last_popped,
                      stopped_edges, refused)
        assert refused > 0, f"only {refused} pushes refused, the FIFO never filled"

        # One event with the FIFO-full bit and the count of the sixteenth sample held
        await self.wait_event(lambda r: r.event_type == records.EV_SAMPLE_DISCONTINUITY
                              and r.index >= seen)
        await self.wait_samples(AFTER_CUT_SAMPLES)
        await self.events.drain()
        cuts = [(r.word1, r.sample_count) for r in self.events.records[seen:]
                if r.event_type == records.EV_SAMPLE_DISCONTINUITY]
        last_held = last_popped + FIFO_DEPTH
        assert cuts == [(0x4, last_held)], \
            f"SAMPLE_DISCONTINUITY events (word 1, count) {cuts}, expected [(0x4, {last_held})]"
        count = await self.axil.read(regs.DISCONTINUITY_COUNT)
        gaps = await self.axil.read(regs.SAMPLE_GAP_COUNT)
        assert (count, gaps) == (1, 0), \
            f"DISCONTINUITY_COUNT {count} and SAMPLE_GAP_COUNT {gaps}, expected 1 and 0"

        # The error bit alone, with IRQ_STATUS[4] cleared only through ERR_STATUS
        err = await self.axil.read(regs.ERR_STATUS)
        assert err == 1 << regs.ERR_DISCONTINUITY, \
            f"ERR_STATUS 0x{err:x}, expected 0x{1 << regs.ERR_DISCONTINUITY:x}"
        await self.axil.write_ok(regs.IRQ_STATUS, 1 << regs.IRQ_ERROR)
        irq_status = await self.axil.read(regs.IRQ_STATUS)
        assert irq_status >> regs.IRQ_ERROR & 1 and int(self.dut.irq.value), \
            f"IRQ_STATUS 0x{irq_status:x}, irq_o {int(self.dut.irq.value)} after a write of " \
            "IRQ_STATUS[4] with ERR_STATUS[2] still set"
        await self.axil.write_ok(regs.ERR_STATUS, 1 << regs.ERR_DISCONTINUITY)
        await ClockCycles(self.dut.core_clk, 3)
        err = await self.axil.read(regs.ERR_STATUS)
        irq_status = await self.axil.read(regs.IRQ_STATUS)
        assert err == 0 and not irq_status >> regs.IRQ_ERROR & 1 and not int(self.dut.irq.value), \
            f"ERR_STATUS 0x{err:x}, IRQ_STATUS 0x{irq_status:x}, irq_o " \
            f"{int(self.dut.irq.value)} after ERR_STATUS[2] was cleared"
        status = await self.axil.read(regs.STATUS)
        assert status & 1, f"STATUS 0x{status:x}: samples not flowing after the restart"
        self.progress("one SAMPLE_DISCONTINUITY at sample %d, ERR_STATUS[2] alone, IRQ_STATUS[4] "
                      "cleared through ERR_STATUS", last_held)

        # Find the front-end edge of a sample after the realignment from its PPS edge
        pps_phase = 7
        sample = await self.sample_count() + 64
        rises = int(self.dut.pps_rises.value)
        await self.command(commands.pps(sample, pps_phase, 0, 2))
        for _ in range(200):
            await ClockCycles(self.dut.core_clk, regs.FE_RATIO)
            if int(self.dut.pps_rises.value) > rises:
                break
        else:
            raise AssertionError(f"no PPS edge for sample {sample}")
        rise_edge_cycle = int(self.dut.pps_rise_cycle.value) - pps_phase - 1 - fe_to_slot
        behind = int(self.dut.fe_edge_cycle.value) - rise_edge_cycle
        assert behind % regs.FE_RATIO == 0, \
            f"PPS of sample {sample} rose {behind} core cycles from a front-end edge, not a " \
            "whole number of samples: the slot delay changed at the realignment"
        zero_edge = int(self.dut.fe_edges.value) - behind // regs.FE_RATIO - sample
        skipped = zero_edge - h.sample_zero_edge
        assert skipped > refused, \
            f"{skipped} samples dropped between counts {last_held} and {last_held + 1}, fewer " \
            f"than the {refused} refused pushes and the marked sample"
        h.segments.append(dict(h.segments[-1], first_count=last_held + 1, zero_edge=zero_edge))
        self.progress("samples %d and %d lie %d front-end edges apart", last_held,
                      last_held + 1, skipped + 1)

        # The dumps across the loss match the model with that numbering
        await self.wait_samples(AFTER_RECALIBRATION_SAMPLES)
        upto = await self.sample_count()
        compared = await self.check_dumps()
        for channel in CHANNELS[:2]:
            across = [d.boundary_count for d in self.scoreboard.models[channel].dumps
                      if d.start_count <= last_held < d.boundary_count < upto]
            assert across, f"channel {channel} has no compared dump across the loss"
        self.progress("%d dumps bit-exact across the full FIFO", compared)
