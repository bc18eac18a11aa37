# Code engine unit tests

import itertools
import random
import sys
from pathlib import Path
from types import SimpleNamespace

import cocotb
import galois
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, Timer
from cocotb.utils import get_sim_time

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from azmodel import codes  # noqa: E402
from env.fields import pack, unpack  # noqa: E402

CLOCK_PS = 1880
HALF_CHIPS = 32
NUM_REQUESTERS = 105
REFILL_DEADLINE = 1456
CODE_WEIL = 1
GEN_MASK = 0xF
GF2 = galois.GF(2)

# Packed struct layouts of az_pkg, most significant field first
CMD_FIELDS = (("op", 2), ("channel", 7), ("gen", 4), ("code_type", 2), ("boc", 2),
              ("sec_enable", 1), ("sec_slot", 2), ("a_stages", 5), ("b_stages", 5),
              ("b_enable", 1), ("length", 17), ("a_taps", 17), ("a_init", 17), ("b_taps", 17),
              ("b_init", 17), ("a_short", 17), ("b_short", 17), ("first_chip", 17))
REFILL_REQ_FIELDS = (("channel", 7), ("gen", 4), ("half", 1))
REFILL_RSP_FIELDS = (("channel", 7), ("gen", 4), ("half", 1), ("chips", 32))
SEC_REQ_FIELDS = (("channel", 7), ("slot", 2), ("index", 11))
SEC_RSP_FIELDS = (("channel", 7), ("index", 11), ("chip", 1))
OP_SETUP = 0
OP_TEARDOWN = 1

# First ten C/A chips in octal, as listed for PRNs 1 to 8 in the GPS interface specification
# (IS-GPS-200, table of code phase assignments)
CA_FIRST_TEN_OCTAL = {1: 0o1440, 2: 0o1620, 3: 0o1710, 4: 0o1744, 5: 0o1133, 6: 0o1455,
                      7: 0o1131, 8: 0o1454}
# G2 phase selector taps of the same table
CA_PHASE_SELECT = {1: (2, 6), 2: (3, 7), 3: (4, 8), 4: (5, 9), 5: (1, 9), 6: (2, 10),
                   7: (1, 8), 8: (2, 9)}


# Independent references

def galois_lfsr(stages, taps, init, count):
    """Chips of the specification's Fibonacci register from galois.

    The specification's bit i (stage i+1) is galois's state element S[i], and a tap on bit i is
    the term x^(i+1) of galois's feedback polynomial f(x) = 1 + sum of x^(i+1), so FLFSR.step()
    returns stage n before each step, as the specification's output does.
    """
    coefficients = [1] + [(taps >> i) & 1 for i in range(stages)]
    feedback = galois.Poly(coefficients[::-1], field=GF2)
    state = GF2([(init >> i) & 1 for i in range(stages)])
    return np.array(galois.FLFSR(feedback, state=state).step(count), dtype=np.uint8)


def galois_code(code):
    """A period of an LFSR code built from galois sequences, restarts and truncation."""
    def register(stages, taps, init, short):
        run = short if 0 < short < code.length else code.length
        return np.resize(galois_lfsr(stages, taps, init, run), code.length)

    chips = register(code.a_stages, code.a_taps, code.a_init, code.a_short)
    if code.b_enable:
        chips ^= register(code.b_stages, code.b_taps, code.b_init, code.b_short)
    return chips


def taps_from_primitive(stages, index=0):
    """Taps of a primitive polynomial of the given degree, taken from galois."""
    polys = list(itertools.islice(galois.primitive_polys(2, stages), index + 1))
    poly = polys[index % len(polys)]
    taps = 0
    for degree in poly.nonzero_degrees:
        if 0 < degree:
            taps |= 1 << (degree - 1)
    return taps


def classic_ca(prn, count=1023):
    """C/A code from the two ten-stage registers with the G2 phase selector."""
    g1 = [1] * 10
    g2 = [1] * 10
    first, second = CA_PHASE_SELECT[prn]
    chips = []
    for _ in range(count):
        chips.append(g1[9] ^ g2[first - 1] ^ g2[second - 1])
        g1 = [g1[2] ^ g1[9]] + g1[:9]
        g2 = [g2[1] ^ g2[2] ^ g2[5] ^ g2[7] ^ g2[8] ^ g2[9]] + g2[:9]
    return np.array(chips, dtype=np.uint8)


