# Code RAM, Legendre builder and Weil window tests

import random
import sys
from pathlib import Path

import cocotb
import galois
import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "codeng"))
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from azmodel import codes  # noqa: E402
from test_az_codeng import CMD_FIELDS, HALF_CHIPS, REFILL_DEADLINE, Bench, pack  # noqa: E402

SLOT_CHIPS = 4096
WORD_CHIPS = 64
CFG_FIELDS = CMD_FIELDS[3:-1]
ACQ_REQ_FIELDS = (("restart", 1),) + CFG_FIELDS
WEIL_CMD_FIELDS = (("op", 1), ("slot", 7), ("prime", 14), ("chips", 20))
WEIL_OP_LOAD = 0
WEIL_OP_BUILD = 1
WEIL_REQ_FIELDS = (("channel", 7), ("gen", 4), ("half", 1), ("acq", 1), ("code_type", 2),
                   ("length", 17), ("first_chip", 17), ("prime", 14), ("shift", 14),
                   ("insert_index", 14), ("inserted", 7), ("slot", 7))
CODE_MEMORY = 2
SAMPLES_PER_CHIP = 4
SLOT_CYCLES = 13


# Independent references

_tables = {}


def galois_legendre(p):
    """Legendre table from galois: bit k set for a nonzero square k of GF(p)."""
    if not galois.is_prime(p):
        return codes.legendre_table(p)
    if p not in _tables:
        table = np.array(galois.GF(p).elements.is_square(), dtype=np.uint8)
        table[0] = 0
        assert np.array_equal(table, codes.legendre_table(p)), f"model and galois differ for {p}"
        _tables[p] = table
    return _tables[p]


def weil_period(code):
    """A Weil code period from the galois table and the model's insertion rule."""
    return codes.weil_from_table(galois_legendre(code.prime), code.shift, code.insert_at,
                                 code.insert)


