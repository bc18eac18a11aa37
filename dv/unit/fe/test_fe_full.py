"""Sample FIFO of the front end refusing pushes while the core clock stands still."""

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

CORE_PERIOD_PS = 1880
FE_PERIOD_PS = 13 * CORE_PERIOD_PS
PAUSE_FE_PERIODS = 40
WORD_MASK = 0xFFFF


class FullBench:
    def __init__(self, dut):
        self.dut = dut
        self.core_running = True
        self.word = 0
        self.pushed = []
        self.marked = []
        self.presented = []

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
                if int(dut.fe_lost_q.value):
                    self.marked.append(self.word)

    async def watch(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.core_clk_i)
            if int(dut.slot_start_o.value):
                self.presented.append(int(dut.slot_o.value) & WORD_MASK)

    async def start(self):
        dut = self.dut
        dut.fe_clk_i.value = Immediate(0)
        dut.core_clk_i.value = Immediate(0)
        dut.fe_rst_ni.value = Immediate(1)
        dut.core_rst_ni.value = Immediate(1)
        dut.core_port_rst_ni.value = Immediate(1)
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
        dut.core_port_rst_ni.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(self.core_clock())
        cocotb.start_soon(Clock(dut.fe_clk_i, FE_PERIOD_PS, unit="ps").start())
        await ClockCycles(dut.fe_clk_i, 4)
        dut.fe_rst_ni.value = 1
        await ClockCycles(dut.core_clk_i, 3)
        dut.core_rst_ni.value = 1
        dut.core_port_rst_ni.value = 1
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

    # The pushes refused while the write side leaves the core reset mark the first sample after
    # it, which the alignment takes, so only marks from the pause on are checked
    bench.marked = []
    discontinuities.clear()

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
