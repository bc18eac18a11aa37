# Block-level model tests

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from azmodel import codes, commands, frontend, loop, records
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
    assert block.register(0x004) == 3 | 4 | 8 | (104 << 8) | (7 << 16) | (13 << 20)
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


# Third band

def band_block(num_bands):
    rng = np.random.default_rng(23)
    n = 6000
    bands = [frontend.noise(rng, n) for _ in range(3)]
    bands[2] = (np.clip(bands[2][0] + 3, -8, 7), np.clip(bands[2][1] - 2, -8, 7))
    block = Block(num_bands=num_bands)
    return block, bands


def test_band_two_channel_and_registers():
    block, bands = band_block(3)
    plan = [(0, commands.chan_code(1, GOLD31)),
            (0, commands.chan_start(1, 2, 1_000_000, RATE, 0, 3, 2500, spacing=1)),
            (0, commands.chan_code(2, GOLD31)),
            (0, commands.chan_start(2, 0, 1_000_000, RATE, 0, 3, 2500, spacing=1))]
    for at, cmd in plan:
        block.command(at, cmd)
    block.set_fe_ctrl(0x0804)
    block.run(*bands[0], *bands[1], i2=bands[2][0], q2=bands[2][1])

    # Correlate each channel on its own band only, band 2 after its DC removal
    i2, q2 = (frontend.dc_remove(x)[0] for x in bands[2])
    inputs = {0: bands[0], 2: (i2, q2)}
    for ch, band in ((1, 2), (2, 0)):
        single = Channel(ch)
        single.start(GOLD31, 2500, chip=3, code_rate=RATE, carrier_rate=1_000_000, spacing=1,
                     band=band)
        dumps, _ = single.run(*inputs[band], 0)
        assert dumps and [d.sums.tolist() for d in dumps] == \
            [d.sums.tolist() for d in block.dumps[ch]]
    assert block.dumps[1][0].sums.tolist() != block.dumps[2][0].sums.tolist()

    # Band 2's registers and DC-removal bit, with bands 0 and 1 left alone
    assert block.register(0x008) == 0x0804
    windows = len(i2) // 256
    last = slice((windows - 1) * 256, windows * 256)
    assert block.register(0x180) == int(np.abs(i2[last]).sum() + np.abs(q2[last]).sum())
    saturated = int(np.isin(i2[last], (-8, 7)).sum() + np.isin(q2[last], (-8, 7)).sum())
    assert block.register(0x184) == saturated
    dc_i, dc_q = (frontend.dc_remove(x)[1] >> frontend.DC_SHIFT for x in bands[2])
    assert block.register(0x188) == (dc_i & 0xFF) | (dc_q & 0xFF) << 8 and dc_i > 0 > dc_q
    assert block.register(0x088) == 0 and block.register(0x098) == 0
    print(f"band 2: AGC 0x{block.register(0x180):x}, DC 0x{block.register(0x188):04x}")


def test_agc_windows_of_valid_samples():
    block, bands = band_block(3)
    block.set_fe_ctrl(0x0800)
    valid = np.ones(len(bands[0][0]), dtype=bool)
    valid[100::7] = False
    block.run(*bands[0], *bands[1], valid, *bands[2])
    for band, address in ((0, 0x080), (2, 0x180)):
        i, q = (x[valid] for x in bands[band])
        windows = len(i) // 256
        last = slice((windows - 1) * 256, windows * 256)
        assert block.register(address) == int(np.abs(i[last]).sum() + np.abs(q[last]).sum())

    # Hold the DC accumulator over invalid samples
    block.set_fe_ctrl(0x0804)
    block.run(*bands[0], *bands[1], valid, *bands[2])
    i2, q2 = (x[valid] for x in bands[2])
    dc_i, dc_q = (frontend.dc_remove(x)[1] >> frontend.DC_SHIFT for x in (i2, q2))
    assert block.register(0x188) == (dc_i & 0xFF) | (dc_q & 0xFF) << 8
    print("AGC windows and DC removal take valid samples only")