def expected_period(code):
    """One period from the project model, checked against the galois construction."""
    model = codes.code_chips(code)
    reference = galois_code(code)
    assert np.array_equal(model, reference), "model and galois disagree on the code"
    return model


# Testbench

class Channel:
    """One requester's view of its code stream."""

    def __init__(self, channel, gen, period, first_chip):
        self.channel = channel
        self.gen = gen
        self.period = period
        self.position = first_chip
        self.half = 0
        self.checked = 0

    def next_window(self):
        index = (self.position + np.arange(HALF_CHIPS)) % len(self.period)
        self.position = (self.position + HALF_CHIPS) % len(self.period)
        window = self.period[index]
        return int(sum(int(chip) << bit for bit, chip in enumerate(window)))


class Request:
    def __init__(self, owner, gen, half, expected, raised):
        self.owner = owner
        self.gen = gen
        self.half = half
        self.expected = expected
        self.raised = raised
        self.presented = None


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.responses = []
        self.sec_responses = []
        self.channels = {}
        self.pending = {}
        self.errors = []
        self.queue = []
        self.latencies = []
        self.port_latencies = []
        self.port_presented = {}
        self.stale = 0
        self.abandon = False
        self.last_gen = {}
        self.weil_allowed = False

    async def start(self):
        # Give the reset a falling edge before the first clock, whatever the start state
        self.dut.core_clk_i.value = 0
        self.dut.core_rst_ni.value = 1
        await Timer(1, unit="ns")
        self.dut.core_rst_ni.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(self.dut.core_clk_i, CLOCK_PS, unit="ps").start())
        cocotb.start_soon(self._count())
        await self.reset()
        cocotb.start_soon(self._monitor())
        cocotb.start_soon(self._port_timer())
        cocotb.start_soon(self._requester())

    async def reset(self, cycles=4):
        dut = self.dut
        dut.core_rst_ni.value = 0
        dut.cmd_valid_i.value = 0
        dut.cmd_i.value = 0
        dut.refill_req_valid_i.value = 0
        dut.refill_req_i.value = 0
        dut.sec_req_valid_i.value = 0
        dut.sec_req_i.value = 0
        dut.sec_wr_valid_i.value = 0
        dut.sec_wr_slot_i.value = 0
        dut.sec_wr_word_i.value = 0
        dut.sec_wr_data_i.value = 0
        dut.weil_req_ready_i.value = 0
        dut.weil_rsp_valid_i.value = 0
        dut.weil_rsp_i.value = 0
        dut.acq_code_req_valid_i.value = 0
        dut.acq_code_req_i.value = 0
        await ClockCycles(dut.core_clk_i, cycles)
        await FallingEdge(dut.core_clk_i)
        dut.core_rst_ni.value = 1

    async def _count(self):
        while True:
            await FallingEdge(self.dut.core_clk_i)
            self.cycle += 1

    @staticmethod
    def now():
        """Cycle number from the simulation time, the same in every coroutine of one edge."""
        return int(get_sim_time(unit="ps")) // CLOCK_PS

    async def _monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.core_clk_i)
            if int(dut.refill_rsp_valid_o.value):
                rsp = unpack(REFILL_RSP_FIELDS, int(dut.refill_rsp_o.value))
                self.responses.append((self.cycle, rsp))
                self._check_refill(rsp)
            if int(dut.sec_rsp_valid_o.value):
                self.sec_responses.append(unpack(SEC_RSP_FIELDS, int(dut.sec_rsp_o.value)))
            if int(dut.weil_req_valid_o.value) and not self.weil_allowed:
                self.errors.append("Weil request raised in a build without az_weil")

    async def _port_timer(self):
        """Time each refill at the unit's ports, from the first cycle its request is presented.

        The timer reads the pins after the driver's writes, so a cycle's request and the response
        that the unit holds in that cycle are seen together.
        """
        dut = self.dut
        while True:
            await FallingEdge(dut.core_clk_i)
            await ReadOnly()
            if not int(dut.core_rst_ni.value):
                self.port_presented.clear()
                continue
            now = self.now()

            # Close the answered refill before a new request of the same channel opens
            if int(dut.refill_rsp_valid_o.value):
                channel = unpack(REFILL_RSP_FIELDS, int(dut.refill_rsp_o.value))["channel"]
                presented = self.port_presented.pop(channel, None)
                if presented is None:
                    self.errors.append(f"channel {channel}: response with no request at the port")
                else:
                    self.port_latencies.append((now, now - presented))
            if int(dut.refill_req_valid_i.value):
                channel = unpack(REFILL_REQ_FIELDS, int(dut.refill_req_i.value))["channel"]
                self.port_presented.setdefault(channel, now)

    async def settle_ports(self):
        """Wait a cycle, so that the port timer has seen the last response."""
        await FallingEdge(self.dut.core_clk_i)

    def port_worst(self, since=-1):
        """Longest refill timed at the ports among those answered after the given cycle."""
        return max((latency for cycle, latency in self.port_latencies if cycle > since), default=0)

    def _check_refill(self, rsp):
        request = self.pending.pop(rsp["channel"], None)
        if request is None:
            self.errors.append(f"unexpected response {rsp}")
            return
        self.latencies.append(self.cycle - request.raised)
        if request.presented is None:
            self.errors.append(f"channel {rsp['channel']}: response before its request")
        if rsp["gen"] != request.gen or rsp["half"] != request.half:
            self.errors.append(f"channel {rsp['channel']}: response {rsp} for another request")
        owner = request.owner
        if owner is not self.channels.get(rsp["channel"]) or request.gen != owner.gen:
            # The run was replaced after the request: old chips or none are both allowed
            self.stale += 1
            if rsp["chips"] not in (0, request.expected):
                self.errors.append(f"channel {rsp['channel']}: stale refill carries other chips")
            return
        if rsp["chips"] != request.expected:
            self.errors.append(f"channel {rsp['channel']} window {owner.checked}: "
                               f"got {rsp['chips']:08x}, expected {request.expected:08x}")
        owner.checked += 1

    def outstanding(self, channel_number):
        return channel_number in self.pending

    def request(self, channel_number, gen=None):
        """Raise a refill request for a channel, as a freed half does in a slice."""
        owner = self.channels[channel_number]
        assert not self.outstanding(channel_number)
        gen = owner.gen if gen is None else gen
        expected = owner.next_window() if gen == owner.gen else 0
        self.pending[channel_number] = Request(owner, gen, owner.half, expected, self.cycle)
        owner.half ^= 1
        self.queue.append(channel_number)

    async def _requester(self):
        """Present pending requests one at a time, in the order raised."""
        dut = self.dut
        current = None
        while True:
            await FallingEdge(dut.core_clk_i)
            if self.abandon:
                current = None
                self.abandon = False
            if current is None and self.queue:
                current = self.queue.pop(0)
            if current is None:
                dut.refill_req_valid_i.value = 0
                continue
            request = self.pending[current]
            if request.presented is None:
                request.presented = self.now()
            dut.refill_req_valid_i.value = 1
            dut.refill_req_i.value = pack(REFILL_REQ_FIELDS, {
                "channel": current, "gen": request.gen, "half": request.half})
            if int(dut.refill_req_ready_o.value):
                current = None

    async def command(self, op, channel, gen, code=None, first_chip=0):
        """Send one command and return the cycles from acceptance to done."""
        dut = self.dut
        fields = {"op": op, "channel": channel, "gen": gen, "first_chip": first_chip}
        if code is not None:
            fields.update(code_type=code.code_type, a_stages=code.a_stages,
                          b_stages=code.b_stages, b_enable=int(code.b_enable), length=code.length,
                          a_taps=code.a_taps, a_init=code.a_init, b_taps=code.b_taps,
                          b_init=code.b_init, a_short=code.a_short, b_short=code.b_short)
        else:
            fields.update(a_stages=2, b_stages=2, length=2)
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

    async def setup(self, channel, code, first_chip=0, gen=None, period=None):
        """Start a run and return the cycles that the setup and its slew took."""
        previous = self.channels.get(channel)
        if gen is None:
            gen = (self.last_gen.get(channel, 0) + 1) & GEN_MASK
        self.last_gen[channel] = gen
        period = expected_period(code) if period is None else period
        state = Channel(channel, gen, period, first_chip)
        if previous is not None:
            state.half = previous.half
            previous.gen = None
        cycles = await self.command(OP_SETUP, channel, gen, code, first_chip)
        self.channels[channel] = state
        return cycles

    async def teardown(self, channel):
        owner = self.channels[channel]
        gen = owner.gen
        owner.gen = None
        return await self.command(OP_TEARDOWN, channel, gen)

    async def drain(self, limit=4000):
        for _ in range(limit):
            if not self.queue and not self.pending:
                return
            await FallingEdge(self.dut.core_clk_i)
        self.errors.append("refills still outstanding after the drain limit")

    async def stream(self, channels, windows):
        """Refill every channel the given number of times, one request outstanding each."""
        left = {c: windows for c in channels}
        while any(left.values()):
            for c in channels:
                if left[c] and not self.outstanding(c):
                    self.request(c)
                    left[c] -= 1
            await FallingEdge(self.dut.core_clk_i)
        await self.drain()

    def check(self):
        for error in self.errors[:10]:
            self.dut._log.error(error)
        assert not self.errors, f"{len(self.errors)} mismatches, first: {self.errors[0]}"


