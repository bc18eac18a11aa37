# Unit testbench layouts and handshakes

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer

from env.fields import pack, unpack, width

CLOCK_PS = 1880

# Widths of az_pkg
CHANNEL_W = 7
GEN_W = 4
TAG_W = 8
SEQ_W = 16
COUNT_W = 64
PHASE_W = 32
ACC_W = 28
SEC_INDEX_W = 11
DUMP_PERIODS_W = 8
NUM_TAPS = 5

# Packed struct layouts of az_pkg, most significant field first
CORR_SUM_FIELDS = (("i", ACC_W), ("q", ACC_W))
DUMP_FLAGS_FIELDS = (("short_dump", 1), ("long_dump", 1), ("lost_before", 1))
DUMP_FIELDS = (("channel", CHANNEL_W), ("gen", GEN_W), ("seq", SEQ_W), ("tag", TAG_W),
               ("periods", DUMP_PERIODS_W), ("flags", DUMP_FLAGS_FIELDS),
               ("boundary_count", COUNT_W), ("sums", NUM_TAPS * width(CORR_SUM_FIELDS)))
RATE_WRITE_FIELDS = (("channel", CHANNEL_W), ("gen", GEN_W), ("carrier_rate", PHASE_W),
                     ("code_rate", PHASE_W))
SEC_PHASE_WRITE_FIELDS = (("channel", CHANNEL_W), ("gen", GEN_W), ("sec_index", SEC_INDEX_W))
EVENT_FIELDS = (("event_type", 8), ("channel", CHANNEL_W), ("word1", 32), ("words23", 64))
LOOP_SETTINGS_FIELDS = (("enable", 1), ("third_order", 1), ("pilot", 1), ("fll", 1),
                        ("cn0_window", 8), ("k1", 32), ("k2", 32), ("k3", 32), ("f1", 32),
                        ("f2", 32), ("d1", 32), ("phase_lock_threshold", 8),
                        ("code_lock_threshold", 8), ("aiding_ratio", 16))
LOOP_CMD_FIELDS = (("op", 2), ("channel", CHANNEL_W), ("gen", GEN_W), ("tag", TAG_W),
                   ("loop_enable", 1), ("settings_bind", 1), ("carrier_set", 1), ("code_set", 1),
                   ("carrier_rate", PHASE_W), ("code_rate", PHASE_W),
                   ("settings", LOOP_SETTINGS_FIELDS))
BSYNC_CMD_FIELDS = (("op", 2), ("channel", CHANNEL_W), ("gen", GEN_W), ("sample_count", COUNT_W),
                    ("tint3", 1), ("ppb_m1", 6), ("margin", 16), ("min_sums", 16),
                    ("max_sums", 16), ("apply", 1), ("periods", 12), ("sec_slot", 2),
                    ("sec_length_m1", SEC_INDEX_W))

# Operations of az_pkg
LOOP_OP_START, LOOP_OP_STOP, LOOP_OP_STAGE, LOOP_OP_BIND = 0, 1, 2, 3
BSYNC_OP_START, BSYNC_OP_SEARCH, BSYNC_OP_STOP = 0, 1, 2


# Tap 0 (very early) sits in the low bits of the packed sums array
def pack_sums(taps):
    """Pack (i, q) pairs given in tap order, very early first."""
    word = 0
    for i, q in reversed(taps):
        word = (word << width(CORR_SUM_FIELDS)) | pack(CORR_SUM_FIELDS, dict(i=i, q=q))
    return word


class Sink:
    """An output port with valid and ready, whose ready the testbench draws every cycle.

    A ready_share of None leaves ready at the level that the idle inputs hold."""

    def __init__(self, valid, data, ready, fields, ready_share, take):
        self.valid = valid
        self.data = data
        self.ready = ready
        self.fields = fields
        self.ready_share = ready_share
        self.take = take

    def step(self, rng):
        if self.ready_share is None:
            ready = int(self.ready.value)
        else:
            ready = int(rng.random() < self.ready_share)
            self.ready.value = ready
        if ready and int(self.valid.value):
            self.take(unpack(self.fields, int(self.data.value)))


