"""Unit test of the asynchronous FIFO with clocks at a ratio of 13 and resets of each side."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, RisingEdge, Timer

FAST_PERIOD_PS = 1880
SLOW_PERIOD_PS = 13 * FAST_PERIOD_PS
SYNC_STAGES = 2


class Scoreboard:
    """Words accepted by the write side and not yet popped, oldest first."""

    def __init__(self):
        self.words = deque()
        self.next_word = 0
        self.pushed = 0
        self.popped = 0
        self.flushed = 0
        self.full_seen = 0

    def push(self):
        word = self.next_word
        self.next_word += 1
        self.words.append(word)
        self.pushed += 1
        return word

    def pop(self):
        assert self.words, "popped from a FIFO that holds nothing"
        self.popped += 1
        return self.words.popleft()

    def flush(self):
        self.flushed += len(self.words)
        self.words.clear()


class Bench:
    def __init__(self, dut, write_period, read_period, seed):
        self.dut = dut
        self.write_period = write_period
        self.read_period = read_period
        self.rng = random.Random(seed)
        self.board = Scoreboard()
        self.depth = 2 ** (len(dut.wr_level_o) - 1)
        self.mask = (1 << len(dut.wr_data_i)) - 1
        self.write_in_reset = True
        self.read_in_reset = True
        self.push_probability = 0.5
        self.pop_probability = 0.5
        self.force_push = 0
        self.pushing = True

    async def start(self):
        dut = self.dut

        # Hold the clocks low and the resets high from before the first evaluation, then assert
        # both resets a nanosecond before the first clock edge, so that the random start state is
        # cleared before any edge samples it
        dut.wr_clk_i.value = Immediate(0)
        dut.rd_clk_i.value = Immediate(0)
        dut.wr_rst_ni.value = Immediate(1)
        dut.rd_rst_ni.value = Immediate(1)
        await Timer(1, unit="ns")
        dut.wr_rst_ni.value = 0
        dut.rd_rst_ni.value = 0
        dut.wr_push_i.value = 0
        dut.wr_data_i.value = 0
        dut.rd_pop_i.value = 0
        await Timer(1, unit="ns")

        # Offset the clocks so that no edge of one meets an edge of the other
        half_grid = FAST_PERIOD_PS // 2
        offset = self.rng.randrange(3, half_grid - 3)
        cocotb.start_soon(Clock(dut.rd_clk_i, self.read_period, unit="ps").start())
        await Timer(offset, unit="ps")
        cocotb.start_soon(Clock(dut.wr_clk_i, self.write_period, unit="ps").start())
        self.dut._log.info(
            "write period %d ps, read period %d ps, offset %d ps",
            self.write_period,
            self.read_period,
            offset,
        )

        cocotb.start_soon(self.write_driver())
        cocotb.start_soon(self.read_driver())
        await self.slow_cycles(4)
        await self.release(write=True, read=True)

    async def slow_cycles(self, count):
        clock = self.dut.wr_clk_i if self.write_period > self.read_period else self.dut.rd_clk_i
        for _ in range(count):
            await FallingEdge(clock)

    async def write_driver(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.wr_clk_i)
            dut.wr_push_i.value = 0
            if self.write_in_reset:
                continue
            full = int(dut.wr_full_o.value)
            level = int(dut.wr_level_o.value)

            # Check the write-side view
            assert level <= self.depth, f"write level {level} above depth"
            assert level >= len(self.board.words), (
                f"write level {level} below the {len(self.board.words)} words held"
            )
            assert full or level < self.depth, f"not full at level {level}"
            if full and level == self.depth:
                self.board.full_seen += 1

            # Push a new word when allowed
            want = self.force_push > 0 or self.rng.random() < self.push_probability
            self.force_push = max(0, self.force_push - 1)
            if self.pushing and want and not full:
                dut.wr_data_i.value = self.board.push() & self.mask
                dut.wr_push_i.value = 1

    async def read_driver(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.rd_clk_i)
            dut.rd_pop_i.value = 0
            if self.read_in_reset:
                continue
            empty = int(dut.rd_empty_o.value)
            level = int(dut.rd_level_o.value)

            # Check the read-side view
            assert empty == (level == 0), f"empty {empty} at read level {level}"
            assert level <= len(self.board.words), (
                f"read level {level} above the {len(self.board.words)} words held"
            )

            # Pop and compare the head word
            if not empty and self.rng.random() < self.pop_probability:
                expected = self.board.pop() & self.mask
                word = int(dut.rd_data_o.value)
                assert word == expected, f"read {word:#x}, expected {expected:#x}"
                dut.rd_pop_i.value = 1

    async def assert_reset(self, write=False, read=False):
        """Assert resets just after a fast falling edge, away from every clock edge."""
        clock = self.dut.rd_clk_i if self.read_period < self.write_period else self.dut.wr_clk_i
        await FallingEdge(clock)
        await Timer(1, unit="ps")
        if write:
            self.write_in_reset = True
            self.dut.wr_rst_ni.value = 0
        if read:
            self.read_in_reset = True
            self.dut.rd_rst_ni.value = 0
        self.board.flush()
        await Timer(1, unit="ps")

        # Check that both sides hold at once
        assert int(self.dut.wr_full_o.value) == 1, "write side accepts during a reset"
        assert int(self.dut.rd_empty_o.value) == 1, "read side offers data during a reset"
        assert int(self.dut.wr_level_o.value) == 0
        assert int(self.dut.rd_level_o.value) == 0

    async def release(self, write=False, read=False):
        clock = self.dut.rd_clk_i if self.read_period < self.write_period else self.dut.wr_clk_i
        await FallingEdge(clock)
        await Timer(1, unit="ps")
        if write:
            self.dut.wr_rst_ni.value = 1
            self.write_in_reset = False
        if read:
            self.dut.rd_rst_ni.value = 1
            self.read_in_reset = False

    async def check_write_resumes(self):
        """Try to push in every cycle after a reset ends and expect acceptance by cycle 3."""
        dut = self.dut
        self.force_push = SYNC_STAGES + 2
        for _ in range(SYNC_STAGES + 1):
            await RisingEdge(dut.wr_clk_i)
        await FallingEdge(dut.wr_clk_i)
        if int(dut.rd_rst_ni.value) == 1 and int(dut.wr_rst_ni.value) == 1:
            assert int(dut.wr_full_o.value) == 0, "write side still refuses after the reset"

    async def traffic(self, slow_cycles):
        """Run random traffic, changing the push and pop rates in bursts."""
        done = 0
        while done < slow_cycles:
            self.push_probability = self.rng.choice([0.1, 0.5, 0.95, 1.0])
            self.pop_probability = self.rng.choice([0.02, 0.1, 0.5, 1.0])
            burst = self.rng.randrange(5, 40)
            await self.slow_cycles(burst)
            done += burst

    async def reset_alone(self, write):
        side = "write" if write else "read"

        # Let words pile up, then reset one side
        self.push_probability = 1.0
        self.pop_probability = 0.02
        await self.slow_cycles(self.rng.randrange(4, 10))
        self.pop_probability = 0.5
        await self.assert_reset(write=write, read=not write)
        await self.slow_cycles(self.rng.randrange(2, 6))
        await self.release(write=write, read=not write)
        await self.check_write_resumes()
        self.dut._log.info("%s reset alone done, %d words flushed so far", side, self.board.flushed)

    async def drain(self):
        self.pushing = False
        self.pop_probability = 1.0
        for _ in range(self.depth + SYNC_STAGES + 8):
            await self.slow_cycles(1)
        assert not self.board.words, f"{len(self.board.words)} words never arrived"
        assert int(self.dut.rd_empty_o.value) == 1, "read side not empty after the drain"


async def run(dut, write_period, read_period, seed):
    bench = Bench(dut, write_period, read_period, seed)
    await bench.start()
    board = bench.board

    # Run traffic with each reset alone in its midst
    await bench.traffic(800)
    await bench.reset_alone(write=True)
    await bench.traffic(800)
    await bench.reset_alone(write=False)
    await bench.traffic(800)

    # Overlap the two resets
    await bench.assert_reset(write=True)
    await bench.slow_cycles(2)
    await bench.assert_reset(read=True)
    await bench.slow_cycles(2)
    await bench.release(write=True)
    await bench.slow_cycles(2)
    await bench.release(read=True)
    await bench.check_write_resumes()
    dut._log.info("overlapping resets done")
    await bench.traffic(800)

    await bench.drain()
    dut._log.info(
        "pushed %d, popped %d, flushed by resets %d, full seen in %d cycles",
        board.pushed,
        board.popped,
        board.flushed,
        board.full_seen,
    )
    assert board.pushed == board.popped + board.flushed
    assert board.popped > 400, "too little traffic"
    assert board.full_seen > 0, "the FIFO never filled"


@cocotb.test()
async def slow_write_fast_read(dut):
    """Write in the slow clock and read in the fast one, as the sample path does."""
    await run(dut, SLOW_PERIOD_PS, FAST_PERIOD_PS, seed=101)


@cocotb.test()
async def fast_write_slow_read(dut):
    """Write in the fast clock and read in the slow one."""
    await run(dut, FAST_PERIOD_PS, SLOW_PERIOD_PS, seed=202)
