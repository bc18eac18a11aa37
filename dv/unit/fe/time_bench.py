# Time base bench start

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, FallingEdge, Timer

CLOCK_PERIOD_PS = 1880


async def reset_time_base(dut):
    """Drive every input of az_time idle, then give the reset a falling edge before the first
    clock, whatever the start state, and release it after five cycles. The clock and reset are
    written before the first evaluation, so that no copy of a port sees an edge at time zero."""
    dut.core_clk_i.value = Immediate(0)
    dut.core_rst_ni.value = Immediate(1)
    dut.slot_start_i.value = 0
    dut.slot_phase_i.value = 0
    dut.slot_i.value = 0
    dut.fe_in_reset_i.value = 0
    dut.epoch_cfg_valid_i.value = 0
    dut.epoch_cfg_i.value = 0
    dut.pps_cfg_valid_i.value = 0
    dut.pps_cfg_i.value = 0
    dut.time_mark_i.value = 0
    dut.ev_ready_i.value = 1

    await Timer(1, unit="ns")
    dut.core_rst_ni.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.core_clk_i, CLOCK_PERIOD_PS, unit="ps").start())
    await ClockCycles(dut.core_clk_i, 5)
    await FallingEdge(dut.core_clk_i)
    dut.core_rst_ni.value = 1