class Bench:
    """Clock, reset, input handshakes and output sinks of a unit in the core clock."""

    def __init__(self, dut, seed, lost_flag=None):
        self.dut = dut
        self.clock = dut.core_clk_i
        self.reset_n = dut.core_rst_ni
        self.rng = random.Random(seed)
        self.lost_flag = lost_flag
        self.lost = 0
        self.sinks = []

    def idle(self):
        raise NotImplementedError

    def watch(self, sink):
        self.sinks.append(sink)
        return sink

    async def start(self, cycles=4):
        await self.start_clock()
        await self.reset(cycles)
        cocotb.start_soon(self.monitor())

    # Give the reset a falling edge before the first clock, whatever the start state
    async def start_clock(self):
        self.clock.value = 0
        self.reset_n.value = 1
        await Timer(1, unit="ns")
        self.reset_n.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(self.clock, CLOCK_PS, unit="ps").start())

    async def reset(self, cycles=4):
        self.reset_n.value = 0
        self.idle()
        await ClockCycles(self.clock, cycles)
        await FallingEdge(self.clock)
        self.reset_n.value = 1

    # Drive the ready inputs at every falling edge and take what moves at the next rising edge
    async def monitor(self):
        while True:
            await FallingEdge(self.clock)
            if self.lost_flag is not None:
                self.lost += int(self.lost_flag.value)
            for sink in self.sinks:
                sink.step(self.rng)

    # Read ready just before the rising edge, so a combinational ready counts too. Callers
    # drive from a falling edge, which start_drive reaches.
    async def start_drive(self):
        await FallingEdge(self.clock)

    async def accepted(self, ready):
        await Timer(CLOCK_PS // 2 - 100, unit="ps")
        taken = int(ready.value)
        await FallingEdge(self.clock)
        return taken

    async def offer(self, valid, data, ready, word, limit=None):
        """Hold word with valid from a falling edge until it is taken, and return the cycles
        that it waited."""
        data.value = word
        valid.value = 1
        waited = 0
        while not await self.accepted(ready):
            waited += 1
            if limit is not None and waited >= limit:
                raise AssertionError(f"{data._name} not taken within {limit} cycles")
        valid.value = 0
        return waited


class LoopBench(Bench):
    """The ports of az_loop. Rate writes go to take_rate and events to events."""

    def __init__(self, dut, seed, rate_share, event_share, ready_in_reset):
        super().__init__(dut, seed, dut.input_lost_o)
        self.ready_in_reset = ready_in_reset
        self.rates = []
        self.events = []
        self.rate = self.watch(Sink(dut.rate_valid_o, dut.rate_o, dut.rate_ready_i,
                                    RATE_WRITE_FIELDS, rate_share, self.take_rate))
        self.event = self.watch(Sink(dut.ev_valid_o, dut.ev_o, dut.ev_ready_i, EVENT_FIELDS,
                                     event_share, self.events.append))

    def idle(self):
        dut = self.dut
        dut.cmd_valid_i.value = 0
        dut.cmd_i.value = 0
        dut.dump_valid_i.value = 0
        dut.dump_i.value = 0
        dut.rate_ready_i.value = self.ready_in_reset
        dut.ev_ready_i.value = self.ready_in_reset

    def take_rate(self, write):
        self.rates.append(write)

    async def send_command(self, word, limit=None):
        dut = self.dut
        return await self.offer(dut.cmd_valid_i, dut.cmd_i, dut.cmd_ready_o, word, limit)

    async def send_dump(self, word):
        dut = self.dut
        return await self.offer(dut.dump_valid_i, dut.dump_i, dut.dump_ready_o, word)

    def outputs(self, channel):
        """Phase lock, code lock and C/N0 of one channel."""
        dut = self.dut
        return (int(dut.phase_lock_o.value) >> channel & 1,
                int(dut.code_lock_o.value) >> channel & 1,
                int(dut.cn0_o.value) >> (16 * channel) & 0xFFFF)


class BsyncBench(Bench):
    """The ports of az_bsync. Events go to events and secondary phase writes to phases."""

    def __init__(self, dut, seed, event_share, phase_share):
        super().__init__(dut, seed, dut.input_lost_o)
        self.events = []
        self.phases = []
        self.event = self.watch(Sink(dut.ev_valid_o, dut.ev_o, dut.ev_ready_i, EVENT_FIELDS,
                                     event_share, self.events.append))
        self.phase = self.watch(Sink(dut.sec_phase_valid_o, dut.sec_phase_o,
                                     dut.sec_phase_ready_i, SEC_PHASE_WRITE_FIELDS, phase_share,
                                     self.phases.append))

    def idle(self):
        dut = self.dut
        for name in ("cmd_valid_i", "cmd_i", "late_valid_i", "late_channel_i", "late_gen_i",
                     "dump_valid_i", "dump_i", "sec_wr_valid_i", "sec_wr_slot_i", "sec_wr_word_i",
                     "sec_wr_data_i", "sec_phase_ready_i", "ev_ready_i"):
            getattr(dut, name).value = 0

    async def send_command(self, word):
        dut = self.dut
        return await self.offer(dut.cmd_valid_i, dut.cmd_i, dut.cmd_ready_o, word)

    async def send_dump(self, word):
        dut = self.dut
        return await self.offer(dut.dump_valid_i, dut.dump_i, dut.dump_ready_o, word)

    # Write one 64-chip word a cycle, chip k of a word in bit k
    async def load_secondary(self, slot, chips):
        dut = self.dut
        for index in range(-(-len(chips) // 64)):
            word = sum(int(chip) << k for k, chip in enumerate(chips[64 * index:64 * index + 64]))
            dut.sec_wr_valid_i.value = 1
            dut.sec_wr_slot_i.value = slot
            dut.sec_wr_word_i.value = index
            dut.sec_wr_data_i.value = word
            await FallingEdge(self.clock)
        dut.sec_wr_valid_i.value = 0