async def start_bench(dut):
    bench = Bench(dut)
    await bench.start()
    return bench


def m_sequence(stages, init, index=0, length=None):
    taps = taps_from_primitive(stages, index)
    return codes.lfsr(stages, taps, init, length=length)


# Tests

@cocotb.test()
async def test_m_sequences(dut):
    """m-sequences of degree 2 to 17 over whole periods, against galois."""
    bench = await start_bench(dut)
    rng = random.Random(11)
    degrees = [2, 3, 4, 5, 7, 9, 10, 11, 13, 15, 17]
    for channel, stages in enumerate(degrees):
        init = rng.randrange(1, 1 << stages)
        code = m_sequence(stages, init, index=rng.randrange(2))
        period = expected_period(code)
        ones = int(period.sum())
        assert ones == len(period) // 2 + 1, "m-sequence balance"
        windows = min(-(-len(period) // HALF_CHIPS) + 2, 160)
        await bench.setup(channel, code, period=period)
        dut._log.info(f"degree {stages}: taps {code.a_taps:#x}, init {init:#x}, {windows} windows")
        await bench.stream([channel], windows)
    bench.check()

    # Cross a degree-17 period end after a long slew
    code = m_sequence(17, 0x1ACE1)
    cycles = await bench.setup(20, code, first_chip=code.length - 45)
    dut._log.info(f"degree 17 slew of {code.length - 45} chips took {cycles} cycles")
    await bench.stream([20], 6)
    bench.check()


@cocotb.test()
async def test_gps_ca(dut):
    """GPS C/A Gold codes against the published first chips and the phase-selector generator."""
    bench = await start_bench(dut)
    for prn in range(1, 9):
        classic = classic_ca(prn)
        first_ten = int("".join(str(c) for c in classic[:10]), 2)
        assert first_ten == CA_FIRST_TEN_OCTAL[prn], f"PRN {prn} reference first chips"
        code = codes.gps_ca(prn)
        period = expected_period(code)
        assert np.array_equal(period, classic), f"PRN {prn} model differs from the G2 selector"
        await bench.setup(prn, code, period=period)
    await bench.stream(list(range(1, 9)), 34)
    bench.check()
    dut._log.info("PRNs 1 to 8 match over one period and the wrap")


@cocotb.test()
async def test_truncated_and_short(dut):
    """Truncated codes and short cycles on either register, restarts on any step."""
    bench = await start_bench(dut)
    rng = random.Random(5)

    # Truncated m-sequence and an L5-like pair: A short-cycled at 8,190, both reset at 10,230
    l5_a = taps_from_primitive(13, 0)
    l5_b = taps_from_primitive(13, 3)
    cases = [
        (codes.lfsr(10, taps_from_primitive(10), 0x3FF, length=1000), 960),
        (codes.gold(l5_a, l5_b, 0x1FFF, 0x0ACE, len=10230, stages_a=13, stages_b=13,
                    short_a=8190), 8170),
        (codes.gold(l5_a, l5_b, 0x1FFF, 0x0ACE, len=10230, stages_a=13, stages_b=13,
                    short_a=8190), 10200),
    ]

    # Random short cycles, including 1, lengths above the period and B restarts
    for _ in range(10):
        a_stages = rng.randrange(2, 18)
        b_stages = rng.randrange(2, 18)
        length = rng.choice([rng.randrange(2, 70), rng.randrange(70, 3000)])
        a_short = rng.choice([0, 1, rng.randrange(1, 40), rng.randrange(1, length + 50)])
        b_short = rng.choice([0, 1, rng.randrange(1, 40), rng.randrange(1, length + 50)])
        b_taps = (rng.randrange(1 << 17) & ((1 << b_stages) - 1)) | (1 << (b_stages - 1))
        code = codes.gold(taps_from_primitive(a_stages), b_taps,
                          rng.randrange(1, 1 << a_stages), rng.randrange(1 << b_stages),
                          len=length, stages_a=a_stages, stages_b=b_stages, short_a=a_short,
                          short_b=b_short)
        cases.append((code, rng.randrange(length)))
    for channel, (code, first) in enumerate(cases):
        dut._log.info(f"code {channel}: length {code.length}, short {code.a_short}/"
                      f"{code.b_short}, stages {code.a_stages}/{code.b_stages}, from chip {first}")
        await bench.setup(channel, code, first_chip=first)
    await bench.stream(list(range(len(cases))), 12)
    bench.check()


@cocotb.test()
async def test_short_codes(dut):
    """31-chip codes with two boundaries in a window, and codes down to 2 chips."""
    bench = await start_bench(dut)
    cases = [(m_sequence(5, 0x1F), 30), (m_sequence(5, 0x05, index=1), 0),
             (codes.gold(taps_from_primitive(5, 0), taps_from_primitive(5, 2), 0x1F, 0x11,
                         len=31, stages_a=5, stages_b=5), 15)]
    for length in (2, 3, 5, 7, 16, 17):
        cases.append((m_sequence(5, 0x13, length=length), length - 1))
    for channel, (code, first) in enumerate(cases):
        await bench.setup(channel, code, first_chip=first)
    await bench.stream(list(range(len(cases))), 40)
    bench.check()
    dut._log.info(f"{len(cases)} short codes match over 40 windows each")


@cocotb.test()
async def test_slews(dut):
    """Slews to random start chips, measured in cycles."""
    bench = await start_bench(dut)
    rng = random.Random(23)
    worst = 0
    for trial in range(12):
        stages = rng.choice([10, 13, 14, 17])
        code = m_sequence(stages, rng.randrange(1, 1 << stages),
                          length=rng.randrange(1000, (1 << stages)))
        first = rng.randrange(code.length)
        if trial == 0:
            code = m_sequence(17, 0x1FFFF)
            first = code.length - 1
        cycles = await bench.setup(trial, code, first_chip=first)
        passes = -(-first // HALF_CHIPS)
        worst = max(worst, cycles / max(passes, 1))
        dut._log.info(f"slew {trial}: {first} of {code.length} chips in {cycles} cycles")
        await bench.stream([trial], 3)
    bench.check()
    dut._log.info(f"at most {worst:.1f} cycles per 32-chip slew pass")


@cocotb.test()
async def test_setup_teardown_in_flight(dut):
    """Stale refills meeting teardown and setup are answered but leave the new run alone."""
    bench = await start_bench(dut)
    code_old = m_sequence(10, 0x2AB)
    code_new = codes.gps_ca(3)
    for channel in range(6):
        await bench.setup(channel, code_old, first_chip=channel * 100)
    await bench.stream(list(range(6)), 2)

    # Stop channel 2 while refills of every channel are in flight, then restart it
    for channel in range(6):
        bench.request(channel)
    await ClockCycles(dut.core_clk_i, 2)
    stopped_gen = bench.channels[2].gen
    await bench.teardown(2)
    await bench.drain()

    # A request of the stopped run itself finds no context
    bench.request(2, gen=stopped_gen)
    await bench.drain()
    assert bench.responses[-1][1]["chips"] == 0, "refill after teardown delivered chips"
    await bench.setup(2, code_new, first_chip=500)

    # A request of the stopped run after the restart
    bench.request(2, gen=5)
    await bench.drain()

    # Restart channel 3 over its live run, with refills in flight and no teardown
    for channel in (0, 1, 3):
        bench.request(channel)
    await bench.setup(3, code_new, first_chip=7)
    await bench.drain()

    # Back-to-back stale requests around a restart of channel 4
    bench.request(4)
    restart = cocotb.start_soon(bench.setup(4, code_new, first_chip=1000))
    for _ in range(3):
        await bench.drain()
        bench.request(4, gen=9)
    await bench.drain()
    await restart
    await bench.stream(list(range(6)), 8)
    bench.check()
    assert bench.stale >= 5, f"only {bench.stale} stale refills were exercised"
    dut._log.info(f"{bench.stale} stale refills answered, new runs intact")


@cocotb.test()
async def test_full_load(dut):
    """105 requesters at 10.23 Mcps with an aligned burst, latency against the deadline."""
    bench = await start_bench(dut)
    rng = random.Random(3)
    for channel in range(NUM_REQUESTERS):
        kind = channel % 3
        if kind == 0:
            code = codes.gps_ca(channel % 32 + 1)
        elif kind == 1:
            code = m_sequence(5, rng.randrange(1, 32))
        else:
            stages = rng.randrange(9, 14)
            code = m_sequence(stages, rng.randrange(1, 1 << stages),
                              length=rng.randrange(500, (1 << stages) - 1))
        await bench.setup(channel, code, first_chip=rng.randrange(min(code.length, 2000)))
    dut._log.info("105 channels set up")

    # Every channel frees a half at once, then every 1,664 cycles (32 chips of 4 samples)
    period = HALF_CHIPS * 4 * 13
    offsets = [0] * NUM_REQUESTERS
    start = bench.cycle
    for channel in range(NUM_REQUESTERS):
        bench.request(channel)
        offsets[channel] = rng.randrange(period)
    rounds = 6
    end = start + period * rounds
    due = {c: start + period + offsets[c] for c in range(NUM_REQUESTERS)}
    while bench.cycle < end:
        for channel, when in due.items():
            if bench.cycle >= when and not bench.outstanding(channel):
                bench.request(channel)
                due[channel] = when + period
        await FallingEdge(dut.core_clk_i)
    await bench.drain()

    # Saturate: every channel asks again as soon as it is answered, while the acquisition
    # pseudo-channel is restarted, which must still get its share of issue slots
    restart = None
    restart_cycles = None
    until = bench.cycle + 3000
    while bench.cycle < until:
        if restart is None and bench.cycle > until - 2500:
            restart = cocotb.start_soon(bench.setup(104, codes.gps_ca(9), first_chip=1000))
        busy = restart is not None and not restart.done()
        for channel in range(NUM_REQUESTERS):
            if not bench.outstanding(channel) and not (channel == 104 and busy):
                bench.request(channel)
        if restart is not None and restart.done() and restart_cycles is None:
            restart_cycles = restart.result()
        await FallingEdge(dut.core_clk_i)
    await bench.drain()
    bench.check()
    assert restart_cycles is not None, "setup starved under saturating refills"
    dut._log.info(f"setup with a 1,000-chip slew took {restart_cycles} cycles under saturation")

    await bench.settle_ports()
    worst = max(bench.latencies)
    port_worst = bench.port_worst()
    dut._log.info(f"{len(bench.latencies)} refills, worst latency {worst} cycles from the request "
                  f"being raised, {port_worst} cycles at the ports, deadline {REFILL_DEADLINE}")
    assert len(bench.port_latencies) == len(bench.latencies), "a refill was not timed at the ports"
    assert worst <= REFILL_DEADLINE
    assert port_worst <= REFILL_DEADLINE, f"a refill took {port_worst} cycles at the ports"
    assert port_worst <= worst, "a refill took longer at the ports than from its request"


@cocotb.test()
async def test_held_weil_windows(dut):
    """Weil windows held back by the code RAM side are answered with their own chips, while the
    LFSR refills behind them go ahead."""
    bench = await start_bench(dut)

    async def settle():
        await ClockCycles(dut.core_clk_i, 3)
        await FallingEdge(dut.core_clk_i)

    # Time ordinary refills at the ports
    for channel in range(4):
        await bench.setup(channel, codes.gps_ca(channel + 1), first_chip=50 * channel)
    await bench.stream(list(range(4)), 6)
    await settle()
    assert len(bench.port_latencies) == 24, f"{len(bench.port_latencies)} of 24 refills timed"
    dut._log.info(f"longest of {len(bench.port_latencies)} LFSR refills: {bench.port_worst()} "
                  "cycles at the ports")

    # Two Weil windows held back by the code RAM side for far longer than the deadline
    holds = {10: 6_000, 11: 9_000}
    patterns = {10: 0x5A5A_0F0F, 11: 0x3C3C_F0F0}
    ticket_w = len(dut.weil_rsp_i) - HALF_CHIPS
    bench.weil_allowed = True
    dut.weil_req_ready_i.value = 1
    for channel in holds:
        code = SimpleNamespace(code_type=CODE_WEIL, a_stages=2, b_stages=2, b_enable=0,
                               length=10230, a_taps=10223, a_init=37 + channel, b_taps=100,
                               b_init=0x34, a_short=0, b_short=0)
        gen = 1
        await bench.command(OP_SETUP, channel, gen, code)
        chips = np.array([(patterns[channel] >> bit) & 1 for bit in range(HALF_CHIPS)], np.uint8)
        bench.channels[channel] = Channel(channel, gen, chips, 0)
        bench.last_gen[channel] = gen

    async def code_ram_side():
        waiting = []
        while True:
            await FallingEdge(dut.core_clk_i)
            if int(dut.weil_req_valid_o.value):
                word = int(dut.weil_req_o.value)
                ticket = word >> (len(dut.weil_req_o) - ticket_w)
                channel = ticket >> (ticket_w - 7)
                release = bench.pending[channel].presented + holds[channel]
                waiting.append((release, (ticket << HALF_CHIPS) | patterns[channel]))
                waiting.sort()
            due = waiting and waiting[0][0] <= bench.now() and int(dut.weil_rsp_ready_o.value)
            dut.weil_rsp_valid_i.value = int(bool(due))
            if due:
                dut.weil_rsp_i.value = waiting.pop(0)[1]

    responder = cocotb.start_soon(code_ram_side())
    for channel in holds:
        bench.request(channel)
    await ClockCycles(dut.core_clk_i, 20)
    timed = len(bench.port_latencies)
    left = {channel: 8 for channel in range(4)}
    for _ in range(4000):
        for channel in range(4):
            if left[channel] and not bench.outstanding(channel):
                bench.request(channel)
                left[channel] -= 1
        if not any(left.values()) and not any(bench.outstanding(c) for c in range(4)):
            break
        await FallingEdge(dut.core_clk_i)
    await bench.settle_ports()
    assert 10 in bench.pending and 11 in bench.pending, "a held window was answered early"
    assert len(bench.port_latencies) == timed + 32, "LFSR refills waited behind held windows"
    dut._log.info(f"32 LFSR refills went ahead of two held Weil windows, longest "
                  f"{bench.port_worst(bench.now() - 2000)} cycles")
    for channel in holds:
        while channel in bench.pending:
            await ClockCycles(dut.core_clk_i, 500)
        await settle()
        held = bench.port_latencies[-1][1]
        assert held >= holds[channel], \
            f"window held {holds[channel]} cycles was timed at {held} at the ports"
        dut._log.info(f"a Weil window held {holds[channel]} cycles took {held} at the ports")
    responder.cancel()
    dut.weil_rsp_valid_i.value = 0
    bench.weil_allowed = False

    # The LFSR channels go on from where they stood
    await bench.stream(list(range(4)), 4)
    bench.check()


@cocotb.test()
async def test_secondary(dut):
    """Secondary-code slots written by words and read one chip at a time."""
    bench = await start_bench(dut)
    rng = random.Random(9)
    slots = [[rng.randrange(2) for _ in range(2048)] for _ in range(4)]

    async def write(slot, word):
        bits = slots[slot][word * 64:(word + 1) * 64]
        await FallingEdge(dut.core_clk_i)
        dut.sec_wr_valid_i.value = 1
        dut.sec_wr_slot_i.value = slot
        dut.sec_wr_word_i.value = word
        dut.sec_wr_data_i.value = sum(b << i for i, b in enumerate(bits))

    for slot in range(4):
        for word in range(32):
            await write(slot, word)
    await FallingEdge(dut.core_clk_i)
    dut.sec_wr_valid_i.value = 0

    # Fetch random chips while a slot is rewritten now and then
    fetches = [(rng.randrange(105), rng.randrange(3), rng.randrange(2048)) for _ in range(600)]
    pending = list(fetches)
    rewrites = 0
    while pending:
        await FallingEdge(dut.core_clk_i)
        if rng.random() < 0.1:
            word = rng.randrange(32)
            slots[3][word * 64:(word + 1) * 64] = [rng.randrange(2) for _ in range(64)]
            bits = slots[3][word * 64:(word + 1) * 64]
            dut.sec_wr_valid_i.value = 1
            dut.sec_wr_slot_i.value = 3
            dut.sec_wr_word_i.value = word
            dut.sec_wr_data_i.value = sum(b << i for i, b in enumerate(bits))
            rewrites += 1
        else:
            dut.sec_wr_valid_i.value = 0
        channel, slot, index = pending[0]
        dut.sec_req_valid_i.value = 1
        dut.sec_req_i.value = pack(SEC_REQ_FIELDS, {"channel": channel, "slot": slot, "index": index})
        if int(dut.sec_req_ready_o.value):
            pending.pop(0)
    await FallingEdge(dut.core_clk_i)
    dut.sec_req_valid_i.value = 0
    dut.sec_wr_valid_i.value = 0
    await ClockCycles(dut.core_clk_i, 8)

    assert len(bench.sec_responses) == len(fetches), "every fetch answered once"
    for (channel, slot, index), rsp in zip(fetches, bench.sec_responses):
        assert rsp["channel"] == channel and rsp["index"] == index, "fetch order"
        assert rsp["chip"] == slots[slot][index], f"slot {slot} chip {index}"
    dut._log.info(f"{len(fetches)} fetches answered in order with {rewrites} word writes between")


@cocotb.test()
async def test_reset_in_traffic(dut):
    """Reset with refills in flight; contexts are gone and requests wait for the end of reset."""
    bench = await start_bench(dut)
    for channel in range(4):
        await bench.setup(channel, codes.gps_ca(channel + 1), first_chip=channel)
    await bench.stream(list(range(4)), 2)
    for channel in range(4):
        bench.request(channel)
    await ClockCycles(dut.core_clk_i, 3)

    # Reset the engine and its requesters together
    dut.core_rst_ni.value = 0
    bench.queue.clear()
    bench.pending.clear()
    bench.abandon = True
    for channel in range(4):
        bench.channels[channel].gen = None
    await FallingEdge(dut.core_clk_i)

    # Hold a request across the reset and check that nothing is taken during it
    bench.request(0, gen=1)
    for _ in range(4):
        await FallingEdge(dut.core_clk_i)
        assert not int(dut.refill_req_ready_o.value), "refill accepted in reset"
        assert not int(dut.cmd_ready_o.value), "command accepted in reset"
        assert not int(dut.sec_req_ready_o.value), "fetch accepted in reset"
        assert not int(dut.refill_rsp_valid_o.value), "response in reset"
    dut.core_rst_ni.value = 1
    reset_end = bench.now()

    # Every context is gone, so refills from the first cycle on are answered empty, and soon
    for channel in range(1, 4):
        bench.request(channel, gen=1)
    await bench.drain()
    await bench.settle_ports()
    empty = [rsp for cycle, rsp in bench.responses[-4:]]
    assert all(rsp["chips"] == 0 for rsp in empty), "refill after reset delivered chips"
    after_reset = [latency for cycle, latency in bench.port_latencies if cycle >= reset_end]
    assert len(after_reset) == 4 and max(after_reset) < 20, \
        f"refills in the first cycles after the reset took {after_reset} cycles at the ports"

    # Start again
    for channel in range(4):
        await bench.setup(channel, codes.gps_ca(channel + 5), first_chip=10 * channel, gen=3)
    await bench.stream(list(range(4)), 4)
    bench.check()
    dut._log.info("reset in traffic left no context behind")
