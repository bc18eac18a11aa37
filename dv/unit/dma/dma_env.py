# Testbench environment for az_dma

import logging
import os
import random
import sys

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, Timer
from cocotbext.axi import AxiBus, AxiRam
from cocotbext.axi.axi_channels import (AxiARBus, AxiARSink, AxiAWBus, AxiAWSink, AxiBBus,
                                        AxiBSource, AxiRBus, AxiReadBus, AxiRSource, AxiWBus,
                                        AxiWriteBus, AxiWSink)

MODEL = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model")
if MODEL not in sys.path:
    sys.path.insert(0, MODEL)

from azmodel import records  # noqa: E402
from env.fields import pack  # noqa: E402

CLOCK_NS = 2
NUM_RINGS = 4
NUM_SOURCES = 8
DUMP, MEAS, ACQ, EVENTS = range(NUM_RINGS)
RECORD_BYTES = [64, 32, 64, 16]
OKAY, EXOKAY, SLVERR, DECERR = range(4)

# Event sources and types of the specification
(SOURCE_DISPATCH, SOURCE_CORR, SOURCE_FE, SOURCE_TIME, SOURCE_LOOP, SOURCE_BSYNC, SOURCE_ACQ,
 SOURCE_START) = range(NUM_SOURCES)
CAN_WAIT = {SOURCE_DISPATCH, SOURCE_BSYNC, SOURCE_ACQ, SOURCE_START}
EV_CMD_REJECTED = 0x10
EV_DUMP_COPY_LOST = 0x22
EV_RING_FULL = 0x23
EV_RING_ERROR = 0x24
EV_RING_DISABLED = 0x25
EV_LOCK = 0x30
EV_EPOCH = 0x40
LOSS_RING_COPY = 1

MASK32 = (1 << 32) - 1
QUEUE_DEPTH = [8, 8, 2, 8]
STATUS_W = 101


def field(value, low, width):
    return (value >> low) & ((1 << width) - 1)


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


# Port structs in az_pkg field order, named by the record dicts' keys

SUM_FIELDS = (("i", 28), ("q", 28))
DUMP_FIELDS = (("channel", 7), ("gen", 4), ("seq", 16), ("tag", 8), ("periods", 8), ("short", 1),
               ("long", 1), ("lost", 1), ("count", 64))
MEAS_FIELDS = (("channel", 7), ("gen", 4), ("epoch", 16), ("periods", 15), ("chip", 17),
               ("fraction", 32), ("carrier_phase", 32), ("carrier_cycles", 32),
               ("carrier_rate", 32), ("code_rate", 32))
PEAK_FIELDS = (("value", 32), ("point", 13), ("bin", 7))
ACQ_FIELDS = (("job", 8), ("status", 8), ("bins", 8), ("coh", 4), ("noncoh", 8), ("count", 64),
              ("noise", 32))
EVENT_FIELDS = (("type", 8), ("channel", 7), ("word1", 32), ("words23", 64))
CFG_FIELDS = (("enable", 1), ("size_log2", 4), ("copy_offset", 16), ("base", 64), ("count", 16),
              ("timeout", 16), ("read_index", 32))


def dump_struct(d):
    sums = 0
    for tap in reversed(range(5)):
        sums = (sums << 56) | pack(SUM_FIELDS, {"i": d["i"][tap], "q": d["q"][tap]})
    return (pack(DUMP_FIELDS, d) << 280) | sums


def meas_struct(m):
    return pack(MEAS_FIELDS, m)


def acq_struct(a):
    peaks = 0
    for peak in reversed(range(3)):
        value, point, bin_index = a["peaks"][peak]
        peaks = (peaks << 52) | pack(PEAK_FIELDS, {"value": value, "point": point,
                                                   "bin": bin_index})
    words = (((pack(ACQ_FIELDS, a) << 156) | peaks) << 32) | a["first_bin"]
    return (((words << 32) | a["invalid"]) << 16) | a["saturated"]


