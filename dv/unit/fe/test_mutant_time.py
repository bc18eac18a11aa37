"""Epoch schedule of the time base: epoch marks, numbers, counts and events against the specification."""

import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from time_bench import reset_time_base

SLOT_CYCLES = 13
COUNT_W = 64
EV_EPOCH = 0x40
SAMPLES_W = 8 * 3


def slot_word(sample):
    """fe_slot_t: present, gap, then the three bands' samples."""
    return (1 << (SAMPLES_W + 1)) | sample


def epoch_word(period, first):
    """epoch_cfg_t: valid, period, first."""
    return (1 << (2 * COUNT_W)) | (period << COUNT_W) | first


def token_fields(value):
    """slot_token_t: present, gap, epoch, samples, count."""
    return {"count": value & ((1 << COUNT_W) - 1), "epoch": (value >> (COUNT_W + SAMPLES_W)) & 1,
            "present": (value >> (COUNT_W + SAMPLES_W + 2)) & 1}


def event_fields(value):
    """event_t: type, channel, word1, words 2 and 3."""
    return {"words23": value & ((1 << 64) - 1), "word1": (value >> 64) & 0xFFFFFFFF,
            "type": value >> (96 + 7)}


class TimeBench:
    def __init__(self, dut):
        self.dut = dut
        self.rng = random.Random(2024)
        self.tokens = []
        self.events = []
        self.sent = 0

    async def start(self):
        await reset_time_base(self.dut)
        cocotb.start_soon(self.drive_slots())
        cocotb.start_soon(self.watch())

    async def drive_slots(self):
        """Start a slot every 13 cycles, each carrying one sample."""
        dut = self.dut
        phase = 0
        while True:
            await FallingEdge(dut.core_clk_i)
            dut.slot_phase_i.value = phase
            dut.slot_start_i.value = int(phase == 0)
            if phase == 0:
                dut.slot_i.value = slot_word(self.rng.randrange(1 << SAMPLES_W))
                self.sent += 1
            phase = (phase + 1) % SLOT_CYCLES

    async def watch(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.core_clk_i)
            if int(dut.token_valid_o.value):
                self.tokens.append(token_fields(int(dut.token_o.value)))
            if int(dut.ev_valid_o.value) and int(dut.ev_ready_i.value):
                self.events.append(event_fields(int(dut.ev_o.value)))

    async def program(self, period, lead):
        """Pulse an epoch configuration mid-slot with E lead samples ahead; return (next sample, E)."""
        dut = self.dut
        while True:
            await FallingEdge(dut.core_clk_i)
            if int(dut.slot_phase_i.value) == 6:
                break
        sent = self.sent
        dut.epoch_cfg_i.value = epoch_word(period, sent + lead)
        dut.epoch_cfg_valid_i.value = 1
        await FallingEdge(dut.core_clk_i)
        dut.epoch_cfg_valid_i.value = 0
        return sent, sent + lead

    async def samples(self, count):
        await ClockCycles(self.dut.core_clk_i, SLOT_CYCLES * count)


def expected_epochs(start, end, period, first):
    return [c for c in range(start, end) if period and c >= first and (c - first) % period == 0]


@cocotb.test()
async def test_epoch_schedule(dut):
    """Epochs fall on E + kN, are numbered from 0 after each command and stop with N = 0."""
    bench = TimeBench(dut)
    await bench.start()
    await bench.samples(20)

    # Run three schedules, the last one stopping the epochs
    schedules = []
    for period, lead in [(7, 10), (5, 3), (0, 4)]:
        sent, first = await bench.program(period, lead)
        schedules.append((sent, period, first))
        await bench.samples(60)
    await bench.samples(4)

    # Check every token's count and epoch mark
    counts = [t["count"] for t in bench.tokens]
    assert counts == list(range(len(counts))), "tokens do not count every sample from 0"
    ends = [s[0] for s in schedules[1:]] + [len(counts)]
    expected = []
    numbers = []
    for (sent, period, first), end in zip(schedules, ends):
        epochs = expected_epochs(sent, end, period, first)
        expected += epochs
        numbers += list(range(len(epochs)))
    marked = [t["count"] for t in bench.tokens if t["epoch"]]
    dut._log.info("epoch samples %s", marked)
    assert marked == expected, f"epoch marks on {marked}, expected {expected}"

    # Check the EPOCH events and the latched epoch
    events = [(e["word1"], e["words23"]) for e in bench.events if e["type"] == EV_EPOCH]
    assert events == list(zip(numbers, expected)), f"epoch events {events}"
    assert int(dut.epoch_count_o.value) == expected[-1]
    assert int(dut.epoch_number_o.value) == numbers[-1]
    dut._log.info("%d epochs over %d samples", len(expected), len(counts))
