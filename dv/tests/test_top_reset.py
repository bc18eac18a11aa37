# Top-level tests of each reset alone in mid-traffic

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

from env import regs
from azmodel import codes, commands, records
from env.env import AzTest

SHORT_CODE = codes.lfsr(5, codes.taps_from_exponents(5, [3]), 0x1F)
GOLD_127 = codes.gold(codes.taps_from_exponents(7, [3]), codes.taps_from_exponents(7, [1, 2, 3]),
                      0x7F, 0x15, len=127, stages_a=7, stages_b=7)
FAST_RATE = int(0.4 * 2**32)

# Interface specification, Clocks and resets: first handshake at the fifth edge after release
FIRST_ACCEPT_EDGE = 5

# Write data held before the core reset, about three dumps of channel 0
HELD_SAMPLES = 240
QUEUE_MARGIN_SAMPLES = 32
MIN_QUEUED = 2


class ResetTest(AzTest):
    async def traffic(self):
        """Keep AXI4-Lite reads in flight until stopped."""
        self.reads = 0
        while not self.stop_traffic:
            value, _ = await self.axil.read_resp(regs.STATUS)
            if value is not None:
                self.reads += 1
            await ClockCycles(self.dut.core_clk, 3)

    async def start_channels(self):
        now = await self.sample_count()
        await self.start_channel(0, SHORT_CODE, now + 256, code_rate=FAST_RATE,
                                 carrier_rate=0x0123_4567)
        band = 1 if self.num_bands > 1 else 0
        await self.start_channel(20, GOLD_127, now + 308, band=band, code_rate=FAST_RATE // 2,
                                 chip=50, fraction=0x8000_0000, dump_periods=2)
        return now + 308


@pyuvm.test(timeout_time=20000, timeout_unit="us")
class FrontEndResetAlone(ResetTest):
    """A front-end reset freezes the time base, raises a discontinuity and keeps the host side."""

    async def body(self):
        self.mem.seed(self.seed)
        await self.bring_up()
        self.mem.backpressure("random")
        start = await self.start_channels()
        await self.wait_count(start + 600)
        self.stop_traffic = False
        traffic = cocotb.start_soon(self.traffic())

        async def host_works():
            assert await self.axil.read(regs.ID) == regs.ID_VALUE
            await self.axil.write_ok(regs.IRQ_ENABLE, 0x3)
            assert await self.axil.read(regs.IRQ_ENABLE) == 0x3
            await self.dumps.poll_once()
            status = await self.axil.read(regs.STATUS)
            assert not status & 1, f"STATUS 0x{status:x} shows samples flowing in front-end reset"

        await self.events.drain()
        earlier = [(r.word1, r.sample_count) for r in self.events.records
                   if r.event_type == records.EV_SAMPLE_DISCONTINUITY]
        seen = len(self.events.records)
        frozen = await self.fe_reset_and_recalibrate(hold_cycles=6, during=host_works)
        self.progress("front-end reset at sample %d; host side kept working", frozen)

        # One discontinuity for the reset alone, with only its front-end reset bit
        await self.wait_event(lambda r: r.event_type == records.EV_SAMPLE_DISCONTINUITY
                              and r.index >= seen)
        await self.events.drain()
        cuts = [(r.word1, r.sample_count) for r in self.events.records[seen:]
                if r.event_type == records.EV_SAMPLE_DISCONTINUITY]
        self.progress("SAMPLE_DISCONTINUITY events (word 1, count): %s before the reset, %s after",
                      earlier, cuts)
        assert len(cuts) == 1 and cuts[0][0] == 0x1 and cuts[0][1] >= frozen, \
            f"SAMPLE_DISCONTINUITY events {cuts} after the front-end reset at sample {frozen}, " \
            "expected one with word 1 0x1"
        status = await self.axil.read(regs.STATUS)
        assert status & 1, "samples not flowing after the front-end reset"

        # Channels go on across the reset with the samples as numbered
        await self.wait_samples(800)
        self.stop_traffic = True
        await traffic
        assert self.reads > 20, "too few reads in flight"
        compared = await self.check_dumps()
        assert compared >= 10