def event_struct(e):
    return pack(EVENT_FIELDS, e)


def cfg_struct(c):
    return pack(CFG_FIELDS, c)


# Expected records from the project model

def expected_words(ring, item, seq):
    if ring == DUMP:
        sums = np.array([[signed(item["i"][t], 28), signed(item["q"][t], 28)] for t in range(5)])
        record = records.DumpRecord(seq, item["channel"], item["gen"], bool(item["short"]),
                                    bool(item["long"]), bool(item["lost"]), item["tag"],
                                    item["periods"], item["seq"], item["count"], sums)
    elif ring == MEAS:
        record = records.MeasRecord(seq, item["channel"], item["gen"], item["epoch"], item["chip"],
                                    item["periods"], item["fraction"], item["carrier_phase"],
                                    item["carrier_cycles"], item["carrier_rate"], item["code_rate"])
    elif ring == ACQ:
        # The struct's coh field already holds the record's coh - 1 field
        record = records.AcqRecord(seq, item["job"], item["status"], item["bins"],
                                   item["coh"] + 1, item["noncoh"], item["count"], item["noise"],
                                   item["peaks"], item["first_bin"], item["invalid"],
                                   item["saturated"])
    else:
        record = records.EventRecord(seq, item["type"], item["channel"], item["word1"],
                                     item["words23"])
    data = record.encode()
    words = [int.from_bytes(data[4 * k:4 * k + 4], "little") for k in range(len(data) // 4)]
    if ring == ACQ:
        words[1] = (words[1] & ~(0xF << 16)) | (item["coh"] << 16)
    return words


# Random records

def random_dump(rng, channel=None):
    return {"channel": rng.randrange(104) if channel is None else channel, "gen": rng.randrange(16),
            "seq": rng.randrange(1 << 16), "tag": rng.randrange(256), "periods": rng.randrange(256),
            "short": rng.randrange(2), "long": rng.randrange(2), "lost": rng.randrange(2),
            "count": rng.randrange(1 << 64), "i": [rng.randrange(1 << 28) for _ in range(5)],
            "q": [rng.randrange(1 << 28) for _ in range(5)]}


def random_meas(rng):
    return {"channel": rng.randrange(104), "gen": rng.randrange(16), "epoch": rng.randrange(1 << 16),
            "periods": rng.randrange(1 << 15), "chip": rng.randrange(1 << 17),
            "fraction": rng.randrange(1 << 32), "carrier_phase": rng.randrange(1 << 32),
            "carrier_cycles": rng.randrange(1 << 32), "carrier_rate": rng.randrange(1 << 32),
            "code_rate": rng.randrange(1 << 32)}


def random_acq(rng):
    return {"job": rng.randrange(256), "status": rng.randrange(2), "bins": rng.randrange(1, 65),
            "coh": rng.randrange(16), "noncoh": rng.randrange(1, 17), "count": rng.randrange(1 << 64),
            "noise": rng.randrange(1 << 32),
            "peaks": [(rng.randrange(1 << 32), rng.randrange(8192), rng.randrange(64))
                      for _ in range(3)],
            "invalid": rng.randrange(1 << 32), "saturated": rng.randrange(1 << 16),
            "first_bin": rng.randrange(1 << 32)}


def random_event(rng, event_type=EV_LOCK):
    return {"type": event_type, "channel": rng.randrange(104), "word1": rng.randrange(1 << 32),
            "words23": rng.randrange(1 << 64)}


class Bits:
    """Read a signal as an integer. An unknown value reads as 0, but an unknown output port fails
    the test once the first reset has been released and while the reset stays released."""

    reset = None

    @staticmethod
    def get(signal):
        value = signal.value
        if value.is_resolvable:
            return int(value)
        released = Bits.reset is not None and Bits.reset.value.is_resolvable and int(Bits.reset.value)
        assert not (released and signal._name.endswith("_o")), \
            f"{signal._name} reads {value} after reset"
        return 0


def port_bus(bus_class, dut):
    """Build a channel bus that maps AXI names onto az_dma's _i/_o port names."""
    inputs = {"awready", "wready", "bid", "bresp", "bvalid", "buser", "arready", "rid", "rdata",
              "rresp", "rlast", "rvalid", "ruser"}

    def names(signals):
        return {s: s + ("_i" if s in inputs else "_o") for s in signals}

    renamed = type(bus_class.__name__ + "Ports", (bus_class,),
                   {"_signals": names(bus_class._signals),
                    "_optional_signals": names(bus_class._optional_signals)})
    return renamed(dut, "m_axi")


class ErrorSlave:
    """AXI4 memory that answers chosen beats with SLVERR or DECERR and can hold write responses.

    A failing beat writes its data unless store_failed is cleared.
    """

    def __init__(self, dut, size=1 << 20):
        clock, reset = dut.core_clk_i, dut.core_rst_ni
        self.mem = bytearray(size)
        self.aw = AxiAWSink(port_bus(AxiAWBus, dut), clock, reset, False)
        self.w = AxiWSink(port_bus(AxiWBus, dut), clock, reset, False)
        self.b = AxiBSource(port_bus(AxiBBus, dut), clock, reset, False)
        self.ar = AxiARSink(port_bus(AxiARBus, dut), clock, reset, False)
        self.r = AxiRSource(port_bus(AxiRBus, dut), clock, reset, False)
        self.aw.queue_occupancy_limit = 16
        self.w.queue_occupancy_limit = 16
        self.write_errors = {}
        self.read_errors = {}
        self.store_failed = True
        self.hold_responses = False
        self.held = []
        cocotb.start_soon(self._writes())
        cocotb.start_soon(self._reads())

    def read(self, address, length):
        return bytes(self.mem[address:address + length])

    def release(self):
        for response in self.held:
            self.b.send_nowait(response)
        self.held = []
        self.hold_responses = False

    async def _writes(self):
        while True:
            aw = await self.aw.recv()
            address, beats = int(aw.awaddr), int(aw.awlen) + 1
            resp = OKAY
            for beat in range(beats):
                w = await self.w.recv()
                at = address + 8 * beat
                data = int(w.wdata).to_bytes(8, "little")
                strobe = int(w.wstrb)
                beat_resp = self.write_errors.get(at, OKAY)
                if self.store_failed or beat_resp == OKAY:
                    for lane in range(8):
                        if strobe >> lane & 1:
                            self.mem[at + lane] = data[lane]
                resp = max(resp, beat_resp)
                assert int(w.wlast) == (beat == beats - 1), "wlast on the wrong beat"
            response = self.b._transaction_obj()
            response.bid = 0
            response.bresp = resp
            if self.hold_responses:
                self.held.append(response)
            else:
                await self.b.send(response)

    async def _reads(self):
        while True:
            ar = await self.ar.recv()
            address, beats = int(ar.araddr), int(ar.arlen) + 1
            for beat in range(beats):
                at = address + 8 * beat
                r = self.r._transaction_obj()
                r.rid = 0
                r.rdata = int.from_bytes(self.mem[at:at + 8], "little")
                r.rresp = self.read_errors.get(at, OKAY)
                r.rlast = int(beat == beats - 1)
                await self.r.send(r)


class BusChecker:
    """Check the AXI rules of the specification on every handshake."""

    def __init__(self, dut):
        self.dut = dut
        self.errors = []
        self.outstanding = 0
        self.max_outstanding = 0
        self.write_bursts = []
        self.read_bursts = []
        self.bubbles = 0
        self.write_beats = 0
        cocotb.start_soon(self._run())

    def check(self):
        assert not self.errors, "; ".join(self.errors[:5])
        assert self.bubbles == 0, f"{self.bubbles} cycles without a beat inside a write burst"

    async def _run(self):
        dut = self.dut
        in_burst = False
        while True:
            await RisingEdge(dut.core_clk_i)
            if not Bits.get(dut.core_rst_ni):
                self.outstanding = 0
                in_burst = False
                continue
            if Bits.get(dut.m_axi_awvalid_o) and Bits.get(dut.m_axi_awready_i):
                address, length = Bits.get(dut.m_axi_awaddr_o), Bits.get(dut.m_axi_awlen_o) + 1
                self.write_bursts.append((address, length))
                self.outstanding += 1
                self.max_outstanding = max(self.max_outstanding, self.outstanding)
                if (address & 0xFFF) + 8 * length > 4096:
                    self.errors.append(f"write burst {address:#x}+{length} crosses 4 KB")
                if (Bits.get(dut.m_axi_awid_o), Bits.get(dut.m_axi_awsize_o),
                        Bits.get(dut.m_axi_awburst_o), Bits.get(dut.m_axi_awcache_o),
                        Bits.get(dut.m_axi_awprot_o), Bits.get(dut.m_axi_awlock_o),
                        Bits.get(dut.m_axi_awqos_o)) != (0, 3, 1, 3, 0, 0, 0):
                    self.errors.append("write address attributes differ from the specification")
            if Bits.get(dut.m_axi_bvalid_i) and Bits.get(dut.m_axi_bready_o):
                self.outstanding -= 1
            wvalid = Bits.get(dut.m_axi_wvalid_o)
            if in_burst and not wvalid:
                self.bubbles += 1
            if wvalid and Bits.get(dut.m_axi_wready_i):
                self.write_beats += 1
                in_burst = not Bits.get(dut.m_axi_wlast_o)
            if Bits.get(dut.m_axi_arvalid_o) and Bits.get(dut.m_axi_arready_i):
                address, length = Bits.get(dut.m_axi_araddr_o), Bits.get(dut.m_axi_arlen_o) + 1
                self.read_bursts.append((address, length))
                if (address & 0xFFF) + 8 * length > 4096:
                    self.errors.append(f"read burst {address:#x}+{length} crosses 4 KB")
                if length > 16:
                    self.errors.append(f"read burst of {length} beats")
                if (Bits.get(dut.m_axi_arid_o), Bits.get(dut.m_axi_arsize_o),
                        Bits.get(dut.m_axi_arburst_o), Bits.get(dut.m_axi_arcache_o)) != (0, 3, 1, 3):
                    self.errors.append("read address attributes differ from the specification")


class StreamDriver:
    """Drive one valid/ready input, holding valid and data until ready."""

    def __init__(self, clock, valid, data, ready, encode, gap=0.0, rng=None):
        self.clock, self.valid, self.data, self.ready = clock, valid, data, ready
        self.encode = encode
        self.gap = gap
        self.rng = rng or random.Random(1)
        self.queue = []
        self.accepted = []
        self.valid.value = 0
        cocotb.start_soon(self._run())

    def send(self, item):
        self.queue.append(item)

    def idle(self):
        return not self.queue and not Bits.get(self.valid)

    async def _run(self):
        current = None
        while True:
            await RisingEdge(self.clock)
            if current is not None and Bits.get(self.ready):
                self.accepted.append(current)
                current = None
            if current is None:
                if self.queue and self.rng.random() >= self.gap:
                    current = self.queue.pop(0)
                    self.data.value = self.encode(current)
                    self.valid.value = 1
                else:
                    self.valid.value = 0


class EventDriver:
    """Drive the event source inputs: sources that can wait hold valid, the others pulse it."""

    def __init__(self, dut):
        self.dut = dut
        self.queues = [[] for _ in range(NUM_SOURCES)]
        self.accepted = [[] for _ in range(NUM_SOURCES)]
        self.lost = [[] for _ in range(NUM_SOURCES)]
        self.lost_pulses = 0
        dut.ev_valid_i.value = 0
        dut.ev_i.value = 0
        cocotb.start_soon(self._run())

    def send(self, source, event):
        self.queues[source].append(event)

    def idle(self):
        return not any(self.queues) and not Bits.get(self.dut.ev_valid_i)

    async def _run(self):
        dut = self.dut
        current = [None] * NUM_SOURCES
        data = 0
        while True:
            await RisingEdge(dut.core_clk_i)
            ready = Bits.get(dut.ev_ready_o)
            if Bits.get(dut.events_lost_o):
                self.lost_pulses += 1
            valid = 0
            for source in range(NUM_SOURCES):
                if current[source] is not None:
                    if ready >> source & 1:
                        self.accepted[source].append(current[source])
                    elif source not in CAN_WAIT:
                        self.lost[source].append(current[source])
                    else:
                        valid |= 1 << source
                        continue
                    current[source] = None
                if self.queues[source]:
                    current[source] = self.queues[source].pop(0)
                    data &= ~(((1 << 111) - 1) << (111 * source))
                    data |= event_struct(current[source]) << (111 * source)
                    valid |= 1 << source
            dut.ev_i.value = data
            dut.ev_valid_i.value = valid


class DmaEnv:
    def __init__(self, dut, memory="ram", seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.memory_kind = memory
        self.cfg = [{"enable": 0, "size_log2": 4, "copy_offset": 0, "base": 0x10000 * (r + 1),
                     "count": 1, "timeout": 0, "read_index": 0} for r in range(NUM_RINGS)]
        self.irq = [0] * NUM_RINGS
        self.irq_cycles = [[] for _ in range(NUM_RINGS)]
        self.errors = [0] * NUM_RINGS
        self.losses = []
        self.copy_lost_status = 0
        self.dropped = [0] * NUM_RINGS
        self.sessions = [[[]] for _ in range(NUM_RINGS)]
        self.cycle = 0
        self.sample_count = 0x0123_4567_89AB_CDEF

    async def start(self):
        dut = self.dut

        # Give the reset a falling edge before the first clock, whatever the start state
        dut.core_rst_ni.value = 1
        await Timer(1, unit="ns")
        dut.core_rst_ni.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.core_clk_i, CLOCK_NS, unit="ns").start())
        dut.ring_cfg_i.value = 0
        dut.sample_count_i.value = self.sample_count
        dut.rd_cmd_valid_i.value = 0
        dut.rd_cmd_addr_i.value = 0
        dut.rd_cmd_words_i.value = 0
        dut.rd_data_ready_i.value = 1
        dut.copy_lost_status_i.value = 0
        for name in ("dump", "meas", "acq"):
            getattr(dut, f"{name}_valid_i").value = 0
            getattr(dut, f"{name}_i").value = 0
        if self.memory_kind == "ram":
            bus = AxiBus(AxiWriteBus(port_bus(AxiAWBus, dut), port_bus(AxiWBus, dut),
                                     port_bus(AxiBBus, dut)),
                         AxiReadBus(port_bus(AxiARBus, dut), port_bus(AxiRBus, dut)))
            self.memory = AxiRam(bus, dut.core_clk_i, dut.core_rst_ni, reset_active_level=False,
                                 size=1 << 22)
        else:
            self.memory = ErrorSlave(dut, size=1 << 22)
        logging.getLogger(f"cocotb.{dut._name}.m_axi").setLevel(logging.WARNING)
        self.bus = BusChecker(dut)
        self.drivers = [
            StreamDriver(dut.core_clk_i, dut.dump_valid_i, dut.dump_i, dut.dump_ready_o, dump_struct),
            StreamDriver(dut.core_clk_i, dut.meas_valid_i, dut.meas_i, dut.meas_ready_o, meas_struct),
            StreamDriver(dut.core_clk_i, dut.acq_valid_i, dut.acq_i, dut.acq_ready_o, acq_struct),
        ]
        self.events = EventDriver(dut)
        await ClockCycles(dut.core_clk_i, 4)
        dut.core_rst_ni.value = 1
        Bits.reset = dut.core_rst_ni
        cocotb.start_soon(self._monitor())
        await ClockCycles(dut.core_clk_i, 3)

    async def _monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.core_clk_i)
            self.cycle += 1
            irq = Bits.get(dut.ring_irq_o)
            error = Bits.get(dut.ring_error_o)
            for r in range(NUM_RINGS):
                if irq >> r & 1:
                    self.irq[r] += 1
                    self.irq_cycles[r].append(self.cycle)
                if error >> r & 1:
                    self.errors[r] += 1
            for r in range(NUM_RINGS):
                status = self.status(r)
                self.dropped[r] += status["dropped"]
                self._follow_publications(r, status["write_index"])
            if Bits.get(dut.loss_valid_o):
                loss = Bits.get(dut.loss_o)
                self.losses.append((field(loss, 11, 2), field(loss, 4, 7), field(loss, 0, 4)))

                # Keep ERR_STATUS[5] as the registers do: set by a copy loss, cleared by firmware
                if field(loss, 11, 2) == LOSS_RING_COPY:
                    self.copy_lost_status = 1
                    dut.copy_lost_status_i.value = 1

    def clear_copy_lost(self):
        """Clear ERR_STATUS[5], as a firmware W1C write does."""
        self.copy_lost_status = 0
        self.dut.copy_lost_status_i.value = 0

    def configure(self, ring, **settings):
        self.cfg[ring].update(settings)
        value = 0
        for r in reversed(range(NUM_RINGS)):
            value = (value << 149) | cfg_struct(self.cfg[r])
        self.dut.ring_cfg_i.value = value

    def _follow_publications(self, ring, index):
        """Copy each record from memory as its index is published, one list per enabled period."""
        published = self.sessions[ring][-1]
        if index < len(published):
            published = []
            self.sessions[ring].append(published)
        while len(published) < index:
            published.append(self.read_record(ring, len(published)))

    async def enable(self, ring, **settings):
        """Enable a ring and wait the two cycles until it takes records."""
        self.configure(ring, enable=1, **settings)
        await ClockCycles(self.dut.core_clk_i, 2)

    def status(self, ring):
        value = field(Bits.get(self.dut.ring_status_o), STATUS_W * ring, STATUS_W)
        return {"write_index": field(value, 69, 32), "fail_count": field(value, 37, 32),
                "last_fail": field(value, 5, 32), "full": field(value, 4, 1),
                "dropped": field(value, 0, 4)}

    def send(self, ring, item):
        self.drivers[ring].send(item)

    def read_record(self, ring, index):
        size = RECORD_BYTES[ring]
        slots = 1 << self.cfg[ring]["size_log2"]
        address = self.cfg[ring]["base"] + (index % slots) * size
        data = self.memory.read(address, size)
        return [int.from_bytes(data[4 * k:4 * k + 4], "little") for k in range(size // 4)]

    def read_copy(self, ring):
        address = self.cfg[ring]["base"] + self.cfg[ring]["copy_offset"]
        return int.from_bytes(self.memory.read(address, 4), "little")

    async def wait_index(self, ring, index, timeout=20000):
        for _ in range(timeout):
            if self.status(ring)["write_index"] >= index:
                return
            await RisingEdge(self.dut.core_clk_i)
        raise AssertionError(f"ring {ring} write index stuck at {self.status(ring)['write_index']},"
                             f" expected {index}")

    async def settle(self, cycles=200):
        await ClockCycles(self.dut.core_clk_i, cycles)

    def event_records(self, count):
        """Decode the first count records of the events ring."""
        return [self.read_record(EVENTS, index) for index in range(count)]