def test_bands_that_the_build_lacks():
    for num_bands in (1, 2, 3):
        block, bands = band_block(num_bands)
        block.set_fe_ctrl(0xF807)
        assert block.register(0x008) == 0x0800 | ((1 << num_bands) - 1)
        block.run(*bands[0], *bands[1], i2=bands[2][0], q2=bands[2][1])
        for band, address in ((1, 0x090), (2, 0x180), (2, 0x184), (2, 0x188)):
            assert (block.register(address) != 0) == (band < num_bands), hex(address)

        # Reject band 3 always, and every band at or above the count
        block.command(block.count, commands.chan_code(104, GOLD31))
        for band in range(4):
            block.command(block.count, commands.chan_code(band, GOLD31))
            block.command(block.count, commands.chan_start(band, band, 0, RATE, 0, 0,
                                                           block.count + 4096))
            block.command(block.count, commands.acq(band, 1, 1, 0, 500, 1, 1023, capture=False))
        block.run(*[x[:1] for x in bands[0]])
        refused = [(e.fields()["opcode"], e.fields()["cause"]) for e in block.events
                   if e.event_type == records.EV_CMD_REJECTED]
        want = [(op, commands.REJ_UNIT_ABSENT) for band in range(num_bands, 4)
                for op in (commands.OP_CHAN_START, commands.OP_ACQ)]
        assert refused == want, f"{num_bands} bands: {refused}"
    print("band registers read 0 and commands are refused for every band a build lacks")


# Secondary search, bit sync and loop settings on short codes

TAPS4 = codes.taps_from_exponents(4, [1])
PERIOD = 60
QUARTER = 1 << 30


def short_block(signal0, plan, **kwargs):
    memory = Memory()
    memory.put(0x1000, codes.pack_chips(SEC_CODE))
    block = Block(memory=memory, **kwargs)
    numbers = [block.command(at, cmd) for at, cmd in plan]
    block.run(signal0[0], signal0[1])
    return block, numbers


def rejections(block):
    return [(e.fields()["number"], e.fields()["cause"]) for e in block.events
            if e.event_type == records.EV_CMD_REJECTED]


def test_secondary_search_rejections():
    rng = np.random.default_rng(21)
    named = codes.CodeDef(codes.CODE_LFSR, 15, a_stages=4, a_taps=TAPS4, a_init=0x9, sec_slot=1)
    applied = codes.CodeDef(codes.CODE_LFSR, 15, a_stages=4, a_taps=TAPS4, a_init=0x9,
                            sec_enable=True, sec_slot=1)
    empty = codes.CodeDef(codes.CODE_LFSR, 15, a_stages=4, a_taps=TAPS4, a_init=0x9, sec_slot=2)
    plan = [
        (0, commands.secondary_load(1, 0x1000, len(SEC_CODE))),
        (0, commands.secondary_search(3, 0)),
        (0, commands.secondary_search(3, 10)),
        (0, commands.chan_code(3, named)),
        (0, commands.chan_start(3, 0, 0, QUARTER, 0, 0, 600)),
        (0, commands.chan_code(4, applied)),
        (0, commands.chan_start(4, 0, 0, QUARTER, 0, 0, 600)),
        (0, commands.chan_code(5, empty)),
        (0, commands.chan_start(5, 0, 0, QUARTER, 0, 0, 600)),
        (100, commands.secondary_search(104, 10)),
        (100, commands.secondary_search(4, 10)),
        (100, commands.secondary_search(5, 10)),
        (100, commands.secondary_search(3, 10)),
        (100, commands.secondary_search(3, 10)),
    ]
    block, numbers = short_block(frontend.noise(rng, 3000), plan)
    assert rejections(block) == [
        (numbers[1], commands.REJ_BAD_ARGUMENT), (numbers[2], commands.REJ_CHANNEL_IDLE),
        (numbers[9], commands.REJ_BAD_CHANNEL), (numbers[10], commands.REJ_BAD_ARGUMENT),
        (numbers[11], commands.REJ_BAD_ARGUMENT), (numbers[13], commands.REJ_QUEUE_FULL)]
    found = block.event_records({records.EV_SECONDARY})
    assert [e.channel for e in found] == [3]
    print("SECONDARY_SEARCH rejects 0 periods, an idle channel, a code already applied, an "
          "unloaded slot and a second search")


