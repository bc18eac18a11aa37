"""Drivers and reference checks shared by the wrapper tests."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, Timer

CLOCK_PERIOD_PS = 1880
FLOP_LIMIT_BITS = 4096
HALO_UM = 2.0


def start_clock(dut):
    cocotb.start_soon(Clock(dut.clk_i, CLOCK_PERIOD_PS, unit="ps").start())


class StreamBench:
    """Random valid and ready on both sides of a stream, checked against a Python queue.

    A test subclasses it and checks the flags in check_flags, which returns the level.
    """

    def __init__(self, dut, seed, depth, latency=0, has_level=True):
        self.dut = dut
        self.rng = random.Random(seed)
        self.depth = depth
        self.latency = latency
        self.has_level = has_level
        self.mask = (1 << len(dut.in_data_i)) - 1
        self.words = deque()
        self.ages = deque()
        self.next_word = 0
        self.offered = None
        self.in_reset = True
        self.valid_probability = 0.5
        self.ready_probability = 0.5
        self.cycle = 0
        self.pushed = 0
        self.popped = 0
        self.flushed = 0
        self.full_cycles = 0

    def check_flags(self, in_ready, out_valid):
        raise NotImplementedError

    async def start(self):
        dut = self.dut

        # Hold the clock low and the reset high from before the first evaluation. A written
        # value would only land after it, and from a random start a module's own copy of the clock
        # port could then see a rising edge at time zero.
        dut.clk_i.value = Immediate(0)
        dut.rst_ni.value = Immediate(1)

        # Assert the reset a nanosecond before the clock's first edge, so that the random start
        # state is cleared before any edge samples it
        await Timer(1, unit="ns")
        dut.rst_ni.value = 0
        dut.in_valid_i.value = 0
        dut.in_data_i.value = 0
        dut.out_ready_i.value = 0
        await Timer(1, unit="ns")
        start_clock(dut)
        cocotb.start_soon(self.driver())
        await self.cycles(3)
        await self.release()

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk_i)

    async def driver(self):
        """Sample the outputs and drive both sides at every falling edge."""
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            if self.in_reset:
                continue
            in_ready = int(dut.in_ready_o.value)
            out_valid = int(dut.out_valid_o.value)

            # Check the flags against the queue
            level = self.check_flags(in_ready, out_valid)
            if level == self.depth:
                self.full_cycles += 1

            # Pop and compare the head word
            pop = out_valid and self.rng.random() < self.ready_probability
            if pop:
                word = int(dut.out_data_o.value)
                expected = self.words.popleft()
                self.ages.popleft()
                assert word == expected, f"read {word:#x}, expected {expected:#x}"
                self.popped += 1
            dut.out_ready_i.value = int(pop)

            # Offer a word and hold it until it is taken
            if self.offered is None and self.rng.random() < self.valid_probability:
                self.offered = self.next_word & self.mask
                self.next_word += 1
            dut.in_valid_i.value = int(self.offered is not None)
            dut.in_data_i.value = self.offered if self.offered is not None else 0
            if self.offered is not None and in_ready:
                self.words.append(self.offered)
                self.ages.append(self.cycle)
                self.pushed += 1
                self.offered = None

    async def reset(self):
        """Assert the reset in mid-traffic and check that both ports close."""
        await FallingEdge(self.dut.clk_i)
        self.offered = None
        await Timer(1, unit="ps")
        self.in_reset = True
        self.dut.rst_ni.value = 0
        self.flushed += len(self.words)
        self.words.clear()
        self.ages.clear()
        await Timer(1, unit="ps")
        assert int(self.dut.in_ready_o.value) == 0, "ready during reset"
        assert int(self.dut.out_valid_o.value) == 0, "valid during reset"
        if self.has_level:
            assert int(self.dut.level_o.value) == 0, "level during reset"
        await self.cycles(self.rng.randrange(1, 4))
        await self.release()

    async def release(self):
        """Release the reset and offer a word in the first cycle after it."""
        dut = self.dut
        await FallingEdge(dut.clk_i)
        await Timer(1, unit="ps")
        dut.rst_ni.value = 1
        self.offered = self.next_word & self.mask
        self.next_word += 1
        dut.in_valid_i.value = 1
        dut.in_data_i.value = self.offered
        dut.out_ready_i.value = 0
        self.in_reset = False
        await Timer(1, unit="ps")
        assert int(dut.in_ready_o.value) == 0, "ready in the first cycle after reset"

    async def traffic(self, cycles):
        done = 0
        while done < cycles:
            self.valid_probability = self.rng.choice([0.1, 0.5, 0.9, 1.0])
            self.ready_probability = self.rng.choice([0.0, 0.1, 0.5, 0.9, 1.0])
            burst = self.rng.randrange(4, 60)
            await self.cycles(burst)
            done += burst

    async def stream(self, cycles):
        """Keep both sides busy and count the words that pass."""
        self.valid_probability = 1.0
        self.ready_probability = 1.0
        before = self.popped
        await self.cycles(cycles)
        return self.popped - before

    async def drain(self):
        self.valid_probability = 0.0
        self.ready_probability = 1.0
        await self.cycles(self.depth + self.latency + 4)
        assert self.offered is None, "offered word never taken"
        assert not self.words, f"{len(self.words)} words never arrived"

    async def traffic_with_resets(self, rounds=4, cycles=1500):
        """Run random traffic, each round ended by a reset in mid-traffic."""
        for round_index in range(rounds):
            await self.traffic(cycles)
            await self.reset()
            self.dut._log.info(
                "reset %d: pushed %d, popped %d, flushed %d",
                round_index,
                self.pushed,
                self.popped,
                self.flushed,
            )

    async def finish(self, unit):
        """Run a last round of traffic, drain and check the totals."""
        await self.traffic(1500)
        await self.drain()
        self.dut._log.info(
            "pushed %d, popped %d, flushed %d, full in %d cycles",
            self.pushed,
            self.popped,
            self.flushed,
            self.full_cycles,
        )
        assert self.pushed == self.popped + self.flushed
        assert self.popped > 1000, "too little traffic"
        assert self.full_cycles > 0, f"the {unit} never filled"
        assert self.flushed > 0, "no reset met a stored word"


def expected_tiling(width, depth, macros):
    """Return (macro name, rows, columns) of the smallest tiling, or None for flops."""
    if width * depth <= FLOP_LIMIT_BITS:
        return None
    best = None
    for name, macro_depth, macro_width, size_x, size_y in macros:
        rows = -(-depth // macro_depth)
        columns = -(-width // macro_width)
        footprint = round((size_x + 2 * HALO_UM) * (size_y + 2 * HALO_UM))
        area = rows * columns * footprint
        if best is None or area < best[0]:
            best = (area, name, rows, columns)
    return best[1:]


def describe_tiling(tiling):
    return "flops" if tiling is None else f"{tiling[1]} x {tiling[2]} of {tiling[0]}"


def check_tiling(dut, macros, tiling):
    """Check that the last tile holds the expected macro and no other."""
    if tiling is None:
        return
    name, rows, columns = tiling
    block = dut.gen_macros.gen_row[rows - 1].gen_column[columns - 1]
    for other, *_ in macros:
        present = hasattr(block, "gen_" + other.split("_")[1])
        assert present == (other == name), f"expected {name} tiles, {other} present: {present}"
