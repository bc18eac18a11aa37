"""Asynchronous FIFO unit test"""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, RisingEdge, Timer
from cocotb.utils import get_sim_time

FAST_PERIOD_PS = 1880
RATIO = 13
SLOW_PERIOD_PS = RATIO * FAST_PERIOD_PS
SYNC_STAGES = 2

# A reset is released this long after its own clock's rising edge, as a synchronizer flop's
# output would be, so that no flop can take the release at that same edge
RELEASE_DELAY_PS = 20

# Assertions are placed at least this far from every edge of either clock, so that an output that
# follows the other side's reset cannot pass for one that follows a clock edge
EDGE_MARGIN_PS = 60

WRITE = "write"
READ = "read"
OTHER = {WRITE: READ, READ: WRITE}
OUTPUTS = {
    WRITE: ("wr_full_o", "wr_level_o"),
    READ: ("rd_data_o", "rd_empty_o", "rd_level_o", "rd_writer_reset_o"),
}
LENGTHS = ("one edge", "before the round trip", "at the round trip", "after the round trip",
           "long")


def now_ps():
    return round(get_sim_time("ps"))


class Handshake:
    """Each side's own hold, its synchronized view of the other side's hold, its cleared flag and
    its synchronized view of the other side's cleared flag.

    A side's hold is set when its own reset asserts and ends at the first own edge at which it has
    the other side's acknowledgement. Each view passes through SYNC_STAGES flops of the viewing
    side's clock. A side records at each own edge whether it saw the other side held, which it
    has then cleared for, and the other side takes that record as its acknowledgement. A side's
    own reset holds its views and its record at zero, so after the release the acknowledgement
    must pass the synchronizer afresh. A side is in clear while it is held or sees the other side
    held.
    """

    def __init__(self):
        self.clear()

    def clear(self):
        self.asserted = {WRITE: False, READ: False}
        self.held = {WRITE: False, READ: False}
        self.sees = {side: [False] * SYNC_STAGES for side in OTHER}
        self.cleared = {WRITE: False, READ: False}
        self.acknowledged = {side: [False] * SYNC_STAGES for side in OTHER}

    def in_clear(self, side):
        return self.held[side] or self.sees[side][-1]

    def assert_reset(self, side):
        self.asserted[side] = True
        self.held[side] = True
        self.sees[side] = [False] * SYNC_STAGES
        self.cleared[side] = False
        self.acknowledged[side] = [False] * SYNC_STAGES

    def release(self, side):
        self.asserted[side] = False

    def edge(self, side):
        if self.asserted[side]:
            return
        other = OTHER[side]
        leave = self.held[side] and self.acknowledged[side][-1]
        self.cleared[side] = self.sees[side][-1]
        self.sees[side] = [self.held[other]] + self.sees[side][:-1]
        self.acknowledged[side] = [self.cleared[other]] + self.acknowledged[side][:-1]
        if leave:
            self.held[side] = False


