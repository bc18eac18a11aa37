# Register, memory and reset agents

import itertools
import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer
from cocotbext.axi import AxiBus, AxiLiteBus, AxiLiteMaster, AxiRam, AxiResp
from pyuvm import uvm_component

from . import regs


class AxilAgent(uvm_component):
    """AXI4-Lite master with register and command helpers."""

    def build_phase(self):
        self.dut = cocotb.top
        self.master = AxiLiteMaster(AxiLiteBus.from_prefix(self.dut, "s_axil"), self.dut.core_clk,
                                    self.dut.core_rst_n, reset_active_level=False)
        self.master.write_if.log.setLevel("WARNING")
        self.master.read_if.log.setLevel("WARNING")
        self.args = {}
        self.pushes = 0

    def forget(self):
        """Argument registers return to 0 with a core reset."""
        self.args = {k: 0 for k in range(8)}

    async def read_resp(self, address):
        resp = await self.master.read(address, 4)
        if resp is None:
            return None, None
        return int.from_bytes(resp.data, "little"), AxiResp(resp.resp)

    async def read(self, address):
        value, resp = await self.read_resp(address)
        if resp != AxiResp.OKAY:
            raise AssertionError(f"read of 0x{address:03x} answered {resp}")
        return value

    async def write(self, address, value, strobe_bytes=None):
        data = (value & 0xFFFF_FFFF).to_bytes(4, "little")
        if strobe_bytes is None:
            resp = await self.master.write(address, data)
        else:
            first, last = strobe_bytes
            resp = await self.master.write(address + first, data[first:last + 1])
        return None if resp is None else AxiResp(resp.resp)

    async def write_ok(self, address, value):
        resp = await self.write(address, value)
        if resp != AxiResp.OKAY:
            raise AssertionError(f"write of 0x{address:03x} answered {resp}")

    # Register port of azmodel.driver.Driver

    async def read32(self, address):
        return await self.read(address)

    async def write32(self, address, value):
        return await self.write(address, value)

    async def read64(self, low_address):
        low = await self.read(low_address)
        high = await self.read(low_address + 4)
        return high << 32 | low

    async def sample_count(self):
        return await self.read64(regs.SAMPLE_COUNT_LO)

    async def push(self, command):
        """Write the arguments that changed, then the opcode. Returns the opcode write's response."""
        opcode, args = command.opcode, list(command.args) + [0] * (8 - len(command.args))
        for k, value in enumerate(args):
            value &= 0xFFFF_FFFF
            if self.args.get(k) != value:
                await self.write_ok(regs.CMD_ARG0 + 4 * k, value)
                self.args[k] = value
        resp = await self.write(regs.CMD_OPCODE, opcode)
        self.pushes += 1
        return resp

    async def push_when_room(self, command, poll=32):
        """Push once the FIFO has room, as firmware does. Returns CMD_STATUS as read before the
        push, whose upper half is the command's number."""
        while True:
            status = await self.read(regs.CMD_STATUS)
            if status & 0x3F < regs.CMD_FIFO_DEPTH - 1:
                break
            await ClockCycles(self.dut.core_clk, poll)
        await self.push_ok(command)
        return status

    async def push_ok(self, command):
        resp = await self.push(command)
        if resp != AxiResp.OKAY:
            raise AssertionError(f"push of {command.name} answered {resp}")

    async def wait_dispatcher_idle(self, timeout_cycles=200_000, poll=64):
        for _ in range(timeout_cycles // poll):
            status = await self.read(regs.CMD_STATUS)
            if status & 0x3F == 0 and (status >> 8) & 0xFF == 0:
                return status
            await ClockCycles(self.dut.core_clk, poll)
        raise AssertionError("dispatcher still busy")


class ErrorRam(AxiRam):
    """AXI4 memory that answers writes into error regions with SLVERR or DECERR."""

    def __init__(self, bus, clock, reset, **kwargs):
        super().__init__(bus, clock, reset, reset_active_level=False, **kwargs)
        self.error_regions = []
        self.bursts = []
        self.write_hooks = []
        write_if = self.write_if
        plain_write = write_if._write
        plain_send = write_if.b_channel.send
        self._burst_error = None

        async def checked_write(address, data):
            for low, high, resp in self.error_regions:
                if low <= address < high:
                    self._burst_error = resp
                    raise IOError("error region")
            await plain_write(address, data)
            for hook in self.write_hooks:
                hook(address, bytes(data))

        async def send_response(b):
            if self._burst_error == AxiResp.DECERR:
                b.bresp = AxiResp.DECERR
            self.bursts.append(int(b.bresp))
            self._burst_error = None
            await plain_send(b)

        write_if._write = checked_write
        write_if.b_channel.send = send_response


class MemAgent(uvm_component):
    """System memory with backpressure modes and error regions."""

    def build_phase(self):
        self.dut = cocotb.top
        self.ram = ErrorRam(AxiBus.from_prefix(self.dut, "m_axi"), self.dut.core_clk,
                            self.dut.core_rst_n, size=2**32)
        self.ram.write_if.log.setLevel("WARNING")
        self.ram.read_if.log.setLevel("WARNING")
        self.rng = random.Random(1)

    def seed(self, seed):
        self.rng = random.Random(seed)

    def _random(self, busy):
        while True:
            yield self.rng.random() < busy

    def backpressure(self, mode):
        """none, random (about half busy on every channel) or quarter (write-ready 25%)."""
        write_if = self.ram.write_if
        channels = (write_if.aw_channel, write_if.w_channel, write_if.b_channel)
        for channel in channels:
            channel.clear_pause_generator()
            channel.pause = False
        if mode == "random":
            for channel in channels:
                channel.set_pause_generator(self._random(0.5))
        elif mode == "quarter":
            write_if.w_channel.set_pause_generator(itertools.cycle([True, True, True, False]))
        elif mode != "none":
            raise ValueError(mode)

    def error_region(self, low, high, resp):
        self.ram.error_regions.append((low, high, resp))

    def clear_errors(self):
        self.ram.error_regions.clear()

    def read(self, address, length):
        return self.ram.read(address, length)

    def write(self, address, data):
        self.ram.write(address, data)


class ResetAgent(uvm_component):
    """Asserts each reset alone and checks the first allowed AXI4-Lite cycle."""

    def build_phase(self):
        self.dut = cocotb.top

    async def core_reset(self, hold_cycles=10):
        dut = self.dut
        await FallingEdge(dut.core_clk)
        dut.core_rst_n.value = 0
        await ClockCycles(dut.core_clk, hold_cycles)
        await FallingEdge(dut.core_clk)
        dut.core_rst_n.value = 1
        await Timer(1, unit="ps")
        return int(dut.core_release_cycle.value)

    async def fe_reset(self, hold_cycles=4):
        dut = self.dut
        await FallingEdge(dut.fe_clk)
        dut.fe_rst_n.value = 0
        await ClockCycles(dut.fe_clk, hold_cycles)
        await FallingEdge(dut.fe_clk)
        dut.fe_rst_n.value = 1

    async def first_access_after_core_reset(self, axil, address=regs.ID, hold_cycles=10):
        """Reset the core with a read queued for the release and return (release, accept) cycles."""
        dut = self.dut
        await FallingEdge(dut.core_clk)
        dut.core_rst_n.value = 0
        await ClockCycles(dut.core_clk, hold_cycles)
        await FallingEdge(dut.core_clk)
        dut.core_rst_n.value = 1
        await Timer(1, unit="ps")
        release = int(dut.core_release_cycle.value)
        axil.forget()
        value = await axil.read(address)
        accept = int(dut.axil_first_accept_cycle.value)
        return release, accept, value
