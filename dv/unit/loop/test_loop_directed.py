# Loop engine directed tests

import math
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, Timer

from env.bench import (DUMP_FIELDS, LOOP_CMD_FIELDS, LOOP_OP_BIND, LOOP_OP_STAGE, LOOP_OP_START,
                       LOOP_OP_STOP, LOOP_SETTINGS_FIELDS, LoopBench, pack_sums)
from env.fields import pack

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from azmodel import loop  # noqa: E402

NUM_CHANNELS = 104
QUEUE_DEPTH = 128
EV_LOCK = 0x30

# K1 with mantissa 2^16 and shift 0 moves the carrier rate by exactly e_p
K1_UNIT = 1 << 16
STRONG = 1 << 20


def settings(k1=0, pilot=1, window=255, phase_threshold=0, code_threshold=0, enable=1, k2=0,
             aiding=0):
    return pack(LOOP_SETTINGS_FIELDS, dict(enable=enable, pilot=pilot, cn0_window=window,
                                           k1=k1, k2=k2, phase_lock_threshold=phase_threshold,
                                           code_lock_threshold=code_threshold,
                                           aiding_ratio=aiding))


def pilot_error(i, q):
    """Expected e_p in 2^-16 cycles from an independent atan2."""
    return round(math.atan2(q, i) / (2 * math.pi) * 65536)