class Bench:
    def __init__(self, dut, write_period, read_period, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.period = {WRITE: write_period, READ: read_period}
        self.clock = {WRITE: dut.wr_clk_i, READ: dut.rd_clk_i}
        self.reset = {WRITE: dut.wr_rst_ni, READ: dut.rd_rst_ni}
        self.slow = WRITE if write_period > read_period else READ
        self.fast = OTHER[self.slow]
        self.depth = 2 ** (len(dut.wr_level_o) - 1)
        self.mask = (1 << len(dut.wr_data_i)) - 1

        # Clock edges and output changes
        self.clock_start = {}
        self.edges = {WRITE: 0, READ: 0}
        self.other_edges_at = {WRITE: [0], READ: [0]}
        self.edge_times = {WRITE: deque(maxlen=32), READ: deque(maxlen=32)}
        self.assert_times = {WRITE: deque(maxlen=4), READ: deque(maxlen=4)}
        self.changes = {WRITE: [], READ: []}

        # Resets, checked against the handshake model once both sides have settled
        self.handshake = Handshake()
        self.exact = False
        self.asserted = {WRITE: False, READ: False}
        self.release_edge = {WRITE: -1, READ: -1}
        self.windows = {WRITE: [], READ: []}
        self.open_window = {WRITE: None, READ: None}
        self.awaiting_write_entry = False

        # Words held, each with the read edge count at its push edge
        self.words = deque()
        self.next_word = 0
        self.pending_push = None
        self.write_count = 0
        self.read_count = 0
        self.pushed = 0
        self.popped = 0
        self.dropped = 0
        self.full_seen = 0
        self.push_probability = 0.5
        self.pop_probability = 0.5
        self.eager = False
        self.pushing = True
        self.first_push = None
        self.first_pop = None
        self.episode = None
        self.left_at = {WRITE: None, READ: None}

        # Seen transitions, as (edge count, value)
        self.writer_reset_seen = [(0, None)]
        self.write_clear_seen = [(0, None)]

    def log(self, message, *args):
        self.dut._log.info(message, *args)

    def value(self, name):
        value = getattr(self.dut, name).value
        assert value.is_resolvable, f"{name} is {value} at {now_ps()} ps"
        return int(value)

    # Start both sides from both resets at once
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
        dut.wr_push_i.value = 0
        dut.wr_data_i.value = 0
        dut.rd_pop_i.value = 0
        for side in (WRITE, READ):
            cocotb.start_soon(self.count_edges(side))
            for name in OUTPUTS[side]:
                cocotb.start_soon(self.watch(side, name))
        self.assert_reset(WRITE)
        self.assert_reset(READ)
        await Timer(1, unit="ns")

        # Offset the clocks so that every edge of one is at least 100 ps from every edge of the
        # other
        offset = self.rng.randrange(100, FAST_PERIOD_PS // 2 - 99)
        self.start_clock(READ)
        await Timer(offset, unit="ps")
        self.start_clock(WRITE)
        self.log("write period %d ps, read period %d ps, offset %d ps",
                 self.period[WRITE], self.period[READ], offset)

        cocotb.start_soon(self.write_driver())
        cocotb.start_soon(self.read_driver())
        await self.slow_cycles(4)
        await self.release(WRITE)
        await self.release(READ)
        await self.recover(now_ps())
        await self.settle()

    def start_clock(self, side):
        self.clock_start[side] = now_ps()
        Clock(self.clock[side], self.period[side], unit="ps").start()

    async def slow_cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.clock[self.slow])

    def near_edge(self, time):
        for side, start in self.clock_start.items():
            half = self.period[side] // 2
            phase = (time - start) % half
            if phase < EDGE_MARGIN_PS or half - phase < EDGE_MARGIN_PS:
                return True
        return False

    # Count edges and step the handshake model
    async def count_edges(self, side):
        other = OTHER[side]
        while True:
            await RisingEdge(self.clock[side])
            self.edges[side] += 1
            self.edge_times[side].append(now_ps())
            self.other_edges_at[side].append(self.edges[other])
            if side == WRITE and self.pending_push is not None:
                self.accept_push()

            # Close the window in which the other side must stay clear
            window = self.open_window[side]
            if window is not None and not self.asserted[side] \
                    and self.edges[side] == self.release_edge[side] + 1:
                window[1] = self.edges[other] + SYNC_STAGES
                self.open_window[side] = None

            self.step(lambda: self.handshake.edge(side))

    def step(self, change):
        before = {side: self.handshake.in_clear(side) for side in (READ, WRITE)}
        change()
        for side in (READ, WRITE):
            if self.handshake.in_clear(side) and not before[side]:
                self.entered(side)
            elif before[side] and not self.handshake.in_clear(side):
                self.left_at[side] = self.edges[side]

    def entered(self, side):
        """Drop the words that a side's entry into clear loses."""
        write_clear = self.handshake.in_clear(WRITE)
        read_clear = self.handshake.in_clear(READ)
        if side == READ or read_clear:
            self.dropped += len(self.words)
            self.words.clear()
        if side == WRITE:
            self.write_count = 0
            self.read_count = 0
            self.awaiting_write_entry = False
        else:
            if write_clear:
                self.read_count = 0
            self.awaiting_write_entry = not write_clear

    def accept_push(self):
        word = self.pending_push
        self.pending_push = None
        stamp = None if self.awaiting_write_entry else self.edges[READ]
        self.words.append((word, stamp))
        self.write_count += 1
        self.pushed += 1
        if self.first_push is None and stamp is not None:
            self.first_push = (word, self.edges[WRITE])

    # Record every output change for the edge check
    async def watch(self, side, name):
        signal = getattr(self.dut, name)
        while True:
            await signal.value_change
            empty = name == "rd_data_o" and str(self.dut.rd_empty_o.value) == "1"
            self.changes[side].append((now_ps(), name, empty))

    def check_changes(self, side):
        """Fail on an output change other than at an own rising edge or own reset assertion.

        rd_data_o may change at a write edge while rd_empty_o is high, because it shows storage
        that the write side writes.
        """
        for time, name, empty in self.changes[side]:
            if time in self.edge_times[side] or time in self.assert_times[side] or empty:
                continue
            other = OTHER[side]
            own_edge = max((t for t in self.edge_times[side] if t <= time), default=None)
            other_edge = max((t for t in self.edge_times[other] if t <= time), default=None)
            other_reset = max((t for t in self.assert_times[other] if t <= time), default=None)
            raise AssertionError(
                f"{name} changed at {time} ps between {side} clock edges (last {own_edge} ps); "
                f"last {other} edge {other_edge} ps, {other} reset {other_reset} ps")
        self.changes[side].clear()

    def where(self, side):
        """Name the current edge of a side, counted from the last reset's assertion."""
        text = f"{side} edge {self.edges[side]}"
        if self.episode:
            reset, start = self.episode
            text += f", {self.edges[side] - start[side]} after the {reset} reset asserted"
        return text

    def certainly_clear(self, side):
        count = self.edges[side]
        if self.asserted[side] or count == self.release_edge[side]:
            return True
        self.windows[side] = [w for w in self.windows[side] if w[1] is None or w[1] > count]
        return any(start <= count for start, _ in self.windows[side])

    def expect_clear(self, side):
        """True or False from the model, or None while the model is not trusted."""
        certain = self.certainly_clear(side)
        if not self.exact:
            return True if certain else None
        expected = self.handshake.in_clear(side)
        assert expected or not certain, f"bench: model lets the {side} side out too early"
        return expected

    # Check the write side and push
    async def write_driver(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.wr_clk_i)
            dut.wr_push_i.value = 0
            self.check_changes(WRITE)
            full = self.value("wr_full_o")
            level = self.value("wr_level_o")
            self.check_write(full, level)
            if self.asserted[WRITE]:
                continue

            want = self.eager or self.rng.random() < self.push_probability
            if self.pushing and want and not full:
                word = self.next_word
                self.next_word += 1
                dut.wr_data_i.value = word & self.mask
                dut.wr_push_i.value = 1
                self.pending_push = word

    def check_write(self, full, level):
        clear = self.expect_clear(WRITE)
        looks_clear = full == 1 and level == 0
        if looks_clear != self.write_clear_seen[-1][1]:
            self.write_clear_seen.append((self.edges[WRITE], looks_clear))
        if clear:
            assert looks_clear, (
                f"write side not clear at {self.where(WRITE)}: full {full}, level {level}")
            return
        if clear is None and looks_clear:
            return
        assert not looks_clear, (
            f"write side still clear at {self.where(WRITE)}, expected out from its edge "
            f"{self.left_at[WRITE]}")
        assert level <= self.depth, f"write level {level} above the depth"
        assert full == (level == self.depth), f"full {full} at write level {level}"
        assert level >= self.write_count - self.read_count, (
            f"write level {level} below the {self.write_count - self.read_count} words held")
        assert level <= self.write_count, (
            f"write level {level} above the {self.write_count} words pushed since the last clear")
        if full:
            self.full_seen += 1

    # Check the read side and pop
    async def read_driver(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.rd_clk_i)
            dut.rd_pop_i.value = 0
            self.check_changes(READ)
            empty = self.value("rd_empty_o")
            level = self.value("rd_level_o")
            writer_reset = self.value("rd_writer_reset_o")
            self.check_read(empty, level, writer_reset)
            if self.asserted[READ]:
                continue

            if not empty and (self.eager or self.rng.random() < self.pop_probability):
                word = self.value("rd_data_o")
                assert self.words, f"read side offers {word:#x} while no word is held"
                expected, _ = self.words.popleft()
                assert word == expected & self.mask, (
                    f"read {word:#x}, expected {expected & self.mask:#x}")
                dut.rd_pop_i.value = 1
                self.read_count += 1
                self.popped += 1
                if self.first_pop is None and self.first_push and expected == self.first_push[0]:
                    self.first_pop = (expected, self.edges[READ] + 1)

    def check_read(self, empty, level, writer_reset):
        clear = self.expect_clear(READ)
        if writer_reset != self.writer_reset_seen[-1][1]:
            self.writer_reset_seen.append((self.edges[READ], writer_reset))
        if self.exact and not self.handshake.held[READ]:
            seen = int(self.handshake.sees[READ][-1])
            assert writer_reset == seen, (
                f"rd_writer_reset_o {writer_reset} at {self.where(READ)}, expected {seen}")
        if clear:
            assert empty == 1 and level == 0, (
                f"read side not clear at {self.where(READ)}: empty {empty}, level {level}")
            return
        assert empty == (level == 0), f"empty {empty} at read level {level}"
        assert level <= len(self.words), (
            f"read level {level} above the {len(self.words)} words held")
        due = sum(1 for _, stamp in self.words
                  if stamp is not None and self.edges[READ] >= stamp + SYNC_STAGES + 1)
        assert level >= due, (
            f"read level {level} at {self.where(READ)}, but {due} words were pushed in time")

    # Drive the resets
    def assert_reset(self, side):
        self.assert_times[side].append(now_ps())
        self.reset[side].value = 0
        self.asserted[side] = True
        if side == WRITE:
            self.pending_push = None
            self.dut.wr_push_i.value = 0
        else:
            self.dut.rd_pop_i.value = 0

        # Open the window in which the other side must be clear
        other = OTHER[side]
        window = [self.edges[other] + SYNC_STAGES, None]
        self.windows[other].append(window)
        self.open_window[side] = window

        self.step(lambda: self.handshake.assert_reset(side))

    async def release(self, side, edge=None):
        """Release a reset just after the given own edge, or the next one."""
        edge = self.edges[side] + 1 if edge is None else edge
        while True:
            await RisingEdge(self.clock[side])
            await Timer(RELEASE_DELAY_PS, unit="ps")
            if self.edges[side] >= edge:
                break
        self.reset[side].value = 1
        self.asserted[side] = False
        self.release_edge[side] = self.edges[side]
        self.handshake.release(side)

    async def place(self, fast_cycle):
        """Wait until a time inside a given fast cycle of a slow period, away from every edge."""
        await RisingEdge(self.clock[self.slow])
        for _ in range(fast_cycle + 1):
            await RisingEdge(self.clock[self.fast])
        while True:
            delay = self.rng.randrange(EDGE_MARGIN_PS, FAST_PERIOD_PS - EDGE_MARGIN_PS)
            if not self.near_edge(now_ps() + delay):
                break
        await Timer(delay, unit="ps")

    async def recover(self, released_ps):
        """Push and pop at every chance until the first word pushed after a reset comes out."""
        self.eager = True
        self.first_push = None
        self.first_pop = None
        limit = released_ps + (3 * SYNC_STAGES + 6) * SLOW_PERIOD_PS
        while self.first_pop is None:
            await FallingEdge(self.clock[self.fast])
            assert now_ps() < limit, (
                f"no word pushed after the reset came out within {limit - released_ps} ps of "
                f"the last release (first push {self.first_push})")
        self.eager = False

    async def settle(self):
        """Let every synchronizer settle, then trust the model again."""
        await self.slow_cycles(2 * SYNC_STAGES + 4)
        assert not self.asserted[WRITE] and not self.asserted[READ]
        if not self.exact:
            self.handshake.clear()
            self.exact = True

    def fill(self):
        """Push faster than the read side pops, so that words pile up under traffic."""
        self.push_probability = 0.8
        self.pop_probability = 0.3 * min(1.0, self.period[READ] / self.period[WRITE])

    async def traffic(self, slow_cycles):
        """Run random traffic, changing the push and pop rates in bursts."""
        done = 0
        while done < slow_cycles:
            self.push_probability = self.rng.choice([0.1, 0.5, 0.95, 1.0])
            self.pop_probability = self.rng.choice([0.02, 0.1, 0.5, 1.0])
            burst = self.rng.randrange(5, 40)
            await self.slow_cycles(burst)
            done += burst

    def seen_after(self, seen, count):
        return [(edge, value) for edge, value in seen if edge > count]

    async def reset_alone(self, side, fast_cycle, length):
        """Reset one side in mid-traffic and check both sides' clear, release and first words."""
        other = OTHER[side]
        self.fill()
        await self.slow_cycles(self.rng.randrange(8, 16))
        await self.place(fast_cycle)
        start = dict(self.edges)
        held = len(self.words)
        assert held > 0, "bench: no word held at the reset"
        self.episode = (side, start)
        self.assert_reset(side)

        # Check the own side's clear at the assertion
        await Timer(1, unit="ps")
        if side == WRITE:
            assert self.value("wr_full_o") == 1 and self.value("wr_level_o") == 0, (
                "write side not clear at its reset's assertion")
        else:
            assert self.value("rd_empty_o") == 1 and self.value("rd_level_o") == 0, (
                "read side not clear at its reset's assertion")

        # Release one own edge after the assertion, or relative to the round trip: the other side
        # sees the hold at its edge seen and records its clear one edge later, and the record
        # passes the own side's synchronizer, which the own reset holds at zero until released
        seen = start[other] + SYNC_STAGES
        if length == "one edge":
            await self.release(side)
        else:
            while self.edges[other] < seen + 1:
                await RisingEdge(self.clock[other])
            acknowledged = self.other_edges_at[other][seen + 1] + SYNC_STAGES
            shift = {"before the round trip": -1, "at the round trip": 0,
                     "after the round trip": 1, "long": 4}[length]
            await self.release(side, acknowledged - SYNC_STAGES + shift)
        released = self.release_edge[side]
        await self.recover(now_ps())

        # Work out the handshake's edges
        acknowledged = self.other_edges_at[other][seen + 1] + SYNC_STAGES
        own_exit = max(released + SYNC_STAGES, acknowledged) + 1
        other_exit = self.other_edges_at[side][own_exit] + SYNC_STAGES
        write_exit = own_exit if side == WRITE else other_exit

        # Check when the other side cleared
        if side == WRITE:
            rises = self.seen_after(self.writer_reset_seen, start[READ])
            assert rises[:2] == [(seen, 1), (other_exit, 0)], (
                f"rd_writer_reset_o changed at read edges {rises} after the write reset, expected "
                f"1 at {seen} and 0 at {other_exit}")
        else:
            clears = self.seen_after(self.write_clear_seen, start[WRITE])
            assert clears and clears[0] == (seen, True), (
                f"write side cleared at edges {clears} after the read reset, expected {seen}")

        # Check the first push and pop
        word, push_edge = self.first_push
        if side == WRITE and length == "long":
            assert push_edge == released + SYNC_STAGES + 2, (
                f"first push after a long write reset at write edge {push_edge - released} "
                f"after the release, expected {SYNC_STAGES + 2}")
        assert push_edge == write_exit + 1, (
            f"first push at write edge {push_edge}, expected {write_exit + 1}")
        pop_word, pop_edge = self.first_pop
        self.log(
            "%s reset in %s cycle %d, %s: %d words held, %s side clear from its edge %d, %s side "
            "out at its edge %d (released at %d), %s side out at its edge %d, first push at "
            "write edge %d, word %#x popped at read edge %d",
            side, self.fast, fast_cycle, length, held, other, seen - start[other], side,
            own_exit - start[side], released - start[side], other, other_exit - start[other],
            push_edge - start[WRITE], pop_word & self.mask, pop_edge - start[READ])
        await self.settle()

    async def overlap(self, first, second, nested, gap):
        """Assert both resets, the second gap slow cycles after the first, then release them."""
        self.fill()
        await self.slow_cycles(self.rng.randrange(8, 16))
        self.exact = False
        await self.place(self.rng.randrange(RATIO))
        self.episode = (first, dict(self.edges))
        self.assert_reset(first)
        if gap:
            await self.slow_cycles(gap - 1)
            await self.place(self.rng.randrange(RATIO))
        self.assert_reset(second)
        await self.slow_cycles(max(gap, 3))
        order = (second, first) if nested else (first, second)
        await self.release(order[0])
        if gap:
            await self.slow_cycles(gap)
        await self.release(order[1])
        await self.recover(now_ps())
        self.log("%s reset then %s reset %d slow cycles later, released %s then %s: first push "
                 "at write edge %d, popped at read edge %d", first, second, gap, order[0],
                 order[1], self.first_push[1], self.first_pop[1])
        await self.settle()

    async def finish(self):
        """Drain the FIFO and check that every word was popped or dropped by a reset."""
        self.pushing = False
        self.pop_probability = 1.0
        await self.slow_cycles(self.depth + SYNC_STAGES + 8)
        self.check_changes(WRITE)
        self.check_changes(READ)
        assert not self.words, f"{len(self.words)} words never arrived"
        assert self.value("rd_empty_o") == 1, "read side not empty after the drain"
        assert self.pushed == self.popped + self.dropped
        self.log("pushed %d, popped %d, dropped by resets %d, full seen in %d cycles",
                 self.pushed, self.popped, self.dropped, self.full_seen)


PERIODS = {"read_fast": (SLOW_PERIOD_PS, FAST_PERIOD_PS),
           "write_fast": (FAST_PERIOD_PS, SLOW_PERIOD_PS)}


async def started(dut, ratio, seed):
    bench = Bench(dut, *PERIODS[ratio], seed)
    await bench.start()
    return bench


async def run_traffic(dut, ratio, seed):
    bench = await started(dut, ratio, seed)
    await bench.traffic(800)
    await bench.finish()
    assert bench.popped > 250, "too little traffic"
    assert bench.full_seen > 0, "the FIFO never filled"


async def run_reset_phases(dut, ratio, side, seed):
    bench = await started(dut, ratio, seed)
    lengths = LENGTHS if side == bench.slow else LENGTHS[1:]
    for cycle in range(RATIO):
        await bench.reset_alone(side, cycle, lengths[cycle % len(lengths)])
    await bench.traffic(100)
    await bench.finish()


async def run_one_edge(dut, ratio, seed):
    bench = await started(dut, ratio, seed)
    for cycle in range(RATIO):
        await bench.reset_alone(bench.fast, cycle, "one edge")
    await bench.finish()


async def run_overlaps(dut, ratio, seed):
    bench = await started(dut, ratio, seed)
    for first, second, nested, gap in ((WRITE, READ, False, 0), (READ, WRITE, False, 0),
                                       (WRITE, READ, False, 3), (READ, WRITE, False, 3),
                                       (WRITE, READ, True, 3), (READ, WRITE, True, 3)):
        await bench.overlap(first, second, nested, gap)
    await bench.traffic(100)
    await bench.finish()


@cocotb.test()
async def traffic_read_fast(dut):
    """Random traffic with the read clock 13 times the write clock, as in the front end."""
    await run_traffic(dut, "read_fast", seed=101)


@cocotb.test()
async def traffic_write_fast(dut):
    """Random traffic with the write clock 13 times the read clock."""
    await run_traffic(dut, "write_fast", seed=202)


@cocotb.test()
async def write_reset_phases_read_fast(dut):
    """A write reset alone in each read cycle of a write period."""
    await run_reset_phases(dut, "read_fast", WRITE, seed=303)


@cocotb.test()
async def read_reset_phases_read_fast(dut):
    """A read reset alone in each read cycle of a write period."""
    await run_reset_phases(dut, "read_fast", READ, seed=404)


@cocotb.test()
async def write_reset_phases_write_fast(dut):
    """A write reset alone in each write cycle of a read period."""
    await run_reset_phases(dut, "write_fast", WRITE, seed=505)


@cocotb.test()
async def read_reset_phases_write_fast(dut):
    """A read reset alone in each write cycle of a read period."""
    await run_reset_phases(dut, "write_fast", READ, seed=606)


@cocotb.test()
async def one_edge_read_reset(dut):
    """A read reset over one read edge, shorter than a write period, in each read cycle."""
    await run_one_edge(dut, "read_fast", seed=707)


@cocotb.test()
async def one_edge_write_reset(dut):
    """A write reset over one write edge, shorter than a read period, in each write cycle."""
    await run_one_edge(dut, "write_fast", seed=808)


@cocotb.test()
async def overlapping_resets_read_fast(dut):
    """Both resets together and overlapping in both orders, read clock fast."""
    await run_overlaps(dut, "read_fast", seed=909)


@cocotb.test()
async def overlapping_resets_write_fast(dut):
    """Both resets together and overlapping in both orders, write clock fast."""
    await run_overlaps(dut, "write_fast", seed=1010)
