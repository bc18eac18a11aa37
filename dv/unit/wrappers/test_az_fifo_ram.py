"""Unit test of the register-file FIFO against a Python queue."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

CLOCK_PERIOD_PS = 1880

# Cycles from a push to the word at the output of an empty FIFO
LATENCY = 3


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.depth = int(dut.DEPTH.value)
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

    async def start(self):
        dut = self.dut

        # Pulse the reset before the clock starts, so the random start state is cleared
        dut.rst_ni.value = 1
        await Timer(1, unit="ns")
        dut.rst_ni.value = 0
        dut.in_valid_i.value = 0
        dut.in_data_i.value = 0
        dut.out_ready_i.value = 0
        cocotb.start_soon(Clock(dut.clk_i, CLOCK_PERIOD_PS, unit="ps").start())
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
            level = int(dut.level_o.value)

            # Check the flags against the queue
            assert level == len(self.words), f"level {level}, queue holds {len(self.words)}"
            assert in_ready == (level < self.depth), f"ready {in_ready} at level {level}"
            assert not out_valid or level > 0, "valid while empty"
            if self.words and self.cycle - self.ages[0] >= LATENCY:
                assert out_valid, f"head word waited {self.cycle - self.ages[0]} cycles"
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
        await self.cycles(self.depth + LATENCY + 4)
        assert self.offered is None, "offered word never taken"
        assert not self.words, f"{len(self.words)} words never arrived"


@cocotb.test()
async def random_traffic_with_resets(dut):
    """Random valid and ready with resets in mid-traffic, then a full-rate stream."""
    bench = Bench(dut, seed=404)
    await bench.start()
    dut._log.info("depth %d, width %d", bench.depth, len(dut.in_data_i))
    for round_index in range(4):
        await bench.traffic(1500)
        await bench.reset()
        dut._log.info(
            "reset %d: pushed %d, popped %d, flushed %d",
            round_index,
            bench.pushed,
            bench.popped,
            bench.flushed,
        )

    # One word per cycle must pass once the pipeline is full
    passed = await bench.stream(200)
    dut._log.info("%d words in 200 cycles at full rate", passed)
    assert passed >= 200 - 2 * LATENCY, f"only {passed} words in 200 cycles"

    await bench.traffic(1500)
    await bench.drain()
    dut._log.info(
        "pushed %d, popped %d, flushed %d, full in %d cycles",
        bench.pushed,
        bench.popped,
        bench.flushed,
        bench.full_cycles,
    )
    assert bench.pushed == bench.popped + bench.flushed
    assert bench.popped > 1000, "too little traffic"
    assert bench.full_cycles > 0, "the FIFO never filled"
    assert bench.flushed > 0, "no reset met a stored word"