def test_secondary_search_applies_the_code():
    rng = np.random.default_rng(22)
    length = 400 * PERIOD
    code = codes.CodeDef(codes.CODE_LFSR, 15, a_stages=4, a_taps=TAPS4, a_init=0x9, sec_slot=1)
    chips = codes.code_chips(code)
    signal0 = frontend.signal(rng, length, chips, chip_rate=0.25 * frontend.FS, cn0_dbhz=75.0,
                              secondary=SEC_CODE)
    start = 17 * PERIOD
    executed = 40 * PERIOD + 23
    periods = 10
    plan = [(0, commands.secondary_load(1, 0x1000, len(SEC_CODE))),
            (0, commands.chan_code(7, code)),
            (0, commands.chan_start(7, 0, 0, QUARTER, 0, 0, start)),
            (executed, commands.secondary_search(7, periods, apply=True))]
    block, _ = short_block(signal0, plan)

    # Work out the search from the dump boundaries, which fall every 60 samples
    closing = start + PERIOD * -(-(executed + 1 - start) // PERIOD)
    first = closing // PERIOD
    last = closing + periods * PERIOD
    m = len(SEC_CODE)
    events = block.event_records({records.EV_SECONDARY})
    assert len(events) == 1, events
    fields = events[0].fields()
    assert fields == dict(phase=first % m, applied=1, status=1, magnitude=periods), fields
    assert events[0].words23 == last

    # The code applies from the boundary after the last correlated one
    dumps = block.dumps[7]
    prompts = {d.start_count: int(d.sums[2][0]) for d in dumps}
    before = [np.sign(prompts[b]) * (1 - 2 * int(SEC_CODE[(b // PERIOD) % m]))
              for b in range(start, last + PERIOD, PERIOD)]
    after = [np.sign(prompts[b]) for b in range(last + PERIOD, dumps[-1].start_count, PERIOD)]
    assert set(before) == {1} and set(after) == {1} and len(after) > 300
    assert block.channels[7].sec_index_of(last // PERIOD + 1 - start // PERIOD) == \
        (first + periods + 1) % m

    # From there on the dumps equal a run that started with its secondary code enabled
    reference = Channel(7)
    reference.start(chips, start, code_rate=QUARTER, secondary=SEC_CODE,
                    sec_index=(start // PERIOD) % m)
    expected, _ = reference.run(signal0[0], signal0[1], 0)
    tail = [d.sums.tolist() for d in dumps if d.start_count > last]
    assert tail == [d.sums.tolist() for d in expected if d.start_count > last]
    print(f"phase {fields['phase']} found over periods {first} to {first + periods - 1}, "
          f"{len(tail)} dumps after sample {last + PERIOD} carry the secondary code")


def test_secondary_applies_from_the_accepted_search():
    rng = np.random.default_rng(27)
    code = codes.CodeDef(codes.CODE_LFSR, 15, a_stages=4, a_taps=TAPS4, a_init=0x9, sec_slot=1)
    m = len(SEC_CODE)

    # The search skips the dump closing at 1,020, correlates four dumps up to 1,260 and its
    # phase applies at the boundary of 1,320
    plan = [(0, commands.secondary_load(1, 0x1000, m)),
            (0, commands.chan_code(7, code)),
            (0, commands.chan_start(7, 0, 0, QUARTER, 0, 0, 600)),
            (0, commands.chan_code(8, code)),
            (0, commands.chan_start(8, 0, 0, QUARTER, 0, 0, 600)),
            (700, commands.secondary_search(8, 2)),
            (1000, commands.secondary_search(7, 4, apply=True)),
            (1100, commands.secondary_search(7, 4)),
            (1100, commands.chan_update(7, sec_index=m)),
            (1290, commands.secondary_search(7, 4, apply=True)),
            (1290, commands.secondary_load(1, 0x1000, m)),
            (1290, commands.chan_update(7, sec_index=m)),
            (1290, commands.chan_update(7, sec_index=m - 1)),
            (1300, commands.secondary_search(8, 2, apply=True)),
            (1310, commands.secondary_search(8, 2)),
            (1500, commands.chan_stop(7)),
            (1500, commands.chan_stop(8)),
            (1500, commands.chan_start(7, 0, 0, QUARTER, 0, 0, 2000)),
            (1500, commands.secondary_load(1, 0x1000, m)),
            (1600, commands.secondary_search(7, 2))]
    block, numbers = short_block(frontend.noise(rng, 2400), plan)
    found = block.event_records({records.EV_SECONDARY})
    assert [(e.channel, e.fields()["applied"], e.words23) for e in found] == [
        (8, 0, 840), (7, 1, 1260), (8, 1, 1440), (7, 0, 2180)], found

    # Inside the window, while the search runs and after its event, the channel applies
    assert rejections(block) == [
        (numbers[7], commands.REJ_BAD_ARGUMENT), (numbers[8], commands.REJ_BAD_ARGUMENT),
        (numbers[9], commands.REJ_BAD_ARGUMENT), (numbers[10], commands.REJ_SLOT_IN_USE),
        (numbers[11], commands.REJ_BAD_ARGUMENT), (numbers[14], commands.REJ_BAD_ARGUMENT)]
    applied = [n for n, pending in block.channels[7].applied
               if any(p.source == "secondary" for p in pending)]
    assert applied == [1320], applied
    print("a second search, a load of the slot and an index past the slot are refused from "
          "the accepted search with apply, before the phase applies at 1,320")


def test_secondary_search_aborted_by_stop():
    rng = np.random.default_rng(23)
    code = codes.CodeDef(codes.CODE_LFSR, 15, a_stages=4, a_taps=TAPS4, a_init=0x9, sec_slot=1)
    plan = [(0, commands.secondary_load(1, 0x1000, len(SEC_CODE))),
            (0, commands.chan_code(7, code)),
            (0, commands.chan_start(7, 0, 0, QUARTER, 0, 0, 600)),
            (1000, commands.secondary_search(7, 100, apply=True)),
            (1500, commands.chan_stop(7))]
    block, _ = short_block(frontend.noise(rng, 3000), plan)
    events = block.event_records({records.EV_SECONDARY})
    assert [e.fields()["status"] for e in events] == [3]
    assert events[0].words23 == 1440
    assert not block.channels[7].sec_enabled
    print("a stop aborts the search with its last boundary")


def test_bitsync_first_dump_and_gap():
    rng = np.random.default_rng(24)
    plan = [(0, commands.chan_code(9, GOLD31)),
            (0, commands.chan_start(9, 0, 0, QUARTER, 0, 0, 600)),
            (10, commands.bitsync(9, tint_ms=1, periods_per_bit=2, margin=0.0, min_sums=1,
                                  max_sums=5)),
            (10, commands.chan_code(10, GOLD31)),
            (10, commands.chan_start(10, 0, 0, QUARTER, 0, 0, 600)),
            (1000, commands.bitsync(10, tint_ms=1, periods_per_bit=2, margin=1000.0,
                                    min_sums=1, max_sums=50))]
    memory = Memory()
    block = Block(memory=memory)
    numbers = [block.command(at, cmd) for at, cmd in plan]
    block.lose_dump(10, 1, 6)
    i, q = frontend.noise(rng, 5000)
    block.run(i, q)

    # The run's first dump is skipped although the command came before it
    events = {e.channel: e.fields() for e in block.event_records({records.EV_BITSYNC})}
    assert events[9]["first_seq"] == 1 and events[9]["status"] in (1, 2)

    # Channel 10 closes dumps every 124 samples, so dump 3 runs at sample 1000 and the
    # gap after dump 5 aborts the slot
    assert [d.boundary_count for d in block.dumps[10][:4]] == [724, 848, 972, 1096]
    assert events[10]["status"] == 3 and events[10]["first_seq"] == 4
    assert [d.seq for d in block.dumps[10][:7]] == [0, 1, 2, 3, 4, 5, 7]
    assert block.dumps[10][6].lost_before and not block.dumps[10][5].lost_before
    assert not rejections(block), numbers
    print(f"first summed dumps {events[9]['first_seq']} and {events[10]['first_seq']}, "
          f"a lost dump aborts")



def test_loss_events_once_per_error_bit():
    rng = np.random.default_rng(26)
    block = Block()
    for ch, start in ((0, 600), (1, 650)):
        block.command(0, commands.chan_code(ch, GOLD31))
        block.command(0, commands.chan_start(ch, 0, 0, QUARTER, 0, 0, start))

    # Dumps close every 124 samples: channel 0 from 724 and channel 1 from 774
    for seq in (2, 3, 9):
        block.lose_dump(0, 1, seq)
    block.lose_dump(1, 1, 3)
    for seq in (5, 12):
        block.lose_copy(1, 1, seq)
    block.lose_copy(0, 1, 13)
    i, q = frontend.noise(rng, 1800)
    block.run(i, q)
    kinds = {records.EV_DUMP_LOST, records.EV_DUMP_COPY_LOST}
    events = [(e.event_type, e.channel, e.word1, e.sample_count)
              for e in block.event_records(kinds)]
    assert events == [(records.EV_DUMP_LOST, 0, 1, 972), (records.EV_DUMP_COPY_LOST, 1, 1, 1394)]
    assert block.register(0x018) == 0x30 and block.irq_error

    # Clearing a bit rearms its event for the next loss alone
    block.write_err_status(1 << 4)
    assert block.register(0x018) == 0x20 and block.irq_error
    i, q = frontend.noise(rng, 1000)
    block.run(i, q)
    events = [(e.event_type, e.channel, e.sample_count) for e in block.event_records(kinds)]
    assert events[2:] == [(records.EV_DUMP_LOST, 0, 1840)]
    block.write_err_status(0x30)
    assert block.register(0x018) == 0 and not block.irq_error

    # CHAN_LOSS counts both kinds and clears when read, and the ring lacks every lost dump
    assert block.read_chan_loss(0) == 3 | 1 << 16 and block.read_chan_loss(1) == 1 | 2 << 16
    assert block.read_chan_loss(0) == 0
    assert [d.seq for d in block.dumps[1][:6]] == [0, 1, 2, 4, 6, 7]
    assert block.dumps[1][3].lost_before and not block.dumps[1][4].lost_before
    print(f"{len(block.event_records(kinds))} loss events for 7 losses over two clears")

def test_dump_losses_close_together():
    """A 2-chip code near half a chip per sample closes a dump every 4 or 5 samples. Two lost dumps
    in a row count twice in CHAN_LOSS and raise one DUMP_LOST, and a loss just before a restart
    raises its event with the generation of the lost dump"""
    rng = np.random.default_rng(27)
    code = codes.lfsr(2, codes.taps_from_exponents(2, [1]), 0b11, length=2)
    plan = [(0, commands.chan_code(5, code)),
            (0, commands.chan_start(5, 0, 0, 0x7F00_0000, 0, 0, 600)),
            (700, commands.chan_stop(5)),
            (700, commands.chan_start(5, 0, 0, 0x7E00_0000, 0, 1, 720))]
    blocks = [Block(), Block()]
    for block in blocks:
        for at, cmd in plan:
            block.command(at, cmd)
    losses = [(1, 3), (1, 4), (1, 23), (2, 1)]
    for gen, seq in losses:
        blocks[1].lose_dump(5, gen, seq)
    i, q = frontend.noise(rng, 800)
    for block in blocks:
        block.run(i[:650], q[:650])
    blocks[1].write_err_status(1 << 4)
    for block in blocks:
        block.run(i[650:], q[650:])

    # Take the boundaries of the lost dumps from the run that loses none
    closed = {(d.gen, d.seq): d.boundary_count for d in blocks[0].dumps[5]}
    assert closed[(1, 4)] - closed[(1, 3)] <= 5 and closed[(1, 23)] < 700 < closed[(2, 1)]
    block = blocks[1]
    events = [e.key() for e in block.event_records({records.EV_DUMP_LOST})]
    assert events == [records.dump_lost(5, 1, closed[(1, 3)]).key(),
                      records.dump_lost(5, 1, closed[(1, 23)]).key()], events
    assert block.read_chan_loss(5) == len(losses)
    kept = [(d.gen, d.seq) for d in block.dumps[5]]
    assert not set(losses) & set(kept) and len(kept) + len(losses) == len(closed)
    print(f"{len(losses)} losses counted, {len(events)} DUMP_LOST events, the last of generation 1 "
          f"while generation 2 runs")


def test_bitsync_rejections():
    rng = np.random.default_rng(25)
    plan = [(0, commands.chan_code(9, GOLD31)),
            (0, commands.chan_start(9, 0, 0, QUARTER, 0, 0, 600)),
            (10, commands.bitsync(9, tint_ms=1, periods_per_bit=21)),
            (10, commands.bitsync(9, tint_ms=3, periods_per_bit=2)),
            (10, commands.bitsync(9, min_sums=0)),
            (10, commands.bitsync(9, min_sums=10, max_sums=9)),
            (10, commands.bitsync(9, tint_ms=1, periods_per_bit=1, min_sums=3, max_sums=3)),
            (10, commands.bitsync(9, min_sums=481, max_sums=500)),
            (10, commands.bitsync(8))]
    block, numbers = short_block(frontend.noise(rng, 200), plan)
    assert rejections(block) == [(n, c) for n, c in zip(numbers[2:9], [
        commands.REJ_BAD_ARGUMENT] * 6 + [commands.REJ_CHANNEL_IDLE])]
    print("BITSYNC rejects its stated argument faults")


def test_time_base_first_samples():
    rng = np.random.default_rng(27)
    plan = [(100, commands.epoch(1000, 99)),
            (100, commands.pps(99, 3, 1000, 10)),
            (100, commands.epoch(1000, 100)),
            (100, commands.pps(100, 3, 1000, 10)),
            (100, commands.pps_stop())]
    block, numbers = short_block(frontend.noise(rng, 1500), plan)
    assert rejections(block) == [(numbers[0], commands.REJ_BAD_ARGUMENT),
                                 (numbers[1], commands.REJ_BAD_ARGUMENT)]
    epochs = [e.fields() for e in block.events if e.event_type == records.EV_EPOCH]
    assert [(e["number"], e["count"]) for e in epochs] == [(0, 100), (1, 1100)]
    print("EPOCH and PPS accept a first sample at the next one and reject one behind it")


def test_time_base_before_first_sample():
    rng = np.random.default_rng(29)
    plan = [(0, commands.epoch(1000, 0)),
            (0, commands.epoch(1000, 1)),
            (0, commands.pps(1, 3, 1000, 10)),
            (0, commands.epoch(1000, 2)),
            (0, commands.pps(2, 3, 1000, 10))]
    block, numbers = short_block(frontend.noise(rng, 1500), plan)
    assert rejections(block) == [(number, commands.REJ_BAD_ARGUMENT) for number in numbers[:3]]
    epochs = [e.fields() for e in block.events if e.event_type == records.EV_EPOCH]
    assert [(e["number"], e["count"]) for e in epochs] == [(0, 2), (1, 1002)]
    assert [pulse[0] for pulse in block.pps_pulses(1500)] == [2, 1002]
    print("Before the first sample EPOCH and PPS reject a first sample of 0 or 1 and accept 2")


def test_pps_command_cuts_pulse():
    rng = np.random.default_rng(28)
    plan = [(100, commands.pps(200, 3, 1000, 50)),
            (220, commands.pps(5000, 7, 2000, 4)),
            (6000, commands.pps_stop())]
    block, _ = short_block(frontend.noise(rng, 9000), plan)
    assert block.pps_pulses(9000) == [(200, 3, 220, True), (5000, 7, 5004, False)]
    print("A PPS command cuts the pulse in progress, and a stop ends the schedule")


def test_loop_set_by_tag_rule_and_reseeded():
    rng = np.random.default_rng(26)
    start_rate, commanded = 3_000_000, -5_000_000
    settings = loop.LoopSettings(loop.loop_coefficients(15.0, 2.0, 124 / 40.92e3, spacing=7),
                                 cn0_window=4, aiding=0x4000)
    plan = [(0, commands.chan_code(20, GOLD31)),
            (0, commands.chan_start(20, 0, start_rate, QUARTER, 0, 0, 600, spacing=7,
                                    loop_enable=True)),
            (1000, commands.chan_loop(20, settings.coefficients, cn0_window=4, aiding=0x4000)),
            (1000, commands.chan_update(20, loop=True)),
            (1000, commands.chan_update(20, carrier_rate=commanded)),
            (1500, commands.chan_update(20, loop=True))]
    block, numbers = short_block(frontend.noise(rng, 4000), plan)
    assert not rejections(block)

    # The bound tag 1 never reaches a dump, the set applies at the first dump of tag 2, and
    # a bind with nothing staged changes nothing
    dumps = block.dumps[20]
    assert [t for t in (0, 1, 2, 3) if any(d.tag == t for d in dumps)] == [0, 2, 3]
    reference = loop.LoopChannel(loop.LoopSettings(None), start_rate, QUARTER)
    expected = []
    for dump in dumps:
        if dump.tag == 2 and reference.settings.coefficients is None:
            reference.apply_settings(settings)
            reference.reseed(carrier_rate=commanded)
        rates = reference.step(dump)
        if rates is not None:
            expected.append(rates)
    seen = [(p.carrier_rate, p.code_rate) for _, pending in block.channels[20].applied
            for p in pending if p.source == "loop"]
    assert len(expected) > 20 and seen == expected[: len(seen)] and len(seen) >= len(expected) - 1
    print(f"{len(seen)} loop rate writes from the commanded rate, the set applied at tag 2")


def loop_writes(block, ch):
    """Rates that took effect at each boundary and their source; a command discards the loop's."""
    found = {}
    for n, pending in block.channels[ch].applied:
        rates = [p for p in pending if p.carrier_rate is not None or p.code_rate is not None]
        commands_here = [p for p in rates if p.source == "command"]
        carrier = code = None
        for p in commands_here or rates:
            carrier = carrier if p.carrier_rate is None else p.carrier_rate
            code = code if p.code_rate is None else p.code_rate
        if rates:
            found[n] = ("command" if commands_here else "loop", carrier, code)
    return found


def test_loop_reseeded_by_rate_updates():
    rng = np.random.default_rng(28)
    start_rate, carrier, code, carrier2, code2 = 3_000_000, 3_500_000, QUARTER + 40_000, \
        2_600_000, QUARTER - 25_000
    words = loop.loop_coefficients(15.0, 2.0, 124 / 40.92e3, spacing=7)
    settings = loop.LoopSettings(words, cn0_window=4, aiding=0x4000)

    # Update 2 sets the carrier rate, 3 the code rate, and 4 and 5 reach one boundary
    plan = [(0, commands.chan_code(20, GOLD31)),
            (0, commands.chan_start(20, 0, start_rate, QUARTER, 0, 0, 600, spacing=7,
                                    loop_enable=True)),
            (0, commands.chan_loop(20, words, cn0_window=4, aiding=0x4000)),
            (0, commands.chan_update(20, loop=True)),
            (2030, commands.chan_update(20, carrier_rate=carrier)),
            (3030, commands.chan_update(20, code_rate=code)),
            (4020, commands.chan_update(20, carrier_rate=carrier2)),
            (4030, commands.chan_update(20, code_rate=code2, loop=True))]
    block, _ = short_block(frontend.noise(rng, 6000), plan)
    assert not rejections(block)
    dumps = block.dumps[20]
    at = loop_writes(block, 20)
    boundaries = [d.boundary_count for d in dumps]

    def after(n, k):
        return boundaries[boundaries.index(n) + k]

    # The commanded rate holds for two periods, then the loop continues from it
    first = next(d.start_count for d in dumps if d.tag == 2)
    assert at[first] == ("command", carrier, None), at.get(first)
    assert after(first, 1) not in at, "the write of the dump with the old tag was kept"
    dump = next(d for d in dumps if d.boundary_count == after(first, 1))
    assert dump.tag == 2
    e_p = loop.fold(loop.prompt_angle(*(int(v) for v in dump.sums[2])))
    k1, k2 = words[0], words[1]
    v = (carrier << 16) + loop.apply_coefficient(k2, e_p)
    want = (v + loop.apply_coefficient(k1, e_p) + (1 << 15)) >> 16
    assert at[after(first, 2)][:2] == ("loop", want & 0xFFFF_FFFF), (at[after(first, 2)], want)

    # Every write equals a reference that reseeds at the first dump of each update's tag and
    # drops the writes of older tags while a reseed waits
    reference = loop.LoopChannel(settings, start_rate, QUARTER)
    reseeds = {2: (carrier, None), 3: (None, code), 5: (carrier2, code2)}
    issued = {2: 2030, 3: 3030, 5: 4020}
    expected = []
    for dump in dumps:
        if dump.tag in reseeds:
            reference.reseed(*reseeds.pop(dump.tag))
        rates = reference.step(dump)
        waiting = any(issued[t] < dump.boundary_count for t in reseeds)
        if rates is None or waiting or dump is dumps[-1]:
            continue
        applies = after(dump.boundary_count, 1)
        if at.get(applies, ("loop",))[0] == "loop":
            expected.append((applies, rates))
    seen = [(n, (c, k)) for n, (source, c, k) in sorted(at.items()) if source == "loop"]
    assert len(seen) > 30 and seen == expected[: len(seen)], (seen[:6], expected[:6])

    # A code rate alone keeps the carrier where the loop had it, without an aiding step
    second = next(d.start_count for d in dumps if d.tag == 3)
    assert at[second] == ("command", None, code) and after(second, 1) not in at
    before = [c for n, (source, c, _) in sorted(at.items()) if source == "loop" and n < second]
    step = abs(loop._signed(at[after(second, 2)][1]) - loop._signed(before[-1]))
    assert at[after(second, 2)][0] == "loop" and step < 2_000, (before[-1], at[after(second, 2)])
    third = next(d.start_count for d in dumps if d.tag == 5)
    assert at[third] == ("command", carrier2, code2) and after(third, 1) not in at
    assert not any(d.tag == 4 for d in dumps)
    print(f"reseeds at {first}, {second} and {third}, {len(seen)} loop writes as the reference, "
          f"carrier {loop._signed(want)} from {carrier} two periods after the first")


def test_dump_lost_event_on_rise():
    """DUMP_LOST is raised only where ERR_STATUS[4] goes from 0 to 1"""
    rng = np.random.default_rng(26)
    block = Block(memory=Memory())
    for ch in (9, 10):
        block.command(0, commands.chan_code(ch, GOLD31))
        block.command(0, commands.chan_start(ch, 0, 0, QUARTER, 0, 0, 600))

    # Dump k of either channel closes at 724 + 124 k, so dump 2 is lost on both at 972
    for ch, seq in [(10, 2), (9, 2), (9, 3), (10, 8), (9, 12)]:
        block.lose_dump(ch, 1, seq)
    i, q = frontend.noise(rng, 2400)
    block.run(i[:1500], q[:1500])
    first = [e.key() for e in block.event_records({records.EV_DUMP_LOST})]
    assert first == [records.dump_lost(9, 1, 972).key()], first
    assert block.register(0x018) >> 4 & 1

    # A clear lets the next loss raise again, and the one after it finds the bit set
    block.write_err_status(1 << 4)
    assert block.register(0x018) == 0
    block.run(i[1500:], q[1500:])
    events = [e.key() for e in block.event_records({records.EV_DUMP_LOST})]
    assert events == first + [records.dump_lost(10, 1, 1716).key()], events
    assert block.register(0x018) >> 4 & 1
    print(f"{len(events)} DUMP_LOST events from 5 lost dumps and one clear")
