# Top-level environment and base test

import os
import random

import numpy as np
import cocotb
from cocotb.triggers import ClockCycles, FallingEdge
from pyuvm import uvm_env, uvm_test

from azmodel import codes, commands, frontend, records
from azmodel.driver import Driver

from . import regs
from .agents import AxilAgent, MemAgent, ResetAgent
from .harness import Harness
from .ring_monitor import RingMonitor
from .scoreboard import Scoreboard

# Default ring layout in system memory
RING_BASES = (0x0010_0000, 0x0020_0000, 0x0030_0000, 0x0040_0000)
DUMP_COPY_OFFSET = 0x8000
SECONDARY_BASE = 0x0080_0000


class AzEnv(uvm_env):
    def build_phase(self):
        self.axil = AxilAgent("axil", self)
        self.mem = MemAgent("mem", self)
        self.reset = ResetAgent("reset", self)
        self.rings = [RingMonitor(f"ring_{regs.RING_NAMES[r]}", self, r) for r in range(4)]
        self.scoreboard = Scoreboard("scoreboard", self)

    def connect_phase(self):
        for ring in self.rings:
            ring.bind(self.axil, self.mem)
            ring.ap.connect(self.scoreboard.analysis_export)


class AzTest(uvm_test):
    """Base test: brings the block up with samples flowing and numbering calibrated."""

    phase_ps = 700
    rings_log2 = (10, 8, 4, 8)

    def build_phase(self):
        self.env = AzEnv("env", self)
        self.dut = cocotb.top
        self.seed = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
        self.rng = random.Random(self.seed)
        self.secondaries = {}

    def connect_phase(self):
        self.harness = Harness(self.dut, self.logger)
        self.env.scoreboard.harness = self.harness
        self.axil = self.env.axil
        self.mem = self.env.mem
        self.rings = self.env.rings
        self.events = self.env.rings[regs.RING_EVENT]
        self.dumps = self.env.rings[regs.RING_DUMP]
        self.scoreboard = self.env.scoreboard
        self.driver = Driver(self.axil, self.mem)

    @property
    def num_bands(self):
        return int(self.dut.cfg_num_bands.value)

    @property
    def has_weil(self):
        return int(self.dut.cfg_has_weil.value)

    @property
    def has_loop(self):
        return int(self.dut.cfg_has_loop.value)

    def progress(self, message, *args):
        self.logger.info(message, *args)

    async def run_phase(self):
        self.raise_objection()
        self.progress("seed %d", self.seed)
        await self.body()
        for ring in self.rings:
            ring.check()
        self.drop_objection()

    async def body(self):
        raise NotImplementedError

    # Bring-up

    async def bring_up(self, samples=None, phase_ps=None, rings=True, play=True, fe=True):
        """Clocks, both resets, rings, then samples flowing with numbering calibrated."""
        h = self.harness
        h.init_ports()
        await h.assert_resets()
        h.start_core_clock()
        await h.start_fe_clock(self.phase_ps if phase_ps is None else phase_ps)
        await ClockCycles(self.dut.core_clk, 10)
        await h.release_core_reset()
        self.axil.forget()
        await ClockCycles(self.dut.core_clk, 4)
        if rings:
            await self.setup_rings()
        if samples is None:
            samples = self.noise_words(4096)
        await h.load_player(samples)
        if not fe:
            return
        await ClockCycles(self.dut.fe_clk, 2)
        await h.fe_reset(hold_cycles=2)
        if play:
            await self.calibrate()

    async def setup_rings(self, sizes=None):
        sizes = sizes or self.rings_log2
        # Put the dump ring's write-index copy behind its records while the 16-bit offset can reach
        for ring, size in zip(self.rings, sizes):
            copy = ring.ring == 0 and (regs.RECORD_BYTES[0] << size) <= DUMP_COPY_OFFSET
            await ring.setup(RING_BASES[ring.ring], size,
                             copy_offset=DUMP_COPY_OFFSET if copy else 0)

    def noise_words(self, n, bands=3):
        """Valid words of random samples on the first bands, zero on the others."""
        gen = self.rng
        words = []
        for _ in range(n):
            word = 1 << frontend.VALID_BIT
            for band in range(bands):
                word |= gen.getrandbits(8) << frontend.BAND_SHIFTS[band]
            words.append(word)
        return words

    async def calibrate(self, base=0):
        """Number the samples of a new play from the invalid samples counted before it.

        The player must be off and the gap counter cleared when the numbering restarts at base."""
        h = self.harness
        await ClockCycles(self.dut.fe_clk, 12)
        early = await self.axil.read(regs.SAMPLE_GAP_COUNT)
        await ClockCycles(self.dut.fe_clk, 3)
        await h.play(True)
        await ClockCycles(self.dut.fe_clk, 16)
        gaps = await self.axil.read(regs.SAMPLE_GAP_COUNT)
        total = await self.axil.read(regs.SAMPLE_GAP_COUNT)
        if total != 0:
            raise AssertionError(f"SAMPLE_GAP_COUNT read {total} after it was cleared by reading")
        first_valid = base + early + gaps
        h.add_segment(base, first_valid)
        count = await self.axil.sample_count()
        edge_now = int(self.dut.fe_edges.value)
        self.progress("sample %d written on front-end edge %d; count %d near edge %d",
                      first_valid, int(self.dut.play_first_edge.value), count, edge_now)
        lag = edge_now - h.sample_zero_edge - count
        if not 2 <= lag <= 6:
            raise AssertionError(f"sample count {count} lags the front end by {lag} samples, "
                                 "expected about 3 (FE_TO_SLOT plus the read)")

    async def fe_reset_and_recalibrate(self, hold_cycles=4, during=None, at_cycle=None):
        """Reset the front end alone with the player stopped, then number the new play. With
        at_cycle the reset asserts at the first falling core clock edge from that core cycle on."""
        h = self.harness
        await self.axil.read(regs.SAMPLE_GAP_COUNT)
        if at_cycle is None:
            await FallingEdge(self.dut.fe_clk)
        else:
            while int(self.dut.core_cycles.value) < at_cycle:
                await FallingEdge(self.dut.core_clk)
        self.dut.fe_rst_n.value = 0
        await ClockCycles(self.dut.core_clk, 8)
        self.dut.player_enable.value = 0
        frozen = await self.sample_count()
        if during is not None:
            await during()
        await ClockCycles(self.dut.fe_clk, hold_cycles)
        still = await self.sample_count()
        if still != frozen:
            raise AssertionError(f"sample count moved from {frozen} to {still} in front-end reset")
        await FallingEdge(self.dut.fe_clk)
        self.dut.fe_rst_n.value = 1
        await self.calibrate(base=frozen + 1)
        return frozen

    # Commands

    async def command(self, command):
        return await self.axil.push_when_room(command)

    async def wait_event(self, predicate, timeout_cycles=50_000, poll=64):
        ring = self.events
        seen = 0
        for _ in range(timeout_cycles // poll):
            await ring.poll_once()
            for record in ring.records[seen:]:
                if predicate(record):
                    return record
            seen = len(ring.records)
            await ClockCycles(self.dut.core_clk, poll)
        raise AssertionError("expected event did not arrive")

    async def sample_count(self):
        return await self.axil.sample_count()

    async def wait_samples(self, n):
        await ClockCycles(self.dut.core_clk, n * regs.FE_RATIO)

    async def wait_count(self, target, poll_samples=64):
        while True:
            now = await self.sample_count()
            if now >= target:
                return now
            await self.wait_samples(min(poll_samples, target - now))

    # Tracking helpers

    async def load_secondary(self, slot, chips):
        """Place a secondary code in memory and load it into a slot."""
        address = SECONDARY_BASE + slot * 0x1000
        self.mem.write(address, codes.pack_chips(chips))
        await self.command(commands.secondary_load(slot, address, len(chips)))
        done = await self.wait_event(lambda r: r.event_type == records.EV_CMD_DONE
                                     and r.fields()["opcode"] == commands.OP_SECONDARY_LOAD)
        self.secondaries[slot] = np.asarray(chips, dtype=np.uint8)
        return done

    async def start_channel(self, channel, code, start_count, **settings):
        """CHAN_CODE and CHAN_START for one channel, mirrored in the scoreboard's model."""
        await self.command(commands.chan_code(channel, code))
        return await self.start_coded(channel, code, start_count, **settings)

    async def start_all(self, plan, start_count):
        """Every CHAN_CODE of a plan of (channel, code, settings), then every CHAN_START, so that
        few arguments change from one push to the next."""
        for channel, code, _ in plan:
            await self.command(commands.chan_code(channel, code))
        for channel, code, settings in plan:
            await self.start_coded(channel, code, start_count, **settings)

    async def start_coded(self, channel, code, start_count, band=0, code_rate=0, chip=0,
                          fraction=0, carrier_rate=0, carrier_phase=0, spacing=15, dump_periods=1,
                          sec_index=0):
        """CHAN_START for a channel whose code is staged, mirrored in the scoreboard's model."""
        await self.command(commands.chan_start(channel, band, carrier_rate, code_rate, fraction,
                                               chip, start_count, carrier_phase, spacing,
                                               sec_index=sec_index, dump_periods=dump_periods))
        secondary = self.secondaries[code.sec_slot] if code.sec_enable else None
        return self.scoreboard.start(channel, code, start_count, band=band, chip=chip,
                                     fraction=fraction, code_rate=code_rate,
                                     carrier_rate=carrier_rate, carrier_phase=carrier_phase,
                                     spacing=spacing, dump_periods=dump_periods,
                                     secondary=secondary, sec_index=sec_index)

    def next_boundary(self, channel, after):
        """First code-period boundary of a running model channel at or after sample after."""
        model = self.scoreboard.models[channel]
        self.scoreboard.advance(after)
        phase = model.chip_count * (1 << 32) + model.fraction
        target = (model.chip_count // model.length + 1) * model.length * (1 << 32)
        steps = -(-(target - phase) // model.code_rate)
        return model.next_count + steps

    async def check_dumps(self, margin_samples=2000):
        """Compare every dump that closed before the current count, once all of them have
        arrived or margin_samples have passed, and every later one that has arrived."""
        now = await self.sample_count()
        self.scoreboard.advance(now)
        count = now
        while self.scoreboard.missing(now) and count < now + margin_samples:
            await self.wait_samples(16)
            await self.dumps.poll_once()
            count = await self.sample_count()
        await self.dumps.drain()
        end = await self.sample_count()
        self.scoreboard.advance(end + 1)
        compared = self.scoreboard.compare(now)
        self.scoreboard.check()
        self.progress("%d dumps bit-exact against the model up to sample %d", compared, now)
        return compared

    async def check_measurements(self, upto):
        """Drain the measurement ring and compare every measurement taken before upto. Run the
        model up to the current count first, so that it holds every measurement drained."""
        await self.rings[regs.RING_MEAS].drain()
        self.scoreboard.advance(await self.sample_count() + 1)
        compared = self.scoreboard.compare_measurements(upto)
        self.scoreboard.check()
        return compared
