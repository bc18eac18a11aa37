# Bit synchronizer directed tests

import sys
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from azmodel import bsync  # noqa: E402
from env.bench import (BSYNC_CMD_FIELDS, BSYNC_OP_SEARCH, BSYNC_OP_START,  # noqa: E402
                       BSYNC_OP_STOP, DUMP_FIELDS, NUM_TAPS, BsyncBench, pack_sums)
from env.fields import pack  # noqa: E402

SLOTS = 32
MS_SAMPLES = 40_920
EV_BITSYNC = 0x31
EV_SECONDARY = 0x32
DECIDED, UNDECIDED, ABORTED = 1, 2, 3
FOUND = 1


def prompt_sums(prompt_i, rng):
    """Five taps with the prompt I in tap 2, the others drawn from the last tap down."""
    taps = {}
    for tap in reversed(range(NUM_TAPS)):
        i = prompt_i if tap == 2 else rng.randrange(-4000, 4000)
        taps[tap] = (i, rng.randrange(-4000, 4000))
    return pack_sums([taps[tap] for tap in range(NUM_TAPS)])


def bitsync_event(event):
    w = event["word1"]
    return dict(channel=event["channel"], status=w & 3, edge=(w >> 2) & 0x3F, first_seq=w >> 16,
                signs=event["words23"])


def secondary_event(event):
    w = event["word1"]
    return dict(channel=event["channel"], phase=w & 0x7FF, applied=(w >> 11) & 1,
                status=(w >> 12) & 3, magnitude=w >> 16, count=event["words23"])


