# Block-level model tests

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from azmodel import codes, commands, frontend, records
from azmodel.block import Block
from azmodel.channel import Channel

GOLD31 = codes.gold(0b10010, 0b11110, 1, 0b10101, len=31, stages_a=5, stages_b=5)
SEC_CODE = np.array([0, 1, 1, 0, 1], dtype=np.uint8)
RATE = int(1.023e6 / 40.92e6 * 2**32)


class Memory:
    def __init__(self):
        self.data = {}

    def put(self, address, payload):
        self.data[address] = bytes(payload)

    def __call__(self, address, size):
        return self.data[address][:size].ljust(size, b"\0")


def scenario():
    rng = np.random.default_rng(11)
    memory = Memory()
    mem_chips = rng.integers(0, 2, 127).astype(np.uint8)
    memory.put(0x1000, codes.pack_chips(SEC_CODE))
    memory.put(0x2000, codes.pack_chips(mem_chips))
    sec_lfsr = codes.lfsr(5, codes.taps_from_exponents(5, [3]), 0b10011, length=31, sec_slot=1)
    plan = [
        (0, commands.chan_code(0, GOLD31)),
        (0, commands.chan_start(0, 0, 1_000_000, RATE, 0x4000_0000, 17, 4096, spacing=7,
                                dump_periods=1)),
        (0, commands.secondary_load(1, 0x1000, 5)),
        (0, commands.code_load(3, 0x2000, 127)),
        (10, commands.chan_code(14, codes.mem(3, 127))),
        (10, commands.chan_start(14, 1, -2_000_000, RATE + 1000, 0, 0, 5000, spacing=15,
                                 dump_periods=2)),
        (10, commands.chan_code(5, sec_lfsr)),
        (10, commands.chan_start(5, 0, 0, RATE, 0, 30, 3000, sec_index=3, dump_periods=3)),
        (100, commands.epoch(10_000, 8_000)),
        (200, commands.chan_start(0, 0, 0, RATE, 0, 0, 9000)),
        (200, commands.Command(0x55)),
        (300, commands.chan_update(7, spacing=1)),
        (400, commands.chan_code(9, GOLD31)),
        (400, commands.chan_start(9, 0, 0, RATE, 0, 0, 100)),
        (20_000, commands.chan_update(0, spacing=3, dump_periods=2)),
        (25_000, commands.secondary_load(1, 0x1000, 5)),
        (30_000, commands.chan_stop(5)),
        (35_000, commands.secondary_load(1, 0x1000, 5)),
    ]
    n = 50_000
    band0 = frontend.noise(rng, n)
    band1 = frontend.noise(rng, n)
    return memory, plan, band0, band1, mem_chips, sec_lfsr


def run_block(chunks):
    memory, plan, band0, band1, _, _ = scenario()
    block = Block(memory=memory)
    numbers = [block.command(at, cmd) for at, cmd in plan]
    edges = [0] + chunks + [len(band0[0])]
    for a, b in zip(edges[:-1], edges[1:]):
        block.run(band0[0][a:b], band0[1][a:b], band1[0][a:b], band1[1][a:b])
    return block, numbers


def test_dumps_match_single_channels():
    block, _ = run_block([])
    memory, plan, band0, band1, mem_chips, sec_lfsr = scenario()
    reference = Channel(0)
    reference.start(codes.code_chips(GOLD31), 4096, chip=17, fraction=0x4000_0000,
                    code_rate=RATE, carrier_rate=1_000_000, spacing=7, dump_periods=1)
    reference.update(20_000, spacing=3, dump_periods=2)
    dumps, _ = reference.run(band0[0], band0[1], 0)
    assert [records.DumpRecord.from_dump(d).key() for d in dumps] == \
        [r.key() for r in block.dump_records(0)]

    other = Channel(14)
    other.start(mem_chips, 5000, chip=0, code_rate=RATE + 1000, carrier_rate=-2_000_000,
                spacing=15, dump_periods=2)
    dumps, _ = other.run(band1[0], band1[1], 0)
    assert [d.sums.tolist() for d in dumps] == [d.sums.tolist() for d in block.dumps[14]]

    third = Channel(5)
    third.start(codes.code_chips(sec_lfsr), 3000, chip=30, code_rate=RATE, carrier_rate=0,
                dump_periods=3, secondary=SEC_CODE, sec_index=3)
    third.stop(30_000)
    dumps, _ = third.run(band0[0], band0[1], 0)
    assert [d.sums.tolist() for d in dumps] == [d.sums.tolist() for d in block.dumps[5]]
    assert block.dumps[5][-1].boundary_count <= 30_000
    print(f"dumps: channel 0 {len(block.dumps[0])}, 14 {len(block.dumps[14])}, "
          f"5 {len(block.dumps[5])} agree with single-channel runs")


