# Top-level tests of inputs that change while the core is in reset

import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge

from env import regs
from env.env import AzTest

# Core cycles of the reset, of the mark inside it and of the mark held after the release
RESET_CYCLES = 12
MARK_IN_RESET = 6
MARK_AFTER_RELEASE = 40
SETTLE_CYCLES = 20

# Interface specification, Time base: the mark is first sampled at the third core clock edge after
# the release of core_rst_ni
FIRST_MARK_EDGE = 3


@pyuvm.test(timeout_time=2000, timeout_unit="us")
class TimeMarkAcrossCoreReset(AzTest):
    """time_mark_i rises while the core is in reset and stays high past the release. No port may
    take a transfer while its logic is in reset and the time base captures rising edges only, so
    after the release IRQ_STATUS and the TIME_MARK registers must keep their reset values. A
    mark that rises after the release must then be captured, which shows that the checks can see
    a capture."""

    async def body(self):
        await self.bring_up()
        dut = self.dut

        # Raise the mark inside a core reset and hold it past the release
        await FallingEdge(dut.core_clk)
        dut.core_rst_n.value = 0
        await ClockCycles(dut.core_clk, RESET_CYCLES - MARK_IN_RESET)
        dut.time_mark.value = 1
        await ClockCycles(dut.core_clk, MARK_IN_RESET)
        await FallingEdge(dut.core_clk)
        dut.core_rst_n.value = 1
        self.axil.forget()
        await ClockCycles(dut.core_clk, MARK_AFTER_RELEASE)
        dut.time_mark.value = 0
        await ClockCycles(dut.core_clk, SETTLE_CYCLES)
        irq = await self.axil.read(regs.IRQ_STATUS)
        phase = await self.axil.read(regs.TIME_MARK_PHASE)
        count = await self.axil.read64(regs.TIME_MARK_LO)
        self.progress("after a mark that rose in core reset: IRQ_STATUS 0x%x, TIME_MARK %d "
                      "phase %d", irq, count, phase)
        wrong = []
        if irq >> regs.IRQ_TIME_MARK & 1:
            wrong.append(f"IRQ_STATUS 0x{irq:x} shows a time mark")
        if phase or count:
            wrong.append(f"TIME_MARK {count} phase {phase} instead of their reset values")

        # A mark that rises after the release is captured
        await self.harness.pulse_time_mark()
        await ClockCycles(dut.core_clk, SETTLE_CYCLES)
        irq = await self.axil.read(regs.IRQ_STATUS)
        if not irq >> regs.IRQ_TIME_MARK & 1:
            wrong.append(f"IRQ_STATUS 0x{irq:x} misses a mark that rose after the release")
        assert not wrong, "; ".join(wrong)


@pyuvm.test(timeout_time=2000, timeout_unit="us")
class TimeMarkRightAfterCoreReset(AzTest):
    """time_mark_i is low through a core reset and rises just after the release. A mark that is
    already high at the edge where the time base first samples it counts as risen in the reset
    and must leave IRQ_STATUS[6] clear. A mark that rises one edge later is the first rising
    edge after the reset and must be captured."""

    async def body(self):
        await self.bring_up()
        dut = self.dut
        wrong = []
        for high_at_edge, captured in ((FIRST_MARK_EDGE, False), (FIRST_MARK_EDGE + 1, True)):
            # Release a core reset with the mark low, then raise it before the chosen edge
            await FallingEdge(dut.core_clk)
            dut.core_rst_n.value = 0
            await ClockCycles(dut.core_clk, RESET_CYCLES)
            await FallingEdge(dut.core_clk)
            dut.core_rst_n.value = 1
            self.axil.forget()
            for _ in range(high_at_edge - 1):
                await FallingEdge(dut.core_clk)
            dut.time_mark.value = 1
            await ClockCycles(dut.core_clk, MARK_AFTER_RELEASE)
            dut.time_mark.value = 0
            await ClockCycles(dut.core_clk, SETTLE_CYCLES)

            # Compare the status bit with the rule
            irq = await self.axil.read(regs.IRQ_STATUS)
            seen = bool(irq >> regs.IRQ_TIME_MARK & 1)
            self.progress("mark first high at core edge %d after the release: IRQ_STATUS 0x%x",
                          high_at_edge, irq)
            if seen != captured:
                wrong.append(f"mark first high at edge {high_at_edge}: IRQ_STATUS 0x{irq:x}, "
                             f"expected the time-mark bit {'set' if captured else 'clear'}")
        assert not wrong, "; ".join(wrong)