class Bench(BsyncBench):
    def __init__(self, dut, seed):
        super().__init__(dut, seed, event_share=0.8, phase_share=0.5)
        self.refused = 0
        self.boundary = {}
        self.seq = {}

    async def start(self):
        await super().start(cycles=3)
        await ClockCycles(self.dut.core_clk_i, 2)
        await FallingEdge(self.dut.core_clk_i)

    async def command(self, **fields):
        await self.send_command(pack(BSYNC_CMD_FIELDS, fields))

    async def worked_decision(self, channel, interrupt_after=None, interrupt=None):
        """Run the worked bit sync on a channel and, when interrupt_after is given, call interrupt
        that many cycles after its last dump unless its event came first. Return the cycles
        waited once its event has arrived."""
        await self.start_bitsync(channel, 1, margin=256, min_sums=13, max_sums=13)
        await self.dump(channel, 1, 0)
        for value in worked_prompts(12_000):
            await self.dump(channel, 1, value)
        waited = 0
        while not int(self.dut.ev_valid_o.value) and waited != interrupt_after and waited < 2000:
            await self.cycles(1)
            waited += 1
        if interrupt_after is not None:
            await interrupt()
        assert await self.wait_for(lambda: self.bitsync_events(channel), 2000), "no event"
        return waited

    async def start_bitsync(self, channel, gen, tint=3, ppb=20, margin=0, min_sums=1,
                            max_sums=1000):
        now = self.boundary.get(channel, 5000 + 100 * channel) + MS_SAMPLES // 2
        await self.command(op=BSYNC_OP_START, channel=channel, gen=gen, sample_count=now,
                           tint3=int(tint == 3), ppb_m1=ppb - 1, margin=margin, min_sums=min_sums,
                           max_sums=max_sums)
        return now

    def next_dump(self, channel, gen, prompt_i, seq=None, track=True):
        boundary = self.boundary.get(channel, 5000 + 100 * channel) + MS_SAMPLES
        seq = self.seq.get(channel, 0) if seq is None else seq
        if track:
            self.boundary[channel] = boundary
            self.seq[channel] = (seq + 1) & 0xFFFF
        return pack(DUMP_FIELDS, dict(channel=channel, gen=gen, seq=seq, periods=1,
                                      boundary_count=boundary,
                                      sums=prompt_sums(prompt_i, self.rng))), seq

    async def dump(self, channel, gen, prompt_i, seq=None, gap=0, track=True):
        word, seq = self.next_dump(channel, gen, prompt_i, seq, track)
        self.refused += await self.send_dump(word)
        await self.cycles(gap)
        return seq

    # Report a late start of the correlator in one cycle, or in the cycle of a command
    def late_start(self, channel, gen):
        self.dut.late_valid_i.value = 1
        self.dut.late_channel_i.value = channel
        self.dut.late_gen_i.value = gen

    async def late_start_pulse(self, channel, gen):
        self.late_start(channel, gen)
        await self.cycles(1)
        self.dut.late_valid_i.value = 0

    # Drive inputs only just after a falling edge, so that the next rising edge samples them
    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.core_clk_i)

    async def wait_for(self, predicate, cycles):
        for _ in range(cycles // 8):
            if predicate():
                return True
            await self.cycles(8)
        return predicate()

    def bitsync_events(self, channel=None):
        return [bitsync_event(e) for e in self.events
                if e["event_type"] == EV_BITSYNC and (channel is None or e["channel"] == channel)]

    def secondary_events(self):
        return [secondary_event(e) for e in self.events if e["event_type"] == EV_SECONDARY]


WORKED = [3, 3, 1] + [-3] * 6 + [1, 3, 3, 3]


def worked_prompts(amplitude):
    """1 ms prompts whose 3 ms sums are the reference method's worked sequence."""
    signs = [1] * 8 + [-1] * 20 + [1] * 11
    prompts = [amplitude * s for s in signs]
    sums = [sum(prompts[3 * i:3 * i + 3]) // amplitude for i in range(len(prompts) // 3)]
    assert sums == WORKED
    return prompts


@cocotb.test()
async def worked_sequence(dut):
    """The worked sequence gives edge 7 (and 27) and bits +1, -1, +1."""
    bench = Bench(dut, 1)
    await bench.start()
    await bench.start_bitsync(5, 3, tint=3, margin=256, min_sums=13, max_sums=13)
    await bench.dump(5, 3, 777, gap=3)
    first = bench.seq[5]
    for value in worked_prompts(12_000):
        await bench.dump(5, 3, value, gap=5)
    assert await bench.wait_for(lambda: bench.bitsync_events(5), 3000), "no BITSYNC event"
    event = bench.bitsync_events(5)[0]
    dut._log.info("worked sequence: %s", event)
    assert event["status"] == DECIDED, event
    assert event["edge"] == 7, f"edge {event['edge']}, expected 7 (and 27)"
    assert event["signs"] == 0b010, f"signs {event['signs']:b}, expected +1, -1, +1"
    assert event["first_seq"] == first
    assert bench.lost == 0


@cocotb.test()
async def constant_streams_stay_undecided(dut):
    """All-ones and all-minus-ones streams end undecided at the maximum number of sums."""
    bench = Bench(dut, 2)
    await bench.start()
    plans = [(10, 1, 3, 9000, 40), (11, 2, 3, -7000, 40), (12, 3, 1, 4000, 60)]
    for channel, gen, tint, _, sums in plans:
        await bench.start_bitsync(channel, gen, tint=tint, margin=0, min_sums=10, max_sums=sums)
    for channel, gen, _, _, _ in plans:
        await bench.dump(channel, gen, 1 << 20)
    firsts = {channel: bench.seq[channel] for channel, _, _, _, _ in plans}

    # Keep each slot's sums a trellis step (34 cycles) apart so that no buffer fills
    for index in range(3 * 40 + 10):
        for channel, gen, _, value, _ in plans:
            await bench.dump(channel, gen, value, gap=12)
    assert await bench.wait_for(lambda: len(bench.bitsync_events()) == 3, 3000)
    for channel, _, tint, value, sums in plans:
        event = bench.bitsync_events(channel)[0]
        dut._log.info("constant %+d in %d ms sums: %s", value, tint, event)
        assert event["status"] == UNDECIDED, event
        assert event["edge"] == 0 and event["signs"] == 0
        assert event["first_seq"] == firsts[channel]
    assert bench.lost == 0


@cocotb.test()
async def buffer_overflow_aborts(dut):
    """Sums faster than the trellis fill the 32-sum buffer, and the next sum aborts the slot."""
    bench = Bench(dut, 10)
    await bench.start()

    # A paced slot beside the flooded one must still decide
    await bench.start_bitsync(14, 2, tint=1, margin=0, min_sums=40, max_sums=400)
    await bench.start_bitsync(15, 6, margin=256, min_sums=13, max_sums=13)
    await bench.dump(14, 2, 0)
    await bench.dump(15, 6, 0)
    first = bench.seq[14]
    paced = iter(worked_prompts(11_000))
    sent = 0
    for index in range(200):
        await bench.dump(14, 2, 6000 if index % 40 < 20 else -6000)
        if index % 5 == 4:
            value = next(paced, None)
            if value is not None:
                await bench.dump(15, 6, value, gap=8)
                sent += 1
        if bench.bitsync_events(14):
            break
    dut._log.info("flooded slot: %d dumps sent, events %s", index + 1, bench.bitsync_events(14))
    for value in paced:
        await bench.dump(15, 6, value, gap=36)
    assert await bench.wait_for(lambda: bench.bitsync_events(14), 500), "no event after overflow"
    event = bench.bitsync_events(14)[0]
    assert event == dict(channel=14, status=ABORTED, edge=0, first_seq=first, signs=0), event

    # The head of 32 always fits, so the overflow comes no earlier than sum 33
    assert index + 1 >= 33, f"slot aborted after {index + 1} sums"
    assert await bench.wait_for(lambda: bench.bitsync_events(15), 2000), "paced slot undecided"
    event = bench.bitsync_events(15)[0]
    dut._log.info("paced slot beside it: %s", event)
    assert event["status"] == DECIDED and event["edge"] == 7 and event["signs"] == 0b010, event
    assert bench.lost == 0


@cocotb.test()
async def stop_aborts(dut):
    """A stop aborts every slot of its channel, and a new generation aborts an old slot."""
    bench = Bench(dut, 3)
    await bench.start()
    await bench.start_bitsync(20, 1, min_sums=50, max_sums=500)
    await bench.start_bitsync(20, 1, tint=1, min_sums=5, max_sums=500)
    await bench.start_bitsync(21, 4, min_sums=50, max_sums=500)
    for _ in range(12):
        await bench.dump(20, 1, 5000, gap=2)
        await bench.dump(21, 4, -5000, gap=2)
    running = int(dut.running_o.value)
    assert running >> 20 & 1 and running >> 21 & 1, f"running_o {running:x}"
    await bench.command(op=BSYNC_OP_STOP, channel=20, gen=1)
    assert await bench.wait_for(lambda: len(bench.bitsync_events(20)) == 2, 500), \
        f"events after the stop: {bench.bitsync_events()}"
    assert all(e["status"] == ABORTED for e in bench.bitsync_events(20))
    await bench.cycles(4)
    assert not int(dut.running_o.value) >> 20 & 1, "running_o still set after the stop"
    dut._log.info("stop: %s", bench.bitsync_events(20))

    # A bit sync of a new run on channel 21 ends the slot of the old one
    await bench.start_bitsync(21, 5, min_sums=50, max_sums=500)
    assert await bench.wait_for(lambda: bench.bitsync_events(21), 500)
    assert bench.bitsync_events(21)[0]["status"] == ABORTED
    assert int(dut.running_o.value) >> 21 & 1, "the new slot of channel 21 is not running"
    dut._log.info("new generation: %s", bench.bitsync_events(21))


@cocotb.test()
async def late_start_aborts(dut):
    """A late start ends the slots and the search of its own channel and generation, whether it
    arrives after their command, before it or in its cycle, until a stop of the channel"""
    bench = Bench(dut, 12)
    await bench.start()
    chips = [bench.rng.randrange(2) for _ in range(63)]
    await bench.load_secondary(2, chips)

    async def search(channel, gen):
        await bench.command(op=BSYNC_OP_SEARCH, channel=channel, gen=gen, sample_count=0,
                            apply=0, periods=8, sec_slot=2, sec_length_m1=len(chips) - 1)

    # After the command: only the slot and the search of that run end
    await bench.start_bitsync(20, 1, min_sums=50, max_sums=500)
    await bench.start_bitsync(21, 3, min_sums=50, max_sums=500)
    await search(20, 1)
    for _ in range(3):
        await bench.dump(20, 1, 5000, gap=2)
        await bench.dump(21, 3, -5000, gap=2)
    await bench.late_start_pulse(20, 2)
    await bench.late_start_pulse(21, 2)
    await bench.cycles(200)
    assert not bench.events, f"a late start of another run ended {bench.events}"
    await bench.late_start_pulse(20, 1)
    assert await bench.wait_for(
        lambda: bench.bitsync_events(20) and bench.secondary_events(), 500), \
        f"events after the late start: {bench.events}"
    assert bench.bitsync_events(20)[0]["status"] == ABORTED
    assert bench.secondary_events()[0]["status"] == ABORTED
    assert not bench.bitsync_events(21), "the late start ended a slot of another channel"
    dut._log.info("late start after the commands: %s", bench.events)
    bench.events.clear()

    # Before the command and in its cycle: the run never began, so its commands end at once
    await bench.late_start_pulse(30, 5)
    await bench.cycles(3)
    await bench.start_bitsync(30, 5, min_sums=50, max_sums=500)
    await search(30, 5)
    bench.late_start(31, 6)
    await bench.start_bitsync(31, 6, min_sums=50, max_sums=500)
    dut.late_valid_i.value = 0
    assert await bench.wait_for(
        lambda: len(bench.bitsync_events()) == 2 and bench.secondary_events(), 500), \
        f"events of commands behind a late start: {bench.events}"
    assert all(e["status"] == ABORTED for e in bench.bitsync_events() + bench.secondary_events())
    dut._log.info("commands behind a late start: %s", bench.events)
    bench.events.clear()

    # A new run, and a run after a stop, are followed as usual
    await bench.start_bitsync(30, 6, min_sums=50, max_sums=500)
    await bench.command(op=BSYNC_OP_STOP, channel=31, gen=6)
    await bench.start_bitsync(31, 6, min_sums=50, max_sums=500)
    await bench.cycles(200)
    assert not bench.events, f"a new run was ended: {bench.events}"
    running = int(dut.running_o.value)
    assert running >> 30 & 1 and running >> 31 & 1, f"running_o {running:x}"
    assert int(dut.running_o.value) >> 21 & 1


@cocotb.test()
async def stop_meets_decision(dut):
    """A stop in any cycle around the deciding step gives a decided event or a clean abort."""
    bench = Bench(dut, 11)
    await bench.start()

    async def run(channel, stop_after=None):
        waited = await bench.worked_decision(
            channel, stop_after, lambda: bench.command(op=BSYNC_OP_STOP, channel=channel, gen=1))
        return waited, bench.bitsync_events(channel)[0]

    # Time the decision without a stop, then stop in each cycle around it
    rise, event = await run(70)
    assert event["status"] == DECIDED, event
    dut._log.info("decision event %d cycles after the last dump", rise)
    statuses = set()
    wrong = []
    for index, stop_after in enumerate(range(rise - 8, rise + 2)):
        _, event = await run(71 + index, stop_after)
        dut._log.info("stop %d cycles after the last dump: %s", stop_after, event)
        statuses.add(event["status"])
        if event["status"] == DECIDED:
            good = event["edge"] == 7 and event["signs"] == 0b010
        else:
            good = event["status"] == ABORTED and event["edge"] == 0 and event["signs"] == 0
        if not good:
            wrong.append((stop_after, event))
    assert statuses == {DECIDED, ABORTED}, f"the stops did not straddle the decision: {statuses}"
    assert not wrong, f"events that are neither decided nor a clean abort: {wrong}"


@cocotb.test()
async def new_generation_meets_decision(dut):
    """A BITSYNC or a SECONDARY_SEARCH of the channel's next run in any cycle around the old slot's
    deciding step gives the model's decided event or a clean abort, and the new command runs."""
    bench = Bench(dut, 14)
    await bench.start()
    job = bsync.BitSyncJob(3, 20, 256, 13, 13)
    results = [job.push(value) for value in worked_prompts(12_000)]
    decided = [r for r in results if r is not None][-1]
    assert decided.status == DECIDED
    length = 25
    await bench.load_secondary(2, [bench.rng.randrange(2) for _ in range(length)])

    async def next_run(channel, kind):
        if kind == "BITSYNC":
            await bench.start_bitsync(channel, 2, margin=256, min_sums=50, max_sums=500)
        else:
            now = bench.boundary[channel] + MS_SAMPLES // 2
            await bench.command(op=BSYNC_OP_SEARCH, channel=channel, gen=2, sample_count=now,
                                apply=0, periods=40, sec_slot=2, sec_length_m1=length - 1)

    async def run(channel, kind=None, after=None):
        waited = await bench.worked_decision(channel, after, lambda: next_run(channel, kind))
        await bench.cycles(20)
        return waited

    # Time the decision alone, then send the next run's command in each cycle around it
    rise = await run(60)
    assert bench.bitsync_events(60)[0]["status"] == DECIDED
    channel = 61
    for kind in ("BITSYNC", "SECONDARY_SEARCH"):
        statuses = set()
        wrong = []
        for after in range(rise - 8, rise + 2):
            await run(channel, kind, after)
            events = bench.bitsync_events(channel)
            dut._log.info("%s of the next run %d cycles after the last dump: %s", kind, after,
                          events)
            event = events[0]
            statuses.add(event["status"])
            if event["status"] == DECIDED:
                good = (event["edge"], event["signs"]) == (decided.edge, decided.signs)
            else:
                good = event["status"] == ABORTED and event["edge"] == 0 and event["signs"] == 0
            if kind == "BITSYNC":
                started = int(dut.running_o.value) >> channel & 1
            else:
                started = int(dut.search_busy_o.value)
                await bench.command(op=BSYNC_OP_STOP, channel=channel, gen=2)
                assert await bench.wait_for(lambda: bench.secondary_events(), 2000), \
                    "the stop did not end the search"
                bench.events.clear()
            if not good or len(events) != 1 or not started:
                wrong.append((after, events, started))
            channel += 1
        assert statuses == {DECIDED, ABORTED}, f"{kind}: the commands did not straddle the " \
                                               f"decision: {statuses}"
        assert not wrong, f"{kind}: events that are neither decided nor a clean abort, or the " \
                          f"new command not running: {wrong}"


@cocotb.test()
async def sequence_gap_aborts(dut):
    """A missing dump sequence number ends the slot with status aborted."""
    bench = Bench(dut, 4)
    await bench.start()
    await bench.start_bitsync(30, 2, min_sums=20, max_sums=500)
    await bench.dump(30, 2, 100)
    first = bench.seq[30]
    for _ in range(10):
        await bench.dump(30, 2, 8000, gap=3)
    bench.seq[30] += 1
    await bench.dump(30, 2, 8000, gap=3)
    assert await bench.wait_for(lambda: bench.bitsync_events(30), 500), "no event after a gap"
    event = bench.bitsync_events(30)[0]
    dut._log.info("sequence gap: %s", event)
    assert event["status"] == ABORTED and event["first_seq"] == first


@cocotb.test()
async def gap_after_formed_sums(dut):
    """The sums formed before a sequence gap can still decide, and the slot aborts if none does."""
    bench = Bench(dut, 12)
    await bench.start()

    # Prompts and limits of each run, with the number of prompts sent paced and then back to back
    plans = [
        ("worked sequence, gap on the deciding step", 80, 3, worked_prompts(12_000), 256, 13, 100,
         0),
        ("constant, gap after the maximum", 81, 1, [9000] * 40, 0, 10, 40, 30),
        ("constant, gap after the minimum", 82, 1, [9000] * 20, 0, 10, 400, 0),
    ]
    for label, channel, tint, prompts, margin, min_sums, max_sums, paced in plans:
        job = bsync.BitSyncJob(tint, 20, margin, min_sums, max_sums)
        expected = None
        for value in prompts:
            expected = job.push(value)
        if expected is None:
            expected = bsync.BitSyncResult(bsync.ABORTED)
        await bench.start_bitsync(channel, 2, tint=tint, margin=margin, min_sums=min_sums,
                                  max_sums=max_sums)
        await bench.dump(channel, 2, 0)
        first = bench.seq[channel]

        # Keep the paced sums a trellis step apart, then send the rest and the gap at once
        for index, value in enumerate(prompts):
            await bench.dump(channel, 2, value, gap=40 if index < paced else 0)
        bench.seq[channel] += 1
        await bench.dump(channel, 2, 5000)
        assert await bench.wait_for(lambda: bench.bitsync_events(channel), 3000), \
            f"{label}: no event"
        event = bench.bitsync_events(channel)[0]
        want = dict(channel=channel, status=expected.status, edge=expected.edge,
                    first_seq=first, signs=expected.signs)
        dut._log.info("%s: %s, model %s", label, event, want)
        assert event == want, f"{label}: {event}, model {want}"
    assert bench.lost == 0


@cocotb.test()
async def stop_meets_phase_write(dut):
    """A stop while the phase write waits gives an aborted event, and the write still completes."""
    bench = Bench(dut, 13)
    await bench.start()
    length, phase, periods = 25, 9, 40
    chips = [bench.rng.randrange(2) for _ in range(length)]
    await bench.load_secondary(2, chips)

    async def search(channel, stop):
        signs = [1 - 2 * chips[(phase + k) % length] for k in range(periods)]
        now = bench.boundary.get(channel, 5000 + 100 * channel) + MS_SAMPLES // 2
        bench.phase.ready_share = 0.0
        await bench.command(op=BSYNC_OP_SEARCH, channel=channel, gen=4, sample_count=now, apply=1,
                            periods=periods, sec_slot=2, sec_length_m1=length - 1)
        await bench.dump(channel, 4, 99)
        for sign in signs:
            await bench.dump(channel, 4, 7000 * sign, gap=1)
        last = bench.boundary[channel]
        assert await bench.wait_for(lambda: int(dut.sec_phase_valid_o.value), 20_000), \
            "no phase write"
        await bench.cycles(5)
        if stop:
            await bench.command(op=BSYNC_OP_STOP, channel=channel, gen=4)
            await bench.cycles(3)
        assert not bench.secondary_events(), "event before the phase write was taken"
        bench.phase.ready_share = 1.0
        assert await bench.wait_for(lambda: bench.secondary_events(), 500), "no SECONDARY event"
        event = bench.secondary_events()[0]
        writes = list(bench.phases)
        bench.events.clear()
        bench.phases.clear()
        return event, writes, last

    # Without a stop the search is found and applied, as the model gives it
    found, magnitude = bsync.secondary_search([7000 * (1 - 2 * chips[(phase + k) % length])
                                               for k in range(periods)], chips)
    event, writes, last = await search(110, stop=False)
    dut._log.info("no stop: %s, writes %s", event, writes)
    assert found == phase
    assert event == dict(channel=110, phase=found, applied=1, status=FOUND, magnitude=magnitude,
                         count=last), event
    index = (found + periods + 1) % length
    assert writes == [dict(channel=110, gen=4, sec_index=index)], writes

    # A stop while the write waits cannot withdraw it, and the event says aborted, not applied
    event, writes, last = await search(111, stop=True)
    dut._log.info("stop during the write: %s, writes %s", event, writes)
    assert event == dict(channel=111, phase=0, applied=0, status=ABORTED, magnitude=0,
                         count=last), event
    assert writes == [dict(channel=111, gen=4, sec_index=index)], writes
    await bench.cycles(2)
    assert not int(dut.search_busy_o.value)


@cocotb.test()
async def slots_full(dut):
    """32 busy slots raise slots_full_o, and a freed slot is taken again."""
    bench = Bench(dut, 5)
    await bench.start()
    for slot in range(SLOTS):
        assert not int(dut.slots_full_o.value), f"slots_full_o high with {slot} slots busy"
        await bench.start_bitsync(40 + slot, 1, min_sums=100, max_sums=200)
    await bench.cycles(1)
    assert int(dut.slots_full_o.value), "slots_full_o low with 32 slots busy"
    running = int(dut.running_o.value)
    assert all(running >> (40 + s) & 1 for s in range(SLOTS)), f"running_o {running:x}"
    dut._log.info("32 slots busy, slots_full_o set")

    # Free one slot by a stop, and start the worked sequence in it
    await bench.command(op=BSYNC_OP_STOP, channel=57, gen=1)
    assert await bench.wait_for(lambda: bench.bitsync_events(57), 200)
    await bench.cycles(2)
    assert not int(dut.slots_full_o.value), "slots_full_o still set after a slot was freed"
    await bench.start_bitsync(3, 2, margin=256, min_sums=13, max_sums=13)
    await bench.cycles(1)
    assert int(dut.slots_full_o.value)
    await bench.dump(3, 2, 0)
    for value in worked_prompts(5000):
        await bench.dump(3, 2, value)
    assert await bench.wait_for(lambda: bench.bitsync_events(3), 2000)
    event = bench.bitsync_events(3)[0]
    assert event["status"] == DECIDED and event["edge"] == 7, event
    dut._log.info("freed slot reused: %s", event)


@cocotb.test()
async def first_dump_rule(dut):
    """Sums start with the dump after the one that was running when the command executed."""
    bench = Bench(dut, 6)
    await bench.start()
    channel, gen = 60, 9
    bench.boundary[channel] = 10 * MS_SAMPLES
    await bench.dump(channel, gen, 100)
    now = await bench.start_bitsync(channel, gen, margin=256, min_sums=13, max_sums=13)

    # Dumps closed before the command are still in flight, then comes the one that straddles it
    bench.boundary[channel] = now - 3 * MS_SAMPLES
    for _ in range(3):
        await bench.dump(channel, gen, 50_000)
    assert bench.boundary[channel] == now
    await bench.dump(channel, gen, -50_000)
    first = bench.seq[channel]

    # Dumps of another generation and channel are not summed
    for value in worked_prompts(9000):
        await bench.dump(channel, gen + 1, -value, track=False)
        await bench.dump(channel + 1, gen, -value, track=False)
        await bench.dump(channel, gen, value)
    assert await bench.wait_for(lambda: bench.bitsync_events(channel), 2000)
    event = bench.bitsync_events(channel)[0]
    dut._log.info("first dump %d: %s", first, event)
    assert event["first_seq"] == first, f"first summed dump {event['first_seq']}, not {first}"
    assert event["status"] == DECIDED and event["edge"] == 7 and event["signs"] == 0b010


@cocotb.test()
async def dump_every_cycle(dut):
    """Dumps arrive every cycle from 32 followed channels and none is lost."""
    bench = Bench(dut, 7)
    await bench.start()
    prompts = worked_prompts(20_000)
    for slot in range(SLOTS):
        await bench.start_bitsync(slot, 3, margin=256, min_sums=13, max_sums=13)
    for slot in range(SLOTS):
        await bench.dump(slot, 3, 0)
    for value in prompts:
        for slot in range(SLOTS):
            await bench.dump(slot, 3, value)
    assert bench.refused == 0, f"dump_ready_o low for {bench.refused} cycles"
    assert bench.lost == 0, f"{bench.lost} dumps lost at one dump per cycle"
    assert await bench.wait_for(lambda: len(bench.bitsync_events()) == SLOTS, 5000)
    for event in bench.bitsync_events():
        assert event["status"] == DECIDED and event["edge"] == 7, event
    dut._log.info("%d dumps at one per cycle, none lost, 32 decisions", SLOTS * len(prompts))

    # Two slots on every channel halve the rate the queue drains at, so dumps are lost
    bench.events.clear()
    for channel in range(16):
        await bench.start_bitsync(70 + channel, 1, min_sums=200, max_sums=400)
        await bench.start_bitsync(70 + channel, 1, tint=1, min_sums=200, max_sums=400)
    for _ in range(40):
        for channel in range(16):
            await bench.dump(70 + channel, 1, 1000)
    assert bench.refused == 0, "dump_ready_o dropped while the queue was full"
    assert bench.lost > 0, "no dump was counted as lost"

    # A slot sees its loss at the next dump it gets
    await bench.cycles(200)
    for channel in range(16):
        await bench.dump(70 + channel, 1, 1000, gap=4)
    await bench.wait_for(lambda: any(e["status"] == ABORTED for e in bench.bitsync_events()), 500)
    lost = bench.lost
    aborted = [e for e in bench.bitsync_events() if e["status"] == ABORTED]
    dut._log.info("two slots a channel: %d dumps lost, %d slots aborted", lost, len(aborted))
    assert aborted, "no slot saw its lost dump"
    for channel in range(16):
        await bench.command(op=BSYNC_OP_STOP, channel=70 + channel, gen=1)
    assert await bench.wait_for(lambda: len(bench.bitsync_events()) == SLOTS, 2000)
    assert not int(dut.slots_full_o.value) and int(dut.running_o.value) == 0


def correlate(signs, chips):
    """Phase with the first largest |correlation|, by the specification's formula."""
    m = len(chips)
    code = [1 - 2 * int(c) for c in chips]
    best = (0, -1)
    for p in range(m):
        total = abs(sum(code[(p + k) % m] * s for k, s in enumerate(signs)))
        if total > best[1]:
            best = (p, total)
    return best


@cocotb.test()
async def secondary_search(dut):
    """The search finds a planted phase, reports it and writes the index of the next period."""
    bench = Bench(dut, 8)
    await bench.start()
    plans = [(2, 1000, 611, 300, True, 1), (0, 25, 17, 60, True, -1), (1, 100, 42, 150, False, 1)]
    for slot in range(4):
        await bench.load_secondary(slot, [bench.rng.randrange(2) for _ in range(2048)])
    for slot, length, phase, periods, apply, data in plans:
        chips = [bench.rng.randrange(2) for _ in range(length)]
        await bench.load_secondary(slot, chips)
        channel, gen = 90 + slot, 2 + slot
        signs = [data * (1 - 2 * chips[(phase + k) % length]) for k in range(periods + 3)]
        prompts = [6000 * s + bench.rng.randrange(-4000, 4000) for s in signs]
        expected_phase, magnitude = correlate([-1 if p < 0 else 1 for p in prompts[:periods]],
                                              chips)
        assert expected_phase == phase
        now = bench.boundary.get(channel, 5000 + 100 * channel) + MS_SAMPLES // 2
        await bench.command(op=BSYNC_OP_SEARCH, channel=channel, gen=gen, sample_count=now,
                            apply=int(apply), periods=periods, sec_slot=slot,
                            sec_length_m1=length - 1)
        await bench.cycles(1)
        assert int(dut.search_busy_o.value), "search_busy_o low during a search"
        await bench.dump(channel, gen, 99)
        for value in prompts[:periods]:
            await bench.dump(channel, gen, value, gap=3)
        last_boundary = bench.boundary[channel]
        for value in prompts[periods:]:
            await bench.dump(channel, gen, value, gap=3)
        assert await bench.wait_for(lambda: bench.secondary_events(), 40_000), "no SECONDARY"
        event = bench.secondary_events()[0]
        dut._log.info("%d chips, planted %d: %s", length, phase, event)
        assert event["status"] == FOUND and event["phase"] == phase
        assert event["magnitude"] == magnitude and event["applied"] == int(apply)
        assert event["count"] == last_boundary
        if apply:
            assert bench.phases == [dict(channel=channel, gen=gen,
                                         sec_index=(phase + periods + 1) % length)], bench.phases
        else:
            assert not bench.phases
        await bench.cycles(2)
        assert not int(dut.search_busy_o.value)
        bench.events.clear()
        bench.phases.clear()

    # A stop of the searched channel aborts the search
    await bench.command(op=BSYNC_OP_SEARCH, channel=95, gen=1, sample_count=0, apply=1, periods=500,
                        sec_slot=3, sec_length_m1=1022)
    for _ in range(10):
        await bench.dump(95, 1, 1000, gap=2)
    await bench.command(op=BSYNC_OP_STOP, channel=95, gen=1)
    assert await bench.wait_for(lambda: bench.secondary_events(), 500)
    event = bench.secondary_events()[0]
    assert event["status"] == ABORTED and event["applied"] == 0, event
    assert not bench.phases
    dut._log.info("stop during a search: %s", event)


@cocotb.test()
async def reset_in_traffic(dut):
    """A reset in mid-traffic frees every slot and the search, and the next command works."""
    bench = Bench(dut, 9)
    await bench.start()
    for slot in range(SLOTS):
        await bench.start_bitsync(slot, 1, min_sums=5, max_sums=300)
    await bench.command(op=BSYNC_OP_SEARCH, channel=100, gen=1, sample_count=0, apply=1, periods=50,
                        sec_slot=0, sec_length_m1=99)
    for _ in range(30):
        for slot in range(0, SLOTS, 3):
            await bench.dump(slot, 1, 7000 if bench.rng.random() < 0.5 else -7000)
        await bench.dump(100, 1, 3000)

    # Reset while dumps arrive and the trellis runs
    dut.dump_i.value, _ = bench.next_dump(4, 1, 5000)
    dut.dump_valid_i.value = 1
    dut.core_rst_ni.value = 0
    for _ in range(3):
        await FallingEdge(dut.core_clk_i)
        assert not int(dut.dump_ready_o.value) and not int(dut.cmd_ready_o.value)
    dut.dump_valid_i.value = 0
    assert not int(dut.slots_full_o.value) and not int(dut.search_busy_o.value)
    assert int(dut.running_o.value) == 0
    bench.events.clear()

    # Offer a command in the first cycle after the reset ends
    dut.core_rst_ni.value = 1
    bench.boundary.clear()
    bench.seq.clear()
    await bench.start_bitsync(4, 2, margin=256, min_sums=13, max_sums=13)
    await bench.dump(4, 2, 0)
    for value in worked_prompts(3000):
        await bench.dump(4, 2, value)
    assert await bench.wait_for(lambda: bench.bitsync_events(), 2000)
    assert len(bench.events) == 1, f"events after the reset: {bench.events}"
    event = bench.bitsync_events(4)[0]
    assert event["status"] == DECIDED and event["edge"] == 7 and event["signs"] == 0b010, event
    dut._log.info("after a reset in traffic: %s", event)


@cocotb.test()
async def secondary_search_rules(dut):
    """The search skips dumps closed before its command, keeps its event until the receiver takes
    it, and ends with status aborted on a sequence gap and on a stop during its pass"""
    bench = Bench(dut, 10)
    await bench.start()
    chips = [bench.rng.randrange(2) for _ in range(1023)]
    await bench.load_secondary(1, chips)

    # Dumps closed before the command carry the opposite signs, so summing them moves the phase
    channel, gen, periods, phase = 110, 4, 40, 333
    signs = [1 - 2 * chips[(phase + k) % len(chips)] for k in range(periods)]
    now = 20 * MS_SAMPLES + MS_SAMPLES // 2
    bench.boundary[channel] = now - 3 * MS_SAMPLES - MS_SAMPLES // 2
    await bench.command(op=BSYNC_OP_SEARCH, channel=channel, gen=gen, sample_count=now, apply=1,
                        periods=periods, sec_slot=1, sec_length_m1=len(chips) - 1)
    for sign in signs[:3]:
        await bench.dump(channel, gen, -6000 * sign, gap=1)
    await bench.dump(channel, gen, 99, gap=1)
    assert bench.boundary[channel] > now
    bench.event.ready_share = 0.0
    for sign in signs:
        await bench.dump(channel, gen, 6000 * sign, gap=1)
    last_boundary = bench.boundary[channel]
    pass_cycles = len(chips) * (-(-periods // 64) + 1) + 10 + 66 * (16 + 2)
    await bench.cycles(pass_cycles + 600)
    assert not bench.events and int(dut.ev_valid_o.value), "the event was not held for its receiver"
    bench.event.ready_share = 1.0
    assert await bench.wait_for(lambda: bench.secondary_events(), 100), "no SECONDARY"
    event = bench.secondary_events()[0]
    dut._log.info("dumps before the command skipped, event held: %s", event)
    expected_phase, magnitude = correlate(signs, chips)
    assert expected_phase == phase
    assert event["status"] == FOUND and event["phase"] == phase and event["magnitude"] == magnitude
    assert event["count"] == last_boundary and event["applied"] == 1
    await bench.wait_for(lambda: bench.phases, 100)
    assert bench.phases == [dict(channel=channel, gen=gen,
                                 sec_index=(phase + periods + 1) % len(chips))], bench.phases
    bench.events.clear()
    bench.phases.clear()

    # A missing sequence number ends the search
    channel = 111
    await bench.command(op=BSYNC_OP_SEARCH, channel=channel, gen=gen, sample_count=0, apply=1,
                        periods=periods, sec_slot=1, sec_length_m1=len(chips) - 1)
    for _ in range(10):
        await bench.dump(channel, gen, 1000, gap=1)
    bench.seq[channel] += 1
    await bench.dump(channel, gen, 1000, gap=1)
    assert await bench.wait_for(lambda: bench.secondary_events(), 500), "no event after a gap"
    event = bench.secondary_events()[0]
    dut._log.info("sequence gap: %s", event)
    assert event["status"] == ABORTED and event["applied"] == 0 and not bench.phases
    assert event["count"] == bench.boundary[channel]
    bench.events.clear()

    # A stop after the last dump, while the pass runs
    channel = 112
    await bench.command(op=BSYNC_OP_SEARCH, channel=channel, gen=gen, sample_count=0, apply=1,
                        periods=periods, sec_slot=1, sec_length_m1=len(chips) - 1)
    await bench.dump(channel, gen, 99, gap=1)
    for sign in signs:
        await bench.dump(channel, gen, 6000 * sign, gap=1)
    await bench.cycles(pass_cycles // 2)
    assert int(dut.search_busy_o.value) and not bench.events, "the search ended early"
    await bench.command(op=BSYNC_OP_STOP, channel=channel, gen=gen)
    assert await bench.wait_for(lambda: bench.secondary_events(), 500), "no event after a stop"
    event = bench.secondary_events()[0]
    dut._log.info("stop during the pass: %s", event)
    assert event["status"] == ABORTED and event["applied"] == 0 and not bench.phases
    assert event["count"] == bench.boundary[channel]
    await bench.cycles(2)
    assert not int(dut.search_busy_o.value)
