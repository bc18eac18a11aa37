# Ring monitor: follows a ring's write index and consumes its records

import cocotb
from cocotb.triggers import ClockCycles
from pyuvm import uvm_analysis_port, uvm_component

from azmodel import records

from . import regs

# Header word that no record carries, written over every consumed record in poison mode
POISON = 0xFFFF_FFFF


class RingMonitor(uvm_component):
    """Reads one ring's records from memory, checks them and publishes them."""

    def __init__(self, name, parent, ring):
        super().__init__(name, parent)
        self.ring = ring

    def build_phase(self):
        self.dut = cocotb.top
        self.ap = uvm_analysis_port("ap", self)
        self.axil = None
        self.mem = None
        self.records = []
        self.errors = []
        self.enabled = False
        self.consume = True
        self.poll_cycles = 128
        self.failed = set()
        self.chan_next_seq = {}
        self.allow_seq_gaps = False
        self.read_index = 0
        self.write_index = 0
        self.copy_values = []
        self.poison = False
        self.unwritten = []
        self.copied_unwritten = set()

    def bind(self, axil, mem):
        self.axil = axil
        self.mem = mem

    @property
    def record_bytes(self):
        return regs.RECORD_BYTES[self.ring]

    def reg(self, offset):
        return regs.ring_reg(self.ring, offset)

    async def setup(self, base, size_log2, copy_offset=0, coalesce=None):
        """Program and enable the ring; every count restarts at 0."""
        self.base = base
        self.size_log2 = size_log2
        self.copy_offset = copy_offset
        self.records = []
        self.failed = set()
        self.chan_next_seq = {}
        self.read_index = 0
        self.write_index = 0
        self.copy_values = []
        self.copied_unwritten = set()
        if self.poison:
            for slot in range(1 << size_log2):
                self.mem.write(base + slot * self.record_bytes, POISON.to_bytes(4, "little"))
        if copy_offset and self._copy_hook not in self.mem.ram.write_hooks:
            self.mem.ram.write_hooks.append(self._copy_hook)
        await self.axil.write_ok(self.reg(regs.RING_BASE_LO), base & 0xFFFF_FFFF)
        await self.axil.write_ok(self.reg(regs.RING_BASE_HI), base >> 32)
        if coalesce is not None:
            await self.axil.write_ok(self.reg(regs.RING_COALESCE), coalesce)
        await self.axil.write_ok(self.reg(regs.RING_CTRL), 1 | size_log2 << 1 | copy_offset << 16)
        self.enabled = True

    def slot_address(self, index):
        return self.base + (index % (1 << self.size_log2)) * self.record_bytes

    def _copy_hook(self, address, data):
        """Check that a published write-index copy never runs ahead of the records."""
        copy_address = self.base + self.copy_offset
        if not copy_address <= address < copy_address + 4:
            return
        if address != copy_address or len(data) != 4:
            self.errors.append(f"write-index copy written as {len(data)} bytes at 0x{address:x}")
            return
        value = int.from_bytes(data, "little")
        self.copy_values.append(value)
        if self.copy_values[-2:-1] and value < self.copy_values[-2]:
            self.errors.append(f"write-index copy went back from {self.copy_values[-2]} to {value}")
        depth = 1 << self.size_log2
        for index in range(max(value - depth, self.read_index), value):
            if index in self.failed:
                continue
            header = int.from_bytes(self.mem.read(self.slot_address(index), 4), "little")
            # A record whose write failed stays poisoned, so judge it once it is read
            if self.poison and header == POISON:
                self.copied_unwritten.add(index)
                continue
            if header & 0xFFFF != index & 0xFFFF:
                self.errors.append(f"copy {value} published before record {index} was in memory")
                break

    async def read_write_index(self):
        return await self.axil.read(self.reg(regs.RING_WRITE_INDEX))

    async def poll_once(self):
        """Consume every published record; returns the number read."""
        write_index, resp = await self.axil.read_resp(self.reg(regs.RING_WRITE_INDEX))
        if resp is None:
            return 0
        assert resp == 0, f"write index read answered {resp}"
        if (write_index - self.write_index) & 0xFFFF_FFFF > 1 << 31:
            self.errors.append(f"write index went back from {self.write_index} to {write_index}")
        self.write_index = write_index
        if write_index - self.read_index > 1 << self.size_log2:
            self.errors.append(f"write index {write_index} ran past read index {self.read_index}")
        fresh = 0
        while self.read_index < write_index:
            index = self.read_index
            raw = self.mem.read(self.slot_address(index), self.record_bytes)
            self._check(index, raw)
            self.read_index += 1
            fresh += 1
        if fresh and self.consume:
            await self.axil.write(self.reg(regs.RING_READ_INDEX), self.read_index)
        return fresh

    def _check(self, index, raw):
        if index in self.failed:
            return

        # A poisoned header marks a slot that the published record never reached
        if self.poison:
            if int.from_bytes(raw[:4], "little") == POISON:
                self.failed.add(index)
                self.unwritten.append(index)
                return
            if index in self.copied_unwritten:
                self.errors.append(f"a copy was published before record {index} was in memory")
            self.mem.write(self.slot_address(index), POISON.to_bytes(4, "little"))
        record = records.decode(self.ring, bytes(raw))
        record.index = index
        if record.ring_seq != index & 0xFFFF:
            self.errors.append(f"{regs.RING_NAMES[self.ring]} record {index} has sequence {record.ring_seq}")
        if self.ring == regs.RING_DUMP:
            key = (record.channel, record.gen)
            expected = self.chan_next_seq.get(key)
            gap = (record.seq - expected) & 0xFFFF if expected is not None else 0
            excused = self.allow_seq_gaps or index - 1 in self.failed
            if gap and not (excused and gap < 0x8000):
                self.errors.append(f"channel {record.channel} dump {record.seq} after {expected - 1}")
            self.chan_next_seq[key] = (record.seq + 1) & 0xFFFF
        self.records.append(record)
        self.ap.write(record)

    async def drain(self, quiet_polls=3):
        """Poll until the ring stays quiet for a few polls."""
        quiet = 0
        while quiet < quiet_polls:
            fresh = await self.poll_once()
            quiet = 0 if fresh else quiet + 1
            await ClockCycles(self.dut.core_clk, self.poll_cycles)

    async def run_phase(self):
        while True:
            await ClockCycles(self.dut.core_clk, self.poll_cycles)
            if self.enabled and self.consume and self.axil is not None:
                await self.poll_once()

    def check(self):
        assert not self.errors, f"{regs.RING_NAMES[self.ring]} ring: " + "; ".join(self.errors[:5])
