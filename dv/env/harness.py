# Clocks, resets, sample player and testbench counters

import os

import numpy as np
import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer, ClockCycles

from azmodel import frontend

from . import regs


def count_of(signal):
    return int(signal.value)


class Harness:
    """Drives the testbench ports that are not AXI: clocks, resets, player, time mark."""

    def __init__(self, dut, log):
        self.dut = dut
        self.log = log
        self.core_clock = None
        self.fe_clock = None
        self.phase_ps = None
        self.player_words = None
        self.player_start = 0
        self.player_length = 0
        self.segments = []

    # Clocks

    def start_core_clock(self):
        self.core_clock = Clock(self.dut.core_clk, regs.CORE_PERIOD_PS, unit="ps", impl="gpi")
        self.core_clock.start(start_high=False)

    async def start_fe_clock(self, phase_ps):
        """Start the front-end clock with its rising edge phase_ps after a core rising edge."""
        if not 0 < phase_ps < regs.CORE_PERIOD_PS:
            raise ValueError("keep the phase strictly inside a core cycle to avoid edge races")
        if self.fe_clock is not None:
            self.fe_clock.stop()
            self.dut.fe_clk.value = 0
        await RisingEdge(self.dut.core_clk)
        await Timer(phase_ps, unit="ps")
        self.fe_clock = Clock(self.dut.fe_clk, regs.FE_PERIOD_PS, unit="ps", impl="gpi")
        self.fe_clock.start(start_high=True)
        self.phase_ps = phase_ps
        self.log.info("front-end clock started %d ps after the core edge", phase_ps)

    def stop_fe_clock(self):
        """Stop the front-end clock low; start_fe_clock restarts it."""
        self.fe_clock.stop()
        self.fe_clock = None
        self.dut.fe_clk.value = 0

    async def pause_core_clock(self, fe_periods):
        """Hold the core clock low for fe_periods front-end periods, then restart it so that the
        front-end edges keep their phase."""
        await FallingEdge(self.dut.core_clk)
        self.core_clock.stop()
        self.dut.core_clk.value = 0
        await ClockCycles(self.dut.fe_clk, fe_periods)

        # Start low, so that the first rising edge comes half a period after the start
        half = regs.CORE_PERIOD_PS // 2
        delay = (regs.CORE_PERIOD_PS - self.phase_ps - half) % regs.CORE_PERIOD_PS
        if delay:
            await Timer(delay, unit="ps")
        self.core_clock = Clock(self.dut.core_clk, regs.CORE_PERIOD_PS, unit="ps", impl="gpi")
        self.core_clock.start(start_high=False)

    async def core_cycles(self, n):
        await ClockCycles(self.dut.core_clk, n)

    # Resets

    def init_ports(self):
        dut = self.dut
        dut.core_rst_n.value = 1
        dut.fe_rst_n.value = 1
        dut.player_load.value = 0
        dut.player_enable.value = 0
        dut.player_start.value = 0
        dut.player_length.value = 1
        dut.time_mark.value = 0

    async def assert_resets(self):
        """Assert both resets before the first clock edge, so that a random start sees an edge."""
        await Timer(1, unit="ns")
        self.dut.core_rst_n.value = 0
        self.dut.fe_rst_n.value = 0

    async def core_reset(self, hold_cycles=8):
        await FallingEdge(self.dut.core_clk)
        self.dut.core_rst_n.value = 0
        await ClockCycles(self.dut.core_clk, hold_cycles)
        await FallingEdge(self.dut.core_clk)
        self.dut.core_rst_n.value = 1
        self.segments = []

    async def fe_reset(self, hold_cycles=3):
        await FallingEdge(self.dut.fe_clk)
        self.dut.fe_rst_n.value = 0
        await ClockCycles(self.dut.fe_clk, hold_cycles)
        await FallingEdge(self.dut.fe_clk)
        self.dut.fe_rst_n.value = 1

    async def assert_core_reset(self):
        await Timer(300, unit="ps")
        self.dut.core_rst_n.value = 0

    async def release_core_reset(self):
        await FallingEdge(self.dut.core_clk)
        self.dut.core_rst_n.value = 1
        self.segments = []

    # Player

    async def load_player(self, words, start=0, length=None):
        """Write the player file and reload the testbench memory (player disabled meanwhile)."""
        words = np.asarray(words, dtype=np.int64)
        path = os.path.join(os.getcwd(), "player.hex")
        with open(path, "w") as handle:
            handle.write(frontend.format_words(words))
        loads = count_of(self.dut.player_loads)
        self.dut.player_load.value = 1
        await Timer(1, unit="ns")
        self.dut.player_load.value = 0
        await Timer(1, unit="ns")
        if count_of(self.dut.player_loads) != loads + 1:
            raise RuntimeError("the testbench did not reload the player memory")
        self.player_words = words
        self.player_start = start
        self.player_length = len(words) - start if length is None else length
        self.dut.player_start.value = start
        self.dut.player_length.value = self.player_length

    async def load_samples(self, i0, q0, i1=None, q1=None, valid=None, i2=None, q2=None):
        await self.load_player(frontend.sample_words(i0, q0, i1, q1, valid, i2, q2))

    async def play(self, enable=True):
        await RisingEdge(self.dut.fe_clk)
        await Timer(100, unit="ps")
        self.dut.player_enable.value = int(enable)

    def add_segment(self, first_count, first_valid_count):
        """Samples from first_count on come from the current play, whose first word is first_valid_count."""
        first_edge = count_of(self.dut.play_first_edge)
        self.segments = [g for g in self.segments if g["first_count"] < first_count]
        self.segments.append(dict(first_count=first_count, zero_edge=first_edge - first_valid_count,
                                  first_edge=first_edge, words=self.player_words,
                                  start=self.player_start, length=self.player_length))

    def clear_segments(self):
        self.segments = []

    @property
    def sample_zero_edge(self):
        return self.segments[-1]["zero_edge"] if self.segments else None

    def _words(self, segment, counts):
        edges = segment["zero_edge"] + counts
        offset = (edges - segment["first_edge"]) % segment["length"]
        words = segment["words"][segment["start"] + offset]
        return np.where(edges >= segment["first_edge"], words, 0)

    def words(self, first_count, n):
        """Player words that the block numbered first_count .. first_count + n - 1."""
        if not self.segments:
            raise RuntimeError("sample numbering not calibrated")
        counts = first_count + np.arange(n, dtype=np.int64)
        words = np.zeros(n, dtype=np.int64)
        for k, segment in enumerate(self.segments):
            end = self.segments[k + 1]["first_count"] if k + 1 < len(self.segments) else None
            inside = counts >= segment["first_count"]
            if end is not None:
                inside &= counts < end
            if inside.any():
                words[inside] = self._words(segment, counts[inside])
        return words

    def samples(self, first_count, n, band):
        """I and Q of band for sample counts first_count .. first_count + n - 1."""
        words = self.words(first_count, n)
        valid = frontend.word_valid(words)
        i, q = frontend.word_band(words, band)
        return (i * valid).astype(np.int32), (q * valid).astype(np.int32)

    # Front-end edge timing

    def fe_edge_cycle(self, edge):
        """Core cycle count before front-end edge number edge (edges are 1-based)."""
        latest_edge = count_of(self.dut.fe_edges)
        latest_cycle = count_of(self.dut.fe_edge_cycle)
        return latest_cycle - regs.FE_RATIO * (latest_edge - edge)

    def sample_edge(self, count):
        return self.sample_zero_edge + count

    # Time mark

    async def pulse_time_mark(self, delay_ps=300, width_cycles=20):
        await RisingEdge(self.dut.core_clk)
        await Timer(delay_ps, unit="ps")
        self.dut.time_mark.value = 1
        await ClockCycles(self.dut.core_clk, width_cycles)
        self.dut.time_mark.value = 0
        return count_of(self.dut.time_mark_cycle)