@pyuvm.test(timeout_time=20000, timeout_unit="us")
class CoreResetAlone(ResetTest):
    """A core reset with records queued and a burst open abandons them, keeps the AXI4 master
    quiet, and the first access completes at the fifth core clock edge after the release."""

    async def body(self):
        self.mem.seed(self.seed)
        await self.bring_up()
        self.mem.backpressure("random")
        start = await self.start_channels()
        await self.wait_count(start + 400)
        await self.dumps.drain()
        assert self.dumps.records, "no dumps before the reset"
        self.stop_traffic = False
        traffic = cocotb.start_soon(self.traffic())

        # Open a dump burst and hold its data channel, so that records queue behind it
        self.mem.backpressure("none")
        beats = await self.hold_write_data()
        self.progress("write data held with %d beats of a burst accepted", beats)
        await ClockCycles(self.dut.core_clk, self.rng.randrange(50, 500))
        await self.wait_samples(HELD_SAMPLES)
        await self.dumps.poll_once()
        at_reset = await self.sample_count()
        self.scoreboard.advance(at_reset)
        queued = self.unwritten_dumps(at_reset - QUEUE_MARGIN_SAMPLES)

        # Reset in mid-traffic, with a read queued for the release
        for ring in self.rings:
            ring.enabled = False

        # Stop the player first, so that every sample after the reset is invalid and the gap
        # counter, which the reset clears, numbers them
        self.dut.player_enable.value = 0
        issues = int(self.dut.axi_issues_in_reset.value)
        written = []
        self.mem.ram.write_hooks.append(lambda address, data: written.append(address))
        stall = cocotb.start_soon(self.watch_ready_in_reset())
        release, accept, value = await self.env.reset.first_access_after_core_reset(self.axil)
        self.stop_traffic = True
        await traffic
        stall.cancel()

        # Check that dumps and a part-written burst waited at the reset
        open_bursts = int(self.dut.axi_aw_at_reset.value) - int(self.dut.axi_wlast_at_reset.value)
        open_beats = int(self.dut.axi_open_beats_at_reset.value)
        self.progress("at the reset: %d dumps unwritten, %d bursts open, %d beats of the oldest "
                      "accepted", len(queued), open_bursts, open_beats)
        assert len(queued) >= MIN_QUEUED, \
            f"only {len(queued)} dumps waited at the reset (model dumps closed by sample " \
            f"{at_reset - QUEUE_MARGIN_SAMPLES} and not in the ring)"
        assert open_bursts >= 1 and open_beats >= 1, \
            f"no part-written burst open at the reset ({open_bursts} open, {open_beats} beats)"

        # Check the first access at the fifth edge and ready low in reset
        assert not self.ready_in_reset, "AXI4-Lite ready high during core reset"
        offered = int(self.dut.axil_first_valid_cycle.value)
        assert offered - release <= FIRST_ACCEPT_EDGE, \
            f"testbench offered the first access only in cycle {offered - release}"
        assert accept - release == FIRST_ACCEPT_EDGE, \
            f"first access offered in cycle {offered - release}, accepted in cycle {accept - release}"
        assert value == regs.ID_VALUE
        self.progress("core reset released at cycle %d, first access accepted %d cycles later",
                      release, accept - release)

        # Let memory take write data again, so that a resumed burst would complete
        self.mem.backpressure("none")

        # Everything is back at its reset value
        self.dut.player_enable.value = 0
        wrong = []
        for address, expected in regs.RESET_VALUES:
            if address in (regs.SAMPLE_COUNT_LO, regs.SAMPLE_COUNT_HI, regs.SAMPLE_GAP_COUNT):
                continue
            seen = await self.axil.read(address)
            if seen != expected:
                wrong.append(f"0x{address:03x}=0x{seen:08x}")
        for channel in (0, 20):
            if await self.axil.read(regs.chan_status(channel)) != 0:
                wrong.append(f"CHAN_STATUS {channel}")
        for ring in range(4):
            dropped = await self.axil.read(regs.ring_drop_count(ring))
            if dropped:
                wrong.append(f"RING_DROP_COUNT {ring}={dropped}")
        assert not wrong, "after core reset: " + ", ".join(wrong)

        # Numbering restarts at 0 and a new run works
        self.harness.clear_segments()
        await self.calibrate(base=0)
        self.scoreboard.build_phase()
        self.scoreboard.harness = self.harness

        # Check that the AXI4 master stayed quiet until the rings are enabled again
        assert int(self.dut.axi_issues_in_reset.value) == issues, "AXI4 request during core reset"
        issue = int(self.dut.axi_first_issue_cycle.value)
        if issue > release:
            edge = issue - release
            assert edge >= FIRST_ACCEPT_EDGE, \
                f"AXI4 request at edge {edge} after the release, inside the four quiet cycles"
            raise AssertionError(f"AXI4 request at edge {edge} after the release with every ring "
                                 "disabled, so the abandoned burst or a queued record went on")
        assert not written, f"{len(written)} memory writes after the reset, first at " \
            f"0x{written[0]:x}"
        self.mem.ram.write_hooks.pop()
        self.progress("AXI4 master quiet for %d cycles after the release",
                      int(self.dut.core_cycles.value) - release)

        # Enable the rings again
        await self.setup_rings()
        start = await self.start_channels()
        await self.wait_count(start + 800)
        assert await self.check_dumps() >= 5
        gens = {r.gen for r in self.dumps.records}
        assert gens == {1}, f"generations after reset {gens}"

        # Check that dumps restart at sequence 0 with none from before the reset
        firsts = {}
        for record in self.dumps.records:
            firsts.setdefault(record.channel, record.seq)
        assert firsts and not any(firsts.values()), \
            f"first dump sequence per channel after reset {firsts}"
        expected = self.model_dump_keys()
        stale = [r for r in self.dumps.records if r.key() in queued and r.key() not in expected]
        assert not stale, f"dumps queued before the reset written after it: " \
            f"{[(r.channel, r.seq) for r in stale]}"

        # A write in the first allowed cycle after a second reset
        await FallingEdge(self.dut.core_clk)
        self.dut.core_rst_n.value = 0
        await ClockCycles(self.dut.core_clk, 5)
        await FallingEdge(self.dut.core_clk)
        self.dut.core_rst_n.value = 1
        await Timer(1, unit="ps")
        release = int(self.dut.core_release_cycle.value)
        self.axil.forget()
        await self.axil.write_ok(regs.IRQ_ENABLE, 0x21)
        accept = int(self.dut.axil_first_accept_cycle.value)
        offered = int(self.dut.axil_first_valid_cycle.value)
        assert accept - release == FIRST_ACCEPT_EDGE, \
            f"first write offered in cycle {offered - release}, accepted in cycle {accept - release}"
        assert await self.axil.read(regs.IRQ_ENABLE) == 0x21

    async def hold_write_data(self, attempts=8, timeout_cycles=20_000):
        """Hold the memory's write-data channel not ready once a burst has beats accepted and
        more to come. Returns the beats accepted."""
        dut = self.dut
        w_channel = self.mem.ram.write_if.w_channel
        for _ in range(attempts):
            for _ in range(timeout_cycles):
                await FallingEdge(dut.core_clk)
                if int(dut.axi_w_open_beats.value):
                    break
            else:
                raise AssertionError("no write burst in progress to hold")
            w_channel.pause = True

            # Retry when the burst was short enough to finish before the hold took effect
            await ClockCycles(dut.core_clk, 4)
            await FallingEdge(dut.core_clk)
            beats = int(dut.axi_w_open_beats.value)
            if beats:
                return beats
            w_channel.pause = False
        raise AssertionError(f"no burst held open in {attempts} attempts")

    def unwritten_dumps(self, upto):
        """Record keys of the model's dumps closed before upto that are not in the ring."""
        keys = set()
        for model in self.scoreboard.models.values():
            seen = {r.seq for r in self.scoreboard.dumps[(model.number, model.gen)]}
            keys |= {records.DumpRecord.from_dump(d).key() for d in model.dumps
                     if d.boundary_count < upto and d.seq not in seen}
        return keys

    def model_dump_keys(self):
        return {records.DumpRecord.from_dump(d).key()
                for model in self.scoreboard.models.values() for d in model.dumps}

    async def watch_ready_in_reset(self):
        self.ready_in_reset = False
        dut = self.dut
        while True:
            await RisingEdge(dut.core_clk)
            if int(dut.core_rst_n.value) == 0 and (int(dut.s_axil_awready.value)
                                                   or int(dut.s_axil_wready.value)
                                                   or int(dut.s_axil_arready.value)):
                self.ready_in_reset = True