def table_words(p):
    return -(-p // WORD_CHIPS)


def code_fields(code):
    """Code definition fields as the dispatcher packs them into code_cfg_t."""
    if code.code_type == codes.CODE_WEIL:
        return dict(code_type=1, length=code.length, a_taps=code.prime, a_init=code.shift,
                    b_taps=code.insert_at, b_init=code.insert, a_short=code.slot)
    if code.code_type == codes.CODE_MEMORY:
        return dict(code_type=2, length=code.length, a_short=code.slot)
    return dict(code_type=0, a_stages=code.a_stages, b_stages=code.b_stages,
                b_enable=int(code.b_enable), length=code.length, a_taps=code.a_taps,
                a_init=code.a_init, b_taps=code.b_taps, b_init=code.b_init,
                a_short=code.a_short, b_short=code.b_short)


def words_of(chips):
    """64-bit load words of a chip sequence, chip 64k + j in bit j of word k."""
    data = codes.pack_chips(chips)
    return [int.from_bytes(data[8 * k:8 * k + 8], "little") for k in range(len(data) // 8)]


# Testbench

class WeilBench(Bench):
    """The code engine bench with az_weil behind it, its commands, loads and acquisition port."""

    def __init__(self, dut):
        super().__init__(dut)
        self.ram = codes.CodeRam()
        self.done = []
        self.written = 0
        self.was_writing = False
        self.acq_responses = []
        self.load_stalls = 0
        self.rng = random.Random(1)

    async def reset(self, cycles=4):
        dut = self.dut
        dut.core_rst_ni.value = 0
        for name in ("cmd_valid_i", "cmd_i", "refill_req_valid_i", "refill_req_i",
                     "acq_code_req_valid_i", "acq_code_req_i", "weil_cmd_valid_i", "weil_cmd_i",
                     "load_valid_i", "load_data_i", "load_last_i", "load_error_i", "probe_i",
                     "probe_req_valid_i", "probe_req_i"):
            getattr(dut, name).value = 0
        await ClockCycles(dut.core_clk_i, cycles)
        await FallingEdge(dut.core_clk_i)
        dut.core_rst_ni.value = 1

    async def _monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.core_clk_i)
            if not int(dut.core_rst_ni.value):
                self.was_writing = False
                continue
            if int(dut.refill_rsp_valid_o.value):
                rsp = {"channel": 0}
                word = int(dut.refill_rsp_o.value)
                rsp["chips"] = word & 0xFFFFFFFF
                rsp["half"] = (word >> 32) & 1
                rsp["gen"] = (word >> 33) & 0xF
                rsp["channel"] = (word >> 37) & 0x7F
                self.responses.append((self.cycle, rsp))
                self._check_refill(rsp)
            if int(dut.acq_code_rsp_valid_o.value):
                self.acq_responses.append(int(dut.acq_code_rsp_o.value))
            done = int(dut.weil_done_o.value)
            if done:
                self.done.append((self.cycle, int(dut.weil_done_error_o.value)))
            self._check_writing(int(dut.code_ram_writing_o.value), done)
            if int(dut.load_valid_i.value) and not int(dut.load_ready_o.value):
                self.load_stalls += 1

    def _check_writing(self, writing, done):
        """The write flag rises once a command, stays high until the cycle of its done pulse and
        is low in that cycle."""
        if writing and not self.was_writing:
            self.written += 1
        if self.was_writing and not writing and not done:
            self.errors.append(f"cycle {self.cycle}: code RAM write flag fell before done")
        if done and (writing or not self.was_writing):
            self.errors.append(f"cycle {self.cycle}: done without the write flag just before")
        self.was_writing = bool(writing)

    async def command(self, op, channel, gen, code=None, first_chip=0):
        dut = self.dut
        fields = {"op": op, "channel": channel, "gen": gen, "first_chip": first_chip}
        fields.update(code_fields(code) if code is not None else dict(a_stages=2, b_stages=2,
                                                                      length=2))
        await FallingEdge(dut.core_clk_i)
        dut.cmd_valid_i.value = 1
        dut.cmd_i.value = pack(CMD_FIELDS, fields)
        while not int(dut.cmd_ready_o.value):
            await FallingEdge(dut.core_clk_i)
        accepted = self.cycle
        await FallingEdge(dut.core_clk_i)
        dut.cmd_valid_i.value = 0
        while not int(dut.cmd_done_o.value):
            await FallingEdge(dut.core_clk_i)
        return self.cycle - accepted

    def period_of(self, code):
        if code.code_type == codes.CODE_WEIL:
            return weil_period(code)
        if code.code_type == codes.CODE_MEMORY:
            return codes.code_chips(code, self.ram)
        return codes.code_chips(code)

    async def start_code(self, channel, code, first_chip=0):
        return await self.setup(channel, code, first_chip=first_chip, period=self.period_of(code))

    async def ram_command(self, op, slot, prime=0, chips=0):
        """Send a build or a load command; returns the cycle it was accepted."""
        dut = self.dut
        await FallingEdge(dut.core_clk_i)
        dut.weil_cmd_valid_i.value = 1
        dut.weil_cmd_i.value = pack(WEIL_CMD_FIELDS, {"op": op, "slot": slot, "prime": prime,
                                                      "chips": chips})
        while not int(dut.weil_cmd_ready_o.value):
            await FallingEdge(dut.core_clk_i)
        accepted = self.cycle
        await FallingEdge(dut.core_clk_i)
        dut.weil_cmd_valid_i.value = 0
        return accepted

    async def wait_done(self, count, limit=200000):
        for _ in range(limit):
            if len(self.done) >= count:
                return self.done[count - 1]
            await FallingEdge(self.dut.core_clk_i)
        raise AssertionError("no done pulse within the limit")

    async def build(self, slot, p):
        """Build a Legendre table and return its cycle count."""
        before = len(self.done)
        accepted = await self.ram_command(WEIL_OP_BUILD, slot, prime=p)
        cycle, error = await self.wait_done(before + 1)
        assert not error, "a build reported a load error"
        self.ram.load(slot, galois_legendre(p))
        self.ram.bits[slot * SLOT_CHIPS + p:slot * SLOT_CHIPS + table_words(p) * WORD_CHIPS] = 0
        return cycle - accepted

    async def load(self, slot, chips, error_at=None, gap=0.3):
        """Load chips into slots from slot, with random gaps, and an error on one word."""
        dut = self.dut
        words = words_of(chips)
        before = len(self.done)
        await self.ram_command(WEIL_OP_LOAD, slot, chips=len(chips))
        for index, word in enumerate(words):
            while self.rng.random() < gap:
                dut.load_valid_i.value = 0
                await FallingEdge(dut.core_clk_i)
            dut.load_valid_i.value = 1
            dut.load_data_i.value = word
            dut.load_last_i.value = int(index == len(words) - 1)
            dut.load_error_i.value = int(index == error_at)
            while True:
                ready = int(dut.load_ready_o.value)
                await FallingEdge(dut.core_clk_i)
                if ready:
                    break
        dut.load_valid_i.value = 0
        dut.load_last_i.value = 0
        dut.load_error_i.value = 0
        _, error = await self.wait_done(before + 1)

        # A word that reports an error and every later one are left out
        kept = len(words) if error_at is None else error_at
        padded = np.zeros(len(words) * WORD_CHIPS, dtype=np.uint8)
        padded[:len(chips)] = chips
        if kept:
            self.ram.load(slot, padded[:kept * WORD_CHIPS])
        return error

    async def acq_request(self, restart=False, code=None):
        dut = self.dut
        fields = {"restart": int(restart)}
        if code is not None:
            fields.update(code_fields(code))
        dut.acq_code_req_valid_i.value = 1
        dut.acq_code_req_i.value = pack(ACQ_REQ_FIELDS, fields)
        while True:
            ready = int(dut.acq_code_req_ready_o.value)
            await FallingEdge(dut.core_clk_i)
            if ready:
                break
        dut.acq_code_req_valid_i.value = 0


async def start_weil_bench(dut):
    bench = WeilBench(dut)
    await bench.start()
    return bench


# Tests

@cocotb.test()
async def test_legendre_tables(dut):
    """Tables of several primes at the lowest and highest slots, read back against galois."""
    bench = await start_weil_bench(dut)
    cases = [(7, 0), (11, 127), (13, 5), (31, 126), (61, 9), (67, 125), (127, 12), (1021, 13),
             (4093, 127), (4099, 14), (10223, 0), (10223, 125), (16381, 0), (16381, 124)]
    for index, (p, slot) in enumerate(cases):
        cycles = await bench.build(slot, p)
        stated = 20 + -(-p // 1024) * -(-(p // 2) // 8) + table_words(p)
        dut._log.info(f"prime {p} at slot {slot}: built in {cycles} cycles, {stated} stated")
        assert cycles == stated, "build time differs from the specification's"

        # Read the table and the rest of its last word, which must be zero
        span = table_words(p) * WORD_CHIPS
        code = codes.mem(slot, span)
        channel = index % 8
        await bench.start_code(channel, code, first_chip=0)
        await bench.stream([channel], -(-span // HALF_CHIPS))
        bench.check()
    dut._log.info(f"{len(cases)} tables match galois, bits past p are zero")
    assert bench.written == len(cases), "one code RAM write window per build"

    # The build does not check that p is prime, and marks the nonzero squares as the model does
    for index, (p, slot) in enumerate([(15, 3), (1000, 30), (16383, 124)]):
        await bench.build(slot, p)
        span = table_words(p) * WORD_CHIPS
        await bench.start_code(index, codes.mem(slot, span), first_chip=0)
        await bench.stream([index], -(-span // HALF_CHIPS))
        bench.check()
    dut._log.info("tables of 15, 1,000 and 16,383 match the model")


@cocotb.test()
async def test_weil_windows(dut):
    """Weil windows of prime 10,223 across the insertion, both Legendre wraps and the code wrap."""
    bench = await start_weil_bench(dut)
    rng = random.Random(7)
    p = 10223
    length = p + 7
    await bench.build(20, p)
    cases = []

    # Windows from just before, at and inside the insertion
    for insert_at in (0, 1, 500, 5000, p - 7, p - 1):
        shift = rng.randrange(1, p)
        for offset in (-33, -31, -10, -1, 0, 3, 6, 7):
            cases.append((shift, insert_at, (insert_at + offset) % length))

    # The first term's wrap, the shifted term's wrap and the code wrap
    for shift in (1, 2, 31, 32, 33, p - 40, p - 33, p - 32, p - 1):
        cases.append((shift, rng.randrange(p), (p - shift - 20) % length))
        cases.append((shift, 3000, length - 20))
        cases.append((shift, 3000, p - 5))
    for _ in range(10):
        cases.append((rng.randrange(1, p), rng.randrange(p), rng.randrange(length)))

    insert = rng.randrange(128)
    for start in range(0, len(cases), 24):
        group = cases[start:start + 24]
        for channel, (shift, insert_at, first) in enumerate(group):
            code = codes.weil(p, shift, insert_at, insert=insert, table_slot=20)
            await bench.start_code(channel, code, first_chip=first)
        await bench.stream(list(range(len(group))), 4)
        bench.check()
    dut._log.info(f"{len(cases)} Weil starts of prime {p}, 4 windows each, match")

    # One whole period of the standard insertion, and small primes whose window holds several
    # code periods and inserted runs
    code = codes.weil(p, 1234, 4567, table_slot=20)
    await bench.start_code(0, code, first_chip=17)
    for channel, (small, slot) in enumerate([(7, 40), (11, 41), (13, 42), (31, 43), (37, 44)]):
        await bench.build(slot, small)
        for case in range(3):
            shift = rng.randrange(1, small)
            small_code = codes.weil(small, shift, rng.randrange(small), insert=rng.randrange(128),
                                    table_slot=slot)
            await bench.start_code(1 + 3 * channel + case, small_code,
                                   first_chip=rng.randrange(small + 7))
    await bench.stream(list(range(16)), 24)
    await bench.stream([0], -(-length // HALF_CHIPS) - 24 + 1)
    bench.check()
    dut._log.info("a whole period and primes 7 to 37 match")


@cocotb.test()
async def test_windows_of_five_words(dut):
    """Weil windows that read five code RAM words: both terms cross a word and one of them ends
    at the Legendre wrap inside the short last word of primes 67, 131 and 4,099."""
    bench = await start_weil_bench(dut)
    rng = random.Random(17)
    cases = []
    for slot, p in ((50, 67), (51, 131), (52, 4099)):
        await bench.build(slot, p)

        # Place one term 4 to 31 chips before the wrap and the other at chip 34 of a word. With
        # the insertion at chip 0, the first term of a window from chip n starts at n - 7
        for tail in (4, 11, 18, 25, 31):
            for start_a, start_b in ((p - tail, 34), (34, p - tail)):
                shift = (start_b - start_a) % p
                code = codes.weil(p, shift, 0, insert=rng.randrange(128), table_slot=slot)
                cases.append((code, start_a + 7))

    # Stream four windows from each start
    for start in range(0, len(cases), 15):
        group = cases[start:start + 15]
        for channel, (code, first) in enumerate(group):
            await bench.start_code(channel, code, first_chip=first)
        await bench.stream(list(range(len(group))), 4)
        bench.check()
    dut._log.info(f"{len(cases)} Weil starts at the wrap of primes 67, 131 and 4,099 match")


@cocotb.test()
async def test_memory_codes(dut):
    """Memory codes loaded with stalls on the load port, then read as windows."""
    bench = await start_weil_bench(dut)
    rng = random.Random(13)
    await bench.build(0, 10223)

    # Keep refills reading while the loads run, so that writes meet reads in their banks
    for channel in range(40):
        code = codes.weil(10223, rng.randrange(1, 10223), rng.randrange(10223), table_slot=0)
        await bench.start_code(channel, code, first_chip=rng.randrange(10230))
    loads = [(60, 10230), (64, 5), (65, 31), (66, 4096 + 64 + 13), (70, 64), (71, 4095 * 2 + 1)]
    stream = cocotb.start_soon(bench.stream(list(range(40)), 60))
    for slot, length in loads:
        chips = np.array([rng.randrange(2) for _ in range(length)], dtype=np.uint8)
        error = await bench.load(slot, chips)
        assert not error, f"load into slot {slot} reported an error"
        dut._log.info(f"loaded {length} chips into slot {slot}")
    await stream
    bench.check()
    assert bench.load_stalls > 0, "the load port never held a word back"
    dut._log.info(f"{bench.load_stalls} cycles of load backpressure")

    # Read each code from several first chips, across word, slot and code ends
    channel = 40
    for slot, length in loads:
        code = codes.mem(slot, length)
        firsts = {0, length - 1, rng.randrange(length), max(length - 40, 0)}
        for first in sorted(firsts):
            await bench.start_code(channel, code, first_chip=first)
            channel += 1
    await bench.stream(list(range(40, channel)), 12)
    bench.check()
    assert bench.written == 1 + len(loads)
    dut._log.info(f"{channel - 40} memory code starts match")


@cocotb.test()
async def test_load_error(dut):
    """A read error ends a load: the word that reports it and later ones are not written."""
    bench = await start_weil_bench(dut)
    rng = random.Random(17)
    old = np.array([rng.randrange(2) for _ in range(5 * SLOT_CHIPS)], dtype=np.uint8)
    assert not await bench.load(70, old)

    # The read path reports an error with the last word, but a word in the middle also ends it
    new = np.array([rng.randrange(2) for _ in range(300 * WORD_CHIPS)], dtype=np.uint8)
    assert await bench.load(70, new, error_at=299), "last-word error not reported"
    middle = np.array([rng.randrange(2) for _ in range(50 * WORD_CHIPS)], dtype=np.uint8)
    assert await bench.load(73, middle, error_at=10), "middle-word error not reported"
    assert bench.done[-1][1] == 1

    # A clean load afterwards reports no error
    clean = np.array([rng.randrange(2) for _ in range(100)], dtype=np.uint8)
    assert not await bench.load(75, clean)

    # Read slots 70 to 75 back in spans
    spans = [(70, 0, 300 * WORD_CHIPS), (73, 0, 60 * WORD_CHIPS), (74, 0, SLOT_CHIPS),
             (75, 0, 128)]
    for channel, (slot, first, chips) in enumerate(spans):
        await bench.start_code(channel, codes.mem(slot, chips), first_chip=first)
    await bench.stream(list(range(len(spans))), 300 * WORD_CHIPS // HALF_CHIPS + 2)
    bench.check()
    dut._log.info("failed loads left earlier words written and later words as they were")


@cocotb.test()
async def test_acquisition_port(dut):
    """Pseudo-channel 104 answers restarts and requests in order for LFSR, Weil and memory codes."""
    bench = await start_weil_bench(dut)
    rng = random.Random(19)
    await bench.build(8, 10223)
    memory = np.array([rng.randrange(2) for _ in range(2046)], dtype=np.uint8)
    await bench.load(30, memory)

    # Refill traffic on other channels at the same time
    for channel in range(12):
        await bench.start_code(channel, codes.weil(10223, 100 + channel, 77, table_slot=8),
                               first_chip=rng.randrange(10230))
    stream = cocotb.start_soon(bench.stream(list(range(12)), 40))

    runs = [(codes.gps_ca(5), 70), (codes.weil(10223, 2222, 3333, table_slot=8), 330),
            (codes.gps_ca(12), 5), (codes.mem(30, 2046), 70),
            (codes.weil(10223, 10222, 10222, table_slot=8), 40),
            (codes.lfsr(5, 0x12, 0x1F, length=31), 9)]
    expected = []
    for code, requests in runs:
        period = bench.period_of(code)
        for request in range(requests):
            await bench.acq_request(restart=request == 0, code=code if request == 0 else None)
            chips = period[(32 * request + np.arange(HALF_CHIPS)) % len(period)]
            expected.append(int(sum(int(c) << j for j, c in enumerate(chips))))
    await stream
    for _ in range(400):
        if len(bench.acq_responses) >= len(expected):
            break
        await FallingEdge(dut.core_clk_i)
    assert len(bench.acq_responses) == len(expected), \
        f"{len(bench.acq_responses)} responses to {len(expected)} requests"
    wrong = [i for i, (got, want) in enumerate(zip(bench.acq_responses, expected)) if got != want]
    assert not wrong, f"{len(wrong)} acquisition windows differ, first at request {wrong[0]}"
    bench.check()
    dut._log.info(f"{len(expected)} acquisition windows over {len(runs)} restarts, in order")


@cocotb.test()
async def test_restart_with_weil_refill_in_flight(dut):
    """A stop and restart while Weil refills wait in az_weil leave the new run clean."""
    bench = await start_weil_bench(dut)
    rng = random.Random(23)
    await bench.build(0, 10223)
    await bench.build(4, 4099)
    old = {c: codes.weil(10223, 50 + c, 900, table_slot=0) for c in range(24)}
    for channel, code in old.items():
        await bench.start_code(channel, code, first_chip=rng.randrange(10230))
    await bench.stream(list(range(24)), 2)

    for round_ in range(6):
        # Fill the window queue, then stop and restart channel 5 behind the queued refill
        for channel in range(24):
            if not bench.outstanding(channel):
                bench.request(channel)
        await ClockCycles(dut.core_clk_i, 6 + round_)
        if round_ % 2:
            await bench.teardown(5)
        new = (codes.weil(4099, rng.randrange(1, 4099), rng.randrange(4099), table_slot=4)
               if round_ % 3 else codes.gps_ca(round_ + 1))
        await bench.start_code(5, new, first_chip=rng.randrange(new.length))
        await bench.drain()
        await bench.stream(list(range(24)), 3)
    bench.check()
    assert bench.stale >= 3, f"only {bench.stale} stale refills were exercised"
    dut._log.info(f"{bench.stale} stale refills answered, every new run intact")


@cocotb.test()
async def test_full_load_with_build_and_load(dut):
    """104 Weil channels at 10.23 Mcps while a table is built and a code is loaded."""
    bench = await start_weil_bench(dut)
    rng = random.Random(29)
    p = 10223
    await bench.build(0, p)
    for channel in range(104):
        code = codes.weil(p, rng.randrange(1, p), rng.randrange(p), table_slot=0)
        await bench.start_code(channel, code, first_chip=rng.randrange(p + 7))
    dut._log.info("104 Weil channels set up")

    # Every channel frees a half at once, then every 32 chips of 4 samples
    period = HALF_CHIPS * SAMPLES_PER_CHIP * SLOT_CYCLES
    start = bench.cycle
    due = {}
    for channel in range(104):
        bench.request(channel)
        due[channel] = start + period + rng.randrange(period)

    async def ram_work():
        await bench.build(100, 16381)
        chips = np.array([rng.randrange(2) for _ in range(3 * SLOT_CHIPS)], dtype=np.uint8)
        await bench.load(110, chips, gap=0.0)
        await bench.build(120, 10223)

    # Pull acquisition chips on pseudo-channel 104 at the same time
    acq_code = codes.weil(p, 4321, 1234, table_slot=0)
    acq_period = weil_period(acq_code)
    acq_expected = []

    async def acq_pulls():
        request = 0
        while not work.done():
            await bench.acq_request(restart=request == 0, code=acq_code if request == 0 else None)
            chips = acq_period[(32 * request + np.arange(HALF_CHIPS)) % len(acq_period)]
            acq_expected.append(int(sum(int(c) << j for j, c in enumerate(chips))))
            request += 1

    work = cocotb.start_soon(ram_work())
    pulls = cocotb.start_soon(acq_pulls())
    while not work.done():
        for channel, when in due.items():
            if bench.cycle >= when and not bench.outstanding(channel):
                bench.request(channel)
                due[channel] = when + period
        await FallingEdge(dut.core_clk_i)
    await pulls
    await bench.drain()
    for _ in range(400):
        if len(bench.acq_responses) >= len(acq_expected):
            break
        await FallingEdge(dut.core_clk_i)
    bench.check()
    wrong = [i for i, (got, want) in enumerate(zip(bench.acq_responses, acq_expected))
             if got != want]
    assert len(bench.acq_responses) == len(acq_expected), \
        f"{len(bench.acq_responses)} responses to {len(acq_expected)} requests"
    assert not wrong, f"{len(wrong)} acquisition windows under load differ, first {wrong[:5]}: " \
        f"{bench.acq_responses[wrong[0]]:08x} for {acq_expected[wrong[0]]:08x}"
    dut._log.info(f"{len(acq_expected)} acquisition windows pulled during the load")

    # The table and the load written under that traffic read back correctly
    await bench.start_code(0, codes.mem(100, table_words(16381) * WORD_CHIPS))
    await bench.start_code(1, codes.mem(110, 3 * SLOT_CHIPS))
    await bench.stream([0, 1], 3 * SLOT_CHIPS // HALF_CHIPS)
    bench.check()

    await bench.settle_ports()
    worst = max(bench.latencies)
    port_worst = bench.port_worst()
    dut._log.info(f"{len(bench.latencies)} refills over {bench.cycle - start} cycles, worst "
                  f"latency {worst} cycles ({port_worst} at the ports), deadline {REFILL_DEADLINE}")
    assert len(bench.port_latencies) == len(bench.latencies), "a refill was not timed at the ports"
    assert worst <= REFILL_DEADLINE
    assert port_worst <= REFILL_DEADLINE, f"a refill took {port_worst} cycles at the ports"


@cocotb.test()
async def test_lfsr_behind_weil_windows(dut):
    """LFSR refills share the Weil credits, so they wait behind Weil windows, within the deadline.

    In every round the Weil channels raise their requests first and the LFSR channels last, in
    the same cycle, while a table is built. Each LFSR request then waits for every Weil window.
    """
    bench = await start_weil_bench(dut)
    rng = random.Random(31)
    p = 10223
    await bench.build(0, p)
    lfsr_channels = [12, 51, 103]
    for channel in range(104):
        if channel in lfsr_channels:
            code = codes.gps_ca(channel % 32 + 1)
            first_chip = rng.randrange(1023)
        else:
            code = codes.weil(p, rng.randrange(1, p), rng.randrange(p), table_slot=0)
            first_chip = rng.randrange(p + 7)
        await bench.start_code(channel, code, first_chip=first_chip)
    dut._log.info(f"{104 - len(lfsr_channels)} Weil and {len(lfsr_channels)} LFSR channels set up")

    # Raise aligned bursts, one every 32 chips of 4 samples, while a build runs
    period = HALF_CHIPS * SAMPLES_PER_CHIP * SLOT_CYCLES
    order = [c for c in range(104) if c not in lfsr_channels] + lfsr_channels
    build = cocotb.start_soon(bench.build(100, 16381))
    raised = []
    for round_ in range(4):
        start = bench.cycle
        for channel in order:
            bench.request(channel)
        raised += [(channel, start) for channel in lfsr_channels]
        while bench.cycle < start + period:
            await FallingEdge(dut.core_clk_i)
        assert not any(bench.outstanding(c) for c in range(104)), f"round {round_} not answered"
    await build
    await bench.drain()
    bench.check()

    # Time each LFSR refill from its request to its response
    lfsr_latencies = []
    for channel, start in raised:
        answered = min(cycle for cycle, rsp in bench.responses
                       if rsp["channel"] == channel and cycle > start)
        lfsr_latencies.append(answered - start)
    worst = max(lfsr_latencies)
    dut._log.info(f"{len(lfsr_latencies)} LFSR refills behind {len(order) - len(lfsr_channels)} "
                  f"Weil windows, worst latency {worst} cycles, deadline {REFILL_DEADLINE}")
    assert min(lfsr_latencies) > 2 * (len(order) - len(lfsr_channels)), \
        "an LFSR refill went ahead of the Weil requests raised before it"
    assert worst <= REFILL_DEADLINE


@cocotb.test()
async def test_reset_in_traffic(dut):
    """A reset during a build and refills; a build sent in the first cycle after it works."""
    bench = await start_weil_bench(dut)
    await bench.build(0, 10223)
    for channel in range(8):
        await bench.start_code(channel, codes.weil(10223, 9 + channel, 11, table_slot=0))
    for channel in range(8):
        bench.request(channel)
    await bench.ram_command(WEIL_OP_BUILD, 50, prime=16381)
    await ClockCycles(dut.core_clk_i, 200)

    # Reset with the build and the refills in flight
    dut.core_rst_ni.value = 0
    bench.queue.clear()
    bench.pending.clear()
    bench.abandon = True
    for channel in range(8):
        bench.channels[channel].gen = None
    for _ in range(4):
        await FallingEdge(dut.core_clk_i)
        assert not int(dut.weil_cmd_ready_o.value), "command accepted in reset"
        assert not int(dut.load_ready_o.value), "load word accepted in reset"
        assert not int(dut.acq_code_req_ready_o.value), "acquisition request accepted in reset"
    done_before = len(bench.done)
    dut.weil_cmd_valid_i.value = 1
    dut.weil_cmd_i.value = pack(WEIL_CMD_FIELDS, {"op": WEIL_OP_BUILD, "slot": 60, "prime": 4093})
    dut.core_rst_ni.value = 1
    await FallingEdge(dut.core_clk_i)
    assert int(dut.weil_cmd_ready_o.value), "command not taken in the first cycle after reset"
    await FallingEdge(dut.core_clk_i)
    dut.weil_cmd_valid_i.value = 0
    _, error = await bench.wait_done(done_before + 1)
    assert not error and len(bench.done) == done_before + 1, "the cut build left a done pulse"
    bench.ram.load(60, galois_legendre(4093))
    bench.ram.bits[60 * SLOT_CHIPS + 4093:60 * SLOT_CHIPS + 4096] = 0

    # The table built before the reset is still in the RAM, and the new table is whole
    new_table = codes.mem(60, 4096)
    old_table = codes.weil(10223, 77, 88, table_slot=0)
    await bench.setup(0, new_table, period=bench.period_of(new_table), gen=3)
    await bench.setup(1, old_table, period=bench.period_of(old_table), gen=3)
    await bench.stream([0, 1], 128)
    bench.check()
    dut._log.info("reset in a build left no command open and a clean start after it")


@cocotb.test()
async def test_window_request_at_reset_end(dut):
    """A window request held through reset is taken only once the unit runs, and answered once."""
    bench = await start_weil_bench(dut)
    rng = random.Random(29)
    chips = np.array([rng.randrange(2) for _ in range(2 * WORD_CHIPS)], dtype=np.uint8)
    assert not await bench.load(20, chips)
    want = int(sum(int(c) << j for j, c in enumerate(chips[:HALF_CHIPS])))

    # Offer the request in reset and in the first cycles after it
    await FallingEdge(dut.core_clk_i)
    dut.core_rst_ni.value = 0
    dut.probe_i.value = 1
    dut.probe_req_valid_i.value = 1
    dut.probe_req_i.value = pack(WEIL_REQ_FIELDS, {"channel": 5, "gen": 2,
                                                   "code_type": CODE_MEMORY,
                                                   "length": len(chips), "slot": 20})
    for _ in range(3):
        await FallingEdge(dut.core_clk_i)
        assert not int(dut.probe_req_ready_o.value), "window request ready in reset"
    dut.core_rst_ni.value = 1

    taken = []
    answers = []
    for cycle in range(40):
        await ReadOnly()
        if int(dut.probe_req_valid_i.value) and int(dut.probe_req_ready_o.value):
            taken.append(cycle)
        if int(dut.probe_rsp_valid_o.value):
            answers.append(int(dut.probe_rsp_o.value) & ((1 << HALF_CHIPS) - 1))
        await FallingEdge(dut.core_clk_i)
        if taken:
            dut.probe_req_valid_i.value = 0
    dut.probe_i.value = 0
    dut._log.info(f"request taken in cycle {taken} after reset, {len(answers)} answers")
    assert taken == [1], f"request taken in cycles {taken}, want only the second cycle"
    assert answers == [want], f"answers {answers}, want one window of slot 20"
    bench.check()
