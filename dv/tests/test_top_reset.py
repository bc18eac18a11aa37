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

        frozen = await self.fe_reset_and_recalibrate(hold_cycles=6, during=host_works)
        self.progress("front-end reset at sample %d; host side kept working", frozen)

        # Access right after the release
        event = await self.wait_event(lambda r: r.event_type == records.EV_SAMPLE_DISCONTINUITY)
        assert event.fields()["fe_reset"] == 1, f"discontinuity word 1 0x{event.word1:x}"
        assert event.sample_count >= frozen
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
    """A core reset in mid-traffic resets everything, and the first access completes at the fifth
    core clock edge after the release."""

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
        await ClockCycles(self.dut.core_clk, self.rng.randrange(50, 500))

        # Reset in mid-traffic, with a read queued for the release
        for ring in self.rings:
            ring.enabled = False

        # Stop the player first, so that every sample after the reset is invalid and the gap
        # counter, which the reset clears, numbers them
        self.dut.player_enable.value = 0
        issues = int(self.dut.axi_issues_in_reset.value)
        stall = cocotb.start_soon(self.watch_ready_in_reset())
        release, accept, value = await self.env.reset.first_access_after_core_reset(self.axil)
        self.stop_traffic = True
        await traffic
        stall.cancel()
        assert not self.ready_in_reset, "AXI4-Lite ready high during core reset"
        offered = int(self.dut.axil_first_valid_cycle.value)
        assert offered - release <= FIRST_ACCEPT_EDGE, f"testbench offered the first access only in cycle {offered - release}"
        assert accept - release == FIRST_ACCEPT_EDGE, \
            f"first access offered in cycle {offered - release}, accepted in cycle {accept - release}"
        assert value == regs.ID_VALUE
        assert int(self.dut.axi_issues_in_reset.value) == issues, "AXI4 request during core reset"
        issue = int(self.dut.axi_first_issue_cycle.value)
        assert issue <= release or issue - release >= 3, f"AXI4 request {issue - release} cycles after release"
        self.progress("core reset released at cycle %d, first access accepted %d cycles later",
                      release, accept - release)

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
        assert not wrong, "after core reset: " + ", ".join(wrong)

        # Numbering restarts at 0 and a new run works
        self.harness.clear_segments()
        await self.calibrate(base=0)
        self.scoreboard.build_phase()
        self.scoreboard.harness = self.harness
        self.mem.backpressure("none")
        await self.setup_rings()
        start = await self.start_channels()
        await self.wait_count(start + 800)
        assert await self.check_dumps() >= 5
        gens = {r.gen for r in self.dumps.records}
        assert gens == {1}, f"generations after reset {gens}"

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

    async def watch_ready_in_reset(self):
        self.ready_in_reset = False
        dut = self.dut
        while True:
            await RisingEdge(dut.core_clk)
            if int(dut.core_rst_n.value) == 0 and (int(dut.s_axil_awready.value)
                                                   or int(dut.s_axil_wready.value)
                                                   or int(dut.s_axil_arready.value)):
                self.ready_in_reset = True