def test_dump_invariants():
    block, _ = run_block([7, 4096, 12_345, 20_000, 20_001])
    for ch in (0, 5, 14):
        dumps = block.dumps[ch]
        assert [d.seq for d in dumps] == list(range(len(dumps)))
        assert dumps[0].start_count == block.channels[ch].start_count
        for before, after in zip(dumps, dumps[1:]):
            assert after.start_count == before.boundary_count
        assert sum(d.samples for d in dumps) == dumps[-1].boundary_count - dumps[0].start_count
    tags = [d.tag for d in block.dumps[0]]
    assert tags[0] == 0 and tags[-1] == 1 and tags == sorted(tags)
    print("every sample from the start to the last boundary is in exactly one dump")


def test_events_and_registers():
    block, numbers = run_block([])
    by_type = {}
    for event in block.events:
        by_type.setdefault(event.name, []).append(event.fields())
    assert by_type["CMD_DONE"] == [dict(opcode=7, number=2), dict(opcode=6, number=3),
                                   dict(opcode=7, number=17)]
    rejected = [(f["number"], f["opcode"], f["cause"]) for f in by_type["CMD_REJECTED"]]
    assert rejected == [(9, commands.OP_CHAN_START, commands.REJ_CHANNEL_BUSY),
                        (10, 0x55, commands.REJ_BAD_OPCODE),
                        (11, commands.OP_CHAN_UPDATE, commands.REJ_CHANNEL_IDLE),
                        (15, commands.OP_SECONDARY_LOAD, commands.REJ_SLOT_IN_USE)]
    assert by_type["LATE_START"] == [dict(gen=1, number=13)]
    epochs = by_type["EPOCH"]
    assert [e["count"] for e in epochs] == [8000, 18000, 28000, 38000, 48000]
    assert [e["number"] for e in epochs] == [0, 1, 2, 3, 4]
    assert [m.count for m in block.measurements[5]] == [8000, 18000, 28000]
    assert [m.epoch_number for m in block.measurements[0]] == [0, 1, 2, 3, 4]
    assert block.register(0x04C) == 4
    assert block.register(0x018) == (1 << 1) | (1 << 12)
    status = block.register(0x400)
    assert status & 1 and (status >> 1) & 0xF == 1 and (status >> 8) & 0xFF == 1
    assert block.register(0x400 + 4 * 5) & 1 == 0
    assert block.register(0x004) == 2 | 4 | 8 | (104 << 8) | (7 << 16) | (13 << 20)
    _, _, band0, band1, _, _ = scenario()
    last = slice(11 * 4096, 12 * 4096)
    assert block.register(0x090) == int(np.abs(band1[0][last]).sum() + np.abs(band1[1][last]).sum())
    assert block.register(0x088) == 0
    print(f"events: {sorted((k, len(v)) for k, v in by_type.items())}")


def test_chunking_does_not_change_results():
    first, _ = run_block([])
    second, _ = run_block([1, 99, 3000, 4095, 4096, 4097, 19_999, 33_333])
    for ch in (0, 5, 14):
        assert [r.key() for r in first.dump_records(ch)] == \
            [r.key() for r in second.dump_records(ch)]
        assert [r.key() for r in first.measurement_records(ch)] == \
            [r.key() for r in second.measurement_records(ch)]
    assert [e.key() for e in first.events] == [e.key() for e in second.events]
    print("results do not depend on how the samples are fed")
