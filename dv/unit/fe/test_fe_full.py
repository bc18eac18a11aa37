"""Sample FIFO of the front end refusing pushes while the core clock stands still."""

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer
from cocotb.utils import get_sim_time

from azmodel.frontend import FE_RATIO, slot_start_edges

CORE_PERIOD_PS = 1880
FE_PERIOD_PS = 13 * CORE_PERIOD_PS
PAUSE_FE_PERIODS = 40
WORD_MASK = 0xFFFF


class FullBench:
    def __init__(self, dut, fe_offset_ps=0):
        self.dut = dut
        self.fe_offset_ps = fe_offset_ps
        self.core_running = True
        self.word = 0
        self.pushed = []
        self.marked = []
        self.presented = []
        self.push_times = {}
        self.slot_times = []
        self.events = []

    async def core_clock(self):
        """A core clock that can stand still while the front-end clock runs."""
        dut = self.dut
        while True:
            if self.core_running:
                dut.core_clk_i.value = 1
                await Timer(CORE_PERIOD_PS // 2, unit="ps")
                dut.core_clk_i.value = 0
                await Timer(CORE_PERIOD_PS // 2, unit="ps")
            else:
                await Timer(CORE_PERIOD_PS, unit="ps")

    async def feed(self):
        """Push a numbered sample on every front-end edge and note which pushes the FIFO takes
        and which of them follow a refused push."""
        dut = self.dut
        while True:
            await FallingEdge(dut.fe_clk_i)
            self.word = (self.word + 1) & WORD_MASK
            dut.fe_sample_i.value = self.word
            await RisingEdge(dut.fe_clk_i)
            if int(dut.fe_rst_n.value) and not int(dut.fe_full.value):
                self.pushed.append(self.word)
                self.push_times[self.word] = get_sim_time(unit="ps")
                if int(dut.fe_lost_q.value):
                    self.marked.append(self.word)

    async def watch(self):
        """Note each presented sample with the core edge that started its slot, and each event."""
        dut = self.dut
        while True:
            await RisingEdge(dut.core_clk_i)
            now = get_sim_time(unit="ps")
            if int(dut.slot_start_o.value):
                self.presented.append(int(dut.slot_o.value) & WORD_MASK)
                self.slot_times.append((now - CORE_PERIOD_PS, self.presented[-1]))
            if int(dut.ev_valid_o.value):
                self.events.append((now, int(dut.ev_o.value)))

    async def fe_clock(self):
        """Start the front-end clock fe_offset_ps after the core clock."""
        if self.fe_offset_ps:
            await Timer(self.fe_offset_ps, unit="ps")
        Clock(self.dut.fe_clk_i, FE_PERIOD_PS, unit="ps").start()

    async def start(self):
        dut = self.dut
        dut.fe_clk_i.value = Immediate(0)
        dut.core_clk_i.value = Immediate(0)
        dut.fe_rst_ni.value = Immediate(1)
        dut.core_rst_ni.value = Immediate(1)
        dut.fe_valid_i.value = 1
        dut.fe_sample_i.value = 0
        dut.dc_enable_i.value = 0
        dut.agc_log2_i.value = 4
        dut.sample_count_i.value = 0
        dut.ev_ready_i.value = 1
        dut.capture_valid_i.value = 0
        dut.capture_i.value = 0

        # Give every reset a falling edge before the first clock
        await Timer(1, unit="ns")
        dut.fe_rst_ni.value = 0
        dut.core_rst_ni.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(self.core_clock())
        cocotb.start_soon(self.fe_clock())
        await ClockCycles(dut.fe_clk_i, 4)
        dut.fe_rst_ni.value = 1
        await ClockCycles(dut.core_clk_i, 3)
        dut.core_rst_ni.value = 1
        cocotb.start_soon(self.feed())
        cocotb.start_soon(self.watch())


def runs(words):
    """Split a list of sample words into runs of consecutive numbers."""
    out = []
    for word in words:
        if out and word == (out[-1][-1] + 1) & WORD_MASK:
            out[-1].append(word)
        else:
            out.append([word])
    return [(run[0], run[-1]) for run in out]


@cocotb.test()
async def test_marked_sample_discarded(dut):
    """After the FIFO refuses pushes, the sample that it takes next is marked. The samples ahead
    of it are presented, the marked sample is discarded at its slot start and is never presented,
    and a single discontinuity is raised."""
    bench = FullBench(dut)
    await bench.start()
    discontinuities = []

    async def count_discontinuities():
        while True:
            await RisingEdge(dut.core_clk_i)
            if int(dut.discontinuity_o.value):
                discontinuities.append(len(bench.presented))

    cocotb.start_soon(count_discontinuities())
    await ClockCycles(dut.fe_clk_i, 60)
    assert bench.presented, "no sample presented before the pause"

    # Pushes dropped while the write side is held in reset mark nothing
    assert not bench.marked, f"samples {bench.marked} marked after the resets"
    assert not discontinuities, "a discontinuity after the resets"

    # Stop the core clock long enough for the FIFO to fill and refuse pushes
    dut._log.info("core clock stopped after %d samples", len(bench.presented))
    bench.core_running = False
    await ClockCycles(dut.fe_clk_i, PAUSE_FE_PERIODS)
    bench.core_running = True
    await ClockCycles(dut.fe_clk_i, 80)

    dut._log.info("marked samples %s, presented runs %s, discontinuities after %s samples",
                  bench.marked, runs(bench.presented), discontinuities)
    assert bench.marked, "the FIFO refused no push, so nothing was tested"
    shown = [word for word in bench.marked if word in bench.presented]
    assert not shown, f"marked samples {shown} were presented, expected them discarded"
    assert len(discontinuities) == 1, \
        f"{len(discontinuities)} discontinuities, expected one for one full FIFO"


@cocotb.test()
async def test_core_reset_after_refused_pushes(dut):
    """A core reset alone while the FIFO is full and refuses pushes, with the mark set for the
    next sample it takes. The reset drops the mark: no sample taken after it is marked, the first
    run raises no discontinuity, and it presents every sample taken after the reset in order, one
    slot of 13 core cycles each, at the slot that the model gives for its front-end edge."""
    # Keep the front-end edges off the core edges, where the slot that the model gives is exact
    bench = FullBench(dut, fe_offset_ps=700)
    await bench.start()
    await ClockCycles(dut.fe_clk_i, 60)
    assert bench.presented, "no sample presented before the pause"

    # Stop the core clock until the FIFO refuses pushes
    bench.core_running = False
    await ClockCycles(dut.fe_clk_i, PAUSE_FE_PERIODS)
    await FallingEdge(dut.fe_clk_i)
    assert int(dut.fe_full.value), "the FIFO is not full, so no push was refused"
    assert int(dut.fe_lost_q.value), "no mark is held for the next sample taken"
    dut._log.info("FIFO full with the core clock stopped after %d samples, mark set",
                  len(bench.presented))

    # Reset the core alone while pushes are refused, and run its clock in the reset
    dut.core_rst_ni.value = 0
    await ClockCycles(dut.fe_clk_i, 3)
    bench.core_running = True
    await ClockCycles(dut.core_clk_i, 20)
    await FallingEdge(dut.core_clk_i)
    released = get_sim_time(unit="ps")
    dut.core_rst_ni.value = 1
    await RisingEdge(dut.core_clk_i)
    core_edge = get_sim_time(unit="ps")
    await ClockCycles(dut.fe_clk_i, 80)

    # Take the pushes, slots and events of the first run after the reset
    pushed = [word for word in bench.pushed if bench.push_times[word] > released]
    marked = [word for word in bench.marked if bench.push_times[word] > released]
    slots = [(time, word) for time, word in bench.slot_times if time > released]
    events = [event for event in bench.events if event[0] > released]
    dut._log.info("after the reset: %d samples taken, %d presented (runs %s), %d events",
                  len(pushed), len(slots), runs([word for _, word in slots]), len(events))
    assert not marked, f"samples {marked} taken after the core reset are marked"
    assert not events, f"events {events} raised in the first run after a core reset"
    assert len(slots) >= 60, f"only {len(slots)} samples presented after the reset"

    # Check every presented sample against its edge and the slot spacing
    words = [word for _, word in slots]
    assert words == pushed[:len(words)], \
        f"presented runs {runs(words)}, taken runs {runs(pushed)}"
    for (time, word), (next_time, _) in zip(slots, slots[1:]):
        assert next_time - time == FE_RATIO * CORE_PERIOD_PS, \
            f"slot of sample {word} lasts {next_time - time} ps"
    for time, word in slots:
        edge = bench.push_times[word]
        phase = (edge - core_edge) % CORE_PERIOD_PS
        want = edge - phase + slot_start_edges(phase) * CORE_PERIOD_PS
        assert time == want, f"sample {word} taken at {edge} ps: slot at {time} ps, model {want} ps"
    dut._log.info("first sample %d taken %d ps after the release, slot %d ps after its edge",
                  words[0], bench.push_times[words[0]] - released,
                  slots[0][0] - bench.push_times[words[0]])
