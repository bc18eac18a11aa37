# Records, command words and driver tests

import asyncio
import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from azmodel import codes, commands, driver, loop, records
from azmodel.channel import Channel


def test_dump_record_layout_and_round_trip():
    sums = np.array([[1, -1], [(1 << 27) - 1, -(1 << 27)], [5, 6], [-7, 8], [0, -3]])
    rec = records.DumpRecord(0x1234, 99, 11, True, False, True, 0xAB, 200, 0xBEEF,
                             0x1_2345_6789, sums)
    data = rec.encode()
    assert len(data) == 64
    words = np.frombuffer(data, dtype="<u4")
    assert words[0] == 0x1234 | (0x01 << 16) | (99 << 24)
    assert words[1] == 11 | (1 << 4) | (1 << 6) | (0xAB << 8) | (200 << 16)
    assert words[2] == 0xBEEF and words[3] == 0
    assert words[4] == 0x2345_6789 and words[5] == 1
    assert words[9] == 0xF800_0000 and words[8] == 0x07FF_FFFF
    back = records.DumpRecord.decode(data)
    assert back.key() == rec.key() and back.ring_seq == rec.ring_seq
    print("dump record words and round trip agree")


def test_other_records_round_trip():
    rng = np.random.default_rng(3)
    for _ in range(50):
        w = [int(v) for v in rng.integers(0, 1 << 32, 8, dtype=np.uint64)]
        meas = records.MeasRecord(w[0] & 0xFFFF, w[1] & 0x7F, w[2] & 0xF, w[3] & 0xFFFF,
                                  w[4] & 0x1FFFF, w[5] & 0x7FFF, w[6], w[7], w[0], w[1], w[2])
        assert records.MeasRecord.decode(meas.encode()) == meas
        acq = records.AcqRecord(w[0] & 0xFFFF, w[1] & 0xFF, 0, w[2] & 0x7F, 1 + w[3] % 15,
                                w[4] & 0xFF, w[5] | (w[6] << 32), w[7],
                                [(w[j], w[j] & 0x1FFF, w[j] & 0x7F) for j in range(3)],
                                (w[0] & 0xFFFF) - 50_000)
        assert records.AcqRecord.decode(acq.encode()) == acq
        ev = records.EventRecord(w[0] & 0xFFFF, 0x10 + w[1] % 0x40, w[2] & 0x7F, w[3],
                                 w[4] | (w[5] << 32))
        assert records.EventRecord.decode(ev.encode()) == ev
    assert len(meas.encode()) == 32 and len(acq.encode()) == 64 and len(ev.encode()) == 16
    done = records.cmd_done(7, commands.OP_CODE_LOAD, 99)
    assert done.fields() == dict(opcode=6, number=7)
    sync = records.bitsync_event(3, 1, 7, 12, [1, -1, 1])
    f = records.EventRecord.decode(sync.encode()).fields()
    assert f["edge"] == 7 and f["signs"][:3] == [1, -1, 1] and f["first_seq"] == 12
    print("measurement, acquisition and event records round trip")


def test_acq_done_event():
    record = records.AcqRecord(0x1234, 0xA5, 1, 41, 1, 10, 777, 0, [], -10_000)
    event = records.EventRecord.decode(record.done_event(count=5000, ring_seq=9).encode())
    words = np.frombuffer(event.encode(), dtype="<u4")
    assert words[0] == 9 | (0x13 << 16)
    assert words[1] == 0xA5 | (1 << 8) | (0x1234 << 16)
    assert event.name == "ACQ_DONE" and event.sample_count == 5000
    assert event.fields() == dict(job_id=0xA5, status=1, acq_seq=0x1234, count=5000)
    print("ACQ_DONE carries the job identifier, status and ring sequence of its record")


def test_dump_record_taps():
    sums = np.array([[1, -2], [3, -4], [5, -6], [7, -8], [9, -10]])
    rec = records.DumpRecord(0, 1, 1, False, False, False, 0, 1, 0, 100, sums)
    back = records.DumpRecord.decode(rec.encode())
    assert [back.tap(n) for n in records.TAP_NAMES] == [complex(*row) for row in sums.tolist()]
    print("dump record taps read by name")


