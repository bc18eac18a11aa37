# Bit synchronizer against the model and an exhaustive search

import itertools
import os
import sys
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from azmodel import bsync  # noqa: E402
from env.bench import (BSYNC_CMD_FIELDS, BSYNC_OP_SEARCH, BSYNC_OP_START,  # noqa: E402
                       BSYNC_OP_STOP, DUMP_FIELDS, BsyncBench, pack_sums)
from env.fields import pack  # noqa: E402

NUM_CHANNELS = 104
NUM_SLOTS = 32
HEAD_SUMS = 32
DUMP_GAP = 64
SAMPLES_PER_MS = 40_920
EV_BITSYNC = 0x31
EV_SECONDARY = 0x32
WORKED = [3, 3, 1] + [-3] * 6 + [1, 3, 3, 3]


def bitsync_fields(event):
    word1 = event["word1"]
    return dict(status=word1 & 3, edge=(word1 >> 2) & 0x3F, first_seq=word1 >> 16,
                signs=event["words23"])


def secondary_fields(event):
    word1 = event["word1"]
    return dict(phase=word1 & 0x7FF, applied=(word1 >> 11) & 1, status=(word1 >> 12) & 3,
                magnitude=word1 >> 16)


# Independent exhaustive search over 20 x 2^B hypotheses, exact in integers
def exhaustive(scaled, one, tint, ppb):
    """Return every alignment's best metric and bit sequence.

    scaled holds the sums in fixed point, in which a whole-bit millisecond is one."""
    x = np.asarray(scaled, dtype=np.int64)
    count = len(x)
    best = []
    for a in range(ppb):
        bit_of = (np.arange(count * tint) - a - 1) // ppb + 1
        nbits = int(bit_of[-1]) + 1
        membership = np.zeros((count, nbits), dtype=np.int64)
        for m, b in enumerate(bit_of):
            membership[m // tint, b] += 1
        sequences = np.array(list(itertools.product((1, -1), repeat=nbits)), dtype=np.int64)
        templates = sequences @ membership.T * one
        metrics = ((templates - x[None, :]) ** 2).sum(axis=1)
        ties = np.flatnonzero(metrics == metrics.min())
        k = min(ties, key=lambda t: [int(v) < 0 for v in reversed(sequences[t])])
        best.append((int(metrics[k]), [int(v) for v in sequences[k]]))
    return best


class Case:
    """One bit-sync run on one channel: its prompts, the model's outcome and what came back."""

    def __init__(self, channel, gen, prompts, tint=3, ppb=20, margin=0, min_sums=None,
                 max_sums=None, label=""):
        self.channel = channel
        self.gen = gen
        self.prompts = [int(p) for p in prompts]
        self.tint = tint
        self.ppb = ppb
        sums = len(self.prompts) // tint
        self.min_sums = sums if min_sums is None else min_sums
        self.max_sums = sums if max_sums is None else max_sums
        self.margin = margin
        self.label = label
        self.job = bsync.BitSyncJob(tint, ppb, margin, self.min_sums, self.max_sums)
        self.expected = None
        for value in self.prompts:
            self.expected = self.job.push(value)
            if self.expected is not None:
                break
        self.event = None
        self.first_seq = None

    def command(self, sample_count):
        return pack(BSYNC_CMD_FIELDS, dict(op=BSYNC_OP_START, channel=self.channel,
                                           gen=self.gen, sample_count=sample_count,
                                           tint3=int(self.tint == 3), ppb_m1=self.ppb - 1,
                                           margin=self.margin, min_sums=self.min_sums,
                                           max_sums=self.max_sums))


class Bench(BsyncBench):
    def __init__(self, dut, seed):
        super().__init__(dut, seed, event_share=0.7, phase_share=0.6)
        self.boundary = {}
        self.seq = {}

    async def reset(self, cycles=4, settle=True):
        await super().reset(cycles)
        if settle:
            await ClockCycles(self.dut.core_clk_i, 2)
            await FallingEdge(self.dut.core_clk_i)

    async def command(self, word):
        await self.start_drive()
        await self.send_command(word)

    # The dump handshake completes on the rising edge after a falling edge with ready high
    async def dump(self, channel, gen, prompt_i, boundary=None, samples=SAMPLES_PER_MS):
        key = (channel, gen)
        start = self.boundary.get(key, 1000 + 313 * channel)
        boundary = start + samples if boundary is None else boundary
        seq = self.seq.get(key, 0)
        taps = [(self.rng.randrange(-5000, 5000), self.rng.randrange(-5000, 5000))
                for _ in range(5)]
        taps[2] = (int(prompt_i), self.rng.randrange(-3000, 3000))
        word = pack(DUMP_FIELDS, dict(channel=channel, gen=gen, seq=seq, periods=1,
                                      boundary_count=boundary, sums=pack_sums(taps)))
        await self.start_drive()
        await self.send_dump(word)
        self.boundary[key] = boundary
        self.seq[key] = (seq + 1) & 0xFFFF
        return seq

    async def load_secondary(self, slot, chips):
        await self.start_drive()
        await super().load_secondary(slot, chips)

    async def wait_events(self, predicate, count, limit_cycles, first=0):
        for _ in range(limit_cycles // 16):
            if sum(1 for e in self.events[first:] if predicate(e)) >= count:
                return True
            await ClockCycles(self.dut.core_clk_i, 16)
        return sum(1 for e in self.events[first:] if predicate(e)) >= count

    def running(self):
        return int(self.dut.running_o.value)


async def run_cases(bench, cases, extra_dumps=0, gap=DUMP_GAP, skip_aborted=False):
    """Start every case, feed their dumps round robin, and attach each case's event."""
    log = cocotb.log
    first_event = len(bench.events)
    for case in cases:
        now = bench.boundary.get((case.channel, case.gen), 1000 + 313 * case.channel)
        now += SAMPLES_PER_MS // 2
        await bench.command(case.command(now))

    # The dump that straddles the command is not summed
    for case in cases:
        await bench.dump(case.channel, case.gen, bench.rng.randrange(-9000, 9000))
        case.first_seq = bench.seq[(case.channel, case.gen)]
    running = bench.running()
    for case in cases:
        assert running >> case.channel & 1, f"channel {case.channel}: running_o low after START"

    # Feed each channel one dump every gap cycles or more, channel after channel. The gap is
    # shared among the channels that still run, because a slot that gets sums faster than its
    # trellis takes them fills its 32-sum buffer and aborts.
    longest = max(len(c.prompts) for c in cases) + extra_dumps
    for index in range(longest):
        active = [c for c in cases if index < len(c.prompts) + extra_dumps]
        for case in active:
            if index < len(case.prompts):
                value = case.prompts[index]
            else:
                value = bench.rng.randrange(-(1 << 20), 1 << 20)
            await bench.dump(case.channel, case.gen, value)
            await ClockCycles(bench.dut.core_clk_i, max(0, gap // len(active) - 1))
        if index % 500 == 499:
            log.info("fed %d of %d dumps per channel", index + 1, longest)

    # Collect one BITSYNC event per case
    wanted = {c.channel for c in cases}

    def matches(e):
        return (e["event_type"] == EV_BITSYNC and e["channel"] in wanted
                and not (skip_aborted and e["word1"] & 3 == bsync.ABORTED))

    await bench.wait_events(matches, len(cases), 20_000, first_event)
    by_channel = {}
    for event in bench.events[first_event:]:
        if matches(event):
            by_channel.setdefault(event["channel"], []).append(bitsync_fields(event))
    for case in cases:
        got = by_channel.get(case.channel, [])
        assert len(got) <= 1, f"channel {case.channel}: {len(got)} BITSYNC events"
        case.event = got[0] if got else None
    assert bench.lost == 0, f"{bench.lost} dumps lost at one dump per {gap} cycles"


def check_case(case):
    """Compare a case's event with the model; return a list of differences."""
    expected = case.expected
    got = case.event
    if got is None:
        return [f"{case.label}: no BITSYNC event"]
    problems = []
    if got["status"] != expected.status:
        problems.append(f"{case.label}: status {got['status']}, model {expected.status}")
    if got["first_seq"] != case.first_seq:
        problems.append(f"{case.label}: first dump {got['first_seq']}, expected {case.first_seq}")
    if expected.status == bsync.DECIDED:
        if got["edge"] != expected.edge:
            problems.append(f"{case.label}: edge {got['edge']}, model {expected.edge}")
        if got["signs"] != expected.signs:
            problems.append(f"{case.label}: signs {got['signs']:016x}, model {expected.signs:016x}")
    elif got["edge"] or got["signs"]:
        problems.append(f"{case.label}: undecided event with edge {got['edge']} and signs "
                        f"{got['signs']:x}")
    return problems


def gaussian_prompts(rng, alignment, ms, amplitude, sigma, ppb=20):
    """1 ms prompt I values of random data bits with Gaussian noise."""
    bits = rng.choice([1, -1], ms // ppb + 2)
    index = (np.arange(ms) - alignment - 1) // ppb + 1
    clean = amplitude * bits[index]
    return np.round(clean + rng.normal(0, sigma, ms)).astype(np.int64)


@cocotb.test()
async def worked_sequence(dut):
    """The reference method's worked sequence gives edge 7 and bits +1, -1, +1."""
    bench = Bench(dut, 1)
    await bench.start()
    amplitude = 12_000
    signs = [1] * 8 + [-1] * 20 + [1] * 11
    prompts = [amplitude * s for s in signs]
    sums = [sum(prompts[3 * i:3 * i + 3]) // amplitude for i in range(13)]
    assert sums == WORKED, f"prompts do not form the worked sequence: {sums}"
    case = Case(5, 3, prompts, tint=3, ppb=20, margin=256, label="worked")
    assert case.expected.status == bsync.DECIDED and case.expected.edge == 7, \
        f"model gives {case.expected}"
    assert case.expected.bits == [1, -1, 1], f"model bits {case.expected.bits}"
    await run_cases(bench, [case])
    assert not check_case(case), check_case(case)
    assert case.event["edge"] == 7 and case.event["signs"] & 7 == 0b010
    dut._log.info("worked sequence: edge %d ms (and %d ms), bits +1, -1, +1", case.event["edge"],
                  case.event["edge"] + 20)


@cocotb.test()
async def tie_at_decision(dut):
    """A decision on a zero sum that starts a bit ties both signs, and the +1 state is reported."""
    bench = Bench(dut, 7)
    await bench.start()
    amplitude = 12_000
    prompts = [amplitude] * 8 + [-amplitude] * 20 + [amplitude] * 20 + [0] + [amplitude] * 5
    case = Case(6, 4, prompts, tint=1, ppb=20, margin=256, min_sums=49, max_sums=60, label="tie")
    assert case.expected.status == bsync.DECIDED and case.expected.edge == 7, \
        f"model gives {case.expected}"
    assert case.expected.bits == [1, -1, 1, 1], f"model bits {case.expected.bits}"
    await run_cases(bench, [case])
    assert not check_case(case), check_case(case)
    dut._log.info("tie at the decision: edge %d, signs 0x%x", case.event["edge"],
                  case.event["signs"])


@cocotb.test()
async def constant_streams_stay_undecided(dut):
    """All-ones and all-minus-ones data streams end undecided at the maximum number of sums."""
    bench = Bench(dut, 2)
    await bench.start()
    cases = [
        Case(0, 1, [9000] * 150, tint=3, margin=0, min_sums=10, max_sums=50, label="ones 3 ms"),
        Case(1, 2, [-7000] * 150, tint=3, margin=0, min_sums=10, max_sums=50, label="minus 3 ms"),
        Case(2, 5, [4000] * 60, tint=1, margin=0, min_sums=10, max_sums=60, label="ones 1 ms"),
    ]
    for case in cases:
        assert case.expected is not None and case.expected.status == bsync.UNDECIDED, case.label
    await run_cases(bench, cases)
    problems = [p for c in cases for p in check_case(c)]
    assert not problems, "\n".join(problems)
    dut._log.info("constant streams: %d undecided events at the maximum sums", len(cases))


@cocotb.test()
async def trellis_equals_exhaustive(dut):
    """The decision equals an exhaustive search over 20 x 2^B hypotheses for B from 1 to 10."""
    bench = Bench(dut, 3)
    await bench.start()
    rng = np.random.default_rng(3)
    cases = []
    shapes = []
    for bits_wanted in range(1, 11):
        for tint, ppb in ((3, 20), (1, 20), (3, 7)):
            alignment = int(rng.integers(0, ppb))
            ms = max(tint, (bits_wanted - 1) * ppb // tint * tint)
            prompts = gaussian_prompts(rng, alignment, ms, 10_000, rng.uniform(2000, 15_000), ppb)
            shapes.append((bits_wanted, tint, ppb))
            cases.append((prompts, tint, ppb))

    # Run the cases in batches of slots, one channel each
    problems = []
    checked = 0
    ties = 0
    for start in range(0, len(cases), NUM_SLOTS):
        batch = []
        for offset, (prompts, tint, ppb) in enumerate(cases[start:start + NUM_SLOTS]):
            channel = 3 * offset + 1
            bits_wanted, _, _ = shapes[start + offset]
            batch.append(Case(channel, (start + offset) & 0xF, prompts, tint=tint, ppb=ppb,
                              margin=0, label=f"B={bits_wanted} tint {tint} ppb {ppb}"))
        await run_cases(bench, batch)
        for case in batch:
            problems += check_case(case)
            scaled, one = case.job.scaled_sums()
            best = exhaustive(scaled, one, case.tint, case.ppb)
            metrics = [m for m, _ in best]
            alignment = min(range(case.ppb), key=lambda a: (metrics[a], a))
            bits = best[alignment][1]
            got = case.event
            checked += 1
            if sorted(metrics)[0] == sorted(metrics)[1]:
                # Tied alignments never beat each other by more than a zero margin
                ties += 1
                if got is None or got["status"] != bsync.UNDECIDED:
                    problems.append(f"{case.label}: tied alignments decided as {got}")
                continue
            if got is None or got["status"] != bsync.DECIDED:
                problems.append(f"{case.label}: no decision, exhaustive search gives {alignment}")
                continue
            signs = [(-1 if got["signs"] >> k & 1 else 1) for k in range(len(bits))]
            if got["edge"] != alignment or signs != bits:
                problems.append(f"{case.label}: edge {got['edge']} bits {signs}, exhaustive "
                                f"search gives {alignment} {bits}")
        dut._log.info("%d of %d cases compared with the exhaustive search, %d with tied "
                      "alignments", checked, len(cases), ties)
    assert not problems, "\n".join(problems)
    assert checked == len(cases) and ties < len(cases) // 3


def scale_by_head(sums, tint, head):
    """Scaled sums by the specification's rounding, with S over the first head sums."""
    total = sum(abs(int(x)) for x in sums[:head])
    scaled = []
    for x in sums:
        numerator = int(x) * tint * head * 256
        magnitude = (2 * abs(numerator) + total) // (2 * total) if total else 0
        scaled.append(min(32767, magnitude) * (1 if numerator >= 0 else -1))
    return scaled


def decide(scaled, tint, ppb, margin):
    """Outcome of one decision from the exhaustive search: (decided, edge, bits)."""
    best = exhaustive(scaled, 256, tint, ppb)
    order = sorted(range(ppb), key=lambda a: (best[a][0], a))
    # Squared error of the scaled sums is 256 times the engine's metric
    if (best[order[1]][0] - best[order[0]][0]) > 256 * margin:
        return True, order[0], best[order[0]][1]
    return False, 0, []


@cocotb.test()
async def head_of_32_sums(dut):
    """With more than 32 minimum sums the amplitude comes from the first 32 sums alone."""
    bench = Bench(dut, 13)
    await bench.start()

    # The signal grows fourfold after 96 ms, so a head of all 40 sums would scale differently
    cases = []
    for channel, seed, margin in ((30, 1, 800), (31, 8, 0)):
        rng = np.random.default_rng(seed)
        alignment = int(rng.integers(0, 20))
        clean = gaussian_prompts(rng, alignment, 120, 1.0, 0.0)
        gain = np.where(np.arange(120) < 96, 2000, 8000)
        prompts = np.round(clean * gain + rng.normal(0, 1500, 120)).astype(np.int64)
        case = Case(channel, seed, prompts, tint=3, ppb=20, margin=margin, min_sums=40,
                    max_sums=40, label=f"head seed {seed}")
        sums = prompts.reshape(-1, 3).sum(axis=1)
        case.wanted = decide(scale_by_head(sums, 3, min(40, HEAD_SUMS)), 3, 20, margin)
        whole = decide(scale_by_head(sums, 3, 40), 3, 20, margin)
        assert case.wanted != whole, f"{case.label}: a head of 40 sums gives the same outcome"
        dut._log.info("%s: head of 32 gives %s, all 40 sums would give %s", case.label,
                      case.wanted[:2], whole[:2])
        cases.append(case)
    await run_cases(bench, cases)

    problems = []
    for case in cases:
        got = case.event
        decided, edge, bits = case.wanted
        if got is None:
            problems.append(f"{case.label}: no event")
            continue
        status = bsync.DECIDED if decided else bsync.UNDECIDED
        signs = sum(1 << k for k, b in enumerate(bits[:64]) if b < 0)
        if (got["status"], got["edge"], got["signs"]) != (status, edge, signs):
            problems.append(f"{case.label}: status {got['status']} edge {got['edge']} signs "
                            f"{got['signs']:x}, expected {status} {edge} {signs:x}")
        problems += check_case(case)
    assert not problems, "\n".join(problems)


@cocotb.test()
async def edge_rate_at_27_dbhz(dut):
    """1 s of 3 ms sums at 27 dB-Hz, 32 slots at once: the engine equals the model on every seed.

    BSYNC_TRIALS sets the number of trials (500 for the target, a subset of 32 by default)."""
    trials = int(os.environ.get("BSYNC_TRIALS", "32"))
    bench = Bench(dut, 27)
    await bench.start()
    sigma = 4000.0
    amplitude = np.sqrt(2 * 10 ** 2.7 * 1e-3) * sigma
    misses = []
    problems = []
    done = 0
    for start in range(0, trials, NUM_SLOTS):
        batch = []
        for trial in range(start, min(trials, start + NUM_SLOTS)):
            rng = np.random.default_rng(27_000 + trial)
            alignment = int(rng.integers(0, 20))
            prompts = gaussian_prompts(rng, alignment, 999, amplitude, sigma)
            case = Case(3 * (trial - start), trial & 0xF, prompts, tint=3, ppb=20, margin=0,
                        label=f"trial {trial}")
            case.alignment = alignment
            batch.append(case)
        await run_cases(bench, batch)
        for case in batch:
            problems += check_case(case)
            got = case.event
            found = got["edge"] if got and got["status"] == bsync.DECIDED else None
            if found != case.alignment:
                misses.append(case)
                dut._log.info("miss: %s, edge %d, found %s", case.label, case.alignment, found)
        done += len(batch)
        dut._log.info("%d of %d trials run, %d misses", done, trials, len(misses))
    rate = 1 - len(misses) / trials
    dut._log.info("27 dB-Hz: correct edge in %.1f%% of %d trials", 100 * rate, trials)
    assert not problems, "\n".join(problems[:20])
    if trials >= 500:
        assert rate >= 0.99, f"correct edge in {rate:.1%} of {trials} trials"


@cocotb.test()
async def secondary_search(dut):
    """The secondary phase search reports the model's phase, magnitude and applied index."""
    bench = Bench(dut, 8)
    await bench.start()
    rng = np.random.default_rng(8)
    # The 4-chip code has one phase of full correlation, unlike a code of period 2
    plans = [(0, rng.integers(0, 2, 25), 17, 100, True), (1, np.array([0, 0, 0, 1]), 3, 40, False),
             (2, rng.integers(0, 2, 1000), 611, 1500, True)]
    for slot, chips, phase, periods, apply in plans:
        length = len(chips)
        await bench.load_secondary(slot, chips)
        channel = 20 + slot
        gen = 6 + slot
        data = -1.0 if slot == 1 else 1.0
        signs = data * (1 - 2 * chips[(phase + np.arange(periods + 4)) % length])
        prompts = np.round(6000 * signs + rng.normal(0, 5000, periods + 4)).astype(np.int64)
        expected_phase, magnitude = bsync.secondary_search(prompts[:periods], chips)
        expected_magnitude = min(magnitude, 0xFFFF)
        now = bench.boundary.get((channel, gen), 1000 + 313 * channel) + SAMPLES_PER_MS // 2
        await bench.command(pack(BSYNC_CMD_FIELDS, dict(op=BSYNC_OP_SEARCH, channel=channel,
                                                        gen=gen, sample_count=now,
                                                        apply=int(apply), periods=periods,
                                                        sec_slot=slot,
                                                        sec_length_m1=length - 1)))
        assert int(dut.search_busy_o.value), "search_busy_o low during a search"
        await bench.dump(channel, gen, 12345)
        for value in prompts:
            await bench.dump(channel, gen, int(value))
            await ClockCycles(dut.core_clk_i, DUMP_GAP - 1)
        arrived = await bench.wait_events(
            lambda e: e["event_type"] == EV_SECONDARY and e["channel"] == channel, 1, 20_000)
        assert arrived, f"no SECONDARY event for slot {slot}"
        raw = [e for e in bench.events
               if e["event_type"] == EV_SECONDARY and e["channel"] == channel][0]
        event = secondary_fields(raw)
        last = bench.boundary[(channel, gen)] - 4 * SAMPLES_PER_MS
        assert raw["words23"] == last, f"words 2 and 3 {raw['words23']}, last correlated {last}"
        dut._log.info("slot %d, %d chips: phase %d (model %d), magnitude %d (model %d)", slot,
                      length, event["phase"], expected_phase, event["magnitude"],
                      expected_magnitude)
        assert event["status"] == 1 and event["phase"] == expected_phase
        assert event["magnitude"] == expected_magnitude and event["applied"] == int(apply)
        assert expected_phase == phase, "the model missed the planted phase"
        await ClockCycles(dut.core_clk_i, 200)
        writes = [w for w in bench.phases if w["channel"] == channel]
        if apply:
            assert len(writes) == 1 and writes[0]["gen"] == gen, f"phase writes {writes}"
            implied = (expected_phase + periods + 1) % length
            assert writes[0]["sec_index"] == implied, \
                f"applied index {writes[0]['sec_index']}, expected {implied}"
        else:
            assert not writes, f"phase written without apply: {writes}"
        assert not int(dut.search_busy_o.value), "search_busy_o high after the search"


@cocotb.test()
async def stop_aborts_and_generations(dut):
    """A stop aborts a running bit sync, and dumps of another generation are not summed."""
    bench = Bench(dut, 9)
    await bench.start()
    rng = np.random.default_rng(9)
    prompts = gaussian_prompts(rng, 4, 300, 8000, 2000)
    case = Case(40, 2, prompts, tint=3, margin=0, label="generation")
    now = 1000 + 313 * 40 + SAMPLES_PER_MS // 2
    await bench.command(case.command(now))
    await bench.dump(40, 2, 0)
    case.first_seq = bench.seq[(40, 2)]
    for index, value in enumerate(prompts):
        if index % 7 == 3:
            await bench.dump(40, 1, 1 << 22)
        await bench.dump(40, 2, int(value))
        await ClockCycles(dut.core_clk_i, DUMP_GAP)
    await bench.wait_events(lambda e: e["event_type"] == EV_BITSYNC, 1, 20_000)
    case.event = next(bitsync_fields(e) for e in bench.events if e["event_type"] == EV_BITSYNC)
    dut._log.info("dumps of an old generation interleaved: %s", case.event)

    problems = check_case(case)
    assert not problems, "\n".join(problems)

    # A stop ends a running slot with an aborted event
    bench.events.clear()
    await bench.command(Case(41, 7, [1000] * 30, margin=0, min_sums=5, max_sums=4000).command(
        1000 + 313 * 41 + SAMPLES_PER_MS // 2))
    for _ in range(6):
        await bench.dump(41, 7, 5000)
        await ClockCycles(dut.core_clk_i, DUMP_GAP)
    assert bench.running() >> 41 & 1
    await bench.command(pack(BSYNC_CMD_FIELDS, dict(op=BSYNC_OP_STOP, channel=41, gen=7)))
    await bench.wait_events(lambda e: e["event_type"] == EV_BITSYNC, 1, 5_000)
    events = [bitsync_fields(e) for e in bench.events if e["event_type"] == EV_BITSYNC]
    assert events and events[0]["status"] == bsync.ABORTED, f"events after stop: {events}"
    await ClockCycles(dut.core_clk_i, 20)
    assert not bench.running() >> 41 & 1, "running_o still high after the stop"


@cocotb.test()
async def slots_full_and_reset(dut):
    """32 running slots raise slots_full_o, and a reset in mid-traffic frees every slot."""
    bench = Bench(dut, 10)
    await bench.start()
    for slot in range(NUM_SLOTS):
        assert not int(dut.slots_full_o.value), f"slots_full_o high with {slot} slots busy"
        await bench.command(Case(slot, 1, [0] * 3, margin=0, min_sums=400, max_sums=2000)
                            .command(1000 + 313 * slot + SAMPLES_PER_MS // 2))
    await ClockCycles(dut.core_clk_i, 4)
    assert int(dut.slots_full_o.value), "slots_full_o low with 32 slots busy"
    for slot in range(NUM_SLOTS):
        await bench.dump(slot, 1, 3000)
    await bench.reset(settle=False)

    # The first cycle after the reset takes a command, and the slot then runs normally
    case = Case(50, 4, [8000] * 8 + [-8000] * 20 + [8000] * 11, margin=256, label="after reset")
    bench.events.clear()
    bench.boundary.clear()
    bench.seq.clear()
    await run_cases(bench, [case])
    assert not check_case(case), check_case(case)
    assert not int(dut.slots_full_o.value), "slots_full_o still high after the reset"
    dut._log.info("slots_full_o follows 32 busy slots, and a reset frees them")


@cocotb.test()
async def sequence_gap_aborts(dut):
    """A dump whose sequence number skips one ends the slot with status aborted."""
    bench = Bench(dut, 11)
    await bench.start()
    case = Case(42, 5, [6000] * 60, margin=0, min_sums=10, max_sums=400, label="gap")
    await bench.command(case.command(1000 + 313 * 42 + SAMPLES_PER_MS // 2))
    await bench.dump(42, 5, 0)
    first = bench.seq[(42, 5)]
    for _ in range(6):
        await bench.dump(42, 5, 6000)
        await ClockCycles(dut.core_clk_i, DUMP_GAP)
    bench.seq[(42, 5)] += 1
    await bench.dump(42, 5, 6000)
    arrived = await bench.wait_events(lambda e: e["event_type"] == EV_BITSYNC, 1, 5_000)
    assert arrived, "no event after a sequence gap"
    event = next(bitsync_fields(e) for e in bench.events if e["event_type"] == EV_BITSYNC)
    dut._log.info("sequence gap: %s", event)
    assert event == dict(status=bsync.ABORTED, edge=0, first_seq=first, signs=0), event


@cocotb.test()
async def new_generation_and_stopped_search(dut):
    """A BITSYNC of a new generation aborts the old slot, and a stop aborts a running search."""
    bench = Bench(dut, 12)
    await bench.start()

    # The slot of generation 1 aborts when generation 2 starts a bit sync on the channel
    old = Case(70, 1, [5000] * 30, margin=0, min_sums=400, max_sums=2000, label="old")
    await bench.command(old.command(1000 + 313 * 70 + SAMPLES_PER_MS // 2))
    await bench.dump(70, 1, 0)
    first_old = bench.seq[(70, 1)]
    for _ in range(5):
        await bench.dump(70, 1, 5000)
        await ClockCycles(dut.core_clk_i, DUMP_GAP)
    amplitude = 12_000
    worked = [amplitude * s for s in [1] * 8 + [-1] * 20 + [1] * 11]
    case = Case(70, 2, worked, margin=256, label="new generation")
    start_events = len(bench.events)
    await run_cases(bench, [case], skip_aborted=True)
    aborted = [bitsync_fields(e) for e in bench.events[start_events:]
               if e["event_type"] == EV_BITSYNC and e["channel"] == 70
               and e["word1"] & 3 == bsync.ABORTED]
    assert aborted == [dict(status=bsync.ABORTED, edge=0, first_seq=first_old, signs=0)], \
        f"events of the old slot: {aborted}"
    assert not check_case(case), check_case(case)
    dut._log.info("generation 2 aborted the slot of generation 1 and decided edge %d",
                  case.event["edge"])

    # A stop ends a running search with status aborted and the last boundary taken
    chips = np.random.default_rng(12).integers(0, 2, 25)
    await bench.load_secondary(0, chips)
    now = 1000 + 313 * 71 + SAMPLES_PER_MS // 2
    await bench.command(pack(BSYNC_CMD_FIELDS, dict(op=BSYNC_OP_SEARCH, channel=71, gen=3,
                                                    sample_count=now, apply=1, periods=100,
                                                    sec_slot=0, sec_length_m1=24)))
    await bench.dump(71, 3, 100)
    for _ in range(6):
        await bench.dump(71, 3, -3000)
        await ClockCycles(dut.core_clk_i, DUMP_GAP)
    last = bench.boundary[(71, 3)]
    first = len(bench.events)
    await bench.command(pack(BSYNC_CMD_FIELDS, dict(op=BSYNC_OP_STOP, channel=71, gen=3)))
    arrived = await bench.wait_events(lambda e: e["event_type"] == EV_SECONDARY, 1, 10_000,
                                      first)
    assert arrived, "no SECONDARY event after the stop"
    raw = next(e for e in bench.events[first:] if e["event_type"] == EV_SECONDARY)
    event = secondary_fields(raw)
    dut._log.info("stopped search: %s, words 2 and 3 %d", event, raw["words23"])
    assert event["status"] == 3 and raw["words23"] == last, f"{event}, {raw['words23']}"
    await ClockCycles(dut.core_clk_i, 50)
    assert not int(dut.search_busy_o.value), "search_busy_o high after the stop"
    assert not [w for w in bench.phases if w["channel"] == 71], "phase written after a stop"