class Bench(LoopBench):

    def __init__(self, dut, seed):
        super().__init__(dut, seed, rate_share=1.0, event_share=None, ready_in_reset=1)
        self.boundary = 1000

    async def command(self, op, channel, gen, tag=0, loop_enable=1, carrier=0, code=0, word=0,
                      bind=1, carrier_set=0, code_set=0):
        await self.send_command(pack(LOOP_CMD_FIELDS, dict(op=op, channel=channel, gen=gen,
                                                           tag=tag, loop_enable=loop_enable,
                                                           settings_bind=bind,
                                                           carrier_set=carrier_set,
                                                           code_set=code_set,
                                                           carrier_rate=carrier, code_rate=code,
                                                           settings=word)), limit=2000)

    def dump_word(self, channel, gen, tag, i=STRONG, q=0, short=0, boundary=None):
        if boundary is None:
            self.boundary += 40920
            boundary = self.boundary
        sums = pack_sums([(0, 0), (i // 2, q // 2), (i, q), (i // 2, q // 2), (0, 0)])
        return pack(DUMP_FIELDS, dict(channel=channel, gen=gen, tag=tag, periods=1,
                                      flags=dict(short_dump=short), boundary_count=boundary,
                                      sums=sums))

    # Offer each dump until it is taken and return the cycles spent waiting
    async def dumps(self, words, gap=0):
        waited = 0
        for word in words:
            waited += await self.send_dump(word)
            if gap:
                await ClockCycles(self.dut.core_clk_i, gap)
                await FallingEdge(self.dut.core_clk_i)
        return waited

    async def settle(self, cycles=400):
        await ClockCycles(self.dut.core_clk_i, cycles)
        await FallingEdge(self.dut.core_clk_i)

    def take_rates(self):
        rates, self.rates = self.rates, []
        return rates


async def started(dut, seed=1):
    bench = Bench(dut, seed)
    await bench.start()
    return bench


@cocotb.test()
async def rates_follow_settings_and_skip_short_dumps(dut):
    """Dumps before the first bound set and short dumps write nothing."""
    bench = await started(dut, 1)
    bench.rate.ready_share = 0.5
    carrier, code = 0x0012_3456, 0x0666_6666
    await bench.command(LOOP_OP_START, 5, 1, carrier=carrier, code=code)
    await bench.dumps([bench.dump_word(5, 1, 0) for _ in range(3)], gap=70)
    await bench.settle()
    assert bench.take_rates() == [], "rate written before any settings applied"
    dut._log.info("no rate before settings: ok")

    await bench.command(LOOP_OP_STAGE, 5, 1, word=settings())
    await bench.command(LOOP_OP_BIND, 5, 1, tag=1)
    await bench.dumps([bench.dump_word(5, 1, 0)], gap=70)
    await bench.settle()
    assert bench.take_rates() == [], "dump with the old tag used the bound settings"
    await bench.dumps([bench.dump_word(5, 1, 1), bench.dump_word(5, 1, 1, short=1),
                       bench.dump_word(5, 1, 1)], gap=70)
    await bench.settle()
    rates = bench.take_rates()
    assert len(rates) == 2, f"expected 2 rate writes, got {len(rates)}"
    for rate in rates:
        assert rate == dict(channel=5, gen=1, carrier_rate=carrier, code_rate=code), rate
    dut._log.info("tag rule applies the set, short dump skipped: ok")


@cocotb.test()
async def tag_rule_picks_the_settings(dut):
    """A bound set applies from the first dump at or after its tag, and a later bind replaces it."""
    bench = await started(dut, 2)
    carrier = 0x0100_0000
    await bench.command(LOOP_OP_START, 9, 3, carrier=carrier, code=0x100)
    await bench.command(LOOP_OP_STAGE, 9, 3, word=settings(k1=0))
    await bench.command(LOOP_OP_BIND, 9, 3, tag=1)
    await bench.dumps([bench.dump_word(9, 3, 1, STRONG, STRONG)], gap=70)
    await bench.command(LOOP_OP_STAGE, 9, 3, word=settings(k1=K1_UNIT))
    await bench.command(LOOP_OP_BIND, 9, 3, tag=2)
    expected = pilot_error(STRONG, STRONG)

    # Tag 1 keeps the first set, tag 3 reaches the second bind
    await bench.dumps([bench.dump_word(9, 3, 1, STRONG, STRONG),
                       bench.dump_word(9, 3, 3, STRONG, STRONG)], gap=70)
    await bench.settle()
    rates = bench.take_rates()
    assert [r["carrier_rate"] for r in rates][:2] == [carrier, carrier], rates
    assert len(rates) == 3, rates
    step = rates[2]["carrier_rate"] - carrier
    assert abs(step - expected) <= 1, f"carrier step {step}, expected {expected}"
    dut._log.info("tag 3 applies the set bound to tag 2 (step %d): ok", step)

    # A second bind before its tag arrives replaces the waiting set
    await bench.command(LOOP_OP_STAGE, 9, 3, word=settings(k1=0))
    await bench.command(LOOP_OP_BIND, 9, 3, tag=4)
    await bench.command(LOOP_OP_STAGE, 9, 3, word=settings(k1=2 * K1_UNIT))
    await bench.command(LOOP_OP_BIND, 9, 3, tag=5)
    await bench.dumps([bench.dump_word(9, 3, 4, STRONG, STRONG),
                       bench.dump_word(9, 3, 5, STRONG, STRONG)], gap=70)
    await bench.settle()
    rates = bench.take_rates()
    steps = [r["carrier_rate"] - carrier for r in rates]
    assert len(steps) == 2, steps
    assert abs(steps[0] - expected) <= 1, f"tag 4 should keep the previous set: {steps}"
    assert abs(steps[1] - 2 * expected) <= 2, f"tag 5 should use the last bind: {steps}"
    dut._log.info("replaced bind: steps %s: ok", steps)

    # A bind with nothing staged changes nothing
    await bench.command(LOOP_OP_BIND, 9, 3, tag=6)
    await bench.dumps([bench.dump_word(9, 3, 6, STRONG, STRONG)], gap=70)
    await bench.settle()
    rates = bench.take_rates()
    assert len(rates) == 1 and abs(rates[0]["carrier_rate"] - carrier - 2 * expected) <= 2, rates
    dut._log.info("empty bind ignored: ok")


@cocotb.test()
async def generation_discard(dut):
    """Dumps and operations of an old generation or a stopped channel change nothing."""
    bench = await started(dut, 3)
    await bench.command(LOOP_OP_START, 40, 1, carrier=111, code=222)
    await bench.command(LOOP_OP_STAGE, 40, 1, word=settings())
    await bench.command(LOOP_OP_BIND, 40, 1, tag=1)
    await bench.dumps([bench.dump_word(40, 1, 1)], gap=70)
    await bench.settle()
    assert len(bench.take_rates()) == 1

    await bench.command(LOOP_OP_STOP, 40, 1)
    await bench.dumps([bench.dump_word(40, 1, 1)], gap=70)
    await bench.settle()
    assert bench.take_rates() == [], "stopped channel wrote a rate"
    dut._log.info("stopped channel: ok")

    # The new run has no settings until its own bind, and old dumps are dropped
    await bench.command(LOOP_OP_START, 40, 2, carrier=333, code=444)
    await bench.command(LOOP_OP_STAGE, 40, 1, word=settings())
    await bench.command(LOOP_OP_BIND, 40, 1, tag=1)
    await bench.dumps([bench.dump_word(40, 1, 1), bench.dump_word(40, 2, 1)], gap=70)
    await bench.settle()
    assert bench.take_rates() == [], "old generation reached the new run"
    await bench.command(LOOP_OP_STAGE, 40, 2, word=settings())
    await bench.command(LOOP_OP_BIND, 40, 2, tag=2)
    await bench.dumps([bench.dump_word(40, 1, 2), bench.dump_word(40, 2, 2)], gap=70)
    await bench.settle()
    rates = bench.take_rates()
    assert rates == [dict(channel=40, gen=2, carrier_rate=333, code_rate=444)], rates
    dut._log.info("generation discard: ok")


@cocotb.test()
async def lock_events_and_cn0(dut):
    """Lock changes raise events with the new bits, and a noiseless window saturates C/N0."""
    bench = await started(dut, 4)
    await bench.command(LOOP_OP_START, 77, 6)
    await bench.command(LOOP_OP_STAGE, 77, 6, word=settings(window=2))
    await bench.command(LOOP_OP_BIND, 77, 6, tag=1)
    assert bench.outputs(77) == (0, 0, 0)

    await bench.dumps([bench.dump_word(77, 6, 1, STRONG, 0) for _ in range(2)], gap=70)
    await bench.settle()
    assert bench.outputs(77) == (1, 1, 65535), bench.outputs(77)
    assert len(bench.events) == 1, bench.events
    event = bench.events[0]
    assert event["event_type"] == EV_LOCK and event["channel"] == 77, event
    assert event["word1"] == (6 << 4) | 0x3, hex(event["word1"])
    assert event["words23"] == bench.boundary, event
    dut._log.info("lock gained with event: ok")

    # Same bits again raise nothing
    await bench.dumps([bench.dump_word(77, 6, 1, STRONG, 0) for _ in range(2)], gap=70)
    await bench.settle()
    assert len(bench.events) == 1, bench.events

    # Quadrature power loses phase lock only
    await bench.dumps([bench.dump_word(77, 6, 1, 0, STRONG) for _ in range(2)], gap=70)
    await bench.settle()
    assert bench.outputs(77)[:2] == (0, 1), bench.outputs(77)
    assert len(bench.events) == 2 and bench.events[1]["word1"] == (6 << 4) | 0x2, bench.events
    dut._log.info("phase lock lost with event: ok")

    # A stop clears the outputs without an event
    await bench.command(LOOP_OP_STOP, 77, 6)
    await bench.settle(100)
    assert bench.outputs(77) == (0, 0, 0)
    assert len(bench.events) == 2
    dut._log.info("stop clears lock and C/N0: ok")


@cocotb.test()
async def every_dump_taken_at_full_rate(dut):
    """Bursts of 104 aligned dumps at one a cycle are all taken, and dumps every 64 cycles too.

    Aligned bursts of 104 come at most once per code period, over 1,600 cycles even for a
    31-chip code at 10.23 Mcps, so the bursts here are 1,000 cycles apart."""
    bench = await started(dut, 5)
    bench.rate.ready_share = 0.75
    for channel in range(NUM_CHANNELS):
        await bench.command(LOOP_OP_START, channel, 1, carrier=channel, code=1000 + channel)
        await bench.command(LOOP_OP_STAGE, channel, 1, word=settings())
        await bench.command(LOOP_OP_BIND, channel, 1, tag=1)
    dut._log.info("104 channels started")

    for burst in range(3):
        waited = await bench.dumps([bench.dump_word(c, 1, 1) for c in range(NUM_CHANNELS)])
        assert waited == 0, f"dump_ready_o dropped for {waited} cycles"
        dut._log.info("burst %d sent", burst)
        await bench.settle(1000 - NUM_CHANNELS)
    waited = await bench.dumps([bench.dump_word(c, 1, 1) for c in range(NUM_CHANNELS)], gap=63)
    assert waited == 0, f"dump_ready_o dropped for {waited} cycles"
    await bench.settle(2000)
    rates = bench.take_rates()
    assert bench.lost == 0, f"{bench.lost} dumps lost"
    assert len(rates) == 4 * NUM_CHANNELS, len(rates)
    for channel in range(NUM_CHANNELS):
        mine = [r for r in rates if r["channel"] == channel]
        assert len(mine) == 4 and all(r["code_rate"] == 1000 + channel for r in mine), mine
    dut._log.info("416 dumps, 416 rate writes, none lost: ok")


@cocotb.test()
async def full_queue_counts_losses(dut):
    """Dumps beyond the queue are counted as lost, and every other dump writes a rate."""
    bench = await started(dut, 6)
    await bench.command(LOOP_OP_START, 3, 2)
    await bench.command(LOOP_OP_STAGE, 3, 2, word=settings())
    await bench.command(LOOP_OP_BIND, 3, 2, tag=1)
    offered = 200
    await bench.dumps([bench.dump_word(3, 2, 1) for _ in range(offered)])
    await bench.settle(offered * 40)
    rates = bench.take_rates()
    dut._log.info("offered %d, written %d, lost %d", offered, len(rates), bench.lost)
    assert bench.lost > 0, "a single channel's burst should overflow the queue"
    assert len(rates) + bench.lost == offered, (len(rates), bench.lost)
    assert len(rates) >= QUEUE_DEPTH


@cocotb.test()
async def reset_in_mid_traffic(dut):
    """A reset drops every channel, and the engine takes work in the first cycle after it."""
    bench = await started(dut, 7)
    await bench.command(LOOP_OP_START, 20, 1)
    await bench.command(LOOP_OP_STAGE, 20, 1, word=settings())
    await bench.command(LOOP_OP_BIND, 20, 1, tag=1)
    traffic = cocotb.start_soon(bench.dumps([bench.dump_word(20, 1, 1) for _ in range(40)], gap=3))
    await ClockCycles(dut.core_clk_i, 120)
    await FallingEdge(dut.core_clk_i)
    traffic.cancel()
    assert bench.take_rates(), "no rate written before the reset"
    await bench.reset()
    await Timer(1, unit="ps")
    assert int(dut.dump_ready_o.value) == 0, "dump_ready_o high in the cycle reset ends"

    # Offer a dump in the first cycle after reset, then check nothing survived
    waited = await bench.dumps([bench.dump_word(20, 1, 1)], gap=70)
    assert waited == 1, f"the first dump waited {waited} cycles"
    await bench.settle()
    await bench.settle()
    assert bench.take_rates() == [], "a channel survived the reset"
    dut._log.info("reset drops the channels: ok")

    await bench.command(LOOP_OP_START, 20, 2, carrier=5, code=6)
    await bench.command(LOOP_OP_STAGE, 20, 2, word=settings())
    await bench.command(LOOP_OP_BIND, 20, 2, tag=1)
    await bench.dumps([bench.dump_word(20, 2, 1)], gap=70)
    await bench.settle()
    assert bench.take_rates() == [dict(channel=20, gen=2, carrier_rate=5, code_rate=6)]
    dut._log.info("restart after reset: ok")


@cocotb.test()
async def rate_backpressure_holds_dumps(dut):
    """A stalled rate port holds dumps in the queue, and none is lost or written twice."""
    bench = await started(dut, 8)
    channels = range(30, 70)
    for channel in channels:
        await bench.command(LOOP_OP_START, channel, 4, carrier=channel, code=channel)
        await bench.command(LOOP_OP_STAGE, channel, 4, word=settings())
        await bench.command(LOOP_OP_BIND, channel, 4, tag=1)
    bench.rate.ready_share = 0.0
    await bench.dumps([bench.dump_word(c, 4, 1) for c in channels], gap=3)
    await bench.settle(2000)
    assert bench.take_rates() == [], "a rate write passed a stalled port"
    assert int(dut.rate_valid_o.value) == 1
    dut._log.info("rate port stalled with %d dumps offered", len(channels))

    bench.rate.ready_share = 0.6
    await bench.settle(2000)
    rates = bench.take_rates()
    assert bench.lost == 0, f"{bench.lost} dumps lost"
    assert sorted(r["channel"] for r in rates) == list(channels), rates
    assert all(r["carrier_rate"] == r["channel"] and r["gen"] == 4 for r in rates), rates
    dut._log.info("40 rate writes after the stall, none lost: ok")


class Reseed:
    """The filter of one pilot channel with K1 = 0, K2 = 1 (v moves by e_p x 2^16 a dump), D1 = 0
    and aiding ratio R, run by the rules of Loops and Reseed."""

    def __init__(self, carrier, code, aiding):
        self.v = carrier << 16
        self.reference = carrier
        self.base = code
        self.aiding = aiding
        self.last = (carrier, code)
        self.waiting = None

    def bind(self, tag, carrier=None, code=None):
        rates = dict(self.waiting[1]) if self.waiting else {}
        if carrier is not None:
            rates["carrier"] = carrier
        if code is not None:
            rates["code"] = code
        self.waiting = (tag, rates)

    def dump(self, tag, i, q, short=False):
        """Return the rate write of the dump, or None."""
        quiet = False
        if self.waiting is not None:
            if (tag - self.waiting[0]) % 256 < 128:
                rates = self.waiting[1]
                if "carrier" in rates:
                    self.v = rates["carrier"] << 16
                self.reference = rates.get("carrier", self.last[0])
                self.base = rates.get("code", self.last[1])
                self.last = (self.reference, self.base)
                self.waiting = None
            else:
                quiet = True
        if short:
            return None
        self.v += loop.prompt_angle(i, q) << 16
        carrier = (self.v + (1 << 15)) >> 16
        code = (self.base + (((carrier - self.reference) * self.aiding + (1 << 19)) >> 20)) \
            & 0xFFFF_FFFF
        self.last = (carrier, code)
        return None if quiet else (carrier, code)


@cocotb.test()
async def rate_update_reseeds_the_filter(dut):
    """A commanded carrier or code rate reseeds the filter at the first dump with its tag, and
    dumps of older tags write nothing while the reseed waits."""
    bench = await started(dut, 9)
    channel, gen, aiding = 12, 5, 0x4000
    carrier, code = 0x0010_0000, 0x0600_0000
    turn = (STRONG, STRONG // 4)
    straight = (STRONG, 0)
    model = Reseed(carrier, code, aiding)
    expected = []

    async def run(tag, angle, count=1, short=False):
        for _ in range(count):
            await bench.dumps([bench.dump_word(channel, gen, tag, *angle, short=int(short))],
                              gap=70)
            rate = model.dump(tag, *angle, short=short)
            if rate is not None:
                expected.append(rate)

    async def check(step):
        await bench.settle()
        rates = [(r["carrier_rate"], r["code_rate"]) for r in bench.take_rates()]
        wanted = [(c & 0xFFFF_FFFF, k) for c, k in expected]
        expected.clear()
        assert rates == wanted, f"{step}: wrote {rates}, rule gives {wanted}"
        dut._log.info("%s: %d rate writes as the rule gives", step, len(rates))

    await bench.command(LOOP_OP_START, channel, gen, carrier=carrier, code=code)
    await bench.command(LOOP_OP_STAGE, channel, gen, word=settings(k2=K1_UNIT, aiding=aiding))
    await bench.command(LOOP_OP_BIND, channel, gen, tag=1)
    await run(1, turn, 3)
    await check("loop running")

    # A carrier rate bound to tag 2: the tag-1 dumps still run the filter but write nothing
    await bench.command(LOOP_OP_BIND, channel, gen, tag=2, bind=0, carrier_set=1,
                        carrier=0x0020_0000)
    model.bind(2, carrier=0x0020_0000)
    await run(1, turn, 2)
    await check("tag 1 dumps after a carrier update")
    await run(2, straight)
    await run(2, turn, 2)
    await check("carrier reseed at tag 2")

    # A code rate alone keeps v and takes the last carrier rate as the aiding reference
    await bench.command(LOOP_OP_BIND, channel, gen, tag=3, bind=0, code_set=1, code=0x0700_0000)
    model.bind(3, code=0x0700_0000)
    await run(3, straight)
    await run(3, turn, 2)
    await check("code reseed at tag 3")

    # Two updates before their tags arrive merge under the later tag
    await bench.command(LOOP_OP_BIND, channel, gen, tag=4, bind=0, carrier_set=1,
                        carrier=0xFFF0_0000)
    model.bind(4, carrier=0xFFF0_0000 - (1 << 32))
    await bench.command(LOOP_OP_BIND, channel, gen, tag=5, bind=0, code_set=1, code=0x0500_0000)
    model.bind(5, code=0x0500_0000)
    await run(4, turn)
    await run(5, straight)
    await run(5, turn)
    await check("merged reseed at tag 5")

    # A short dump with the tag applies the reseed without writing
    await bench.command(LOOP_OP_BIND, channel, gen, tag=6, bind=0, carrier_set=1, code_set=1,
                        carrier=0x0030_0000, code=0x0400_0000)
    model.bind(6, carrier=0x0030_0000, code=0x0400_0000)
    await run(6, turn, short=True)
    await run(6, turn, 2)
    await check("reseed at a short dump")