def test_measurement_from_channel():
    ch = Channel(9)
    ch.start(np.zeros(31, dtype=np.uint8), 0, chip=3, code_rate=1 << 30, carrier_rate=-5)
    _, meas = ch.run(np.zeros(400, dtype=np.int8), np.zeros(400, dtype=np.int8), 0, epochs=[399])
    rec = records.MeasRecord.from_measurement(meas[0], ring_seq=4)
    back = records.MeasRecord.decode(rec.encode())
    assert back.chip == (3 + 399 // 4) % 31 and back.period_count == (3 + 99) // 31
    assert back.carrier_cycles == 0xFFFF_FFFF and back.carrier_rate == (-5) & 0xFFFF_FFFF
    print("measurement record built from the channel model")


CASES = [
    commands.chan_code(17, codes.gold(0x204, 0x3A6, 0x3FF, 0x155, len=1023, sec_slot=2, boc=1)),
    commands.chan_code(3, codes.weil(10223, 5111, 411, table_slot=9)),
    commands.chan_code(104, codes.mem(5, 4092)),
    commands.chan_start(17, 1, -123456, 0x0666_6666, 0x8000_0000, 1022, (5 << 32) + 7,
                        carrier_phase=0x1234, spacing=7, loop_enable=True, sec_index=2047,
                        dump_periods=20),
    commands.chan_stop(103),
    commands.chan_update(17, carrier_rate=5, spacing=3, sec_index=9, loop=True),
    commands.chan_update(17, code_rate=77, dump_periods=255),
    commands.chan_loop(17, (1, 2, 3, 4, 5, 6), third_order=True, pilot=True, fll=True,
                       cn0_window=50, phase_lock=0x1111, code_lock=0x2222),
    commands.code_load(5, 0x8000_0000_1000, 524_288),
    commands.secondary_load(3, 0x2000, 2048),
    commands.legendre_build(9, 10223),
    commands.acq(1, 2, 8, -10000, 500, 41, 1023, job_id=77, capture=True, lo_rate=99,
                 capture_count=123),
    commands.bitsync(17, 3, 20, 2.5, 100, 400),
    commands.secondary_search(17, 4095, apply=True),
    commands.epoch(4092000, 1 << 33),
    commands.pps(40_920_000, 12, 0, 100),
]


@pytest.mark.parametrize("cmd", CASES, ids=[c.name for c in CASES])
def test_command_fields_round_trip(cmd):
    f = commands.fields(cmd)
    assert f
    if cmd.opcode == commands.OP_CHAN_CODE:
        rebuilt = commands.chan_code(f["ch"], commands.code_from_fields(f))
        assert rebuilt.args == cmd.args
    print(f"{cmd.name}: {f}")


def test_command_word_positions():
    start = commands.chan_start(17, 1, -1, 2, 3, 1022, (5 << 32) + 7, spacing=7,
                                loop_enable=True, sec_index=5, dump_periods=20)
    assert start.args[0] == 17 | (1 << 8) | (7 << 9) | (1 << 13) | (5 << 16)
    assert start.args[1] == 0xFFFF_FFFF and start.args[4] == 1022 | (20 << 24)
    assert start.args[5] == 7 and start.args[6] == 5
    update = commands.chan_update(4, spacing=2, dump_periods=9, sec_index=3)
    assert update.args[0] == 4 | (1 << 10) | (1 << 11) | (1 << 12)
    assert update.args[3] == 9 | (2 << 8) | (3 << 16)
    code = commands.chan_code(2, codes.weil(10223, 5111, 411, insert=0b0110100))
    assert code.args[4] == 411 | (0b0110100 << 16)

    # Split band fields: a two-band command keeps its word, band 2 sets the high bit alone
    eighth = commands.chan_start(3, 0, 0, 2, 0, 0, 4096, spacing=1)
    assert eighth.args[0] == 3 | (1 << 9)
    assert commands.fields(eighth)["band"] == 0 and commands.fields(eighth)["spacing"] == 1
    band2 = commands.chan_start(3, 2, 0, 2, 0, 0, 4096, spacing=1)
    assert band2.args[0] == 3 | (1 << 9) | (1 << 14)
    assert commands.fields(band2)["band"] == 2
    capture0 = commands.acq(0, 1, 1, 0, 500, 1, 1023, capture=True)
    assert capture0.args[0] & 0xF == 0b0010 and commands.fields(capture0)["band"] == 0
    capture2 = commands.acq(2, 1, 1, 0, 500, 1, 1023, capture=True)
    assert capture2.args[0] & 0xF == 0b0110 and commands.fields(capture2)["band"] == 2
    assert commands.fields(commands.acq(3, 1, 1, 0, 500, 1, 1023, capture=False))["band"] == 3
    print("command words sit where the specification puts them")


def test_loop_coefficients():
    words = loop.loop_coefficients(15.0, 1.0, 1, spacing=7)
    wn = 15.0 / 0.53
    k1 = loop.apply_coefficient(words[0], 1 << 16)
    # Products are in filter-state units, 2^-48 cycles or chips per sample
    assert k1 == pytest.approx(np.sqrt(2) * wn / 40.92e6 * 2**48, rel=1e-4)
    k2 = loop.apply_coefficient(words[1], 1 << 16)
    assert k2 == pytest.approx(wn * wn * 1e-3 / 40.92e6 * 2**48, rel=1e-3)
    d1 = loop.apply_coefficient(words[5], 1 << 16)
    assert d1 == pytest.approx(4 * 1.0 * 0.5 / 40.92e6 * 2**48, rel=1e-4)
    assert loop.apply_coefficient(words[0], -(1 << 16)) in (-k1, -k1 + 1)
    print(f"15 Hz PLL: K1 {k1} and K2 {k2} rate units a cycle, D1 {d1}")


class FakeRegs:
    def __init__(self, depth=32):
        self.values = {}
        self.fifo = []
        self.depth = depth
        self.number = 0

    async def write32(self, address, value):
        if address == driver.REG_CMD_OPCODE:
            if len(self.fifo) >= self.depth:
                return driver.RESP_SLVERR
            args = [self.values.get(driver.REG_CMD_ARG0 + 4 * k, 0) for k in range(8)]
            self.fifo.append(commands.Command(value, args))
            self.number += 1
            return 0
        self.values[address] = value
        return 0

    async def read32(self, address):
        if address == driver.REG_CMD_STATUS:
            return (self.number << 16) | len(self.fifo)
        return self.values.get(address, 0)


def test_driver_pushes():
    regs = FakeRegs(depth=6)
    drv = driver.Driver(regs)

    async def scenario():
        code = codes.gps_ca(1)
        n = await drv.chan_start(17, 0, code, 1500.0, 100.25, spacing=0.5, start_count=9000)
        assert n == 1
        await drv.chan_update(17, pll_bw=15, dll_bw=1, dump_ms=1)
        await drv.epoch(100, first=40920)
        await drv.pps(1000.5)
        with pytest.raises(driver.CommandFifoFull):
            await drv.chan_stop(17)

    asyncio.run(scenario())
    ops = [c.opcode for c in regs.fifo]
    assert ops == [commands.OP_CHAN_CODE, commands.OP_CHAN_START, commands.OP_CHAN_LOOP,
                   commands.OP_CHAN_UPDATE, commands.OP_EPOCH, commands.OP_PPS]
    start = commands.fields(regs.fifo[1])
    assert start["chip"] == 100 and start["fraction"] == 1 << 30 and start["spacing"] == 7
    assert start["carrier_rate"] == round(1500 / 40.92e6 * 2**32)
    assert start["start_count"] == 9000 and start["dump_periods"] == 1
    update = commands.fields(regs.fifo[3])
    assert update["loop"] and update["dump_periods"] == 1
    assert commands.fields(regs.fifo[4])["period"] == 4_092_000
    assert commands.fields(regs.fifo[5])["phase"] == 6
    print("driver calls push the expected commands and report a full FIFO")


class FakeMemory:
    def __init__(self):
        self.bytes = bytearray(1 << 16)

    async def read(self, address, size):
        return bytes(self.bytes[address : address + size])

    async def write(self, address, data):
        self.bytes[address : address + len(data)] = data


def test_driver_reads_a_wrapped_ring():
    regs = FakeRegs()
    memory = FakeMemory()
    drv = driver.Driver(regs, memory)
    base = 0x4000
    events = [records.epoch_event(k, 1000 * k, ring_seq=k) for k in range(6)]
    for k, ev in enumerate(events[:2]):
        memory.bytes[base + 16 * k : base + 16 * k + 16] = ev.encode()

    async def scenario():
        await drv.setup_ring(3, base, 2, coalesce=4)
        assert regs.values[driver.ring_register(3, driver.RING_CTRL)] == 1 | (2 << 1)
        regs.values[driver.ring_register(3, driver.RING_WRITE_INDEX)] = 2
        first = await drv.read_ring(3)
        for k in range(4):
            slot = (2 + k) % 4
            memory.bytes[base + 16 * slot : base + 16 * slot + 16] = events[2 + k].encode()
        regs.values[driver.ring_register(3, driver.RING_WRITE_INDEX)] = 6
        second = await drv.read_ring(3)
        return first, second

    first, second = asyncio.run(scenario())
    assert [e.fields()["number"] for e in first + second] == list(range(6))
    assert regs.values[driver.ring_register(3, driver.RING_READ_INDEX)] == 6
    print("driver read six events through a four-record ring")
